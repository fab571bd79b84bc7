// Transaction-level reference model and checkers

#include "aoh_model.h"

#include <algorithm>
#include <cmath>
#include <iomanip>
#include <iostream>
#include <sstream>

#include "aoh_regs.h"

namespace aoh_model {

namespace {

constexpr double kPeriodNs = 3.215;
constexpr double kFrameNs = 125000.0;
constexpr size_t kHistory = 8192;
constexpr size_t kDropQueue = 8192;
constexpr int kAlignBytes = 8;
constexpr int kOnesRun = 8;
constexpr uint16_t kJ1 = 0x100;
constexpr uint16_t kBreak = 0x200;

// Pairing window between a receive B2 check and a transmit M1 insertion
constexpr double kReiWindowNs = 5000.0;

// A byte reaches the elastic store's fill 2 + 3 cycles after the framer's output word
// (rxline, hoptr), one edge to take it from the store's input, and 5 tx_clk cycles of
// the crossing. A head decides from the fill 3 + 48 + 51 tx_clk cycles before its H1
// is on the line (ptrgen, xc, txoh).
constexpr int kStoreInputCycles = 2 + 3 + 1;
constexpr int kStoreCrossingCycles = 5;
constexpr int kStoreDecisionLead = 3 + 48 + 51;

// Lead of a slot AIS declaration over the transmit H1 that must already carry all-ones
// H1H2: the status latency, the receive units up to the pointer interpreter, and the
// cross-connect and transmit overhead columns, with margin for registers between units
constexpr double kH1H2LeadCycles = 300.0;

// Span around a register read in which a count may or may not be included
constexpr double kCountWindowNs = 3000.0;

// Cycles from each overhead byte of a frame to the end of that frame
constexpr int kCyclesAfterH2 = aoh::kCyclesPerFrame - (3 * aoh::kCyclesPerRow + aoh::kRounds);
constexpr int kCyclesAfterK2 = aoh::kCyclesPerFrame - (4 * aoh::kCyclesPerRow + 2 * aoh::kRounds);
constexpr int kCyclesAfterM1 = aoh::kCyclesPerFrame - (8 * aoh::kCyclesPerRow + aoh::kRounds);

constexpr uint16_t kAisFlags = kSlotAis | kSlotLop | kSlotVcAis | kSlotGroupC;
constexpr uint16_t kDefectFlags =
    kAisFlags | kSlotAisC | kSlotLopC | kSlotUneq | kSlotPdi | kSlotLom | kSlotOnes | kSlotPlm | kSlotTim;

}  // namespace

// Payload of the receive side, kept for the drop and transmit comparisons
struct Model::ReceiveSink : PayloadSink {
  Model* model;
  int port;
  std::vector<uint16_t> history;
  std::vector<uint64_t> written;

  // The drop expectation of a slot is its history from this entry to the newest
  std::vector<uint64_t> expected;
  std::vector<bool> drop_synced;

  ReceiveSink(Model* owner, int index)
      : model(owner),
        port(index),
        history(static_cast<size_t>(aoh::kSlots) * kHistory, kBreak),
        written(aoh::kSlots, 0),
        expected(aoh::kSlots, 0),
        drop_synced(aoh::kSlots, false) {}

  uint16_t& entry(int slot, uint64_t index) { return history[static_cast<size_t>(slot) * kHistory + index % kHistory]; }

  void spe(int slot, uint8_t byte, bool j1) override {
    const uint16_t value = static_cast<uint16_t>(byte | (j1 ? kJ1 : 0));
    if (j1) model->rei_p_spe_[slot] = 0;
    if (j1) model->pm_->spe_start(slot);

    if (model->vt_->lane_slot(slot))
      model->vt_->line_byte(slot, byte, j1, model->rx_ports_[port]->held(), model->rx_cycle_);
    entry(slot, written[slot]++) = value;

    // The drop bus carries no marks while the port is held
    if (model->rx_ports_[port]->held()) {
      expected[slot] = written[slot];
      drop_synced[slot] = false;
    } else if (written[slot] - expected[slot] > kDropQueue) {
      expected[slot] = written[slot] - kDropQueue;
    }

    // Note when the byte counts in the fill of its store
    const uint64_t counted = model->rx_cycle_ + model->rx_ports_[port]->output_lag() + kStoreInputCycles;
    const uint64_t index = model->rx_payload_bytes_[slot]++;
    model->rx_store_cycle_[slot][index % kStoreRing] = counted;
  }

  void resync(int slot) override {
    if (model->vt_->lane_slot(slot)) model->vt_->resync(slot);
    drop_synced[slot] = false;
    entry(slot, written[slot]++) = kBreak;
    expected[slot] = written[slot];
  }

  void frame(const FrameRecord& record) override { model->receive_frame(port, record); }

  // Note all-ones received payload, which the block passes on as it is
  void line(int slot, uint8_t byte) override {
    int& run = model->rx_ones_run_[slot];
    run = byte == 0xff ? run + 1 : 0;
    if (run >= kOnesRun) model->rx_ones_seen_ns_[slot] = model->rx_time(model->rx_cycle_);
  }

  void count(int slot, CountKind kind, int value) override { model->add_count(port, slot, kind, value); }

  // The path record of an SPE leaves after its H4 byte
  void poh(int slot, int place, uint8_t) override {
    if (place == 5 && !model->rx_in_reset_) model->pm_->path_record(port, slot, model->rx_time(model->rx_cycle_));
    if (place == 5 && !model->rx_in_reset_) model->rei_p_record(slot, model->rx_time(model->rx_cycle_));
  }

  // AIS-P and LOP-P reach the selector from the pointer record, long before the frame record
  void head_pointer(int slot, int column, uint8_t value) override {
    if (column != 2 || model->rx_in_reset_) return;
    const double now = model->rx_time(model->rx_cycle_);
    model->sncp_->pointer_state(slot, value != static_cast<uint8_t>(PtrState::norm), now);
  }
};

// Payload of the transmit side, compared with the receive history
struct Model::TransmitSink : PayloadSink {
  Model* model;
  int port;
  std::vector<bool> synced;
  std::vector<uint64_t> next;
  std::vector<std::vector<uint16_t>> lookahead;
  std::vector<int> ones_run;
  std::vector<bool> ones_active;
  std::vector<double> ones_start;

  TransmitSink(Model* owner, int index)
      : model(owner),
        port(index),
        synced(aoh::kSlots, false),
        next(aoh::kSlots, 0),
        lookahead(aoh::kSlots),
        ones_run(aoh::kSlots, 0),
        ones_active(aoh::kSlots, false),
        ones_start(aoh::kSlots, 0.0) {}

  void poh(int slot, int place, uint8_t value) override {
    if (place == 3) model->transmit_g1(port, slot, value);
  }

  void spe(int slot, uint8_t byte, bool j1) override {
    const uint16_t entry = static_cast<uint16_t>(byte | (j1 ? kJ1 : 0));
    if (model->vt_->lane_slot(slot)) model->vt_->tx_byte(slot, byte, j1, model->tx_cycle_, model->rx_cycle_);
    if (model->sncp_->local(slot, model->tx_cycle_)) return;
    if (model->sncp_->watch(slot, byte, model->tx_cycle_)) {
      model->match_row(slot);
      for (int member : model->sncp_->take_resyncs(port)) resync(member);
    }
    const int source = model->source_of(slot);
    if (model->port_of(source) >= static_cast<int>(model->rx_sinks_.size())) return;
    if (model->store_underflow(model->port_of(source))) {
      synced[slot] = false;
      lookahead[slot].clear();
      return;
    }
    ReceiveSink& rx = *model->rx_sinks_[model->port_of(source)];
    if (!synced[slot]) {
      align(slot, source, entry, rx);
      return;
    }
    const uint64_t index = next[slot];
    if (index >= rx.written[source]) {
      synced[slot] = false;
      return;
    }
    const uint16_t want = rx.entry(source, index);
    if (want == kBreak || rx.written[source] - index > kHistory) {
      synced[slot] = false;
      return;
    }
    next[slot]++;
    model->tx_bytes_checked_++;
    if (want != entry) {
      synced[slot] = false;
      if (slot == model->config_.trace_slot)
        std::printf("trace model tx slot %d cycle %llu: payload from input %d differs at index %llu\n", slot,
                    static_cast<unsigned long long>(model->tx_cycle_), source, static_cast<unsigned long long>(index));
      if (byte == 0xff && model->ais_excused(port, slot)) return;
      std::ostringstream text;
      text << "transmit payload of slot " << slot << " from input " << source << " byte " << index << ": expected 0x" << std::hex
           << (want & 0xff) << (want & kJ1 ? " (J1)" : "") << ", seen 0x" << int(byte) << (j1 ? " (J1)" : "");
      if (byte == 0xff) {
        // All ones can follow a defect of the source whose receive frame is not closed yet
        const double now = model->tx_time(model->tx_cycle_);
        model->early_onsets_.push_back({model->port_of(source), source, now, now, model->tx_cycle_, false, text.str()});
        return;
      }
      model->tx_mismatches_++;
      model->fail(text.str());
    }
  }

  void align(int slot, int source, uint16_t entry, ReceiveSink& rx) {
    auto& buffer = lookahead[slot];
    if (buffer.empty() && !(entry & kJ1)) return;
    buffer.push_back(entry);
    if (buffer.size() < static_cast<size_t>(kAlignBytes)) return;

    // Find the receive J1 that starts the same bytes
    const uint64_t end = rx.written[source];
    const uint64_t begin = end > kHistory ? end - kHistory : 0;
    for (uint64_t start = end >= kAlignBytes ? end - kAlignBytes : 0; start + 1 > begin; start--) {
      bool same = true;
      for (int i = 0; i < kAlignBytes && same; i++) same = rx.entry(source, start + i) == buffer[i];
      if (same) {
        synced[slot] = true;
        next[slot] = start + kAlignBytes;
        if (slot == model->config_.trace_slot)
          std::printf("trace model tx slot %d cycle %llu: payload follows input %d from index %llu\n", slot,
                      static_cast<unsigned long long>(model->tx_cycle_), source, static_cast<unsigned long long>(start));
        break;
      }
      if (start == 0) break;
    }
    buffer.clear();
  }

  void resync(int slot) override {
    if (model->vt_->lane_slot(slot)) model->vt_->tx_resync(slot);
    synced[slot] = false;
    lookahead[slot].clear();
  }

  std::vector<uint64_t> not_ones = std::vector<uint64_t>(aoh::kSlots, 0);
  std::vector<bool> reported = std::vector<bool>(aoh::kSlots, false);

  void line(int slot, uint8_t byte) override {
    if (byte != 0xff) not_ones[slot]++;
    if (byte != 0xff) {
      ones_run[slot] = 0;
      ones_active[slot] = false;
      return;
    }
    if (++ones_run[slot] == 1) ones_start[slot] = model->tx_time(model->tx_cycle_);
    if (ones_run[slot] == kOnesRun) {
      ones_active[slot] = true;
      model->ais_onset(port, slot);
    }
  }

