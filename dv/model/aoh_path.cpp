// Path label and J1 trace of the receive model

#include <algorithm>
#include <sstream>

#include "aoh_model.h"
#include "aoh_port.h"
#include "aoh_regs.h"

namespace aoh_model {

namespace {

constexpr int kTimFrames = 3;
constexpr double kFrameNs = 125000.0;

// Span from a path record in the model to the block's registers: the receive units
// behind the model's input, and for region 1 the status channel as well
constexpr double kStatusLateNs = 3000.0;
constexpr double kAlarmLateNs = 4000.0;

// The block's status may change at the C2 or G1 byte, up to three rows before the record
constexpr double kStatusEarlyNs = 45000.0;
constexpr double kAlarmEarlyNs = 2000.0;

// Span from a J1 byte on the line to its write by the trace engine, whose queues can hold
// a whole frame's J1 bytes when many slots share one offset
constexpr double kTraceLateNs = 4000.0;
constexpr uint32_t kStatusTim = 1u << 13;
constexpr uint32_t kStatusStable = 1u << 21;

constexpr uint16_t kPointerFlags = kSlotAis | kSlotLop | kSlotAisC | kSlotLopC | kSlotGroupC | kSlotOnes;
constexpr uint16_t kPathFlags = kSlotUneq | kSlotPlm | kSlotPdi | kSlotVcAis | kSlotTim | kSlotRdiP | kSlotLom;

// Path flags against their bits in the hopoh status and the alarm slot state
struct FlagBit {
  uint16_t flag;
  int status_bit;
  int alarm_bit;
  const char* name;
};
constexpr FlagBit kFlagBits[] = {{kSlotUneq, 9, 2, "UNEQ-P"}, {kSlotPlm, 10, 3, "PLM-P"},  {kSlotPdi, 11, 7, "PDI-P"},
                                 {kSlotVcAis, 12, 5, "VC-AIS"}, {kSlotTim, 13, 4, "TIM-P"}, {kSlotRdiP, 14, 6, "RDI-P"},
                                 {kSlotLom, 18, 8, "LOM"}};

uint32_t status_bits(uint16_t flags, int erdi) {
  uint32_t value = static_cast<uint32_t>(erdi & 7) << 15;
  for (const auto& bit : kFlagBits) value |= (flags & bit.flag) ? 1u << bit.status_bit : 0;
  return value;
}

uint32_t alarm_bits(uint16_t flags) {
  uint32_t value = 0;
  for (const auto& bit : kFlagBits) value |= (flags & bit.flag) ? 1u << bit.alarm_bit : 0;
  return value;
}

}  // namespace

void PortModel::set_path_config(int slot, uint32_t value) {
  PathConfig& config = path_config_[slot];
  config.exp_c2 = static_cast<uint8_t>(value & 0xff);
  config.trace16 = (value >> 8) & 1;
  config.tim_en = (value >> 9) & 1;
  if (aoh::lane_port(slot % 16, config_.mode) == port_) trace_note(slots_[aoh::slot_position(slot, config_.mode)], slot);
}

void PortModel::set_expected_trace(int slot, int byte, uint8_t value) { path_config_[slot].trace[byte & 63] = value; }

void PortModel::trace_byte(int position, uint8_t value) {
  Slot& slot = slots_[position];
  const int number = slot_[position];
  const PathConfig& config = path_config_[number];
  const int last = config.trace16 ? 15 : 63;

  // Find the alignment of the byte
  bool start = false;
  bool end = false;
  if (config.trace16) {
    start = (value & 0x80) != 0;
  } else {
    end = slot.trace_cr && value == 0x0a;
    slot.trace_cr = value == 0x0d;
  }
  if (slot.trace_position < 0 && !start && !end) return;

  // Take the next position, unless an alignment moves the message
  if (start) {
    slot.trace_position = 0;
    slot.trace_differs = false;
    slot.trace_overwritten = false;
  } else if (end && slot.trace_position != last - 1) {
    // An LF at an unexpected position drops the message in progress, and the next byte is byte 0.
    // The specification does not say whether this LF is written at byte 63, so that byte is not judged.
    slot.trace_position = last;
    trace_write(slot, number, last, value, false);
    return;
  } else {
    slot.trace_position = slot.trace_position == last ? 0 : slot.trace_position + 1;
    if (slot.trace_position == 0) {
      slot.trace_differs = false;
      slot.trace_overwritten = false;
    }
  }
  if (value != config.trace[slot.trace_position]) slot.trace_differs = true;
  trace_write(slot, number, slot.trace_position, value, true);
  if (slot.trace_position == last) trace_message_end(slot, position);
}

void PortModel::trace_write(Slot& slot, int slot_number, int index, uint8_t value, bool sure) {
  TraceRam& ram = trace_ram_[slot_number];
  const uint64_t bit = 1ull << index;
  if (!(ram.known & bit) || ram.value[index] != value) slot.trace_overwritten = true;
  ram.before[index] = ram.value[index];
  ram.known_before = (ram.known_before & ~bit) | (ram.known & bit);
  ram.value[index] = value;
  ram.cycle[index] = cycle_;
  ram.known = sure ? ram.known | bit : ram.known & ~bit;
}

void PortModel::trace_message_end(Slot& slot, int position) {
  const int number = slot_[position];

  // Store the first complete message, then count messages equal to the bytes they overwrite
  if (slot.trace_messages++ > 0) {
    slot.trace_same = slot.trace_overwritten ? 0 : slot.trace_same + 1;
    slot.trace_stable = slot.trace_same >= 2;
  }

  // Integrate TIM over whole messages while TIM_EN is set
  if (!path_config_[number].tim_en) {
    slot.tim = false;
    slot.tim_bad = 0;
    slot.tim_good = 0;
  } else {
    slot.tim_bad = slot.trace_differs ? slot.tim_bad + 1 : 0;
    slot.tim_good = slot.trace_differs ? 0 : slot.tim_good + 1;
    if (slot.tim_bad >= kTimFrames) slot.tim = true;
    if (slot.tim_good >= kTimFrames) slot.tim = false;
  }
  trace_note(slot, number);
}

void PortModel::trace_note(const Slot& slot, int slot_number) {
  const bool tim = slot.tim && path_config_[slot_number].tim_en;
  auto& history = trace_history_[slot_number];
  const bool before_tim = history.empty() ? false : history.back().tim;
  const bool before_stable = history.empty() ? false : history.back().stable;
  if (tim != before_tim || slot.trace_stable != before_stable) history.push_back({cycle_, tim, slot.trace_stable});
}

uint16_t PortModel::label_flags(int position) const {
  const Slot& slot = slots_[position];
  const PathConfig& config = path_config_[slot_[position]];
  uint16_t flags = slot.tim && config.tim_en ? kSlotTim : 0;
  if (!slot.c2_known) return flags;

  // PLM only where no other label defect is raised
  const uint8_t accepted = slot.c2_accepted;
  const uint8_t expected = config.exp_c2;
  const bool sdh = config_.standard[port_] == aoh::Std::sdh;
  const bool other = accepted == 0x00 || (sdh && accepted == 0xff) || (!sdh && accepted >= 0xe1 && accepted <= 0xfc);
  const bool match = accepted == expected || (expected == 0x01 && accepted != 0x00) ||
                     (accepted == 0x01 && expected != 0x00);
  if (!other && !match) flags |= kSlotPlm;
  return flags;
}

}  // namespace aoh_model

