// Transaction-level reference model and checkers
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <ostream>
#include <string>
#include <vector>

#include "aoh_pm.h"
#include "aoh_port.h"
#include "aoh_sncp.h"
#include "aoh_vt.h"
#include "stim.h"

namespace aoh_model {

// Expected totals of one port over the run
struct PortCounts {
  uint64_t frames = 0;
  uint64_t b1 = 0;
  uint64_t b2 = 0;
  uint64_t b3 = 0;
  uint64_t rei_l = 0;
  uint64_t rei_p = 0;
  uint64_t inc = 0;
  uint64_t dec = 0;
  uint64_t ndf = 0;
  uint64_t oof = 0;
  uint64_t lop = 0;
  uint64_t ais_p = 0;
};

// One defect declaration or clearing seen by the model
struct DefectEvent {
  int port = 0;
  int slot = -1;
  std::string name;
  bool raised = false;
  int64_t frame = 0;
  double time_ns = 0.0;
};

class Model {
 public:
  explicit Model(const aoh::RunConfig& config);
  ~Model();

  // Receive clock
  void rx_word(const uint8_t data[16], uint8_t los_mask);
  void drop_word(const uint8_t data[16], uint16_t spe, uint16_t j1, uint16_t ais, const uint32_t tag[4]);
  void drop_v5(uint16_t v5) { drop_v5_ = v5; }
  void rx_reset(bool asserted);
  void dcc_rx(int port, bool line, uint8_t byte);
  void pm_strobe(uint64_t rx_cycle);

  // Transmit clock
  void tx_word(const uint8_t data[16]);
  void add_word(const uint8_t data[16], uint16_t req_spe, uint16_t req_j1, uint32_t tag);
  void tx_reset(bool asserted);
  void dcc_tx(int port, bool line, uint8_t byte);
  void axi(bool write, uint32_t addr, uint32_t data, int resp, uint64_t tx_cycle);
  void irq(bool level, uint64_t tx_cycle);

  // Results
  void report(std::ostream& out);
  uint64_t failures() const { return failures_ + sncp_->failures() + vt_->failures() + pm_->failures(); }
  int source_head(int slot) const { return sncp_->source_head(slot); }
  const PortCounts& counts(int port) const { return counts_[port]; }
  const std::vector<DefectEvent>& defects() const { return defects_; }
  const std::vector<FrameRecord>& rx_history(int port) const;
  const std::vector<FrameRecord>& tx_history(int port) const;

  struct ReceiveSink;
  struct TransmitSink;

 private:
  friend struct ReceiveSink;
  friend struct TransmitSink;

  void fail(const std::string& what);
  void receive_frame(int port, const FrameRecord& record);
  void transmit_frame(int port, const FrameRecord& record);
  void check_rei_l(int port, const FrameRecord& record, double inserted_ns);
  void missing_rdi_l(int port, uint8_t k2);
  void declare_port(int port, const std::string& name, double time_ns);
  void declare_slot(int port, int slot, const std::string& name, double time_ns, bool watch_h1 = false);
  void ais_onset(int port, int slot);
  void transmit_pointer(int port, int slot, uint16_t word);
  void judge_early_onsets(int port, double h2_ns);
  void transmit_h1(int port, int slot, double h1_ns, uint16_t word, bool late);
  void sweep_report(std::ostream& out);
  void check_actions(double now);
  void store_levels(uint32_t offset, uint32_t data);
  void store_decision(int port, int slot);
  void configuration_write(uint32_t offset, uint32_t data);
  void add_count(int port, int slot, CountKind kind, int value);
  void counter_read(uint32_t addr, uint32_t value, double now);
  void status_read(uint32_t region, uint32_t offset, uint32_t value);
  bool transmit_running(int port) const;
  bool store_underflow(int port) const;
  bool may_send_ones(int input) const;
  void match_row(int slot);
  bool ais_excused(int port, int slot) const;
  void finish();