  void frame(const FrameRecord& record) override { model->transmit_frame(port, record); }

  void pointer_start(int slot) override { model->store_decision(port, slot); }

  void pointer_word(int slot, uint16_t word) override { model->transmit_pointer(port, slot, word); }
  void head_pointer(int slot, int column, uint8_t value) override {
    model->sncp_->head_pointer(slot, column, value, model->tx_cycle_);
    for (int member : model->sncp_->take_resyncs(port)) resync(member);
  }
};

Model::Model(const aoh::RunConfig& config) : config_(config) {
  vt_ = std::make_unique<VtModel>(config);
  // Both copies of the configuration leave reset at the defaults
  defaults_ = config;
  defaults_.standard.fill(aoh::Std::sonet);
  defaults_.vote.fill(aoh::Vote::eight_of_ten);
  defaults_.map.fill(aoh::CType::sts1);
  rx_pending_ = defaults_;
  tx_pending_ = defaults_;
  for (int port = 0; port < config.ports(); port++) {
    rx_sinks_.push_back(std::make_unique<ReceiveSink>(this, port));
    tx_sinks_.push_back(std::make_unique<TransmitSink>(this, port));
    rx_ports_.push_back(std::make_unique<PortModel>(defaults_, port, rx_sinks_.back().get()));
    tx_ports_.push_back(std::make_unique<PortModel>(defaults_, port, tx_sinks_.back().get()));
    tx_ports_.back()->set_trace_side("tx");
  }
  for (auto& line : counters_) line.assign(aoh::kSlots + aoh::kPorts, CounterLine{});
  rx_slot_flags_.assign(aoh::kSlots, kSlotLop);
  sncp_ = std::make_unique<SncpModel>(config);
  sncp_->may_send_ones = [this](int input) { return may_send_ones(input); };
  sncp_->may_send_ndf = [this](int input) {
    return may_send_ones(input) || tx_time(tx_cycle_) - rx_pointer_event_ns_[input] < 4 * kFrameNs;
  };
  pm_ = std::make_unique<PmModel>(config);
  rx_slot_quiet_frames_.assign(aoh::kSlots, 0);

  // Offsets that an AIS sweep must reach, and the snapshot that SNCP declarations must straddle
  for (const auto& event : config.events) {
    if (event.action == "sncp_snapshot") sncp_->expect_snapshot_bracket(std::stoi(event.args.at(0)));
    if (event.action != "ais_sweep") continue;
    sweep_first_ = std::stoi(event.args.at(0));
    sweep_last_ = std::stoi(event.args.at(1));
  }
}

Model::~Model() = default;

double Model::rx_time(uint64_t cycle) const { return cycle * kPeriodNs / (1.0 + config_.ppm_rx * 1e-6); }

double Model::tx_time(uint64_t cycle) const { return cycle * kPeriodNs / (1.0 + config_.ppm_tx * 1e-6); }

void Model::fail(const std::string& what) {
  failures_++;
  if (messages_++ < 40) std::cout << "MODEL MISMATCH: " << what << std::endl;
}

const std::vector<FrameRecord>& Model::rx_history(int port) const { return rx_ports_[port]->history(); }

const std::vector<FrameRecord>& Model::tx_history(int port) const { return tx_ports_[port]->history(); }

bool Model::rx_region(uint32_t addr) const {
  const uint32_t region = addr >> 16;
  return region >= 2 && region <= 9;
}

void Model::rx_word(const uint8_t data[16], uint8_t los_mask) {
  rx_cycle_++;
  if (rx_in_reset_) {
    for (auto& port : rx_ports_) port->idle(16 / config_.ports());
    return;
  }

  // Raise the port-level loss of signal
  for (int port = 0; port < config_.ports(); port++) {
    const bool los = (los_mask >> port) & 1;
    if (los && !rx_los_[port]) {
      rx_los_start_ns_[port] = rx_time(rx_cycle_);
      declare_port(port, "LOS", rx_los_start_ns_[port]);
    }
    if (!los && rx_los_[port]) {
      rx_los_end_ns_[port] = rx_time(rx_cycle_);

      // The transmit side samples the wish for RDI-L once per frame, so a LOS shorter than
      // a frame may pass unseen
      for (auto& action : pending_actions_) {
        if (action.rdi && action.port == port && !action.done && action.name == "LOS RDI-L" &&
            rx_los_end_ns_[port] - rx_los_start_ns_[port] < kFrameNs)
          action.done = true;
      }
    }
    rx_los_[port] = los;
  }

  if (config_.mode == aoh::LineMode::x1_768) {
    rx_ports_[0]->push(data, 16, los_mask & 1, rx_cycle_);
  } else {
    for (int port = 0; port < aoh::kPorts; port++) rx_ports_[port]->push(data + 4 * port, 4, (los_mask >> port) & 1, rx_cycle_);
  }

  // Raise LOF when a port has just lost its frame for long enough
  for (int port = 0; port < config_.ports(); port++) {
    const bool lof = rx_ports_[port]->lof();
    if (lof && !rx_lof_[port]) declare_port(port, "LOF", rx_time(rx_cycle_));
    rx_lof_[port] = lof;
  }
}

void Model::drop_word(const uint8_t data[16], uint16_t spe, uint16_t j1, uint16_t ais, const uint32_t tag[4]) {
  if (rx_in_reset_) return;
  for (int lane = 0; lane < aoh::kLanes; lane++) {
    const int quarter = lane / 4;
    const int round = tag[quarter] & 0x3f;
    if (round >= aoh::kRounds) continue;
    const int slot = 16 * round + lane;
    const int port = aoh::lane_port(lane, config_.mode);
    if (port >= static_cast<int>(rx_sinks_.size())) continue;
    ReceiveSink& sink = *rx_sinks_[port];
    if (vt_->lane_slot(slot)) {
      vt_->drop_byte(slot, data[lane], (spe >> lane) & 1, (j1 >> lane) & 1, (drop_v5_ >> lane) & 1, (ais >> lane) & 1,
                     rx_cycle_);
      continue;
    }
    if ((ais >> lane) & 1) {
      drop_tally_[slot].ais++;
      sink.drop_synced[slot] = false;
      continue;
    }
    drop_tally_[slot].clear++;
    if (!((spe >> lane) & 1)) continue;
    const uint16_t entry = static_cast<uint16_t>(data[lane] | (((j1 >> lane) & 1) ? kJ1 : 0));
    uint64_t& first = sink.expected[slot];
    const uint64_t end = sink.written[slot];
    if (!sink.drop_synced[slot]) {
      // Align on the newest receive J1, because the drop bus lags the line by far less than an SPE
      if (!(entry & kJ1)) continue;
      uint64_t newest = end;
      for (uint64_t i = end; i-- > first;) {
        if (sink.entry(slot, i) & kJ1) {
          newest = i;
          break;
        }
      }
      if (newest == end) continue;
      first = newest;
      sink.drop_synced[slot] = true;
    }
    if (first == end) {
      sink.drop_synced[slot] = false;
      continue;
    }
    const uint16_t want = sink.entry(slot, first++);
    drop_bytes_checked_++;
    if (want != entry) {
      drop_mismatches_++;
      sink.drop_synced[slot] = false;
      std::ostringstream text;
      text << "drop payload of slot " << slot << " at rx cycle " << rx_cycle_ << ": expected 0x" << std::hex
           << (want & 0xff) << (want & kJ1 ? " (J1)" : "") << ", seen 0x" << int(data[lane])
           << (entry & kJ1 ? " (J1)" : "");
      fail(text.str());
    }
  }
}

void Model::rx_reset(bool asserted) {
  if (asserted && !rx_in_reset_) {
    vt_->rx_reset();
    rx_reset_start_ = rx_cycle_;
    rx_pending_ = defaults_;
    rx_marked_.fill(false);
    for (auto it = written_.begin(); it != written_.end();) {
      if (((it->first >> 16) & 0xf) == AOH_REGION_HOPOH) it = written_.erase(it);
      else ++it;
    }
    std::fill(std::begin(rx_slot_stable_), std::end(rx_slot_stable_), 0);
    std::fill(std::begin(rx_port_stable_), std::end(rx_port_stable_), 0);
    std::fill(std::begin(rx_slot_settled_), std::end(rx_slot_settled_), false);
    for (auto& queue : rei_pending_) queue.clear();
    for (auto& queue : rei_p_pending_) queue.clear();
    std::fill(rei_p_spe_.begin(), rei_p_spe_.end(), 0);
    tx_k2_pending_.clear();
    for (auto& port : rx_ports_) {
      port->configure(defaults_);
      port->reset();
    }
    for (auto& line : counters_) line.assign(aoh::kSlots + aoh::kPorts, CounterLine{});
    sncp_->pm_reset(rx_time(rx_cycle_));
    pm_->reset(rx_time(rx_cycle_));
    for (int port = 0; port < config_.ports(); port++) {
      defects_.push_back({port, -1, "RX reset", true, rx_ports_[port]->frame_index(), rx_time(rx_cycle_)});
      declare_port(port, "RX reset", rx_time(rx_cycle_));
    }
  }
  if (!asserted && rx_in_reset_) rx_reset_end_ = rx_cycle_;
  rx_in_reset_ = asserted;
}

void Model::dcc_rx(int, bool, uint8_t) {}

void Model::pm_strobe(uint64_t rx_cycle) {
  vt_->pm_strobe(rx_cycle);
  if (!tx_in_reset_) pm_seconds_edges_.push_back(rx_time(rx_cycle));

  // Take the edge through the two synchronizer flops, and not during the table clear after reset
  constexpr uint64_t kClearCycles = 48;
  if (rx_in_reset_ || rx_cycle < rx_reset_end_ + kClearCycles) return;
  sncp_->pm_edge(rx_time(rx_cycle + 2));
  pm_->edge(rx_time(rx_cycle + 2));
}

void Model::tx_word(const uint8_t data[16]) {
  tx_cycle_++;
  if (tx_in_reset_) return;
  if (config_.mode == aoh::LineMode::x1_768) {
    tx_ports_[0]->push(data, 16, false, tx_cycle_);
  } else {
    for (int port = 0; port < aoh::kPorts; port++) tx_ports_[port]->push(data + 4 * port, 4, false, tx_cycle_);
  }
  if (sncp_->tick(tx_cycle_)) {
    for (int port = 0; port < config_.ports(); port++) {
      for (int slot : sncp_->take_resyncs(port)) tx_sinks_[port]->resync(slot);
    }
  }
  if (tx_cycle_ % 256 == 0) check_actions(tx_time(tx_cycle_));
}

void Model::add_word(const uint8_t[16], uint16_t req_spe, uint16_t, uint32_t tag) {
  if (!tx_in_reset_) sncp_->add_request(req_spe, tag);
}

void Model::tx_reset(bool asserted) {
  if (asserted && !tx_in_reset_) {
    tx_pending_ = defaults_;
    tx_marked_.fill(false);
    for (auto it = written_.begin(); it != written_.end();) {
      if (((it->first >> 16) & 0xf) == AOH_REGION_CSR) it = written_.erase(it);
      else ++it;
    }
    std::fill(std::begin(tx_frames_seen_), std::end(tx_frames_seen_), 0);
    for (auto& port : tx_ports_) {
      port->configure(defaults_);
      port->reset();
    }
    for (int port = 0; port < config_.ports(); port++) rei_pending_[port].clear();
    for (auto& queue : rei_p_pending_) queue.clear();
    tx_m0_en_.fill(false);
    pm_seconds_edges_.clear();
  }
  if (!asserted && tx_in_reset_) {
    tx_reset_end_ = tx_cycle_;
    pm_seconds_release_ns_ = tx_time(tx_cycle_);
  }
  tx_in_reset_ = asserted;
}

void Model::dcc_tx(int, bool, uint8_t) {}

void Model::irq(bool, uint64_t) {}

void Model::axi(bool write, uint32_t addr, uint32_t data, int resp, uint64_t tx_cycle) {
  const uint32_t region = (addr >> 16) & 0xf;
  const double now = tx_time(tx_cycle);
  std::ostringstream text;
  text << (write ? "AXI write" : "AXI read") << " 0x" << std::hex << addr << std::dec;

  if (write && resp == 0 && region == AOH_REGION_CSR) configuration_write(addr & 0xffff, data);
  if (write && resp == 0 && region == AOH_REGION_BERMON) sncp_->bermon_write(addr & 0xffff, data);
  if (write && resp == 0 && region == AOH_REGION_BERMON) pm_->write(addr & 0xffff, data, now);
  if (!write && resp == 0 && region == AOH_REGION_BERMON) pm_->read(addr & 0xffff, data, now);
  if (!write && resp == 0 && region == AOH_REGION_BERMON) sncp_->state_read(addr & 0xffff, data, now);
  if (write && resp == 0 && region == AOH_REGION_TXOH) sncp_->txoh_write(addr & 0xffff, data, tx_cycle);
  if (write && resp == 0 && region == AOH_REGION_TXOH && (addr & 0xffff) < AOH_TXOH_PORT_CTRL(aoh::kPorts) &&
      (addr & 0x3f) == 0)
    tx_m0_en_[(addr & 0xffff) / AOH_TXOH_PORT_CTRL(1)] = data & AOH_TXOH_PORT_CTRL_M0_EN;
  if (!write && resp == 0 && region == AOH_REGION_CSR && (addr & 0xffff) == AOH_CSR_PM_SECONDS)
    pm_seconds_read(data, now);
  if (write && resp == 0 && region == AOH_REGION_PTRGEN) store_levels(addr & 0xffff, data);
  if (region == AOH_REGION_XC && resp != 3) sncp_->axi(write, addr & 0xffff, data, resp, tx_cycle);
  if (!write && resp == 0) counter_read(addr, data, now);
  if (!write && resp == 0) configuration_read(addr, data);
  const bool config_register = region == AOH_REGION_CSR && ((addr & 0xffff) == AOH_CSR_CFG_CTRL ||
                                                            ((addr & 0xffff) >= AOH_CSR_PORT_CFG(0) &&
                                                             (addr & 0xffff) < AOH_CSR_CONCAT(aoh::kMapEntries)));
  const bool slot_cfg = region == AOH_REGION_HOPOH && (addr & 0xffff) >= AOH_HOPOH_SLOT_CFG &&
                        (addr & 0xffff) < AOH_HOPOH_SLOT_CFG + 4 * aoh::kSlots;
  if (write && (resp == 0 || (resp == 2 && config_register)) && (config_register || slot_cfg)) written_[addr] = data;
  vt_->axi(write, addr, data, resp, rx_cycle_);
  if (resp == 0) path_access(write, region, addr & 0xffff, data, now);

  // Check the answers that the specification fixes. BUILD tells whether the low-order
  // regions exist, and before it is read they are taken as absent unless a lane is enabled.
  if (!write && resp == 0 && region == AOH_REGION_CSR && (addr & 0xffff) == AOH_CSR_BUILD)
    has_lo_ = (data & AOH_CSR_BUILD_HAS_LO) ? 1 : 0;
  const bool lo_absent = has_lo_ >= 0 ? has_lo_ == 0 : config_.lo_port < 0;
  if ((region == 15 || (region == 9 && has_lo_ >= 0)) && lo_absent) {
    axi_checked_++;
    if (resp != 3) fail(text.str() + " to the reserved region did not answer DECERR");
    return;
  }
  if (rx_region(addr) && rx_in_reset_ && now - rx_time(rx_reset_start_) > 1000.0) {
    axi_checked_++;
    if (resp != 2) fail(text.str() + " during the receive reset did not answer SLVERR");
  }
}

// The configuration registers and SLOT_CFG read back what was last written, or their reset
// value, and keep it across a restart of the port
void Model::configuration_read(uint32_t addr, uint32_t value) {
  const uint32_t region = (addr >> 16) & 0xf;
  const uint32_t offset = addr & 0xffff;
  uint32_t want = 0;
  uint32_t mask = 0;
  if (region == AOH_REGION_CSR && offset == AOH_CSR_CFG_CTRL) {
    mask = AOH_CSR_CFG_CTRL_HOLD;
  } else if (region == AOH_REGION_CSR && offset >= AOH_CSR_PORT_CFG(0) && offset < AOH_CSR_PORT_CFG(aoh::kPorts)) {
    mask = 0x7;
  } else if (region == AOH_REGION_CSR && offset >= AOH_CSR_CONCAT(0) && offset < AOH_CSR_CONCAT(aoh::kMapEntries)) {
    mask = 0x7;
  } else if (region == AOH_REGION_HOPOH && offset >= AOH_HOPOH_SLOT_CFG &&
             offset < AOH_HOPOH_SLOT_CFG + 4 * aoh::kSlots) {
    mask = AOH_HOPOH_CFG_EXP_C2_MASK | AOH_HOPOH_CFG_TRACE_16 | AOH_HOPOH_CFG_TIM_EN;
    want = 0x001;
  } else {
    return;
  }
  const auto last = written_.find(addr);
  if (last != written_.end()) want = last->second;
  if (region == AOH_REGION_CSR && offset >= AOH_CSR_CONCAT(0) && (want & 7) > 5) want = 0;
  config_reads_checked_++;
  if ((value & mask) != (want & mask)) {
    std::ostringstream text;
    text << "configuration read 0x" << std::hex << addr << " = 0x" << value << ", last written or reset value 0x"
         << want;
    fail(text.str());
  }
}

void Model::configuration_write(uint32_t offset, uint32_t data) {
  // Follow both copies of the configuration, applied at each port's next frame boundary
  const auto mark = [&](int port) {
    if (port < config_.ports()) {
      rx_marked_[port] = true;
      tx_marked_[port] = true;
    }
  };
  if (offset == AOH_CSR_CFG_CTRL) {
    config_hold_ = data & AOH_CSR_CFG_CTRL_HOLD;
  } else if (offset >= AOH_CSR_PORT_CFG(0) && offset < AOH_CSR_PORT_CFG(aoh::kPorts)) {
    const int port = (offset - AOH_CSR_PORT_CFG(0)) / 4;
    const aoh::Std standard = (data & AOH_CSR_PORT_CFG_STD_SDH) ? aoh::Std::sdh : aoh::Std::sonet;
    const uint32_t vote = (data & AOH_CSR_PORT_CFG_VOTE_MASK) >> AOH_CSR_PORT_CFG_VOTE_SHIFT;
    aoh::Vote rule = standard == aoh::Std::sonet ? aoh::Vote::eight_of_ten : aoh::Vote::majority;
    if (vote == AOH_CSR_VOTE_MAJORITY) rule = aoh::Vote::majority;
    if (vote == AOH_CSR_VOTE_8OF10) rule = aoh::Vote::eight_of_ten;
    for (aoh::RunConfig* copy : {&rx_pending_, &tx_pending_}) {
      copy->standard[port] = standard;
      copy->vote[port] = rule;
    }
    mark(port);
  } else if (offset >= AOH_CSR_CONCAT(0) && offset < AOH_CSR_CONCAT(aoh::kMapEntries)) {
    const int entry = (offset - AOH_CSR_CONCAT(0)) / 4;
    const auto type = static_cast<aoh::CType>(data & 7);
    rx_pending_.map[entry] = type;
    tx_pending_.map[entry] = type;
    mark(aoh::lane_port(entry / 16, config_.mode));
  } else {
    return;
  }
  if (config_hold_) return;
  for (int port = 0; port < config_.ports(); port++) {
    if (rx_marked_[port] && !rx_in_reset_) rx_ports_[port]->request_restart(rx_pending_);
    if (tx_marked_[port] && !tx_in_reset_) tx_ports_[port]->request_restart(tx_pending_);
    rx_marked_[port] = false;
    tx_marked_[port] = false;
  }
}

void Model::add_count(int port, int slot, CountKind kind, int value) {
  const double now = rx_time(rx_cycle_);
  CounterLine& line = counters_[static_cast<int>(kind)][slot >= 0 ? slot : aoh::kSlots + port];
  const uint64_t total = (line.events.empty() ? 0 : line.events.back().second) + value;
  line.events.emplace_back(now, total);
  if (kind == CountKind::b3 && slot >= 0) sncp_->path_record(slot, value, now);
  if (kind == CountKind::b3 && slot >= 0) rei_p_spe_[slot] += value;
  if (slot >= 0) pm_->count(slot, kind, value, now);
}

uint64_t Model::CounterLine::at(double time_ns) const {
  uint64_t total = 0;
  for (auto it = events.rbegin(); it != events.rend(); ++it) {
    if (it->first <= time_ns) {
      total = it->second;
      break;
    }
  }
  return total;
}

void Model::status_read(uint32_t region, uint32_t offset, uint32_t value) {
  // Compare defect states that the model has held for at least two frames
  const int port = static_cast<int>(offset / 0x100);
  if (region == AOH_REGION_RXFRM && (offset & 0xff) == AOH_RXFRM_STATUS && port < config_.ports()) {
    const PortModel& model = *rx_ports_[port];
    const uint32_t live = (rx_los_[port] ? 1 : 0) | (model.oof() ? 2 : 0) | (model.lof() ? 4 : 0);
    if (rx_port_stable_[port] < 2 || live != (rx_port_signature_[port] & 7)) return;
    const uint32_t want = rx_port_signature_[port] & 7;
    status_checked_++;
    if ((value & 7) != want) {
      std::ostringstream text;
      text << "rxfrm STATUS of port " << port << " reads LOS/OOF/LOF " << (value & 7) << ", model " << want
           << " (tx cycle " << tx_cycle_ << ", receive frame " << rx_ports_[port]->frame_index() << ")";
      fail(text.str());
    }
  } else if (region == AOH_REGION_RXLINE && (offset & 0xff) == AOH_RXLINE_STATUS && port < config_.ports()) {
    const PortModel& model = *rx_ports_[port];
    const uint32_t live = (model.ais_l() ? 1 : 0) | (model.rdi_l() ? 2 : 0);
    if (rx_port_stable_[port] < 2 || (rx_port_signature_[port] & 7) || live != ((rx_port_signature_[port] >> 3) & 3))
      return;
    const uint32_t want = (rx_port_signature_[port] >> 3) & 3;
    status_checked_++;
    if ((value & 3) != want) {
      std::ostringstream text;
      text << "rxline STATUS of port " << port << " reads AIS-L/RDI-L " << (value & 3) << ", model " << want
           << " (receive frame " << rx_ports_[port]->frame_index() << ")";
      fail(text.str());
    }
  } else if (region == AOH_REGION_HOPTR && offset >= AOH_HOPTR_STATUS && offset < AOH_HOPTR_STATUS + 4 * aoh::kSlots) {
    const int slot = (offset - AOH_HOPTR_STATUS) / 4;
    const int slot_port = aoh::lane_port(slot % 16, config_.mode);
    if (slot_port >= config_.ports() || rx_slot_stable_[slot] < 2) return;

    // Skip a slot whose pointer changed in the frame that is not closed yet
    if (rx_ports_[slot_port]->live_signature(slot) != rx_slot_signature_[slot]) return;
    const bool member = aoh::head_slot(slot, rx_ports_[slot_port]->active()) != slot;
    const uint16_t flags = rx_slot_flags_[slot];
    uint32_t state = 0;
    if (member) state = (flags & kSlotAisC) ? 1 : (flags & kSlotLopC) ? 2 : 0;
    else state = (flags & kSlotAis) ? 1 : (flags & kSlotLop) ? 2 : 0;
    const uint32_t pointer = member ? 0 : (rx_slot_signature_[slot] >> 16) & 0x3ff;
    const uint32_t want = state | (member ? AOH_HOPTR_STATUS_MEMBER : 0) | (pointer << AOH_HOPTR_STATUS_POINTER_SHIFT);
    const uint32_t mask = AOH_HOPTR_STATUS_STATE_MASK | AOH_HOPTR_STATUS_MEMBER |
                          (state == 0 ? AOH_HOPTR_STATUS_POINTER_MASK : 0);
    status_checked_++;
    if ((value & mask) != (want & mask)) {
      std::ostringstream text;
      text << "hoptr STATUS of slot " << slot << " reads 0x" << std::hex << value << ", model 0x" << want
           << " (mask 0x" << mask << ")" << std::dec << " in receive frame " << rx_ports_[slot_port]->frame_index();
      fail(text.str());
    }
  }
}

void Model::counter_read(uint32_t addr, uint32_t value, double now) {
  const uint32_t region = (addr >> 16) & 0xf;
  const uint32_t offset = addr & 0xffff;
  status_read(region, offset, value);
  int index = -1;
  CountKind kind = CountKind::b1;
  const int port = static_cast<int>(offset / 0x100);
  if (region == AOH_REGION_RXFRM && (offset & 0xff) == AOH_RXFRM_B1_COUNT && port < config_.ports()) {
    index = aoh::kSlots + port;
  } else if (region == AOH_REGION_RXLINE && (offset & 0xff) == AOH_RXLINE_B2_COUNT && port < config_.ports()) {
    index = aoh::kSlots + port;
    kind = CountKind::b2;
  } else if (region == AOH_REGION_RXLINE && (offset & 0xff) == AOH_RXLINE_REI_COUNT && port < config_.ports()) {
    index = aoh::kSlots + port;
    kind = CountKind::rei_l;
  } else if (region == AOH_REGION_HOPTR && offset >= AOH_HOPTR_PJE_INC && offset < AOH_HOPTR_PJE_INC + 4 * aoh::kSlots) {
    index = (offset - AOH_HOPTR_PJE_INC) / 4;
    kind = CountKind::pje_inc;
  } else if (region == AOH_REGION_HOPTR && offset >= AOH_HOPTR_PJE_DEC && offset < AOH_HOPTR_PJE_DEC + 4 * aoh::kSlots) {
    index = (offset - AOH_HOPTR_PJE_DEC) / 4;
    kind = CountKind::pje_dec;
  } else if (region == AOH_REGION_HOPOH && offset >= AOH_HOPOH_B3_COUNT && offset < AOH_HOPOH_B3_COUNT + 4 * aoh::kSlots) {
    index = (offset - AOH_HOPOH_B3_COUNT) / 4;
    kind = CountKind::b3;
  } else if (region == AOH_REGION_HOPOH && offset >= AOH_HOPOH_REI_COUNT && offset < AOH_HOPOH_REI_COUNT + 4 * aoh::kSlots) {
    index = (offset - AOH_HOPOH_REI_COUNT) / 4;
    kind = CountKind::rei_p;
  }
  if (index < 0) return;

  // Path counters belong to the group head and read 0 on members
  if (index < aoh::kSlots) {
    const int slot_port = aoh::lane_port(index % 16, config_.mode);
    if (slot_port >= config_.ports()) return;
    if ((kind == CountKind::b3 || kind == CountKind::rei_p) &&
        aoh::head_slot(index, rx_ports_[slot_port]->active()) != index) {
      counts_checked_++;
      if (value != 0) {
        counts_wrong_++;
        fail(std::string(kind == CountKind::b3 ? "B3" : "REI-P") + " counter of member slot " + std::to_string(index) +
             " reads " + std::to_string(value) + ", members read 0");
      }
      return;
    }
  }

  // Compare the increment since the previous read with the model's over the same span
  CounterLine& line = counters_[static_cast<int>(kind)][index];
  {
    const uint64_t surely = line.at(now - kCountWindowNs);
    const uint64_t before = line.at(line.last_read_ns);
    const uint64_t low = surely > before ? surely - before : 0;
    const uint64_t high = line.at(now) - line.at(line.last_read_ns - kCountWindowNs);
    counts_checked_++;
    if (value < low || value > high) {
      counts_wrong_++;
      counts_wrong_kind_[static_cast<int>(kind)]++;
      static const char* names[] = {"B1", "B2", "REI-L", "B3", "REI-P", "PJE+", "PJE-"};
      std::ostringstream text;
      text << names[static_cast<int>(kind)] << " counter of " << (index >= aoh::kSlots ? "port " : "slot ")
           << (index >= aoh::kSlots ? index - aoh::kSlots : index) << " read " << value << ", model " << low;
      if (high != low) text << " to " << high;
      fail(text.str());
    }
  }

  // Every count must be read exactly once over the run, so the reads so far must add up to
  // the model's total at the read. A count lost or doubled next to a read fails here even when
  // the span check above allows the single value.
  {
    const uint64_t total = line.read_total + value;
    const uint64_t low = line.at(now - kCountWindowNs);
    const uint64_t high = line.at(now);
    counts_checked_++;
    if (total < low || total > high) {
      counts_wrong_++;
      counts_wrong_kind_[static_cast<int>(kind)]++;
      static const char* names[] = {"B1", "B2", "REI-L", "B3", "REI-P", "PJE+", "PJE-"};
      std::ostringstream text;
      text << names[static_cast<int>(kind)] << " reads of " << (index >= aoh::kSlots ? "port " : "slot ")
           << (index >= aoh::kSlots ? index - aoh::kSlots : index) << " add up to " << total << ", model " << low;
      if (high != low) text << " to " << high;
      fail(text.str());
    }
  }
  line.read_total += value;
  line.reads++;
  line.last_read_ns = now;
}

void Model::declare_port(int port, const std::string& name, double time_ns) {
  if (!transmit_running(port)) return;

  // The transmit side samples the wish for RDI-L once per frame, so a short receive reset may pass unseen
  const Rules& rules = rx_ports_[port]->rules();
  if (name != "RX reset")
    pending_actions_.push_back({port, -1, name + " RDI-L", time_ns, (rules.rdi_bound_frames + 1) * kFrameNs, false, true});
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    declare_slot(port, slot, name, time_ns);
  }
}