namespace aoh_model {

// Follow the path settings, CA_ENABLE and event clears, and queue the reads to judge
void Model::path_access(bool write, uint32_t region, uint32_t offset, uint32_t data, double now) {
  if (write && region == AOH_REGION_HOPOH && offset >= AOH_HOPOH_SLOT_CFG &&
      offset < AOH_HOPOH_SLOT_CFG + 4 * aoh::kSlots) {
    const int slot = (offset - AOH_HOPOH_SLOT_CFG) / 4;
    const int port = aoh::lane_port(slot % 16, config_.mode);
    if (port < config_.ports()) rx_ports_[port]->set_path_config(slot, data);
  } else if (write && region == AOH_REGION_HOPOH_EXP && offset < 64 * aoh::kSlots) {
    const int slot = offset / 64;
    const int port = aoh::lane_port(slot % 16, config_.mode);
    for (int k = 0; k < 4 && port < config_.ports(); k++)
      rx_ports_[port]->set_expected_trace(slot, (offset & 63) + k, static_cast<uint8_t>(data >> (8 * k)));
  } else if (write && region == AOH_REGION_ALARM && offset == AOH_ALARM_CA_ENABLE) {
    ca_enable_ = data & 0xffff;
  } else if (write && region == AOH_REGION_ALARM && offset >= AOH_ALARM_SLOT_EVENT(0) &&
             offset < AOH_ALARM_SLOT_EVENT(aoh::kSlots)) {
    event_clear_ns_[(offset - AOH_ALARM_SLOT_EVENT(0)) / 4] = now;
  } else if (!write && region == AOH_REGION_HOPOH && offset >= AOH_HOPOH_SLOT_STATUS &&
             offset < AOH_HOPOH_SLOT_STATUS + 4 * aoh::kSlots) {
    path_reads_.push_back({region, static_cast<int>((offset - AOH_HOPOH_SLOT_STATUS) / 4), data, now, 0.0});
  } else if (!write && region == AOH_REGION_HOPOH_ACC && offset < 64 * aoh::kSlots) {
    trace_read(static_cast<int>(offset / 64), static_cast<int>(offset & 63), data, now);
  } else if (!write && region == AOH_REGION_ALARM && offset >= AOH_ALARM_SLOT_STATE(0) &&
             offset < AOH_ALARM_SLOT_STATE(aoh::kSlots)) {
    path_reads_.push_back({region, static_cast<int>((offset - AOH_ALARM_SLOT_STATE(0)) / 4), data, now, 0.0});
  } else if (!write && region == AOH_REGION_ALARM && offset >= AOH_ALARM_SLOT_EVENT(0) &&
             offset < AOH_ALARM_SLOT_EVENT(aoh::kSlots)) {
    // Region 1 with offset bit 15 marks an event read in the queue
    const int slot = (offset - AOH_ALARM_SLOT_EVENT(0)) / 4;
    path_reads_.push_back({region | 0x100, slot, data, now, event_clear_ns_[slot]});
  }
}

uint16_t Model::path_ais_mask(int port, aoh::Std standard) const {
  const int bit = config_.mode == aoh::LineMode::x1_768 ? 0 : port;
  uint16_t mask = kSlotAis | kSlotLop | kSlotVcAis | kSlotGroupC | kSlotPlm;
  if (standard == aoh::Std::sdh) {
    mask |= kSlotUneq;
    if (ca_enable_ & AOH_ALARM_CA_SDH_TIM_AIS(bit)) mask |= kSlotTim;
  } else {
    if (ca_enable_ & AOH_ALARM_CA_SONET_UNEQ_AIS(bit)) mask |= kSlotUneq;
    if (ca_enable_ & AOH_ALARM_CA_SONET_TIM_AIS(bit)) mask |= kSlotTim;
  }
  return mask;
}

// Action record of a slot from its flags, as the consequent-action matrix gives it
Model::PathAction Model::path_action(int port, uint16_t flags, bool failed) const {
  const aoh::Std standard = rx_ports_[port]->active().standard[port];
  const bool server = failed || (flags & (kSlotAis | kSlotLop | kSlotVcAis | kSlotGroupC));
  const bool connectivity = flags & (kSlotUneq | kSlotTim);
  const bool payload = flags & kSlotPlm;
  PathAction action;
  action.ais = server || (flags & path_ais_mask(port, standard)) || (flags & kSlotOnes);
  if (standard == aoh::Std::sdh) action.code = (server || connectivity) ? 4 : 0;
  else action.code = server ? 5 : connectivity ? 6 : payload ? 2 : 1;
  return action;
}

// An input shows its AIS downstream only through an output that passes it
bool Model::through_carried(int input) const {
  const int port = aoh::lane_port(input % 16, config_.mode);
  const int head = aoh::head_slot(input, rx_ports_[port]->active());
  for (int output = 0; output < aoh::kSlots; output++) {
    if (aoh::lane_port(output % 16, config_.mode) >= config_.ports()) continue;
    if (source_of(output) == head && !sncp_->local(output, tx_cycle_)) return true;
  }
  return false;
}

void Model::path_frame(int port, const FrameRecord& record) {
  const double end_ns = rx_time(record.end_cycle);
  const bool failed = record.los || record.lof || record.ais_l;
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    if (aoh::head_slot(slot, rx_ports_[port]->active()) != slot) continue;
    auto& history = path_history_[slot];
    const uint16_t flags = record.slot_flags[slot] & (kPathFlags | kPointerFlags);
    const int erdi = record.erdi[slot];
    const PathState* last = history.empty() ? nullptr : &history.back();
    if (last && last->flags == flags && last->erdi == erdi && last->failed == failed) continue;

    // Date a change by the path record that carried it, or by the frame end for a pointer change
    double time_ns = record.path_cycle[slot] ? rx_time(record.path_cycle[slot]) : end_ns;
    if (last && time_ns <= last->time_ns) time_ns = end_ns;
    const uint16_t before = last ? last->flags : 0;
    const int erdi_before = last ? last->erdi : 0;
    history.push_back({time_ns, flags, erdi, failed});

    // Log the path defects that changed, except those with AIS, which the action checks log
    const uint16_t logged = path_ais_mask(port, rx_ports_[port]->active().standard[port]);
    for (const auto& bit : kFlagBits) {
      if (((flags ^ before) & bit.flag) && !(bit.flag & logged))
        defects_.push_back({port, slot, bit.name, (flags & bit.flag) != 0, record.index, time_ns});
    }
    if (erdi != erdi_before)
      defects_.push_back({port, slot, "ERDI-P " + std::to_string(erdi), erdi != 0, record.index, time_ns});
  }
  path_judge_due(false);
}

