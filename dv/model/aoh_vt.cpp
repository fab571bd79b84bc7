// Low-order lane of the reference model

#include "aoh_vt.h"

#include <algorithm>
#include <cctype>
#include <iomanip>
#include <iostream>
#include <sstream>

#include "aoh_regs.h"

namespace aoh_model {

namespace {

constexpr double kPeriodUs = 0.003215;
constexpr size_t kQueue = 8192;
constexpr uint64_t kSweepCycles = 1348;

// Spans before a read's completion in which the block may have sampled the
// value: the register bridge for region 9, the status channel for regions 1 and 8
constexpr uint64_t kBridgeCycles = 600;
constexpr uint64_t kChannelCycles = 10000;

// Records this close to a PM edge may fall in either second
constexpr uint64_t kEdgeCycles = 300;

constexpr uint32_t kStatusMask = 0xFFFF & ~AOH_LO_VT_ST_LOM;

}  // namespace

VtModel::VtModel(const aoh::RunConfig& config) : config_(config) {
  if (config.lo_port < 0) return;
  port_ = config.lo_port;
  lane_ = config.lo_lane();
  alarm_ = config.lo_alarm;
  sonet_ = config.standard[port_] == aoh::Std::sonet;
  shape_.tu12 = !sonet_;
  rules_ = rules_for(config.standard[port_]);
  vote_ = config.vote[port_];
  vts_.resize(shape_.vts());
  slots_.resize(aoh::kRounds);
  heads_.resize(aoh::kRounds);
  for (int v = 0; v < shape_.vts(); ++v) {
    Vt& vt = vts_[v];
    vt.pointer.set_last_offset(shape_.max_offset());
    vt.pointer.reset();
    vt.action.erdi = 5;
    note(v, 0);

    // Give VT_STATE the server action of a cleared VT, which is {1, 1, 101} on both standards
    // (lo section, "Resets and restart" and "Alarm unit")
    uint32_t& cleared = vt.seen.back().state;
    cleared = (cleared & ~(7u << 18)) | (5u << 18);
  }
}

// Print a few mismatches of each kind, named by the first word after the VT number
void VtModel::fail(const std::string& what) {
  ++failures_;
  std::istringstream words(what);
  std::string kind;
  words >> kind;
  if (!kind.empty() && std::isdigit(static_cast<unsigned char>(kind[0]))) words >> kind;
  if (kinds_[kind]++ < 6) std::cout << "MODEL MISMATCH: VT " << what << std::endl;
}

void VtModel::rx_reset() {
  // The lane comes back disabled until LO_CFG is written again
  active_ = false;
  for (auto& slot : slots_) {
    slot.queue.clear();
    slot.synced = false;
    slot.count = -1;
  }
}

VtModel::Action VtModel::action_of(const Vt& vt, bool lom, bool uneq, bool plm, bool vc_ais) const {
  const PtrState state = vt.pointer.state();
  const bool server = state != PtrState::norm || lom || vc_ais;
  const bool tim = false;
  Action action;
  if (sonet_) {
    action.ais = server || plm || (uneq && (ca_enable_ & AOH_LO_CA_SONET_UNEQ_AIS)) ||
                 (tim && (ca_enable_ & AOH_LO_CA_SONET_TIM_AIS));
    action.erdi = server ? 5 : (uneq || tim) ? 6 : plm ? 2 : 1;
    action.rdi = action.erdi & 4;
  } else {
    action.ais = server || uneq || plm || (tim && (ca_enable_ & AOH_LO_CA_SDH_TIM_AIS));
    action.rdi = server || uneq || tim;
    action.erdi = action.rdi ? 4 : 0;
  }
  return action;
}

uint32_t VtModel::status_bits(const Vt& vt, bool lom) const {
  const PtrState state = vt.pointer.state();
  uint32_t value = state == PtrState::norm ? 0 : state == PtrState::ais ? 1 : 2;
  if (lom) value |= AOH_LO_VT_ST_LOM;
  if (vt.label_valid) {
    const int accepted = vt.label;
    const int expected = vt.expected_label;
    const bool uneq = accepted == 0;
    const bool vc_ais = !sonet_ && accepted == 7;
    const bool match = accepted == expected || (expected == 1 && accepted != 0) || (accepted == 1 && expected != 0);
    if (uneq) value |= AOH_LO_VT_ST_UNEQ;
    if (vc_ais) value |= AOH_LO_VT_ST_VC_AIS;
    if (!match && !uneq && !vc_ais) value |= AOH_LO_VT_ST_PLM;
    value |= static_cast<uint32_t>(accepted) << AOH_LO_VT_ST_LABEL_SHIFT | AOH_LO_VT_ST_LABEL_VALID;
  }
  if (vt.rdi) value |= AOH_LO_VT_ST_RDI;
  value |= static_cast<uint32_t>(vt.erdi) << AOH_LO_VT_ST_ERDI_SHIFT;
  if (vt.rfi) value |= AOH_LO_VT_ST_RFI;
  return value;
}

uint32_t VtModel::pointer_bits(const Vt& vt) const {
  uint32_t value = static_cast<uint32_t>(vt.pointer.offset()) & AOH_LO_VT_PTR_POINTER_MASK;
  value |= static_cast<uint32_t>(vt.size_bits) << AOH_LO_VT_PTR_SS_SHIFT;
  if (vt.action.ais) value |= AOH_LO_VT_PTR_CA_AIS;
  if (vt.action.rdi) value |= AOH_LO_VT_PTR_CA_RDI;
  value |= static_cast<uint32_t>(vt.action.erdi) << AOH_LO_VT_PTR_CA_ERDI_SHIFT;
  return value;
}

uint32_t VtModel::state_bits(const Vt& vt, bool lom) const {
  const uint32_t status = status_bits(vt, lom);
  uint32_t value = 0;
  if ((status & 3) == 1) value |= 1u << 0;
  if ((status & 3) == 2) value |= 1u << 1;
  if (lom) value |= 1u << 2;
  if (status & AOH_LO_VT_ST_UNEQ) value |= 1u << 3;
  if (status & AOH_LO_VT_ST_PLM) value |= 1u << 4;
  if (status & AOH_LO_VT_ST_VC_AIS) value |= 1u << 5;
  if (status & AOH_LO_VT_ST_TIM) value |= 1u << 6;
  if (status & AOH_LO_VT_ST_RDI) value |= 1u << 7;
  if (status & AOH_LO_VT_ST_RFI) value |= 1u << 8;
  return value | vt.action.bits() << 16;
}

// Keep the register values of a VT after its record
void VtModel::note(int number, uint64_t rx_cycle) {
  Vt& vt = vts_[number];
  const uint32_t status = status_bits(vt, vt.lom);
  // List the changes after a VT's first NORM
  if (!vt.seen.empty()) {
    const uint32_t before = vt.seen.back().status;
    if ((before ^ status) & 0x0FFF && vt.acquired && declarations_.size() < 400) {
      std::ostringstream text;
      text << "VT " << number << " status 0x" << std::hex << (before & 0xFFFF) << " -> 0x" << (status & 0xFFFF) << std::dec
           << " at rx cycle " << rx_cycle << " (frame " << rx_cycle / aoh::kCyclesPerFrame << ")";
      declarations_.push_back(text.str());
    }
  }
  vt.seen.push_back({rx_cycle, status, pointer_bits(vt), state_bits(vt, vt.lom)});
  if ((status & 3) == 0) vt.acquired = true;
}

void VtModel::h4_byte(int round, uint8_t value, uint64_t rx_cycle) {
  // Follow the multiframe of the head as the path overhead unit does
  Head& head = heads_[round];
  const int phase = value & 3;
  if (head.expected >= 0) {
    const bool in_sequence = phase == head.expected;
    head.bad = in_sequence ? 0 : head.bad + 1;
    head.good = in_sequence ? head.good + 1 : 0;
    if (head.bad >= rules_.lom_frames) head.lom = true;
    if (head.good >= 2) head.lom = false;
  }
  head.expected = (phase + 1) & 3;
  head.phase = phase;
  if (active_ && rx_cycle >= active_from_) head.have = true;
}

void VtModel::line_byte(int slot, uint8_t byte, bool j1, bool held, uint64_t rx_cycle) {
  const int round = slot / 16;
  Slot& state = slots_[round];
  if (held) {
    state.queue.clear();
    state.synced = false;
    state.count = -1;
    return;
  }

  // Take the SPE's frame at its J1 from the head's latest H4
  if (j1) {
    const Head& head = heads_[head_round(round)];
    state.count = 0;
    state.valid = active_ && head.have;
    state.frame = head.phase;
    state.lom = head.lom;
    const uint32_t mf = static_cast<uint32_t>(state.frame) | (state.valid ? AOH_LO_MF_VALID : 0) |
                        (state.valid && state.lom ? AOH_LO_MF_LOM : 0);
    state.mf.push_back({rx_cycle, mf});
  } else if (state.count < 0 || state.count >= aoh::kOffsets - 1) {
    return;
  } else {
    ++state.count;
  }

  const int c = state.count % 87;
  const int row = state.count / 87;
  Slot::Expect expect{byte, j1, -1, 0, 0};
  if (c == 0 && row == 5 && (sonet_ || round < 16)) h4_byte(round, byte, rx_cycle);
  if (active_ && rx_cycle >= active_from_) vt_byte(state, round, c, row, byte, expect, rx_cycle);
  if (state.queue.size() >= kQueue) state.queue.pop_front();
  state.queue.push_back(expect);
}

void VtModel::resync(int slot) {
  Slot& state = slots_[slot / 16];
  state.count = -1;
  state.valid = false;
}

void VtModel::vt_byte(Slot& slot, int round, int c, int row, uint8_t byte, Slot::Expect& expect, uint64_t rx_cycle) {
  const aoh::VtPlace place = aoh::vt_place(shape_, round, c, row);
  if (place.vt < 0) return;
  Vt& vt = vts_[place.vt];
  expect.vt = place.vt;

  // Marks are judged from the VT's first record on
  expect.ais = vt.records ? (vt.action.ais ? 1 : 0) : -1;
  expect.v5 = vt.records ? 0 : -1;
  if (!slot.valid) {
    vt.v1_ok = false;
    vt.vc_ok = false;
    return;
  }

  // Keep the state during LOM, with every byte forced
  if (slot.lom) {
    expect.ais = 1;
    vt.v1_ok = false;
    vt.vc_ok = false;
    vt.stuff_now = false;
    if (place.byte == 0 && slot.frame == 1) record(place.vt, true, rx_cycle);
    return;
  }

  const int frame = slot.frame;
  if (place.byte == 0) {
    if (frame == 0) {
      vt.v1 = byte;
      vt.v1_ok = true;
    } else if (frame == 1) {
      if (vt.v1_ok) {
        vt.step = vt.pointer.step(static_cast<uint16_t>(vt.v1 << 8 | byte), vote_, rules_);
        vt.size_bits = (vt.v1 >> 2) & 3;
        vt.pending = true;
        if (vt.step.inc) vt.pje_inc++;
        if (vt.step.dec) vt.pje_dec++;
        if (vt.step.inc || vt.step.dec) vt.pje.push_back({rx_cycle, static_cast<uint32_t>(vt.pje_inc | vt.pje_dec << 16)});

        // Place V5 from the next byte at an offset accepted here, by NDF or by the third new pointer
        if (vt.step.ndf && vt.pointer.state() == PtrState::norm) {
          vt.pending = false;
          if (!vt.active_norm || vt.pointer.offset() != vt.active_offset) {
            vt.vc_ok = false;
            vt.vc_started = false;
          }
          vt.active_offset = vt.pointer.offset();
          vt.active_norm = true;
        }
        record(place.vt, false, rx_cycle);
      }
      vt.v1_ok = false;
    } else if (frame == 2) {
      // Place V5 from here after a justification or a state other than NORM
      vt.stuff_now = false;
      if (vt.pending) {
        vt.pending = false;
        const bool norm = vt.pointer.state() == PtrState::norm;
        const bool adjust = vt.step.inc || vt.step.dec;
        if (!norm || !vt.active_norm || (!adjust && vt.pointer.offset() != vt.active_offset)) {
          vt.vc_ok = false;
          vt.vc_started = false;
        }
        vt.stuff_now = norm && vt.step.inc;
        vt.active_offset = vt.pointer.offset();
        vt.active_norm = norm;
        if (norm && vt.step.dec && vt.vc_started) vc_byte(vt, byte);
      }
    }
    return;
  }

  if (frame == 2 && place.byte == 1 && vt.stuff_now) return;
  if (!vt.active_norm) return;
  const int position = aoh::vt_position(shape_, frame, place.byte);
  if (position == vt.active_offset) {
    expect.v5 = vt.action.ais ? 0 : 1;
    v5_byte(vt, byte);
  } else if (vt.vc_started) {
    vc_byte(vt, byte);
  }
}

void VtModel::vc_byte(Vt& vt, uint8_t value) {
  ++vt.index;
  vt.parity ^= value;
  if (vt.index == shape_.j2_byte()) vt.j2_bytes++;
  if (vt.index == shape_.k4_byte() && sonet_) {
    const int code = (value >> 1) & 7;
    vt.erdi_count = code == vt.erdi_last ? vt.erdi_count + 1 : 1;
    vt.erdi_last = code;
    if (vt.erdi_count >= 10) vt.erdi = code;
  }
}

void VtModel::v5_byte(Vt& vt, uint8_t value) {
  // Check BIP-2 of the previous VC when none of its bytes was missed
  if (vt.vc_started && vt.vc_ok) vt.bip2 += __builtin_popcount((aoh::bip2_of(vt.parity) ^ (value >> 6)) & 3);
  vt.vc_started = true;
  vt.vc_ok = true;
  vt.index = 0;
  vt.parity = value;

  if (value & 0x20) vt.rei++;
  if (sonet_) {
    const bool rfi = value & 0x10;
    vt.rfi_count = rfi != vt.rfi ? vt.rfi_count + 1 : 0;
    if (vt.rfi_count >= 10) {
      vt.rfi = rfi;
      vt.rfi_count = 0;
    }
  }
  const int label = (value >> 1) & 7;
  vt.label_count = label == vt.label_last ? vt.label_count + 1 : 1;
  vt.label_last = label;
  if (vt.label_count >= rules_.c2_frames) {
    vt.label = label;
    vt.label_valid = true;
  }
  const bool rdi = value & 1;
  vt.rdi_count = rdi != vt.rdi ? vt.rdi_count + 1 : 0;
  if (vt.rdi_count >= rules_.rdi_p_frames) {
    vt.rdi = rdi;
    vt.rdi_count = 0;
  }
}

void VtModel::record(int number, bool lom, uint64_t rx_cycle) {
  Vt& vt = vts_[number];
  vt.records++;
  records_++;
  vt.lom = lom;
  const uint32_t status = status_bits(vt, lom);
  const Action action =
      action_of(vt, lom, status & AOH_LO_VT_ST_UNEQ, status & AOH_LO_VT_ST_PLM, status & AOH_LO_VT_ST_VC_AIS);
  const int bip2 = lom ? 0 : vt.bip2;
  const int rei = lom ? 0 : vt.rei;
  vt.bip2 = 0;
  vt.rei = 0;
  bip2_total_ += bip2;
  rei_total_ += rei;
  if (action.ais && !vt.action.ais) {
    vt.declared = rx_cycle;
    vt.awaiting_ais = true;
  }
  if (!action.ais) vt.awaiting_ais = false;
  vt.action = action;
  const bool near = (status & 3) || lom || (status & (AOH_LO_VT_ST_UNEQ | AOH_LO_VT_ST_PLM | AOH_LO_VT_ST_VC_AIS));
  const int erdi = (status & AOH_LO_VT_ST_ERDI_MASK) >> AOH_LO_VT_ST_ERDI_SHIFT;
  const bool far = (status & AOH_LO_VT_ST_RDI) || erdi == 5 || erdi == 6;
  vt.history.push_back({rx_cycle, bip2, rei, near, far});
  note(number, rx_cycle);
}

void VtModel::drop_byte(int slot, uint8_t byte, bool spe, bool j1, bool v5, bool ais, uint64_t rx_cycle) {
  Slot& state = slots_[slot / 16];
  if (!spe) return;

  // Align on the newest line J1, as the drop bus lags the line by far less than an SPE
  if (!state.synced) {
    if (!j1) return;
    size_t newest = state.queue.size();
    for (size_t i = state.queue.size(); i-- > 0;) {
      if (state.queue[i].j1) {
        newest = i;
        break;
      }
    }
    if (newest == state.queue.size()) return;
    state.queue.erase(state.queue.begin(), state.queue.begin() + static_cast<long>(newest));
    state.synced = true;
  }
  if (state.queue.empty()) {
    state.synced = false;
    return;
  }
  const Slot::Expect expect = state.queue.front();
  state.queue.pop_front();
  drop_checked_++;
  if (ais) drop_ais_bytes_++;
  if (v5) v5_marks_++;

  std::ostringstream text;
  if (expect.j1 != j1 || (!ais && byte != expect.byte)) {
    text << "drop byte of lane slot " << slot << " at rx cycle " << rx_cycle << ": expected 0x" << std::hex
         << int(expect.byte) << (expect.j1 ? " (J1)" : "") << ", seen 0x" << int(byte) << (j1 ? " (J1)" : "");
    state.synced = false;
  } else if (ais && byte != 0xFF) {
    text << "drop byte of lane slot " << slot << " with drop_ais at rx cycle " << rx_cycle << " is not all ones";
  } else if (expect.ais >= 0 && ais != (expect.ais != 0)) {
    text << (ais ? "AIS-V on the drop bus without an AIS action" : "no AIS-V on the drop bus with an AIS action")
         << " on VT " << expect.vt << " (lane slot " << slot << ") at rx cycle " << rx_cycle;
  } else if (expect.v5 >= 0 && v5 != (expect.v5 != 0)) {
    text << (v5 ? "drop_v5 on a byte that is not the V5 of a VT in NORM" : "no drop_v5 on the V5 byte")
         << " of VT " << expect.vt << " (lane slot " << slot << ") at rx cycle " << rx_cycle;
  }
  if (!text.str().empty()) {
    if (!state.reported) fail(text.str());
    else ++failures_;
    state.reported = true;
    return;
  }

  // Time AIS-V from the declaration to its first byte
  if (ais && expect.vt >= 0) {
    Vt& vt = vts_[expect.vt];
    if (vt.awaiting_ais) {
      vt.awaiting_ais = false;
      onsets_++;
      worst_onset_us_ = std::max(worst_onset_us_, static_cast<double>(rx_cycle - vt.declared) * kPeriodUs);
    }
  }
}

void VtModel::check_table(const char* name, int number, uint32_t value, uint32_t mask, uint64_t from, uint64_t to,
                          int field) {
  const Vt& vt = vts_[number];
  reads_checked_++;
  uint32_t want = 0;
  bool found = false;
  for (size_t i = vt.seen.size(); i-- > 0;) {
    const Seen& seen = vt.seen[i];
    if (seen.cycle > to) continue;
    want = field == 0 ? seen.status : field == 1 ? seen.pointer : seen.state;
    if (field == 1 && (seen.status & 3) != 0) want &= ~AOH_LO_VT_PTR_POINTER_MASK;
    const uint32_t used = field == 1 && (seen.status & 3) != 0 ? mask & ~AOH_LO_VT_PTR_POINTER_MASK : mask;
    if ((value & used) == (want & used)) found = true;
    if (found || seen.cycle <= from) break;
  }
  if (found) return;
  std::ostringstream text;
  text << number << " " << name << " reads 0x" << std::hex << (value & mask) << ", model 0x" << (want & mask) << std::dec
       << " (receive frame " << to / aoh::kCyclesPerFrame << ")";
  fail(text.str());
}

void VtModel::check_pje(int number, uint32_t value, uint64_t rx_cycle) {
  Vt& vt = vts_[number];
  const auto total = [&](uint64_t cycle) {
    uint32_t result = 0;
    for (const auto& event : vt.pje) {
      if (event.first <= cycle) result = event.second;
    }
    return result;
  };
  const uint64_t earliest = rx_cycle > kBridgeCycles ? rx_cycle - kBridgeCycles : 0;
  const uint64_t last_early = vt.pje_read > kBridgeCycles ? vt.pje_read - kBridgeCycles : 0;
  reads_checked_++;
  bool ok = true;
  for (int half = 0; half < 2; ++half) {
    const auto part = [half](uint32_t packed) { return (packed >> (16 * half)) & 0xFFFF; };
    const uint32_t surely = part(total(earliest));
    const uint32_t before = part(total(vt.pje_read));
    const uint32_t low = surely > before ? surely - before : 0;
    const uint32_t high = part(total(rx_cycle)) - part(total(last_early));
    const uint32_t seen = part(value);
    ok = ok && seen >= low && seen <= high;
  }
  vt.pje_read = rx_cycle;
  if (ok) return;
  std::ostringstream text;
  text << number << " VT_PJE reads +" << (value & 0xFFFF) << " -" << (value >> 16) << ", model +" << (vt.pje_inc & 0xFFFF)
       << " -" << vt.pje_dec << " in all";
  fail(text.str());
}

void VtModel::pm_strobe(uint64_t rx_cycle) { strobes_.push_back(rx_cycle + 2); }

void VtModel::check_ebc(int number, uint32_t value, uint64_t rx_cycle) {
  // Find the second that the snapshot holds
  size_t edges = 0;
  for (uint64_t edge : strobes_) {
    if (edge + kChannelCycles <= rx_cycle) edges++;
  }
  for (uint64_t edge : strobes_) {
    if (edge + kChannelCycles > rx_cycle && edge <= rx_cycle) return;
  }
  uint32_t n_low = 0, n_high = 0, f_low = 0, f_high = 0;
  if (edges >= 2) {
    const uint64_t from = strobes_[edges - 2];
    const uint64_t to = strobes_[edges - 1];
    for (const Record& record : vts_[number].history) {
      const uint32_t n = sonet_ ? record.bip2 : record.bip2 != 0;
      const uint32_t f = sonet_ ? record.rei : record.rei != 0;
      const bool inside = record.cycle > from + kEdgeCycles && record.cycle + kEdgeCycles <= to;
      const bool maybe = record.cycle + kEdgeCycles > from && record.cycle <= to + kEdgeCycles;
      if (inside) {
        n_low += n;
        f_low += f;
      }
      if (maybe) {
        n_high += n;
        f_high += f;
      }
    }
  }
  pm_reads_++;
  const uint32_t n_seen = value & 0xFFFF;
  const uint32_t f_seen = value >> 16;
  if (n_seen >= n_low && n_seen <= n_high && f_seen >= f_low && f_seen <= f_high) return;
  std::ostringstream text;
  text << number << " VT_EBC reads N_EBC " << n_seen << " F_EBC " << f_seen << ", model " << n_low;
  if (n_high != n_low) text << " to " << n_high;
  text << " and " << f_low;
  if (f_high != f_low) text << " to " << f_high;
  text << " (" << edges << " PM edges before the read)";
  fail(text.str());
}

void VtModel::axi(bool write, uint32_t addr, uint32_t data, int resp, uint64_t rx_cycle) {
  if (port_ < 0) return;
  const uint32_t region = (addr >> 16) & 0xF;
  const uint32_t offset = addr & 0xFFFF;
  const int vts = shape_.vts();

  // Follow the receive configuration of region 9
  if (write && region == AOH_REGION_LO && resp == 0) {
    if (offset == AOH_LO_CFG) {
      const bool mine = (data & AOH_LO_CFG_STS48_MASK) == static_cast<uint32_t>(config_.lo_sts48) &&
                        (config_.mode == aoh::LineMode::x1_768 ||
                         ((data & AOH_LO_CFG_PORT_MASK) >> AOH_LO_CFG_PORT_SHIFT) == static_cast<uint32_t>(port_));
      active_ = (data & AOH_LO_CFG_ENABLE) && mine;
      active_from_ = rx_cycle + kSweepCycles;
      for (auto& head : heads_) head.have = false;
    } else if (offset == AOH_LO_CA_ENABLE) {
      ca_enable_ = data & 7;
    } else if (offset >= AOH_LO_VT_CFG && offset < AOH_LO_VT_CFG + 4u * vts) {
      vts_[(offset - AOH_LO_VT_CFG) / 4].expected_label = data & AOH_LO_VT_CFG_EXP_LABEL_MASK;
    }
    return;
  }
  if (write && region == AOH_REGION_LO_TX && offset == AOH_LO_TX_CFG && resp == 0) tx_active_ = data & AOH_LO_CFG_ENABLE;
  if (write || resp != 0 || !active_ || rx_cycle < active_from_ + kBridgeCycles) return;

  const uint64_t bridge_from = rx_cycle > kBridgeCycles ? rx_cycle - kBridgeCycles : 0;
  const uint64_t channel_from = rx_cycle > kChannelCycles ? rx_cycle - kChannelCycles : 0;
  const auto index = [&](uint32_t base) {
    return offset >= base && offset < base + 4u * vts ? static_cast<int>((offset - base) / 4) : -1;
  };
  int number;
  if (region == AOH_REGION_LO) {
    if (offset == AOH_LO_STATUS) {
      const uint32_t want =
          AOH_LO_ST_ACTIVE | static_cast<uint32_t>(lane_) << AOH_LO_ST_LANE_SHIFT | (shape_.tu12 ? AOH_LO_ST_TU12 : 0);
      reads_checked_++;
      if ((data & 0x1FF) != want) {
        std::ostringstream text;
        text << "lane LO_STATUS reads 0x" << std::hex << data << ", model 0x" << want;
        fail(text.str());
      }
    } else if (offset >= AOH_LO_SLOT_MF(0) && offset < AOH_LO_SLOT_MF(aoh::kRounds)) {
      const int round = static_cast<int>((offset - AOH_LO_SLOT_MF(0)) / 4);
      const auto& mf = slots_[round].mf;
      bool found = mf.empty() && data == 0;
      for (size_t i = mf.size(); i-- > 0 && !found;) {
        if (mf[i].first > rx_cycle) continue;
        found = (data & 0xF) == mf[i].second;
        if (mf[i].first <= bridge_from) break;
      }
      reads_checked_++;
      if (!found) {
        std::ostringstream text;
        text << "lane SLOT_MF of round " << round << " reads 0x" << std::hex << data << ", model 0x"
             << (mf.empty() ? 0u : mf.back().second);
        fail(text.str());
      }
    } else if ((number = index(AOH_LO_VT_STATUS)) >= 0) {
      check_table("VT_STATUS", number, data, kStatusMask, bridge_from, rx_cycle, 0);
    } else if ((number = index(AOH_LO_VT_POINTER)) >= 0) {
      check_table("VT_POINTER", number, data, 0x1F03FF, bridge_from, rx_cycle, 1);
    } else if ((number = index(AOH_LO_VT_PJE)) >= 0) {
      check_pje(number, data, rx_cycle);
    }
  } else if (region == AOH_REGION_ALARM && (number = index(AOH_ALARM_VT_STATE)) >= 0) {
    alarm_reads_++;
    check_table("VT_STATE", number, data, 0x1F01FF, channel_from, rx_cycle, 2);
  } else if (region == AOH_REGION_BERMON && (number = index(AOH_BERMON_VT_EBC)) >= 0) {
    check_ebc(number, data, rx_cycle);
  }
}

// Some action of the VT in a span of receive cycles has the bit at the value
bool VtModel::action_seen(const Vt& vt, uint64_t from, uint64_t to, int bit, int value) const {
  for (size_t i = vt.seen.size(); i-- > 0;) {
    const Seen& seen = vt.seen[i];
    if (seen.cycle > to) continue;
    const int field = bit < 0 ? static_cast<int>((seen.pointer & AOH_LO_VT_PTR_CA_ERDI_MASK) >> AOH_LO_VT_PTR_CA_ERDI_SHIFT)
                              : static_cast<int>((seen.pointer >> bit) & 1);
    if (field == value) return true;
    if (seen.cycle <= from) break;
  }
  return false;
}

void VtModel::tx_resync(int slot) {
  Slot& state = slots_[slot / 16];
  state.tx_count = -1;
  state.tx_frame = -1;
}

void VtModel::tx_byte(int slot, uint8_t byte, bool j1, uint64_t, uint64_t rx_cycle) {
  if (!tx_active_) return;
  const int round = slot / 16;
  Slot& state = slots_[round];

  // Take the frame of the SPE from the head's previous H4, as on the receive side
  if (j1) {
    state.tx_count = 0;
    state.tx_frame = slots_[head_round(round)].tx_h4;
  } else if (state.tx_count < 0 || state.tx_count >= aoh::kOffsets - 1) {
    return;
  } else {
    ++state.tx_count;
  }
  const int c = state.tx_count % 87;
  const int row = state.tx_count / 87;
  if (c == 0 && row == 5 && (sonet_ || round < 16)) state.tx_h4 = byte & 3;
  if (state.tx_frame >= 0) tx_vt_byte(state, round, c, row, byte, rx_cycle);
}

void VtModel::tx_vt_byte(Slot& slot, int round, int c, int row, uint8_t byte, uint64_t rx_cycle) {
  const aoh::VtPlace place = aoh::vt_place(shape_, round, c, row);
  if (place.vt < 0) return;
  Vt& vt = vts_[place.vt];
  const int frame = slot.tx_frame;
  if (place.byte == 0) {
    if (frame == 0) {
      vt.tx_v1 = byte;
      vt.tx_v1_ok = true;
    } else if (frame == 1 && vt.tx_v1_ok) {
      // Follow the fixed pointer, and leave VTs sent as AIS-V aside
      const uint16_t word = static_cast<uint16_t>(vt.tx_v1 << 8 | byte);
      const int offset = word & 0x3FF;
      const int pointer = word == 0xFFFF || offset > shape_.max_offset() ? -1 : offset;
      if (pointer != vt.tx_pointer) {
        vt.tx_vcs = 0;
        vt.tx_index = -1;
      }
      vt.tx_pointer = pointer;
      vt.tx_v1_ok = false;
    } else if (frame == 2) {
      vt.tx_norm = vt.tx_pointer >= 0;
    }
    return;
  }
  if (!vt.tx_norm) return;
  const int position = aoh::vt_position(shape_, frame, place.byte);
  if (position == vt.tx_pointer) {
    tx_v5(vt, place.vt, byte, rx_cycle);
  } else if (vt.tx_index >= 0) {
    ++vt.tx_index;
    vt.tx_parity ^= byte;
    if (vt.tx_index == shape_.k4_byte() && vt.tx_vcs >= 2) {
      // K4 bits 5 to 7 carry the ERDI-V code on SONET ports and 0 on SDH ports
      const int code = (byte >> 1) & 7;
      const uint64_t from = rx_cycle > kChannelCycles ? rx_cycle - kChannelCycles : 0;
      tx_k4_checked_++;
      if ((sonet_ && !action_seen(vt, from, rx_cycle, -1, code)) || (!sonet_ && code != 0)) {
        std::ostringstream text;
        text << place.vt << " transmit K4 carries ERDI-V " << code << " at receive frame "
             << rx_cycle / aoh::kCyclesPerFrame << ", the action of the receive VT has ERDI "
             << ((vt.seen.back().pointer & AOH_LO_VT_PTR_CA_ERDI_MASK) >> AOH_LO_VT_PTR_CA_ERDI_SHIFT);
        fail(text.str());
      }
    }
  }
}

void VtModel::tx_v5(Vt& vt, int number, uint8_t value, uint64_t rx_cycle) {
  const bool checked = vt.tx_vcs >= 2;
  std::ostringstream text;
  if (checked) {
    tx_v5_checked_++;
    const int bip2 = aoh::bip2_of(vt.tx_parity);
    const int label = (value >> 1) & 7;
    const bool rdi = value & 1;
    const uint64_t from = rx_cycle > kChannelCycles ? rx_cycle - kChannelCycles : 0;
    if (rdi) tx_rdi_seen_++;
    if ((value >> 6) != bip2) {
      text << number << " transmit V5 0x" << std::hex << int(value) << " carries BIP-2 " << (value >> 6) << ", computed "
           << bip2;
    } else if (label != 1) {
      text << number << " transmit V5 0x" << std::hex << int(value) << " carries label " << label << ", TX_VT_CFG has 1";
    } else if (!action_seen(vt, from, rx_cycle, sonet_ ? 20 : 17, rdi)) {
      text << number << " transmit V5 0x" << std::hex << int(value) << std::dec << " carries RDI-V " << rdi
           << " at receive frame " << rx_cycle / aoh::kCyclesPerFrame << " against the action of the receive VT";
    }
  }
  if (value & 0x20) {
    vt.tx_rei++;
    tx_rei_seen_++;
  }
  if (!text.str().empty()) fail(text.str());
  vt.tx_last_v5 = rx_cycle;
  vt.tx_vcs++;
  vt.tx_index = 0;
  vt.tx_parity = value;
}

void VtModel::report(std::ostream& out) {
  if (port_ < 0) return;
  int norm = 0, ais = 0, lop = 0, labels = 0;
  for (const Vt& vt : vts_) {
    const PtrState state = vt.pointer.state();
    norm += state == PtrState::norm;
    ais += state == PtrState::ais;
    lop += state == PtrState::lop;
    labels += vt.label_valid;
  }
  const double bound_us = sonet_ ? 500.0 : 1000.0;
  out << "low-order lane " << lane_ << " (port " << port_ << ", " << (sonet_ ? "VT1.5" : "TU-12") << "): " << records_
      << " records, " << bip2_total_ << " BIP-2 errors, " << rei_total_ << " REI-V; at the end " << norm << " NORM, "
      << ais << " AIS-V, " << lop << " LOP-V, " << labels << " labels accepted\n";
  out << "low-order drop: " << drop_checked_ << " bytes checked, " << drop_ais_bytes_ << " AIS-V bytes, " << v5_marks_
      << " V5 marks; " << reads_checked_ << " region 9 reads, " << alarm_reads_ << " VT_STATE reads, " << pm_reads_
      << " VT_EBC reads checked\n";
  out << "target 2 (VT/TU AIS): " << onsets_ << " AIS-V onsets, worst " << std::fixed << std::setprecision(1)
      << worst_onset_us_ << " us from declaration to the first drop byte, bound " << bound_us << " us"
      << std::defaultfloat << "\n";
  if (onsets_ && worst_onset_us_ > bound_us) fail("AIS-V onset over the bound of the behavior table");
  if (tx_active_) {
    // Every receive record with BIP-2 errors gives one REI-V bit, unless it came too late to be sent
    uint64_t rei_low = 0, rei_high = 0;
    for (size_t v = 0; v < vts_.size(); ++v) {
      const Vt& vt = vts_[v];
      uint64_t low = 0, high = 0;
      for (const Record& record : vt.history) {
        if (record.bip2 == 0) continue;
        high++;
        if (record.cycle + kChannelCycles + 4 * aoh::kCyclesPerFrame < vt.tx_last_v5) low++;
      }
      rei_low += low;
      rei_high += high;
      if (vt.tx_rei < low || vt.tx_rei > high) {
        std::ostringstream text;
        text << v << " sent " << vt.tx_rei << " REI-V bits on the transmit side for " << high
             << " receive records with BIP-2 errors";
        fail(text.str());
      }
    }
    out << "low-order transmit: " << tx_v5_checked_ << " V5 checked, " << tx_rdi_seen_ << " with RDI-V, " << tx_rei_seen_
        << " REI-V bits against " << rei_low << " to " << rei_high << " expected; " << tx_k4_checked_
        << " K4 checked\n";
  }
  for (size_t i = 0; i < declarations_.size() && i < 60; ++i) out << "  " << declarations_[i] << "\n";
  out << "low-order model: " << failures_ << " mismatches";
  for (const auto& kind : kinds_) out << (kind.first == kinds_.begin()->first ? " (" : ", ") << kind.first << " " << kind.second;
  out << (kinds_.empty() ? "\n" : ")\n");
}

}  // namespace aoh_model