bool Model::ais_excused(int tx_port, int tx_slot) const {
  // All ones on the transmit side is expected around any AIS action and resets
  const int slot = source_of(tx_slot);
  const int port = port_of(slot);
  if (port != tx_port && !transmit_running(tx_port)) return true;
  if (sncp_->changed_recently(tx_slot, tx_cycle_) || sncp_->local(tx_slot, tx_cycle_)) return true;
  return may_send_ones(slot);
}

// An input may be sending all ones around any AIS action, all-ones payload and resets
bool Model::may_send_ones(int input) const {
  const int port = port_of(input);
  if (port >= config_.ports()) return true;
  const double now = tx_time(tx_cycle_);
  const double window = 3 * kFrameNs;
  if (rx_in_reset_ || rx_expect_frames_[input] > 0 || rx_port_failed_[port]) return true;

  // A LOS that ends inside a frame is in no frame record, but its AIS action can last
  // to the slot's next H1 and beyond
  if (rx_los_[port] || (rx_los_end_ns_[port] > 0.0 && now - rx_los_end_ns_[port] < window)) return true;
  if (rx_ports_[port]->ones_now(input)) return true;
  if (now - rx_expect_seen_ns_[input] < window || now - rx_ones_seen_ns_[input] < window) return true;
  if (rx_reset_end_ && now - rx_time(rx_reset_end_) < window) return true;
  if (tx_reset_end_ && now - tx_time(tx_reset_end_) < window) return true;
  return (rx_slot_flags_[input] & kDefectFlags) != 0;
}