void Model::path_judge_due(bool all) {
  // Judge a read once the model has closed every frame that can hold its record
  double horizon = 0.0;
  for (int port = 0; port < config_.ports(); port++) {
    const auto& history = rx_ports_[port]->history();
    const double end_ns = history.empty() ? 0.0 : rx_time(history.back().end_cycle);
    horizon = port == 0 ? end_ns : std::min(horizon, end_ns);
  }
  auto due = [&](const PathRead& read) { return all || read.time_ns + kStatusEarlyNs < horizon; };
  for (const auto& read : path_reads_) {
    if (due(read)) path_judge(read);
  }
  path_reads_.erase(std::remove_if(path_reads_.begin(), path_reads_.end(), due), path_reads_.end());

  // A G1 byte waits for the receive frames that hold every record before it
  auto sent_due = [&](const G1Sent& sent) { return all || sent.time_ns < horizon; };
  for (const auto& sent : tx_g1_pending_) {
    if (sent_due(sent)) transmit_g1_judge(sent);
  }
  tx_g1_pending_.erase(std::remove_if(tx_g1_pending_.begin(), tx_g1_pending_.end(), sent_due), tx_g1_pending_.end());
}

void Model::path_judge(const PathRead& read) {
  const int port = aoh::lane_port(read.slot % 16, config_.mode);
  if (port >= config_.ports() || aoh::head_slot(read.slot, rx_ports_[port]->active()) != read.slot) return;
  const auto& history = path_history_[read.slot];
  // Resets after the first one are left to the reset checks
  if (history.empty() || rx_reset_start_ > 0 || tx_reset_end_ > static_cast<uint64_t>(aoh::kCyclesPerFrame)) return;
  const bool alarm = (read.region & 0xff) == AOH_REGION_ALARM;
  const bool events = read.region & 0x100;
  const double late = alarm ? kAlarmLateNs : kStatusLateNs;
  const double early = alarm ? kAlarmEarlyNs : kStatusEarlyNs;

  // Take the state in force before the read, and every state that the read may already show
  size_t first = 0;
  while (first + 1 < history.size() && history[first + 1].time_ns <= read.time_ns - late) first++;
  size_t end = first + 1;
  while (end < history.size() && history[end].time_ns <= read.time_ns + early) end++;

  std::ostringstream want;
  bool match = false;
  if (events) {
    // Changes after the last clear must have set their bit, and only they may have
    const double cleared = read.cleared_ns;
    uint32_t sure = 0;
    uint32_t maybe = 0;
    for (size_t k = 1; k < history.size(); k++) {
      const double at = history[k].time_ns;
      const uint32_t changed = alarm_bits(history[k].flags ^ history[k - 1].flags);
      if (at > cleared + kAlarmLateNs && at < read.time_ns - kAlarmLateNs) sure |= changed;
      if (at >= cleared - kAlarmLateNs && at <= read.time_ns + kAlarmEarlyNs) maybe |= changed;
    }
    const uint32_t seen = read.value & 0x1fc;
    match = (seen & sure) == sure && (seen & ~maybe) == 0;
    want << "events 0x" << std::hex << sure << " and maybe 0x" << maybe;
  } else {
    for (size_t k = first; k < end; k++) {
      const PathState& state = history[k];
      uint32_t expected;
      uint32_t mask;
      if (alarm) {
        expected = alarm_bits(state.flags);
        mask = 0x1fc;
        if (!(state.flags & kPointerFlags) && !state.failed) {
          const PathAction action = path_action(port, state.flags, state.failed);
          const bool sdh = rx_ports_[port]->active().standard[port] == aoh::Std::sdh;
          const bool rdi = sdh ? action.code == 4 : (action.code & 4) != 0;
          expected |= (action.ais ? AOH_ALARM_SLOT_CA_AIS : 0) | (rdi ? AOH_ALARM_SLOT_CA_RDI : 0) |
                      static_cast<uint32_t>(action.code) << AOH_ALARM_SLOT_CA_ERDI_SHIFT;
          mask |= AOH_ALARM_SLOT_CA_AIS | AOH_ALARM_SLOT_CA_RDI | AOH_ALARM_SLOT_CA_ERDI_MASK;
        }
      } else {
        // TIM is judged with TRACE_STABLE below, by the J1 byte that changed it
        expected = status_bits(state.flags, state.erdi) & ~kStatusTim;
        mask = 0x7fe00 & ~kStatusTim;
      }
      match = match || (read.value & mask) == expected;
      want << (k == first ? "" : " or ") << "0x" << std::hex << expected << " (mask 0x" << mask << ")";
    }
    if (!alarm) match = trace_status_matches(port, read, want) && match;
  }
  path_reads_checked_++;
  if (match) return;
  path_reads_wrong_++;
  std::ostringstream text;
  text << (alarm ? (events ? "alarm SLOT_EVENT" : "alarm SLOT_STATE") : "hopoh SLOT_STATUS") << " of slot " << read.slot
       << " read 0x" << std::hex << read.value << std::dec << " at " << read.time_ns / kFrameNs << " frames, model "
       << want.str();
  fail(text.str());
}

