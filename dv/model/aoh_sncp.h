// Cross-connect map and SNCP selectors
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <ostream>
#include <string>
#include <vector>

#include "aoh_port.h"
#include "stim.h"

namespace aoh_model {

enum class Condition : uint8_t { ok = 0, sd = 1, sf = 2 };

class SncpModel {
 public:
  explicit SncpModel(const aoh::RunConfig& config);

  // Receive side: conditions of every input slot, with the span in which the
  // block may have declared them
  void receive(int port, const FrameRecord& record, const std::vector<bool>& ais_action, double frame_start_ns,
               double end_ns, double h2_ns);
  void bermon_write(uint32_t offset, uint32_t data);
  void path_record(int head, int b3_errors, double time_ns);
  void pointer_state(int head, bool failed, double time_ns);
  void pm_edge(double time_ns);
  void pm_reset(double time_ns);
  void state_read(uint32_t offset, uint32_t value, double time_ns);
  void judge_state_reads(double end_ns);

  // Transmit side: line frame and row starts, H1 of every head and the payload of
  // rows whose source is open
  void frame_start(int port, uint64_t tx_cycle);
  bool tick(uint64_t tx_cycle);
  void head_pointer(int slot, int column, uint8_t value, uint64_t tx_cycle);
  bool watch(int slot, uint8_t byte, uint64_t tx_cycle);
  const std::vector<uint8_t>& watched_bytes(int slot) const { return watches_[slot].bytes; }
  const std::vector<int>& watched_sources(int slot) const { return watches_[slot].sources; }
  void payload_seen(int slot, const std::vector<int>& matches);
  std::vector<int> take_resyncs(int port);
  void axi(bool write, uint32_t offset, uint32_t data, int resp, uint64_t tx_cycle);
  void flush();

  // Add groups: slot modes of the transmit overhead unit and the add requests
  void txoh_write(uint32_t offset, uint32_t data, uint64_t tx_cycle);
  void add_request(uint16_t spe, uint32_t tag);
  void add_frame(int port, uint64_t tx_cycle);
  bool local(int slot, uint64_t tx_cycle) const;
  bool adding(int slot, uint64_t tx_cycle) const;
  bool through(int slot) const;

  // Source of an output slot in the current transmit frame
  int source(int slot) const;
  int source_head(int slot) const;
  bool carried(int input) const;
  bool changed_recently(int slot, uint64_t tx_cycle) const;

  void report(std::ostream& out) const;
  uint64_t failures() const { return failures_; }

  // Fail unless the declarations of some input round fall on both sides of a snapshot
  // within this many cycles
  void expect_snapshot_bracket(int cycles) { bracket_cycles_ = cycles; }
  void check_snapshot_bracket();

  // Whether an input slot may be sending all ones, or a new pointer of its own, on the line now
  std::function<bool(int input)> may_send_ones;
  std::function<bool(int input)> may_send_ndf;

 private:
  struct Entry {
    int working = 0;
    int protect = 0;
    int mode = 0;
    bool operator==(const Entry& other) const {
      return working == other.working && protect == other.protect && mode == other.mode;
    }
  };

  struct Selector {
    bool protect = false;
    int timer = 0;
    int kind = 0;
    uint32_t switches = 0;
    bool operator==(const Selector& other) const {
      return protect == other.protect && timer == other.timer && kind == other.kind && switches == other.switches;
    }
  };

  struct Change {
    double earliest_ns;
    double latest_ns;
    Condition before;
    Condition after;
  };

  struct Integrator {
    uint64_t sum = 0;
    uint32_t frames = 0;
    bool state = false;
  };

  struct PathRecords {
    bool started = false;
    double last_ns = 0.0;
  };

  // One outcome of a selector, with the source it gave in row 3 of the latest two frames
  // and the span of output rows in which its latest switch may have been made
  struct Candidate {
    Selector state;
    int row3 = -1;
    int row3_before = -1;
    uint64_t switch_first = 0;
    uint64_t switch_last = 0;
    bool same(const Candidate& other) const {
      return state == other.state && row3 == other.row3 && row3_before == other.row3_before;
    }
  };

  // What happened to an output head, in line order
  enum class StepKind : uint8_t { row, pointer, payload, read };
  struct Step {
    StepKind kind = StepKind::row;
    uint64_t cycle = 0;
    int row = 0;
    double snapshot_ns = 0.0;
    Entry entry;
    uint8_t value = 0;
    bool through = false;
    bool ones[2] = {false, false};
    bool ndf[2] = {false, false};
    std::vector<int> matches;
    uint32_t offset = 0;
    uint32_t data = 0;
  };

  // Candidates of an output head: those judged on steps old enough that every
  // declaration before them is known, and those of the present line
  struct Head {
    std::vector<Candidate> judged;
    std::vector<Candidate> live;
    std::deque<Step> log;
    uint32_t reported = 0;
    bool open = false;
    Entry entry;
    uint64_t entry_cycle = 0;
  };