// A restart of a running port stops the writes into its stores at once, while the
// transmit side reads on until AIS-P of the first LOP record takes over. Reads of an
// empty store return whatever it holds (es section), so the outputs fed by the port
// are not judged from the restart to the end of the AIS bound after that record.
bool Model::store_underflow(int port) const {
  if (port >= config_.ports() || rx_ports_[port]->restart_cycle() == 0) return false;
  const double start = rx_time(rx_ports_[port]->restart_cycle());
  const double end = start + (1 + rx_ports_[port]->rules().ais_bound_frames) * kFrameNs;
  const double now = tx_time(tx_cycle_);
  return now >= start && now < end;
}

bool Model::transmit_running(int port) const {
  return !tx_in_reset_ && tx_ports_[port]->in_frame() && tx_frames_seen_[port] >= 3;
}

void Model::declare_slot(int port, int slot, const std::string& name, double time_ns, bool watch_h1) {
  if (!rx_slot_armed_[slot] || !transmit_running(port)) return;
  const Rules& rules = rx_ports_[port]->rules();

  // Take the action as seen when an output that carries the input is all ones already,
  // because its onset came before the frame record that declares
  bool already = false;
  for (int output = 0; output < aoh::kSlots; output++) {
    const int output_port = port_of(output);
    if (output_port < config_.ports() && source_of(output) == slot && tx_sinks_[output_port]->ones_active[output])
      already = true;
  }
  pending_actions_.push_back({port, slot, name, time_ns, rules.ais_bound_frames * kFrameNs, already, false});
  if (already) actions_checked_++;
  rx_slot_armed_[slot] = false;
  for (auto& onset : early_onsets_) {
    if (onset.port != port || onset.slot != slot || onset.time_ns < time_ns) continue;
    onset.declared = true;
    if (!onset.payload.empty()) continue;
    worst_action_frames_ = std::max(worst_action_frames_, (onset.time_ns - time_ns) / kFrameNs);
    worst_onset_ns_ = std::max(worst_onset_ns_, onset.first_ns - time_ns);
  }

  // Watch the next H1 of every output head that carries the input. The declaration is
  // taken at the slot's own H2, and an H1 that has already passed is judged now,
  // because the frame record comes late.
  if (!watch_h1 || aoh::head_slot(slot, rx_ports_[port]->active()) != slot) return;
  const double declared_ns = time_ns + (slot / 16) * kPeriodNs / (1.0 + config_.ppm_rx * 1e-6);
  for (int output = 0; output < aoh::kSlots; output++) {
    const int output_port = port_of(output);
    if (output_port >= config_.ports() || source_of(output) != slot || sncp_->local(output, tx_cycle_)) continue;
    if (aoh::head_slot(output, tx_ports_[output_port]->active()) != output || !transmit_running(output_port)) continue;
    h1_watch_[output].push_back({declared_ns, 0, slot});
    if (last_h1_ns_[output] > declared_ns && last_h1_source_[output] == slot)
      transmit_h1(output_port, output, last_h1_ns_[output], last_h1_word_[output], true);
  }
}