// TIM and TRACE_STABLE of a status read against the states of the slot's trace from the
// trace engine's latency before the read up to the read
bool Model::trace_status_matches(int port, const PathRead& read, std::ostream& want) const {
  const auto& history = rx_ports_[port]->trace_history(read.slot);
  const uint32_t seen = read.value & (kStatusTim | kStatusStable);
  auto bits = [](const PortModel::TraceState& state) {
    return (state.tim ? kStatusTim : 0) | (state.stable ? kStatusStable : 0);
  };
  uint32_t in_force = 0;
  size_t k = 0;
  while (k < history.size() && rx_time(history[k].cycle) <= read.time_ns - kTraceLateNs) in_force = bits(history[k++]);
  bool match = seen == in_force;
  want << ", trace bits 0x" << std::hex << in_force;
  for (; k < history.size() && rx_time(history[k].cycle) <= read.time_ns; k++) {
    match = match || seen == bits(history[k]);
    want << " or 0x" << bits(history[k]);
  }
  return match;
}

// Compare a word of the accepted trace RAM with the bytes the model saw written there
void Model::trace_read(int slot, int first, uint32_t value, double now) {
  const int port = aoh::lane_port(slot % 16, config_.mode);
  if (port >= config_.ports() || rx_reset_start_ > 0) return;
  const auto& ram = rx_ports_[port]->trace_ram(slot);
  for (int k = 0; k < 4; k++) {
    const int index = first + k;
    const uint64_t bit = 1ull << index;
    if (!(ram.known & bit)) continue;

    // A byte written within the trace engine's latency may still read as the one before
    const uint8_t seen = static_cast<uint8_t>(value >> (8 * k));
    const bool recent = now - rx_time(ram.cycle[index]) < kTraceLateNs;
    const bool before_ok = !(ram.known_before & bit) || seen == ram.before[index];
    trace_bytes_checked_++;
    if (seen == ram.value[index] || (recent && before_ok)) continue;
    trace_bytes_wrong_++;
    std::ostringstream text;
    text << "accepted trace of slot " << slot << " byte " << index << " read 0x" << std::hex << int(seen) << " at "
         << std::dec << now / kFrameNs << " frames, model 0x" << std::hex << int(ram.value[index]);
    fail(text.str());
  }
}