  // Path label, trace, G1 and LOM checks
  struct PathState {
    double time_ns;
    uint16_t flags;
    int erdi;
    bool failed;
  };
  struct PathRead {
    uint32_t region;
    int slot;
    uint32_t value;
    double time_ns;
    double cleared_ns;
  };
  struct PathAction {
    bool ais;
    int code;
  };
  struct G1Sent {
    int port;
    int slot;
    int code;
    int previous;
    double held_ns;
    double time_ns;
  };
  void path_access(bool write, uint32_t region, uint32_t offset, uint32_t data, double now);
  void path_frame(int port, const FrameRecord& record);
  void path_judge(const PathRead& read);
  void path_judge_due(bool all);
  void transmit_g1(int port, int slot, uint8_t value);
  void transmit_g1_judge(const G1Sent& sent);
  bool trace_status_matches(int port, const PathRead& read, std::ostream& want) const;
  void trace_read(int slot, int first, uint32_t value, double now);
  void path_report(std::ostream& out);
  uint16_t path_ais_mask(int port, aoh::Std standard) const;
  PathAction path_action(int port, uint16_t flags, bool failed) const;
  bool through_carried(int input) const;
  std::vector<PathState> path_history_[aoh::kSlots];
  std::vector<PathRead> path_reads_;
  std::vector<G1Sent> tx_g1_pending_;
  uint32_t ca_enable_ = 0xF00F;
  double event_clear_ns_[aoh::kSlots] = {};
  int tx_g1_code_[aoh::kSlots] = {};
  double tx_g1_since_ns_[aoh::kSlots] = {};
  double tx_g1_local_ns_[aoh::kSlots] = {};
  uint64_t path_reads_checked_ = 0;
  uint64_t path_reads_wrong_ = 0;
  uint64_t tx_g1_checked_ = 0;
  uint64_t trace_bytes_checked_ = 0;
  uint64_t trace_bytes_wrong_ = 0;
  uint64_t tx_g1_wrong_ = 0;
  double rx_time(uint64_t cycle) const;
  double tx_time(uint64_t cycle) const;
  bool rx_region(uint32_t addr) const;
  void configuration_read(uint32_t addr, uint32_t value);
  std::map<uint32_t, uint32_t> written_;
  int has_lo_ = -1;
  uint64_t config_reads_checked_ = 0;

  const aoh::RunConfig& config_;
  aoh::RunConfig defaults_;
  aoh::RunConfig rx_pending_;
  aoh::RunConfig tx_pending_;
  std::array<bool, aoh::kPorts> rx_marked_{};
  std::array<bool, aoh::kPorts> tx_marked_{};
  bool config_hold_ = false;

  // Software-visible counters: model totals over time and the reads seen
  struct CounterLine {
    std::vector<std::pair<double, uint64_t>> events;
    uint64_t reads = 0;
    uint64_t read_total = 0;
    double last_read_ns = 0.0;
    uint64_t at(double time_ns) const;
  };
  std::vector<CounterLine> counters_[kCountKinds];
  uint64_t counts_checked_ = 0;
  uint64_t counts_wrong_ = 0;
  uint64_t counts_wrong_kind_[kCountKinds] = {};
  std::vector<std::unique_ptr<ReceiveSink>> rx_sinks_;
  std::vector<std::unique_ptr<TransmitSink>> tx_sinks_;
  std::vector<std::unique_ptr<PortModel>> rx_ports_;
  std::vector<std::unique_ptr<PortModel>> tx_ports_;
  PortCounts counts_[aoh::kPorts];
  std::vector<DefectEvent> defects_;

  uint64_t rx_cycle_ = 0;
  uint64_t tx_cycle_ = 0;
  bool rx_in_reset_ = false;
  bool tx_in_reset_ = false;
  uint64_t rx_reset_start_ = 0;
  uint64_t rx_reset_end_ = 0;
  uint64_t tx_reset_end_ = 0;
  uint64_t failures_ = 0;
  uint64_t messages_ = 0;
  bool finished_ = false;