void Model::transmit_pointer(int port, int slot, uint16_t word) {
  const double h1_ns = tx_time(tx_cycle_ - aoh::kRounds);
  last_h1_ns_[slot] = h1_ns;
  last_h1_word_[slot] = word;
  last_h1_source_[slot] = source_of(slot);
  if (!h1_watch_[slot].empty()) transmit_h1(port, slot, h1_ns, word, false);
}

void Model::transmit_h1(int port, int slot, double h1_ns, uint16_t word, bool late) {
  // All-ones H1H2 are due at the first H1 after the record arrives, and at the next one at the latest
  const bool ones = word == 0xffff;
  const int source = late ? last_h1_source_[slot] : source_of(slot);
  auto& watches = h1_watch_[slot];
  for (auto it = watches.begin(); it != watches.end();) {
    if (it->declared_ns > h1_ns) {
      ++it;
      continue;
    }

    // Expect nothing once the selector or the map has moved the output to another input
    if (it->input != source || sncp_->local(slot, tx_cycle_)) {
      it = watches.erase(it);
      continue;
    }
    const bool still = late || rx_expect_frames_[it->input] > 0;
    const bool judged = still && !rx_in_reset_ && transmit_running(port);
    const double gap = (h1_ns - it->declared_ns) / kPeriodNs;
    if (it->frames == 0) h1_gaps_.push_back({static_cast<int>(std::lround(gap)), ones, port_of(it->input)});
    if ((it->frames > 0 || gap >= kH1H2LeadCycles) && judged) {
      h1_checked_++;
      if (!ones) {
        h1_missing_++;
        std::ostringstream text;
        text << "transmit slot " << slot << " (input " << it->input << ") sent H1H2 0x" << std::hex << word << std::dec
             << " at tx cycle " << tx_cycle_ << ", " << std::lround(gap) << " cycles after its AIS declaration";
        fail(text.str());
      }
    }
    if (ones || it->frames > 0 || !judged) {
      it = watches.erase(it);
    } else {
      it->frames = 1;
      ++it;
    }
  }
}

void Model::ais_onset(int tx_port, int tx_slot) {
  const double now = tx_time(tx_cycle_);
  if (!transmit_running(tx_port) || (tx_reset_end_ && now - tx_time(tx_reset_end_) < 3 * kFrameNs)) return;
  if (sncp_->local(tx_slot, tx_cycle_)) return;
  const int slot = source_of(tx_slot);
  const int port = port_of(slot);
  bool expected = false;
  for (auto& action : pending_actions_) {
    if (action.done || action.rdi || action.slot != slot || action.port != port) continue;
    if (action.declared_ns > now) continue;
    action.done = true;
    expected = true;
    actions_checked_++;
    const double frames = (now - action.declared_ns) / kFrameNs;
    worst_action_frames_ = std::max(worst_action_frames_, frames);
    worst_onset_ns_ = std::max(worst_onset_ns_, tx_sinks_[tx_port]->ones_start[tx_slot] - action.declared_ns);
  }
  const bool passed_on = now - rx_ones_seen_ns_[slot] < 2 * kFrameNs && rx_ones_seen_ns_[slot] > 0.0;
  // An onset soon after a source change still meets its declaration, but is not judged without one
  if (!expected && !passed_on && !store_underflow(port) && !sncp_->changed_recently(tx_slot, tx_cycle_) &&
      !rx_ports_[port]->ones_now(slot) &&
      rx_slot_quiet_frames_[slot] >= 4 && !rx_ports_[port]->oof() && !rx_los_[port] && rx_ports_[port]->in_frame()) {
    // The receive frame that declares a slot defect is closed only after the onset, so judge it then
    early_onsets_.push_back({port, slot, now, tx_sinks_[tx_port]->ones_start[tx_slot], tx_cycle_, false, ""});
  }
}

void Model::judge_early_onsets(int port, double h2_ns) {
  for (auto it = early_onsets_.begin(); it != early_onsets_.end();) {
    if (it->port != port) {
      ++it;
      continue;
    }
    // Excuse onsets from the previous frame's H2 on for a port failure of this frame, whose
    // start the record does not give, and from this frame's H2 on for a slot defect
    const bool slot_raised = (rx_slot_flags_[it->slot] & kDefectFlags) && it->time_ns >= h2_ns;
    const bool port_raised = rx_port_failed_[port] && it->time_ns >= h2_ns - kFrameNs;
    const bool raised = slot_raised || port_raised;
    if (!it->declared && !raised) {
      std::ostringstream text;
      if (it->payload.empty()) {
        unexpected_ais_++;
        text << "transmit slot " << it->slot << " went to all ones at tx cycle " << it->tx_cycle
             << " without a receive defect";
      } else {
        tx_mismatches_++;
        text << it->payload;
      }
      fail(text.str());
    }
    it = early_onsets_.erase(it);
  }
}

void Model::check_actions(double now) {
  if (pending_actions_.empty()) return;
  for (auto& action : pending_actions_) {
    if (action.done || now - action.declared_ns <= action.bound_ns) continue;
    action.done = true;

    // An input that the cross-connect no longer carries shows its AIS nowhere
    if (!action.rdi && !through_carried(action.slot)) continue;
    actions_checked_++;
    actions_late_++;
    std::ostringstream text;
    text << action.name << (action.rdi ? "" : " AIS") << " of port " << action.port;
    if (action.slot >= 0) text << " slot " << action.slot;
    text << " not seen on the transmit side within " << action.bound_ns / kFrameNs << " frames";
    for (int output = 0; output < aoh::kSlots && action.slot >= 0; output++) {
      if (source_of(output) != action.slot || port_of(output) >= config_.ports()) continue;
      const TransmitSink& sink = *tx_sinks_[port_of(output)];
      text << "; output " << output << " all-ones run " << sink.ones_run[output];
      if (sink.ones_active[output])
        text << " from " << std::lround((sink.ones_start[output] - action.declared_ns) / kPeriodNs) << " cycles after";
    }
    fail(text.str());
  }
  pending_actions_.erase(std::remove_if(pending_actions_.begin(), pending_actions_.end(),
                                        [](const PendingAction& action) { return action.done; }),
                         pending_actions_.end());
}