// Check the RDI code of an add head's G1 against the action of the same receive slot
void Model::transmit_g1(int port, int slot, uint8_t value) {
  const double now = tx_time(tx_cycle_);
  if (!sncp_->adding(slot, tx_cycle_)) {
    tx_g1_local_ns_[slot] = 0.0;
    return;
  }
  const int code = (value >> 1) & 7;
  const bool settled = tx_g1_local_ns_[slot] != 0.0 && now - tx_g1_local_ns_[slot] >= 3 * kFrameNs;
  transmit_rei_p(slot, value >> 4, now, settled && !rx_in_reset_ && !tx_in_reset_);

  // Date the first code seen from the start of the run, because it may have been held since the reset
  if (tx_g1_local_ns_[slot] == 0.0) {
    tx_g1_local_ns_[slot] = now;
    tx_g1_code_[slot] = code;
    tx_g1_since_ns_[slot] = 0.0;
    return;
  }
  const int previous = tx_g1_code_[slot];
  const double held_ns = now - tx_g1_since_ns_[slot];
  if (code != previous) {
    tx_g1_code_[slot] = code;
    tx_g1_since_ns_[slot] = now;
  }
  if (now - tx_g1_local_ns_[slot] < 3 * kFrameNs || rx_in_reset_ || tx_in_reset_) return;
  tx_g1_pending_.push_back({port, slot, code, previous, held_ns, now});
}