  struct Watch {
    int row = -1;
    uint64_t until = 0;
    std::vector<int> sources;
    std::vector<uint8_t> bytes;
  };

  void fail(const std::string& what);
  std::vector<Condition> possible(int input, double snapshot_ns) const;
  Selector step(Selector state, int mode, Condition working, Condition protect) const;
  int output_source(const Selector& state, const Entry& entry) const;
  void row_start(int port, int row, uint64_t tx_cycle);
  void apply(int head, std::vector<Candidate>& candidates, const Step& step, bool judge);
  void judge(int head, uint64_t until_cycle);
  void follow_live(int head, uint64_t tx_cycle);
  void report_switch(int head, const std::vector<Candidate>& candidates, const Entry& entry);
  void judge_read(int head, const std::vector<Candidate>& candidates, const Step& step);
  void check_ndf(int head, std::vector<Candidate>& candidates, const Step& step, bool judge);
  bool swap_due(uint64_t frame_cycle) const;
  void integrate(Integrator& state, int errors, uint32_t window, uint32_t set, uint32_t clear) const;
  void integrate_path(int head, int errors, double time_ns);
  void catch_up(int head, double until_ns);
  void update(int head, double earliest_ns, double latest_ns);
  void expect_response(const std::string& what, bool refused, bool either, int resp);
  double tx_ns(uint64_t cycle) const;

  const aoh::RunConfig& config_;
  std::vector<std::vector<int>> members_;
  std::vector<int> port_heads_[aoh::kPorts];

  // Map banks, swap and copy
  std::vector<Entry> bank_[2];
  int active_ = 0;
  bool swap_pending_ = false;
  uint64_t swap_ack_ = 0;
  uint64_t swap_done_ = 0;
  bool copy_busy_ = false;
  uint64_t copy_ack_ = 0;
  std::vector<Entry> copy_source_;
  uint32_t ctrl_ = 0;
  uint32_t hold_off_ = 0;
  uint32_t wtr_ = 0;
  uint64_t swaps_ = 0;
  uint64_t swap_reads_ = 0;

  // Selectors of the output heads and the source of every output slot
  std::vector<Head> heads_;
  std::vector<int> sources_;
  std::vector<uint64_t> changed_at_;
  std::vector<int> resyncs_[aoh::kPorts];
  std::vector<uint64_t> switch_reads_;
  std::vector<Watch> watches_;
  uint64_t last_frame_cycle_ = 0;
  uint64_t frame_cycle_[aoh::kPorts] = {};
  int next_row_[aoh::kPorts] = {};

  // Input conditions
  std::vector<Condition> ais_condition_;
  std::vector<bool> pointer_sf_;
  std::vector<bool> record_sf_;
  bool port_failed_[aoh::kPorts] = {};
  std::vector<Condition> condition_;
  std::vector<std::vector<Change>> changes_;
  std::vector<Integrator> exc_;
  std::vector<Integrator> deg_;
  std::vector<PathRecords> records_;
  bool pm_started_ = false;
  double pm_start_ns_ = 0.0;
  uint32_t path_cfg_ = 0x7;
  uint32_t exc_window_ = 8, exc_set_ = 16, exc_clear_ = 6;
  uint32_t deg_window_ = 8000, deg_set_ = 25, deg_clear_ = 8;

  // EXC and DEG of every head as they changed, and the PATH_STATE reads to judge against them
  struct StateRead {
    int slot;
    uint32_t value;
    double time_ns;
  };
  std::vector<std::vector<std::pair<double, uint8_t>>> state_log_;
  std::vector<StateRead> state_reads_;
  uint64_t state_checked_ = 0;

  // Results
  uint64_t failures_ = 0;
  uint64_t messages_ = 0;
  uint64_t switches_ = 0;
  uint64_t ndf_checked_ = 0;
  uint64_t ambiguous_rows_ = 0;
  uint64_t payload_rows_ = 0;
  uint64_t responses_checked_ = 0;
  uint64_t reads_checked_ = 0;
  double worst_shortest_ns_ = 0.0;
  double worst_longest_ns_ = 0.0;
  std::vector<std::string> log_;

  // Round of the declaring input and the distance of its span start from the first
  // out.tt row start after it, for switches that missed that snapshot and those that made it
  int bracket_cycles_ = -1;
  std::vector<std::pair<int, double>> missed_;
  std::vector<std::pair<int, double>> made_;

  // Add requests per slot in the current transmit frame
  std::vector<uint32_t> slot_mode_;
  std::vector<uint64_t> mode_written_;
  std::vector<uint32_t> add_bytes_;
  uint64_t add_frames_checked_ = 0;
};

}  // namespace aoh_model