void Model::receive_frame(int port, const FrameRecord& record) {
  PortCounts& counts = counts_[port];
  counts.frames++;
  counts.b1 += record.b1_errors;
  counts.b2 += record.b2_errors;
  counts.rei_l += record.rei_l;
  if (record.oof && !rx_oof_[port]) counts.oof++;
  const double end_ns = rx_time(record.end_cycle);
  const aoh::Std standard = rx_ports_[port]->active().standard[port];

  // A restart of the port's slots starts their acquisition again
  const bool restarted = rx_ports_[port]->restarts() != rx_restarts_[port];
  rx_restarts_[port] = rx_ports_[port]->restarts();

  // Queue the B2 count for the transmit REI-L
  if (record.m1 >= 0) rei_pending_[port].push_back({end_ns - kCyclesAfterM1 * kPeriodNs, record.b2_errors});
  while (rei_pending_[port].size() > 64) rei_pending_[port].pop_front();

  // Log the port defects that changed in this frame
  const struct {
    const char* name;
    bool now;
    bool* last;
  } port_defects[] = {{"LOS", record.los, &rx_los_seen_[port]},
                      {"OOF", record.oof, &rx_oof_[port]},
                      {"LOF", record.lof, &rx_lof_seen_[port]},
                      {"AIS-L", record.ais_l, &rx_ais_l_[port]},
                      {"RDI-L", record.rdi_l, &rx_rdi_l_[port]}};
  for (const auto& defect : port_defects) {
    if (defect.now != *defect.last) defects_.push_back({port, -1, defect.name, defect.now, record.index, end_ns});
    *defect.last = defect.now;
  }
  if (record.ais_l && !rx_port_failed_[port]) declare_port(port, "AIS-L", end_ns - kCyclesAfterK2 * kPeriodNs);
  const uint32_t port_signature = (record.los ? 1 : 0) | (record.oof ? 2 : 0) | (record.lof ? 4 : 0) |
                                  (record.ais_l ? 8 : 0) | (record.rdi_l ? 16 : 0);
  rx_port_stable_[port] = port_signature == rx_port_signature_[port] ? rx_port_stable_[port] + 1 : 0;
  rx_port_signature_[port] = port_signature;
  const bool failed = record.los || record.lof || record.ais_l;
  for (auto it = tx_k2_pending_.begin(); it != tx_k2_pending_.end();) {
    if (it->port != port || it->time_ns > end_ns) {
      ++it;
      continue;
    }
    if (failed && !tx_rdi_reported_[port]) missing_rdi_l(port, it->k2);
    it = tx_k2_pending_.erase(it);
  }
  rx_port_failed_[port] = failed;
  rx_port_failed_frames_[port] = failed ? rx_port_failed_frames_[port] + 1 : 0;

  // Follow the slot defects and the consequent actions they ask for
  const double h2_ns = end_ns - kCyclesAfterH2 * kPeriodNs;
  pm_->frame(port, record, h2_ns);
  const uint16_t ais_flags = path_ais_mask(port, standard);
  std::vector<bool> ais_action(aoh::kSlots, false);
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    const uint16_t flags = record.slot_flags[slot];
    const uint16_t before = rx_slot_flags_[slot];
    counts.b3 += record.b3_errors[slot];
    counts.rei_p += record.rei_p[slot];
    if (flags & kSlotInc) counts.inc++;
    if (flags & kSlotDec) counts.dec++;
    if (flags & kSlotNdf) counts.ndf++;
    if ((flags & kSlotLop) && !(before & kSlotLop)) counts.lop++;
    if (restarted) rx_slot_settled_[slot] = false;
    if (rx_slot_settled_[slot] && (flags & (kSlotInc | kSlotDec | kSlotNdf))) settled_pointer_events_++;
    if (rx_slot_settled_[slot] && (flags & (kSlotLop | kSlotLopC)) && !(before & (kSlotLop | kSlotLopC)))
      settled_lop_++;
    if ((flags & kSlotAis) && !(before & kSlotAis)) counts.ais_p++;

    const uint16_t raised = flags & ~before & ais_flags;
    if (raised) {
      const char* name = (raised & kSlotAis)      ? "AIS-P"
                         : (raised & kSlotLop)    ? "LOP-P"
                         : (raised & kSlotVcAis)  ? "VC-AIS"
                         : (raised & kSlotGroupC) ? "member LOP-C/AIS-C"
                         : (raised & kSlotPlm)    ? "PLM-P"
                         : (raised & kSlotTim)    ? "TIM-P"
                                                  : "UNEQ-P";
      // Label defects arrive with the path record after H4, which may lie in rows 0 to 2 of the next frame
      const bool label = !(raised & (kSlotAis | kSlotLop | kSlotGroupC));
      const double declared_ns = label && record.path_cycle[slot] ? rx_time(record.path_cycle[slot]) : h2_ns;
      defects_.push_back({port, slot, name, true, record.index, declared_ns});
      declare_slot(port, slot, name, declared_ns, true);
    }
    if ((before & ais_flags) && !(flags & ais_flags)) {
      const char* name = (before & kSlotAis)      ? "AIS-P"
                         : (before & kSlotLop)    ? "LOP-P"
                         : (before & kSlotVcAis)  ? "VC-AIS"
                         : (before & kSlotGroupC) ? "member LOP-C/AIS-C"
                         : (before & kSlotPlm)    ? "PLM-P"
                         : (before & kSlotTim)    ? "TIM-P"
                                                  : "UNEQ-P";
      defects_.push_back({port, slot, name, false, record.index, h2_ns});
    }
    const uint16_t member_changes = (flags ^ before) & (kSlotAisC | kSlotLopC);
    if (member_changes & flags & kSlotLopC) defects_.push_back({port, slot, "LOP-C", true, record.index, h2_ns});
    if (member_changes & flags & kSlotAisC) defects_.push_back({port, slot, "AIS-C", true, record.index, h2_ns});
    if (member_changes & before) defects_.push_back({port, slot, (before & kSlotLopC) ? "LOP-C" : "AIS-C", false, record.index, h2_ns});

    const bool expect = failed || (flags & ais_flags);
    ais_action[slot] = expect;
    const bool quiet = !failed && !(flags & kDefectFlags) && record.processed;
    rx_slot_quiet_frames_[slot] = quiet ? rx_slot_quiet_frames_[slot] + 1 : 0;
    rx_expect_frames_[slot] = expect ? rx_expect_frames_[slot] + 1 : 0;
    if (expect || (flags & kDefectFlags)) rx_expect_seen_ns_[slot] = end_ns;
    if (flags & (kSlotNdf | kSlotInc | kSlotDec | kSlotOnes)) rx_pointer_event_ns_[slot] = end_ns;
    if (rx_slot_quiet_frames_[slot] >= 2) rx_slot_armed_[slot] = true;
    if (rx_slot_quiet_frames_[slot] >= 4) rx_slot_settled_[slot] = true;
    const uint32_t signature = (flags & (kSlotAis | kSlotLop | kSlotAisC | kSlotLopC)) | (record.offset[slot] << 16);
    rx_slot_stable_[slot] = signature == rx_slot_signature_[slot] ? rx_slot_stable_[slot] + 1 : 0;
    rx_slot_signature_[slot] = signature;
    rx_slot_flags_[slot] = flags;

    // Check the drop bus of this frame against a steady expectation
    DropTally& tally = drop_tally_[slot];
    if (rx_expect_frames_[slot] == 1 || rx_slot_quiet_frames_[slot] == 1) tally.reported = false;
    // Allow one clear byte per slot in the first whole frame, because a port
    // failure that starts just before the frame boundary reaches the drop bus
    // a few cycles later
    const uint64_t onset_bytes = rx_expect_frames_[slot] == 2 ? 1 : 0;
    if (rx_expect_frames_[slot] >= 2 && tally.clear > onset_bytes && !tally.reported) {
      tally.reported = true;
      drop_ais_missing_++;
      std::ostringstream text;
      text << "drop slot " << slot << " of port " << port << " carried " << tally.clear
           << " bytes without AIS in frame " << record.index << " while the model has an AIS action";
      fail(text.str());
    } else if (rx_slot_quiet_frames_[slot] >= 3 && tally.ais > 0 && !tally.reported) {
      tally.reported = true;
      drop_ais_extra_++;
      std::ostringstream text;
      text << "drop slot " << slot << " of port " << port << " carried " << tally.ais
           << " AIS bytes in frame " << record.index << " without a defect in the model";
      fail(text.str());
    }
    drop_frames_checked_ += (tally.ais + tally.clear) > 0;
    tally.ais = 0;
    tally.clear = 0;
  }
  judge_early_onsets(port, h2_ns);
  sncp_->receive(port, record, ais_action, end_ns - kFrameNs, end_ns, h2_ns);
  path_frame(port, record);
}

void Model::missing_rdi_l(int port, uint8_t k2) {
  tx_rdi_reported_[port] = true;
  tx_rdi_missing_++;
  std::ostringstream text;
  text << "transmit port " << port << " sent K2 0x" << std::hex << int(k2) << std::dec
       << " while the receive port is failed";
  fail(text.str());
}

// Find which open source of a head sent the first bytes of its row, anywhere in
// the receive history of that source
void Model::match_row(int slot) {
  const auto& bytes = sncp_->watched_bytes(slot);
  std::vector<int> matches;
  for (int source : sncp_->watched_sources(slot)) {
    const int port = port_of(source);
    if (port >= static_cast<int>(rx_sinks_.size())) continue;
    ReceiveSink& rx = *rx_sinks_[port];
    const uint64_t end = rx.written[source];
    const uint64_t begin = end > kHistory ? end - kHistory : 0;
    bool found = false;
    for (uint64_t start = begin; start + bytes.size() <= end && !found; start++) {
      bool same = true;
      for (size_t i = 0; i < bytes.size() && same; i++) {
        const uint16_t entry = rx.entry(source, start + i);
        same = entry != kBreak && (entry & 0xFF) == bytes[i];
      }
      found = same;
    }
    if (found) matches.push_back(source);
  }
  sncp_->payload_seen(slot, matches);
}

// Follow the levels and the spacing of the pointer generator, whose spacing acts as 3 below 3
void Model::store_levels(uint32_t offset, uint32_t data) {
  if (offset == AOH_PTRGEN_INC_LEVEL) store_inc_level_ = data & 0x1F;
  if (offset == AOH_PTRGEN_DEC_LEVEL) store_dec_level_ = data & 0x1F;
  if (offset == AOH_PTRGEN_MIN_SPACING) store_spacing_ = std::max<uint64_t>(data & 0xF, 3);
}

void Model::store_decision(int port, int slot) {
  // Run an ideal store for the head with the default levels of the pointer generator.
  // It decides at the block's decision point, from the bytes the block's store holds then.
  // Its fill is taken from the first justification the block sends, because the
  // starting fill depends on the receive and transmit frame phases.
  StoreModel& store = stores_[slot];
  const uint16_t sent = tx_slot_flags_[slot];
  tx_slot_flags_[slot] = 0;
  const bool usable = rx_slot_quiet_frames_[slot] >= 2 && tx_sinks_[port]->synced[slot] && !rx_in_reset_ &&
                     source_of(slot) == slot && !sncp_->changed_recently(slot, tx_cycle_) && !sncp_->local(slot, tx_cycle_);
  if (!usable) {
    if (store.synced && store.frames >= 16) retired_stores_.push_back(store);
    store = StoreModel{};
    return;
  }
  // Count the bytes that were in the store at the block's decision
  const double decision_ns = tx_time(tx_cycle_) - tx_time(kStoreDecisionLead);
  uint64_t written = rx_payload_bytes_[slot];
  for (int late = 0; late < kStoreRing && written > 0; late++) {
    const double stored_ns = rx_time(rx_store_cycle_[slot][(written - 1) % kStoreRing]) + tx_time(kStoreCrossingCycles);
    if (stored_ns <= decision_ns) break;
    written--;
  }
  if (!store.started) {
    store.started = true;
    store.slot = slot;
    store.written = written;
    return;
  }
  const int64_t arrived = static_cast<int64_t>(written - store.written);
  store.written = written;
  if (!store.synced) {
    if (!(sent & (kSlotInc | kSlotDec))) return;
    store.synced = true;
    store.fill = (sent & kSlotDec) ? store_dec_level_ + arrived - 784 : store_inc_level_ + arrived - 782;
    store.since = 1;
  } else {
    store.fill += arrived - 783 - store.last;
    store.dut_inc += (sent & kSlotInc) ? 1 : 0;
    store.dut_dec += (sent & kSlotDec) ? 1 : 0;
    store.frames++;
    store.since++;
  }

  // Decide this frame
  store.last = 0;
  if (store.since > store_spacing_ && store.fill >= store_dec_level_) {
    store.dec++;
    store.since = 0;
    store.last = 1;
  } else if (store.since > store_spacing_ && store.fill <= store_inc_level_) {
    store.inc++;
    store.since = 0;
    store.last = -1;
  }
}