void Model::transmit_g1_judge(const G1Sent& sent) {
  // Take the codes wanted from the bound before this byte up to the byte
  const auto& history = path_history_[sent.slot];
  if (history.empty() || sent.port >= config_.ports()) return;
  const bool sdh = rx_ports_[sent.port]->active().standard[sent.port] == aoh::Std::sdh;
  const double bound = (sdh ? 2 : 1) * kFrameNs + kAlarmLateNs;
  const int hold = sdh ? 1 : 20;
  const int none = sdh ? 0 : 1;
  size_t first = 0;
  while (first + 1 < history.size() && history[first + 1].time_ns <= sent.time_ns - bound) first++;
  std::vector<int> wanted;
  for (size_t k = first; k < history.size() && (k == first || history[k].time_ns <= sent.time_ns); k++) {
    if (history[k].flags & kPointerFlags) return;
    wanted.push_back(path_action(sent.port, history[k].flags, history[k].failed).code);
  }

  // A code other than the no-defect code stays for its hold time before it may change
  const bool holding = sent.previous != none && sent.held_ns < (hold + 0.5) * kFrameNs;
  bool ok = std::find(wanted.begin(), wanted.end(), sent.code) != wanted.end() ||
            (holding && sent.code == sent.previous);
  if (sent.previous != none && sent.code != sent.previous && sent.held_ns < (hold - 0.5) * kFrameNs) ok = false;
  tx_g1_checked_++;
  if (ok) return;
  tx_g1_wrong_++;
  std::ostringstream text;
  text << "transmit G1 of slot " << sent.slot << " sent code " << sent.code << " at " << sent.time_ns / kFrameNs
       << " frames, model " << wanted.back() << " (code " << sent.previous << " sent for " << sent.held_ns / kFrameNs
       << " frames before)";
  fail(text.str());
}

void Model::path_report(std::ostream& out) {
  path_judge_due(true);
  out << "model: path status reads checked " << path_reads_checked_ << ", wrong " << path_reads_wrong_
      << ", transmit G1 codes checked " << tx_g1_checked_ << ", wrong " << tx_g1_wrong_
      << ", accepted trace bytes checked " << trace_bytes_checked_ << ", wrong " << trace_bytes_wrong_ << std::endl;
  for (const auto& defect : defects_) {
    const bool path = defect.name.rfind("ERDI", 0) == 0 ||
                      std::any_of(std::begin(kFlagBits), std::end(kFlagBits),
                                  [&](const FlagBit& bit) { return defect.name == bit.name; });
    if (defect.slot < 0 || !path) continue;
    out << "model: port " << defect.port << " slot " << defect.slot << " " << defect.name
        << (defect.raised ? " raised" : " cleared") << " in frame " << defect.frame << " at "
        << defect.time_ns / kFrameNs << " frames" << std::endl;
  }
}

}  // namespace aoh_model