  // Payload checks
  uint64_t drop_bytes_checked_ = 0;
  uint64_t drop_mismatches_ = 0;
  uint64_t tx_bytes_checked_ = 0;
  uint64_t tx_mismatches_ = 0;
  uint64_t tx_ais_onsets_ = 0;

  // REI-L pairing between receive B2 counts and transmit M1
  struct PendingCount {
    double time_ns;
    int64_t value;
  };
  std::deque<PendingCount> rei_pending_[aoh::kPorts];
  uint64_t rei_checked_ = 0;
  uint64_t rei_mismatches_ = 0;
  std::array<bool, aoh::kPorts> tx_m0_en_{};

  // REI-P pairing between the B3 counts of path records and the G1 of add heads
  void rei_p_record(int slot, double time_ns);
  void transmit_rei_p(int slot, int seen, double now, bool judged);
  std::vector<std::deque<PendingCount>> rei_p_pending_{static_cast<size_t>(aoh::kSlots)};
  std::vector<int> rei_p_spe_ = std::vector<int>(aoh::kSlots, 0);
  uint64_t rei_p_checked_ = 0;
  uint64_t rei_p_mismatches_ = 0;

  // Rising edges of pm_strobe that PM_SECONDS counts since the transmit reset
  void pm_seconds_read(uint32_t value, double time_ns);
  std::vector<double> pm_seconds_edges_;
  double pm_seconds_release_ns_ = 0.0;
  uint64_t pm_seconds_checked_ = 0;

  // Consequent action bounds
  struct PendingAction {
    int port;
    int slot;
    std::string name;
    double declared_ns;
    double bound_ns;
    bool done;
    bool rdi;
  };
  std::vector<PendingAction> pending_actions_;
  uint64_t actions_checked_ = 0;
  uint64_t actions_late_ = 0;
  double worst_action_frames_ = 0.0;
  uint64_t unexpected_ais_ = 0;

  // Transmit AIS onsets that wait for the receive frame record of their slot
  struct EarlyOnset {
    int port;
    int slot;
    double time_ns;
    double first_ns;
    uint64_t tx_cycle;
    bool declared;
    std::string payload;
  };
  std::vector<EarlyOnset> early_onsets_;

  // AIS declarations of an input waiting for the next H1 of each output head that carries it
  struct H1Watch {
    double declared_ns;
    int frames;
    int input;
  };
  struct H1Gap {
    int cycles;
    bool ones;
    int port;
  };
  std::vector<H1Watch> h1_watch_[aoh::kSlots];
  double last_h1_ns_[aoh::kSlots] = {};
  uint16_t last_h1_word_[aoh::kSlots] = {};
  int last_h1_source_[aoh::kSlots] = {};
  std::vector<H1Gap> h1_gaps_;
  int sweep_first_ = -1;
  int sweep_last_ = -1;
  uint64_t h1_checked_ = 0;
  uint64_t h1_missing_ = 0;
  double worst_onset_ns_ = 0.0;

  // Receive state seen at frame ends
  std::vector<uint16_t> rx_slot_flags_;
  std::vector<int> rx_slot_quiet_frames_;
  bool rx_slot_armed_[aoh::kSlots] = {};
  bool rx_los_[aoh::kPorts] = {};
  double rx_los_start_ns_[aoh::kPorts] = {};
  double rx_los_end_ns_[aoh::kPorts] = {};
  bool rx_lof_[aoh::kPorts] = {};
  bool rx_ais_l_[aoh::kPorts] = {};
  bool rx_los_seen_[aoh::kPorts] = {};
  bool rx_oof_[aoh::kPorts] = {};
  bool rx_lof_seen_[aoh::kPorts] = {};
  bool rx_rdi_l_[aoh::kPorts] = {};
  bool rx_port_failed_[aoh::kPorts] = {};
  uint64_t rx_port_failed_frames_[aoh::kPorts] = {};
  bool tx_rdi_reported_[aoh::kPorts] = {};