void Model::transmit_frame(int port, const FrameRecord& record) {
  tx_frames_seen_[port]++;
  const double end_ns = tx_time(record.end_cycle);
  const Rules& port_rules = rx_ports_[port]->rules();

  // Check that a steady AIS action keeps every SPE byte of the slot at all ones
  TransmitSink& sink = *tx_sinks_[port];
  const bool long_reset = rx_in_reset_ && tx_time(tx_cycle_) - rx_time(rx_reset_start_) > 2 * kFrameNs;
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    const int source = source_of(slot);
    const bool steady =
        (rx_expect_frames_[source] >= port_rules.ais_bound_frames + 2 && !rx_in_reset_ &&
         !sncp_->changed_recently(slot, tx_cycle_) && !sncp_->local(slot, tx_cycle_)) ||
        long_reset;
    if (!steady) sink.reported[slot] = false;
    if (steady && sink.not_ones[slot] > 0 && !sink.reported[slot] && transmit_running(port)) {
      sink.reported[slot] = true;
      tx_ais_missing_++;
      std::ostringstream text;
      text << "transmit slot " << slot << " carried " << sink.not_ones[slot]
           << " bytes other than all ones while the receive side asks for AIS";
      fail(text.str());
    }
    sink.not_ones[slot] = 0;
  }

  // Check that a failed receive port keeps RDI-L upstream
  const bool lost = (rx_port_failed_[port] && rx_port_failed_frames_[port] >= 2 && !rx_in_reset_) || long_reset;
  if (lost && (record.k2 & 7) != 6 && transmit_running(port) && !tx_rdi_reported_[port]) {
    // A failure may end in the receive frame that is still open, so a port failure is
    // judged only when the next receive record shows it as well
    if (long_reset) {
      missing_rdi_l(port, record.k2);
    } else {
      tx_k2_pending_.push_back({port, record.k2, end_ns - kCyclesAfterK2 * kPeriodNs});
    }
  }
  if (!lost) tx_rdi_reported_[port] = false;
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    if (record.slot_flags[slot] & kSlotInc) tx_inc_++;
    if (record.slot_flags[slot] & kSlotDec) tx_dec_++;

    // A new transmit pointer needs a cause on the receive side of the same slot. A pointer
    // taken after LOP of the transmit interpreter was not announced: an NDF at the end of
    // AIS-P and another at a source change 3 frames later expire its 8-frame window.
    const bool cause = rx_slot_quiet_frames_[slot] < 6 || tx_frames_seen_[port] < 8 || source_of(slot) != slot ||
                       tx_lop_[slot] ||
                       sncp_->changed_recently(slot, tx_cycle_) || sncp_->local(slot, tx_cycle_) ||
                       end_ns - rx_pointer_event_ns_[slot] < 4 * kFrameNs || rx_ports_[port]->ones_now(slot);
    if ((record.slot_flags[slot] & kSlotNdf) && !cause && aoh::head_slot(slot, tx_ports_[port]->active()) == slot) {
      tx_ndf_unexpected_++;
      std::ostringstream text;
      text << "transmit slot " << slot << " announced a new pointer " << record.offset[slot]
           << " with no receive event on the slot";
      fail(text.str());
    }
    tx_slot_flags_[slot] |= record.slot_flags[slot];
    tx_lop_[slot] = record.slot_flags[slot] & kSlotLop;

    // Restart the spacing of the source of a through head that sent NDF, as a justification
    // of the source in this frame would. Its decision for the frame has been made by now.
    const int source = source_of(slot);
    if ((record.slot_flags[slot] & kSlotNdf) && sncp_->through(slot) && source >= 0 && source < aoh::kSlots &&
        stores_[source].synced)
      stores_[source].since = 0;
  }

  // Step the selectors for the frame that starts now
  sncp_->add_frame(port, tx_cycle_);
  sncp_->frame_start(port, tx_cycle_ + 1);
  for (int slot : sncp_->take_resyncs(port)) sink.resync(slot);

  // Check RDI-L upstream and its hold time
  const bool rdi = (record.k2 & 7) == 6;
  if (rdi) {
    for (auto& action : pending_actions_) {
      if (action.done || !action.rdi || action.port != port) continue;
      if (action.declared_ns > end_ns - kCyclesAfterK2 * kPeriodNs) continue;
      action.done = true;
      actions_checked_++;
    }
    tx_rdi_frames_[port]++;
  } else {
    const Rules& rules = rx_ports_[port]->rules();
    if (tx_rdi_frames_[port] > 0 && tx_rdi_frames_[port] < rules.rdi_min_frames && !tx_in_reset_) {
      std::ostringstream text;
      text << "RDI-L of port " << port << " held for " << tx_rdi_frames_[port] << " frames, at least "
           << rules.rdi_min_frames << " needed";
      fail(text.str());
    }
    tx_rdi_frames_[port] = 0;
  }

  check_rei_l(port, record, end_ns - kCyclesAfterM1 * kPeriodNs);

  // Check the regenerated section and line BIPs of the transmit signal
  if (transmit_running(port) && record.processed && tx_frames_seen_[port] > 4) {
    tx_bip_frames_++;
    if (record.b1_checked && record.b1_errors) {
      tx_bip_errors_ += record.b1_errors;
      fail("transmit B1 of port " + std::to_string(port) + " has " + std::to_string(record.b1_errors) + " violations");
    }
    if (record.b2_checked && record.b2_errors) {
      tx_bip_errors_ += record.b2_errors;
      fail("transmit B2 of port " + std::to_string(port) + " has " + std::to_string(record.b2_errors) + " violations");
    }
    for (int p = 0; p < config_.sts_per_port(); p++) {
      const int slot = aoh::position_slot(port, p, config_.mode);
      const int errors = record.b3_errors[slot];
      tx_b3_[port] += errors;

      // Keep the first transmit B3 violations with the pointer history of their slot
      if (errors == 0 || tx_b3_notes_.size() >= 8) continue;
      const auto& history = tx_ports_[port]->history();
      std::ostringstream text;
      text << "transmit B3 of slot " << slot << " in frame " << record.index << ": " << errors
           << " violations, pointers";
      const size_t first = history.size() > 4 ? history.size() - 4 : 0;
      for (size_t i = first; i < history.size(); i++) {
        const uint16_t flags = history[i].slot_flags[slot];
        text << " " << history[i].offset[slot] << ((flags & kSlotInc) ? "+" : "") << ((flags & kSlotDec) ? "-" : "")
             << ((flags & kSlotNdf) ? "n" : "") << ((flags & kAisFlags) ? "a" : "");
      }
      tx_b3_notes_.push_back(text.str());
    }
  }
}

void Model::check_rei_l(int port, const FrameRecord& record, double inserted_ns) {
  if (record.m1 < 0 || tx_frames_seen_[port] < 3) return;
  if (rx_reset_end_ && rx_cycle_ - rx_reset_end_ < 2u * aoh::kCyclesPerFrame) return;
  if (tx_reset_end_ && tx_cycle_ - tx_reset_end_ < 2u * aoh::kCyclesPerFrame) return;
  if (!rx_ports_[port]->in_frame()) {
    rei_pending_[port].clear();
    return;
  }
  const bool wide = config_.sts_per_port() == 768;
  const bool m0 = wide || tx_m0_en_[port];
  if (m0 && record.m0 < 0) return;
  const int64_t seen = m0 ? (record.m0 << 8 | record.m1) : record.m1;
  const int64_t limit = wide ? 6144 : m0 ? 1536 : 255;
  if (wide && seen > 6144) return;

  // Split the queue into counts that must be in this insertion and counts that may be
  auto& queue = rei_pending_[port];
  int64_t required = 0;
  size_t must = 0;
  while (must < queue.size() && queue[must].time_ns < inserted_ns - kReiWindowNs) required += queue[must++].value;
  size_t may = must;
  while (may < queue.size() && queue[may].time_ns <= inserted_ns + kReiWindowNs) may++;

  int64_t sum = required;
  size_t take = must;
  bool matched = std::min(sum, limit) == seen;
  for (size_t i = must; i < may; i++) {
    sum += queue[i].value;
    if (std::min(sum, limit) == seen) {
      matched = true;
      take = i + 1;
    }
  }
  rei_checked_++;
  if (!matched) {
    rei_mismatches_++;
    std::ostringstream text;
    text << "REI-L of port " << port << " at tx cycle " << tx_cycle_ << ": seen " << seen << ", expected "
         << std::min(required, limit) << " plus up to " << (may - must) << " receive frames";
    fail(text.str());
  }
  queue.erase(queue.begin(), queue.begin() + static_cast<long>(take));
}

// A path record sends the B3 count of its own SPE, which starts at 0 with the J1 mark
void Model::rei_p_record(int slot, double time_ns) {
  if (rei_p_spe_[slot]) rei_p_pending_[slot].push_back({time_ns, rei_p_spe_[slot]});
  rei_p_spe_[slot] = 0;
  while (rei_p_pending_[slot].size() > 64) rei_p_pending_[slot].pop_front();
}

// The G1 of an add head carries the slot's REI-P sum since the last take, clipped to 8
void Model::transmit_rei_p(int slot, int seen, double now, bool judged) {
  auto& queue = rei_p_pending_[slot];
  if (rx_reset_end_ && rx_cycle_ - rx_reset_end_ < 2u * aoh::kCyclesPerFrame) judged = false;
  if (tx_reset_end_ && tx_cycle_ - tx_reset_end_ < 2u * aoh::kCyclesPerFrame) judged = false;

  // Split the queue into counts that must be in this take and counts that may be
  int64_t required = 0;
  size_t must = 0;
  while (must < queue.size() && queue[must].time_ns < now - kReiWindowNs) required += queue[must++].value;
  size_t may = must;
  while (may < queue.size() && queue[may].time_ns <= now + kReiWindowNs) may++;
  if (!judged) {
    queue.erase(queue.begin(), queue.begin() + static_cast<long>(may));
    return;
  }

  int64_t sum = required;
  size_t take = must;
  bool matched = std::min<int64_t>(sum, 8) == seen;
  for (size_t i = must; i < may; i++) {
    sum += queue[i].value;
    if (std::min<int64_t>(sum, 8) == seen) {
      matched = true;
      take = i + 1;
    }
  }
  rei_p_checked_++;
  if (!matched) {
    rei_p_mismatches_++;
    take = may;
    std::ostringstream text;
    text << "transmit REI-P of add slot " << slot << " at tx cycle " << tx_cycle_ << ": seen " << seen << ", expected "
         << std::min<int64_t>(required, 8) << " plus up to " << (may - must) << " path records";
    fail(text.str());
  }
  queue.erase(queue.begin(), queue.begin() + static_cast<long>(take));
}

// A strobe that is high when the transmit reset ends has no rising edge. An edge within the
// slack of the release or of the read may or may not be counted.
void Model::pm_seconds_read(uint32_t value, double time_ns) {
  constexpr double kSlackNs = 100.0;
  uint32_t low = 0;
  uint32_t high = 0;
  for (double edge : pm_seconds_edges_) {
    if (edge > pm_seconds_release_ns_ + kSlackNs && edge < time_ns - kSlackNs) low++;
    if (edge < time_ns + kSlackNs) high++;
  }
  pm_seconds_checked_++;
  if (value < low || value > high) {
    std::ostringstream text;
    text << "PM_SECONDS read " << value << " at tx cycle " << tx_cycle_ << ", expected " << low;
    if (high != low) text << " to " << high;
    text << " rising edges of pm_strobe since the transmit reset";
    fail(text.str());
  }
}

void Model::finish() {
  if (finished_) return;
  finished_ = true;
  pm_->finish();
  sncp_->judge_state_reads(rx_time(rx_cycle_));
  sncp_->flush();
  sncp_->check_snapshot_bracket();
  check_actions(tx_time(tx_cycle_));

  // Through paths keep their B3, so the transmit side sees the receive B3 errors again
  if (config_.events.empty()) {
    for (int port = 0; port < config_.ports(); port++) {
      const double per_frame = counts_[port].frames ? double(counts_[port].b3) / counts_[port].frames : 0.0;
      const double slack = config_.ber > 0.0 ? 16.0 + 6.0 * per_frame : 0.0;
      const double difference = std::fabs(double(tx_b3_[port]) - double(counts_[port].b3));
      if (tx_frames_seen_[port] > 8 && difference > slack) {
        std::ostringstream text;
        text << "transmit B3 of port " << port << " counts " << tx_b3_[port] << " violations, receive "
             << counts_[port].b3 << " (allowed difference " << slack << ")";
        fail(text.str());
      }
    }
  }

  // Compare the justifications of every tracked head with the ideal store
  for (int slot = 0; slot < aoh::kSlots; slot++) {
    if (stores_[slot].synced && stores_[slot].frames >= 16) retired_stores_.push_back(stores_[slot]);
  }
  for (const StoreModel& store : retired_stores_) {
    const int slot = store.slot;
    stores_checked_++;
    model_justifications_ += store.inc + store.dec;
    dut_justifications_ += store.dut_inc + store.dut_dec;
    const int64_t model_net = static_cast<int64_t>(store.dec) - static_cast<int64_t>(store.inc);
    const int64_t dut_net = static_cast<int64_t>(store.dut_dec) - static_cast<int64_t>(store.dut_inc);
    if (std::llabs(model_net - dut_net) > 1) {
      std::ostringstream text;
      text << "slot " << slot << " sent " << store.dut_inc << " increments and " << store.dut_dec
           << " decrements over " << store.frames << " frames, the ideal store " << store.inc << " and " << store.dec;
      fail(text.str());
    }
  }
}

// Offsets reached by the declarations of an AIS sweep, as ranges of cycles before the transmit H1
void Model::sweep_report(std::ostream& out) {
  if (sweep_first_ < 0) return;
  const int width = sweep_last_ - sweep_first_ + 1;
  std::vector<int> reached(width, 0);
  int ones_from = -1, second_to = -1;
  for (const H1Gap& gap : h1_gaps_) {
    if (gap.cycles < sweep_first_ || gap.cycles > sweep_last_) continue;
    reached[gap.cycles - sweep_first_]++;
    if (gap.ones && (ones_from < 0 || gap.cycles < ones_from)) ones_from = gap.cycles;
    if (!gap.ones) second_to = std::max(second_to, gap.cycles);
  }
  const auto ranges = [&](bool want) {
    std::ostringstream text;
    for (int k = 0; k < width;) {
      if ((reached[k] > 0) != want) {
        k++;
        continue;
      }
      int end = k;
      while (end + 1 < width && (reached[end + 1] > 0) == want) end++;
      text << " " << sweep_first_ + k;
      if (end > k) text << "-" << sweep_first_ + end;
      k = end + 1;
    }
    return text.str();
  };
  const int count = static_cast<int>(std::count_if(reached.begin(), reached.end(), [](int n) { return n > 0; }));
  out << "model: AIS sweep reached " << count << " of " << width << " offsets (" << sweep_first_ << " to "
      << sweep_last_ << " cycles before the transmit H1):" << ranges(true) << std::endl;
  out << "model: AIS sweep, all-ones H1H2 at the first H1 from " << ones_from << " cycles up, at the second H1 only up to "
      << second_to << " cycles" << std::endl;
  for (int port = 0; port < config_.ports(); port++) {
    int lowest = -1, highest = -1, declarations = 0;
    for (const H1Gap& gap : h1_gaps_) {
      if (gap.port != port) continue;
      declarations++;
      if (lowest < 0 || gap.cycles < lowest) lowest = gap.cycles;
      highest = std::max(highest, gap.cycles);
    }
    out << "model: AIS sweep, input port " << port << ": " << declarations << " declarations from " << lowest << " to "
        << highest << " cycles before the transmit H1" << std::endl;
  }
  if (count < width) fail("AIS sweep missed the offsets" + ranges(false));
}

void Model::report(std::ostream& out) {
  finish();
  sncp_->report(out);
  pm_->report(out);
  out << "model: rx " << rx_cycle_ << " cycles, tx " << tx_cycle_ << " cycles, " << config_reads_checked_
      << " configuration reads checked" << std::endl;
  out << std::setw(5) << "port" << std::setw(7) << "frames" << std::setw(6) << "OOF" << std::setw(6) << "LOF"
      << std::setw(8) << "B1" << std::setw(10) << "B2" << std::setw(10) << "B3" << std::setw(10) << "REI-L"
      << std::setw(10) << "REI-P" << std::setw(6) << "inc" << std::setw(6) << "dec" << std::setw(6) << "NDF"
      << std::setw(6) << "LOP" << std::setw(6) << "AIS-P" << std::endl;
  for (int port = 0; port < config_.ports(); port++) {
    const PortCounts& c = counts_[port];
    out << std::setw(5) << port << std::setw(7) << c.frames << std::setw(6) << rx_ports_[port]->oof_events()
        << std::setw(6) << (rx_ports_[port]->lof() ? "yes" : "no") << std::setw(8) << c.b1 << std::setw(10) << c.b2
        << std::setw(10) << c.b3 << std::setw(10) << c.rei_l << std::setw(10) << c.rei_p << std::setw(6) << c.inc
        << std::setw(6) << c.dec << std::setw(6) << c.ndf << std::setw(6) << c.lop << std::setw(6) << c.ais_p
        << std::endl;
  }
  path_report(out);
  out << "model: defects " << defects_.size() << ", consequent actions checked " << actions_checked_ << ", late "
      << actions_late_ << ", worst " << std::fixed << std::setprecision(2) << worst_action_frames_ << " frames"
      << std::endl;
  // Show the port of a scenario frame by frame, one line per change
  if (!config_.scenario.empty() && config_.port < config_.ports()) {
    std::string last;
    for (const auto& record : rx_ports_[config_.port]->history()) {
      std::ostringstream line;
      line << (record.los ? " LOS" : "") << (record.oof ? " OOF" : "") << (record.lof ? " LOF" : "")
           << (record.ais_l ? " AIS-L" : "") << (record.rdi_l ? " RDI-L" : "") << " K1K2 " << std::hex
           << std::setfill('0') << std::setw(2) << int(record.k1) << std::setw(2) << int(record.k2) << std::dec
           << std::setfill(' ') << " B1 " << record.b1_errors << " B2 "
           << record.b2_errors << " REI-L " << record.rei_l;
      if (config_.slot >= 0) {
        const uint16_t flags = record.slot_flags[config_.slot];
        line << " slot " << config_.slot << " ptr " << record.offset[config_.slot]
             << ((flags & kSlotAis) ? " AIS-P" : "") << ((flags & kSlotLop) ? " LOP-P" : "")
             << ((flags & kSlotAisC) ? " AIS-C" : "") << ((flags & kSlotLopC) ? " LOP-C" : "")
             << ((flags & kSlotInc) ? " inc" : "") << ((flags & kSlotDec) ? " dec" : "")
             << ((flags & kSlotNdf) ? " NDF" : "") << ((flags & kSlotGroupC) ? " GROUP-C" : "")
             << ((flags & kSlotUneq) ? " UNEQ-P" : "")
             << ((flags & kSlotVcAis) ? " VC-AIS" : "") << ((flags & kSlotPdi) ? " PDI-P" : "")
             << ((flags & kSlotRdiP) ? " RDI-P" : "") << ((flags & kSlotLom) ? " LOM" : "") << " ERDI "
             << int(record.erdi[config_.slot]) << " B3 " << record.b3_errors[config_.slot] << " REI-P "
             << int(record.rei_p[config_.slot]);
      }
      if (line.str() == last) continue;
      last = line.str();
      out << "model: frame " << std::setw(4) << record.index << last << std::endl;
    }
  }

  int listed = 0;
  for (const auto& event : defects_) {
    const bool chosen = event.slot < 0 || event.slot == config_.slot;
    if (!chosen && listed >= 16) continue;
    if (listed++ >= 80) break;
    out << "model: port " << event.port;
    if (event.slot >= 0) out << " slot " << event.slot;
    out << " " << event.name << (event.raised ? " raised" : " cleared") << " in frame " << event.frame << std::endl;
  }
  out << "model: drop bytes checked " << drop_bytes_checked_ << ", mismatches " << drop_mismatches_
      << "; drop AIS frames checked " << drop_frames_checked_ << ", missing " << drop_ais_missing_ << ", extra "
      << drop_ais_extra_ << std::endl;
  out << "model: counter reads checked " << counts_checked_ << ", wrong " << counts_wrong_ << " (B1 "
      << counts_wrong_kind_[0] << ", B2 " << counts_wrong_kind_[1] << ", REI-L " << counts_wrong_kind_[2] << ", B3 "
      << counts_wrong_kind_[3] << ", REI-P " << counts_wrong_kind_[4] << ", PJE+ " << counts_wrong_kind_[5]
      << ", PJE- " << counts_wrong_kind_[6] << "); status reads checked " << status_checked_ << std::endl;
  out << "model: transmit bytes checked " << tx_bytes_checked_ << ", mismatches " << tx_mismatches_
      << ", unexpected AIS " << unexpected_ais_ << ", missing AIS " << tx_ais_missing_ << ", new pointers without cause "
      << tx_ndf_unexpected_ << ", missing RDI-L "
      << tx_rdi_missing_ << std::endl;
  out << "model: transmit BIP frames checked " << tx_bip_frames_ << ", B1/B2 violations " << tx_bip_errors_
      << ", B3 violations";
  for (int port = 0; port < config_.ports(); port++) out << " " << tx_b3_[port];
  out << std::endl;
  for (const auto& note : tx_b3_notes_) out << "model: " << note << std::endl;
  int near = 0;
  for (const H1Gap& gap : h1_gaps_) near += gap.cycles < 400;
  out << "model: slot AIS declarations before a transmit H1 " << h1_gaps_.size() << ", within 400 cycles " << near;
  if (!h1_gaps_.empty()) {
    out << ", gaps in cycles";
    for (size_t i = 0; i < h1_gaps_.size() && i < 64; i++) out << " " << h1_gaps_[i].cycles;
  }
  out << "; all-ones H1H2 checked " << h1_checked_ << ", missing " << h1_missing_ << "; first all-ones byte "
      << std::setprecision(3) << worst_onset_ns_ / 1000.0 << " us after declaration at worst" << std::endl;
  sweep_report(out);
  out << "model: REI-L frames checked " << rei_checked_ << ", mismatches " << rei_mismatches_ << std::endl;
  out << "model: PM_SECONDS reads checked " << pm_seconds_checked_ << std::endl;
  out << "model: transmit REI-P of add heads checked " << rei_p_checked_ << ", mismatches " << rei_p_mismatches_
      << std::endl;
  out << "model: transmit justifications inc " << tx_inc_ << " dec " << tx_dec_ << "; " << stores_checked_
      << " heads tracked, " << dut_justifications_ << " sent against " << model_justifications_
      << " from the ideal store" << std::endl;
  out << "model: AXI answers checked " << axi_checked_ << std::endl;
  uint64_t oof_events = 0;
  for (int port = 0; port < config_.ports(); port++) oof_events += counts_[port].oof;
  out << "model: target 1 (model side): " << oof_events << " OOF events, " << settled_lop_ << " LOP after acquisition, "
      << settled_pointer_events_ << " pointer events after acquisition" << std::endl;
  vt_->report(out);
  out << "model: " << failures_ << " failures" << std::endl;
}

}  // namespace aoh_model