  // Transmit K2 without RDI-L, judged at the close of the receive frame that holds it
  struct PendingK2 {
    int port;
    uint8_t k2;
    double time_ns;
  };
  std::vector<PendingK2> tx_k2_pending_;
  uint64_t tx_ais_missing_ = 0;
  uint64_t tx_ndf_unexpected_ = 0;
  uint64_t tx_bip_frames_ = 0;
  uint64_t tx_bip_errors_ = 0;
  uint64_t tx_b3_[aoh::kPorts] = {};
  std::vector<std::string> tx_b3_notes_;
  uint64_t tx_rdi_missing_ = 0;
  int rx_expect_frames_[aoh::kSlots] = {};
  bool rx_slot_settled_[aoh::kSlots] = {};
  uint64_t rx_restarts_[aoh::kPorts] = {};
  uint32_t rx_slot_signature_[aoh::kSlots] = {};
  int rx_slot_stable_[aoh::kSlots] = {};
  uint32_t rx_port_signature_[aoh::kPorts] = {};
  int rx_port_stable_[aoh::kPorts] = {};
  uint64_t status_checked_ = 0;
  int rx_ones_run_[aoh::kSlots] = {};
  double rx_ones_seen_ns_[aoh::kSlots] = {};
  double rx_expect_seen_ns_[aoh::kSlots] = {};
  double rx_pointer_event_ns_[aoh::kSlots] = {};
  uint64_t settled_pointer_events_ = 0;
  uint64_t settled_lop_ = 0;

  // Drop bus AIS per slot over the current receive frame
  struct DropTally {
    uint64_t ais = 0;
    uint64_t clear = 0;
    bool reported = false;
  };
  DropTally drop_tally_[aoh::kSlots];
  uint64_t drop_frames_checked_ = 0;
  uint64_t drop_ais_missing_ = 0;
  uint64_t drop_ais_extra_ = 0;
  int tx_rdi_frames_[aoh::kPorts] = {};

  // Ideal elastic store of each head on the transmit side
  struct StoreModel {
    int slot = 0;
    bool started = false;
    bool synced = false;
    uint64_t written = 0;
    int64_t fill = 0;
    int last = 0;
    uint64_t frames = 0;
    uint64_t since = 99;
    uint64_t inc = 0;
    uint64_t dec = 0;
    uint64_t dut_inc = 0;
    uint64_t dut_dec = 0;
  };
  StoreModel stores_[aoh::kSlots];
  int64_t store_inc_level_ = 5;
  int64_t store_dec_level_ = 11;
  uint64_t store_spacing_ = 3;
  std::vector<StoreModel> retired_stores_;
  uint16_t tx_slot_flags_[aoh::kSlots] = {};
  bool tx_lop_[aoh::kSlots] = {};
  uint64_t stores_checked_ = 0;
  uint64_t model_justifications_ = 0;
  uint64_t dut_justifications_ = 0;

  // Justifications on the transmit side
  uint64_t tx_inc_ = 0;
  uint64_t tx_dec_ = 0;
  uint64_t rx_payload_bytes_[aoh::kSlots] = {};
  static constexpr int kStoreRing = 8;
  uint64_t rx_store_cycle_[aoh::kSlots][kStoreRing] = {};
  uint64_t tx_frames_seen_[aoh::kPorts] = {};

  // AXI
  uint64_t axi_checked_ = 0;

  // Cross-connect sources of the transmit slots
  std::unique_ptr<SncpModel> sncp_;

  // Path counters, alerts and seconds of the performance monitor
  std::unique_ptr<PmModel> pm_;

  // Low-order lane
  std::unique_ptr<VtModel> vt_;
  uint16_t drop_v5_ = 0;
  int source_of(int slot) const { return sncp_->source(slot); }
  int port_of(int slot) const { return aoh::lane_port(slot % 16, config_.mode); }
};

}  // namespace aoh_model
