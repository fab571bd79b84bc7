// Cross-connect map and SNCP selectors

#include "aoh_sncp.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>

#include "aoh_regs.h"

namespace aoh_model {

namespace {

constexpr double kPeriodNs = 3.215;
constexpr double kFrameNs = 125000.0;
constexpr double kRowNs = aoh::kCyclesPerRow * kPeriodNs;

// Selector latency bound, 220 rx_clk and 8 tx_clk cycles with the VT record of the
// low-order build, which also covers the 216 rx_clk cycles of the other builds
constexpr double kLatencyNs = 228 * kPeriodNs;

// A line row starts 51 cycles (transmit overhead) after its out.tt row start, and
// the snapshot is latched 48 cycles before that. The top adds a few cycles more,
// so the snapshot instant is taken as uncertain by kSnapshotSlack cycles.
constexpr int kLineAfterFs = 51;
constexpr int kSnapshotLead = kLineAfterFs + 48;
constexpr int kSnapshotSlack = 32;

// Margin for the AXI decision cycle against the response cycle
constexpr uint64_t kAxiSlack = 8;

constexpr uint64_t kCopyMin = 48;
constexpr uint64_t kCopyMax = 100;
constexpr uint64_t kPendingAfterFs = 43;
constexpr size_t kMaxCandidates = 64;

// Steps are judged two frames late, when every declaration before them is known,
// because port failures are known only at the end of their receive frame
constexpr uint64_t kJudgeLag = 2ull * aoh::kCyclesPerFrame;

// Payload bytes of a row that tell its source, and the distance from a row start
// within which a register read may see either side of the row's switch
constexpr size_t kWatchBytes = 8;
constexpr uint64_t kReadNearRow = 200;

// Uncertainty of the time of a path record against its H4 byte
constexpr double kRecordSlackNs = 200 * kPeriodNs;
constexpr int kNdfEnabled = 0x9;
constexpr int kB3ToRecordRows = 4;

// Row whose source change the H1H2 of the frame announces
constexpr int kMarkedRow = 3;

const char* name_of(Condition condition) {
  return condition == Condition::sf ? "SF" : condition == Condition::sd ? "SD" : "OK";
}

}  // namespace

SncpModel::SncpModel(const aoh::RunConfig& config) : config_(config) {
  for (auto& bank : bank_) {
    bank.resize(aoh::kSlots);
    for (int slot = 0; slot < aoh::kSlots; slot++) bank[slot] = {slot, slot, 0};
  }
  members_.resize(aoh::kSlots);
  for (int port = 0; port < config.ports(); port++) {
    for (int p = 0; p < config.sts_per_port(); p++) {
      const int slot = aoh::position_slot(port, p, config.mode);
      const int head = aoh::head_slot(slot, config);
      if (head == slot) port_heads_[port].push_back(slot);
      members_[head].push_back(slot);
    }
  }
  heads_.resize(aoh::kSlots);
  sources_.resize(aoh::kSlots);
  for (int slot = 0; slot < aoh::kSlots; slot++) {
    sources_[slot] = slot;
    Candidate start;
    start.row3 = slot;
    start.row3_before = slot;
    heads_[slot].judged = {start};
    heads_[slot].live = {start};
  }
  changed_at_.assign(aoh::kSlots, 0);
  watches_.resize(aoh::kSlots);
  switch_reads_.assign(aoh::kSlots, 0);
  ais_condition_.assign(aoh::kSlots, Condition::ok);
  condition_.assign(aoh::kSlots, Condition::ok);
  changes_.resize(aoh::kSlots);
  exc_.resize(aoh::kSlots);
  deg_.resize(aoh::kSlots);
  records_.resize(aoh::kSlots);
  state_log_.assign(aoh::kSlots, {{0.0, 0}});
  pointer_sf_.assign(aoh::kSlots, false);
  record_sf_.assign(aoh::kSlots, false);
  slot_mode_.assign(aoh::kSlots, AOH_TXOH_MODE_THROUGH);
  mode_written_.assign(aoh::kSlots, 0);
  add_bytes_.assign(aoh::kSlots, 0);
}

double SncpModel::tx_ns(uint64_t cycle) const { return cycle * kPeriodNs / (1.0 + config_.ppm_tx * 1e-6); }

void SncpModel::fail(const std::string& what) {
  failures_++;
  if (messages_++ < 30) std::printf("MODEL MISMATCH: sncp: %s\n", what.c_str());
}

// EXC and DEG of one head, one record per frame
void SncpModel::integrate(Integrator& state, int errors, uint32_t window, uint32_t set, uint32_t clear) const {
  state.sum += static_cast<uint64_t>(std::max(errors, 0));
  state.frames++;
  if (state.frames < std::max<uint32_t>(window, 1)) return;
  if (state.sum >= set) state.state = true;
  else if (state.sum < clear) state.state = false;
  state.sum = 0;
  state.frames = 0;
}

void SncpModel::receive(int port, const FrameRecord& record, const std::vector<bool>& ais_action,
                        double frame_start_ns, double end_ns, double h2_ns) {
  const bool port_level = record.los || record.lof || record.ais_l || port_failed_[port];
  port_failed_[port] = record.los || record.lof || record.ais_l;
  for (int head : port_heads_[port]) {
    bool ais = false;
    for (int slot : members_[head]) ais = ais || ais_action[slot];
    record_sf_[head] = ais;
    const Condition ais_now = ais || pointer_sf_[head] ? Condition::sf : Condition::ok;
    if (ais_now == ais_condition_[head]) continue;
    ais_condition_[head] = ais_now;

    // AIS actions come with the pointer record at H2. A port failure starts or ends anywhere
    // in a frame, because the record holds the port state at the frame end.
    if (port_level) update(head, frame_start_ns, end_ns + kRowNs);
    else update(head, h2_ns, h2_ns + kRowNs);
  }
}

void SncpModel::pointer_state(int head, bool failed, double time_ns) {
  if (head < 0 || head >= aoh::kSlots || members_[head].empty()) return;
  pointer_sf_[head] = failed;
  const Condition now = failed || record_sf_[head] ? Condition::sf : Condition::ok;
  if (now == ais_condition_[head]) return;
  ais_condition_[head] = now;
  update(head, time_ns, time_ns + kRecordSlackNs);
}

// Recompute the condition of an input group after one of its causes changed
void SncpModel::update(int head, double earliest_ns, double latest_ns) {
  const bool sf = ais_condition_[head] == Condition::sf || ((path_cfg_ & 1) && exc_[head].state);
  const bool sd = (path_cfg_ & 2) && deg_[head].state;
  const Condition now = sf ? Condition::sf : sd ? Condition::sd : Condition::ok;
  for (int slot : members_[head]) {
    if (now == condition_[slot]) continue;
    if (slot == config_.trace_slot)
      std::printf("trace model sncp input %d: %s to %s between %.0f and %.0f ns\n", slot, name_of(condition_[slot]),
                  name_of(now), earliest_ns, latest_ns);
    changes_[slot].push_back(Change{earliest_ns, latest_ns, condition_[slot], now});
    condition_[slot] = now;
  }
}

// Path records of a head come once per frame after H4, and the model sees only
// those with B3 errors, so the records between them are filled in as error free.
void SncpModel::catch_up(int head, double until_ns) {
  PathRecords& records = records_[head];
  if (!records.started) return;
  while (records.last_ns + kFrameNs <= until_ns) integrate_path(head, 0, records.last_ns + kFrameNs);
}

void SncpModel::integrate_path(int head, int errors, double time_ns) {
  records_[head].started = true;
  records_[head].last_ns = time_ns;
  integrate(exc_[head], errors, exc_window_, exc_set_, exc_clear_);
  integrate(deg_[head], errors, deg_window_, deg_set_, deg_clear_);
  update(head, time_ns - kRecordSlackNs, time_ns + kRecordSlackNs);
  const uint8_t state = static_cast<uint8_t>((exc_[head].state ? 1 : 0) | (deg_[head].state ? 2 : 0));
  if (state != state_log_[head].back().second) state_log_[head].push_back({time_ns, state});
}

// The path integrators start at the first accepted PM edge after a reset
void SncpModel::pm_edge(double time_ns) {
  if (pm_started_) return;
  pm_started_ = true;
  pm_start_ns_ = time_ns;
}

void SncpModel::pm_reset(double time_ns) {
  judge_state_reads(time_ns);
  pm_started_ = false;
  for (int head = 0; head < aoh::kSlots; head++) {
    if (members_[head].empty()) continue;
    exc_[head] = Integrator{};
    deg_[head] = Integrator{};
    records_[head] = PathRecords{};
    update(head, time_ns, time_ns + kRecordSlackNs);
    state_log_[head] = {{time_ns, 0}};
  }
}

// The B3 count is seen at the B3 byte, and the path record that carries it to the
// integrators leaves after the H4 byte of the same SPE, four rows later
void SncpModel::path_record(int head, int b3_errors, double b3_ns) {
  if (head < 0 || head >= aoh::kSlots || members_[head].empty()) return;
  const double time_ns = b3_ns + kB3ToRecordRows * kRowNs;
  if (!pm_started_ || time_ns < pm_start_ns_) return;
  catch_up(head, time_ns - kFrameNs / 2);
  integrate_path(head, b3_errors, time_ns);
}

void SncpModel::state_read(uint32_t offset, uint32_t value, double time_ns) {
  if (offset < AOH_BERMON_PATH_STATE || offset >= AOH_BERMON_PATH_STATE + 4 * aoh::kSlots) return;
  state_reads_.push_back({static_cast<int>((offset - AOH_BERMON_PATH_STATE) / 4), value, time_ns});
}

// A PATH_STATE read shows SF, SD, EXC and DEG of the head as they stood at some time in
// the span of the record and the read. DEG(EB) needs whole seconds that these runs do not
// have, so it must read 0.
void SncpModel::judge_state_reads(double end_ns) {
  for (int head = 0; head < aoh::kSlots; head++) {
    if (!members_[head].empty()) catch_up(head, end_ns);
  }
  for (const StateRead& read : state_reads_) {
    const bool head = read.slot < aoh::kSlots && !members_[read.slot].empty();
    std::vector<uint32_t> allowed;
    if (!head) {
      allowed.push_back(0);
    } else {
      const auto& log = state_log_[read.slot];
      const double from = read.time_ns - kRecordSlackNs - 3000.0;
      const double to = read.time_ns + kRecordSlackNs;
      for (size_t k = 0; k < log.size(); k++) {
        const double until = k + 1 < log.size() ? log[k + 1].first : 1e300;
        if (until < from || log[k].first > to) continue;
        const bool exc = log[k].second & 1;
        const bool deg = log[k].second & 2;
        allowed.push_back((exc && (path_cfg_ & 1) ? AOH_BERMON_STATE_SF : 0u) |
                          (deg && (path_cfg_ & 2) ? AOH_BERMON_STATE_SD : 0u) | (exc ? AOH_BERMON_STATE_EXC : 0u) |
                          (deg ? AOH_BERMON_STATE_DEG : 0u));
      }
    }
    state_checked_++;
    if (std::find(allowed.begin(), allowed.end(), read.value & 0x1F) == allowed.end()) {
      std::ostringstream text;
      text << "PATH_STATE of slot " << read.slot << " reads 0x" << std::hex << read.value << ", model";
      for (uint32_t value : allowed) text << " 0x" << value;
      fail(text.str());
    }
  }
  state_reads_.clear();
}

void SncpModel::bermon_write(uint32_t offset, uint32_t data) {
  switch (offset) {
    case AOH_BERMON_PATH_CFG: path_cfg_ = data & 7; break;
    case AOH_BERMON_PATH_EXC_WINDOW: exc_window_ = data & 0xFFFF; break;
    case AOH_BERMON_PATH_EXC_SET: exc_set_ = data & 0xFFFFF; break;
    case AOH_BERMON_PATH_EXC_CLEAR: exc_clear_ = data & 0xFFFFF; break;
    case AOH_BERMON_PATH_DEG_WINDOW: deg_window_ = data & 0xFFFF; break;
    case AOH_BERMON_PATH_DEG_SET: deg_set_ = data & 0xFFFFF; break;
    case AOH_BERMON_PATH_DEG_CLEAR: deg_clear_ = data & 0xFFFFF; break;
    default: break;
  }
}

// Conditions that an input may have in the snapshot taken at snapshot_ns
std::vector<Condition> SncpModel::possible(int input, double snapshot_ns) const {
  const double slack = kSnapshotSlack * kPeriodNs;
  std::vector<Condition> result{Condition::ok};
  for (const Change& change : changes_[input]) {
    if (change.earliest_ns > snapshot_ns + slack) continue;
    if (change.latest_ns + kLatencyNs <= snapshot_ns - slack) result = {change.after};
    else result = {change.before, change.after};
  }
  return result;
}

SncpModel::Selector SncpModel::step(Selector state, int mode, Condition working, Condition protect) const {
  if (mode != AOH_XC_MODE_SNCP) {
    state.protect = mode == AOH_XC_MODE_PROTECT;
    state.timer = 0;
    state.kind = 0;
    return state;
  }
  const Condition selected = state.protect ? protect : working;
  const Condition other = state.protect ? working : protect;
  if (other < selected) {
    if (state.kind != 1) state.timer = 0;
    state.kind = 1;
    if (static_cast<uint64_t>(state.timer) >= uint64_t{aoh::kRows} * hold_off_) {
      state.protect = !state.protect;
      state.timer = 0;
      state.kind = 0;
      state.switches++;
    } else {
      state.timer++;
    }
  } else if ((ctrl_ & AOH_XC_CTRL_REVERTIVE) && state.protect && selected == Condition::ok && other == Condition::ok) {
    if (state.kind != 2) state.timer = 0;
    state.kind = 2;
    if (static_cast<uint64_t>(state.timer) >= uint64_t{aoh::kRows} * wtr_) {
      state.protect = false;
      state.timer = 0;
      state.kind = 0;
      state.switches++;
    } else {
      state.timer++;
    }
  } else {
    state.timer = 0;
    state.kind = 0;
  }
  return state;
}

int SncpModel::output_source(const Selector& state, const Entry& entry) const {
  return state.protect ? entry.protect : entry.working;
}

void SncpModel::frame_start(int port, uint64_t tx_cycle) {
  frame_cycle_[port] = tx_cycle;
  const uint64_t fs_cycle = tx_cycle > kLineAfterFs ? tx_cycle - kLineAfterFs : 0;

  // Take a requested swap once per boundary, for every port at once
  if (last_frame_cycle_ == 0 || tx_cycle > last_frame_cycle_ + 1000) {
    last_frame_cycle_ = tx_cycle;
    if (swap_pending_ && swap_done_ == 0 && fs_cycle >= swap_ack_ + 5) {
      const uint64_t margin = fs_cycle - (swap_ack_ + 5);
      std::ostringstream text;
      text << "swap to bank " << (active_ ^ 1) << " at the line frame starting at tx cycle " << tx_cycle;
      if (margin < kAxiSlack + kSnapshotSlack) text << ", acknowledged only " << margin << " cycles before it";
      log_.push_back(text.str());
      active_ ^= 1;
      swap_done_ = fs_cycle + kPendingAfterFs;
      swaps_++;
    }
  }
  row_start(port, 0, tx_cycle);
  next_row_[port] = 1;
}

bool SncpModel::tick(uint64_t tx_cycle) {
  bool started = false;
  for (int port = 0; port < config_.ports(); port++) {
    const int row = next_row_[port];
    if (row == 0 || row >= aoh::kRows) continue;
    const uint64_t at = frame_cycle_[port] + static_cast<uint64_t>(row) * aoh::kCyclesPerRow;
    if (tx_cycle + 1 < at) continue;
    next_row_[port]++;
    row_start(port, row, at);
    started = true;
  }
  return started;
}

// Step the selector of every head of a port for the output row that the line starts now
void SncpModel::row_start(int port, int row, uint64_t tx_cycle) {
  const double snapshot_ns = tx_ns(tx_cycle > kSnapshotLead ? tx_cycle - kSnapshotLead : 0);
  for (int head : port_heads_[port]) catch_up(head, snapshot_ns - kRecordSlackNs);
  const uint64_t settled = tx_cycle > kJudgeLag ? tx_cycle - kJudgeLag : 0;

  for (int head : port_heads_[port]) {
    Head& state = heads_[head];
    judge(head, settled);
    Step step;
    step.kind = StepKind::row;
    step.cycle = tx_cycle;
    step.row = row;
    step.snapshot_ns = snapshot_ns;
    step.entry = bank_[active_][head];
    state.log.push_back(step);

    // Replay the live candidates from the judged ones
    state.live = state.judged;
    for (const Step& logged : state.log) apply(head, state.live, logged, false);

    std::vector<int> sources;
    for (const Candidate& candidate : state.live) {
      const int source = output_source(candidate.state, step.entry);
      if (std::find(sources.begin(), sources.end(), source) == sources.end()) sources.push_back(source);
    }
    const bool open = sources.size() > 1;
    if (open) ambiguous_rows_++;

    // Print the candidates of a traced head
    if (head == config_.trace_slot) {
      std::printf("trace model sncp head %d row %d tx cycle %llu snapshot %.0f ns:", head, row,
                  static_cast<unsigned long long>(tx_cycle), snapshot_ns);
      for (const Candidate& candidate : state.live)
        std::printf(" [%s timer %d kind %d source %d]", candidate.state.protect ? "protect" : "working",
                    candidate.state.timer, candidate.state.kind, output_source(candidate.state, step.entry));
      std::printf("\n");
    }

    // Members follow the head with their own entries, and start again at a change
    bool changed = open || state.open;
    for (int member : members_[head]) {
      const int source = output_source(state.live[0].state, bank_[active_][member]);
      changed = changed || source != sources_[member];
      sources_[member] = source;
    }
    if (changed) {
      changed_at_[head] = tx_cycle;
      for (int member : members_[head]) resyncs_[port].push_back(member);
    }
    state.open = open;
    watches_[head] = Watch{};
    if (open) watches_[head] = Watch{row, tx_cycle + aoh::kCyclesPerRow, sources, {}};
  }
}

// Step the candidates of a head by one logged step. Judging steps may fail the run,
// live steps only follow the line.
void SncpModel::apply(int head, std::vector<Candidate>& candidates, const Step& step, bool judge) {
  if (step.kind == StepKind::pointer) {
    check_ndf(head, candidates, step, judge);
    return;
  }
  if (step.kind == StepKind::read) {
    if (judge) judge_read(head, candidates, step);
    return;
  }
  if (step.kind == StepKind::payload) {
    std::vector<Candidate> kept;
    for (const Candidate& candidate : candidates) {
      const int source = output_source(candidate.state, step.entry);
      if (std::find(step.matches.begin(), step.matches.end(), source) != step.matches.end()) kept.push_back(candidate);
    }
    if (judge && step.matches.size() == 1 && kept.empty()) {
      std::ostringstream text;
      text << "output head " << head << " carries the payload of input " << step.matches[0] << " in row " << step.row
           << " at tx cycle " << step.cycle << ", which no selector state gives";
      fail(text.str());
    }
    if (judge && !kept.empty() && kept.size() < candidates.size()) payload_rows_++;
    if (!kept.empty()) candidates = kept;
    return;
  }

  // A row: step every candidate with every condition its snapshot may hold
  const Entry& entry = step.entry;
  std::vector<Condition> working{Condition::ok};
  std::vector<Condition> protect{Condition::ok};
  if (entry.mode == AOH_XC_MODE_SNCP) {
    working = possible(entry.working, step.snapshot_ns);
    protect = possible(entry.protect, step.snapshot_ns);
  }
  const uint64_t out_cycle = step.cycle > kLineAfterFs ? step.cycle - kLineAfterFs : 0;
  std::vector<Candidate> next;
  for (const Candidate& candidate : candidates) {
    for (Condition w : working) {
      for (Condition p : protect) {
        Candidate stepped = candidate;
        stepped.state = this->step(candidate.state, entry.mode, w, p);
        if (stepped.state.switches > candidate.state.switches) {
          stepped.switch_first = out_cycle;
          stepped.switch_last = out_cycle;
        }
        if (step.row == kMarkedRow) {
          stepped.row3_before = candidate.row3;
          stepped.row3 = output_source(stepped.state, entry);
        }
        auto same = std::find_if(next.begin(), next.end(), [&](const Candidate& other) { return other.same(stepped); });
        if (same != next.end()) {
          same->switch_first = std::min(same->switch_first, stepped.switch_first);
          same->switch_last = std::max(same->switch_last, stepped.switch_last);
        } else if (next.size() < kMaxCandidates) {
          next.push_back(stepped);
        }
      }
    }
  }
  candidates = next;
  if (!judge) return;

  // Note the row from which a swap gave the head its entry
  Head& state = heads_[head];
  if (!(state.entry == entry)) {
    state.entry = entry;
    state.entry_cycle = out_cycle;
  }
  report_switch(head, candidates, entry);
}

// Keep the candidates that agree with the H1 of the line. A source change must give
// NDF, and NDF without one can only come from the source's own pointer. An all-ones
// H1 passes the AIS of the source taken, so it rules out only the candidates whose
// source cannot be sending all ones.
void SncpModel::check_ndf(int head, std::vector<Candidate>& candidates, const Step& step, bool judge) {
  const Entry& entry = step.entry;
  const auto index = [&](int source) { return source == entry.working ? 0 : 1; };
  std::vector<Candidate> kept;
  if (step.value == 0xff) {
    if (!step.through) return;
    for (const Candidate& candidate : candidates) {
      if (step.ones[index(candidate.row3)]) kept.push_back(candidate);
    }
    if (!kept.empty()) candidates = kept;
    return;
  }
  const bool ndf = (step.value >> 4) == kNdfEnabled;
  bool any_change = false;
  for (const Candidate& candidate : candidates) any_change = any_change || candidate.row3 != candidate.row3_before;
  // List the candidates with a source change first, so that the live source follows NDF
  for (const Candidate& candidate : candidates) {
    const bool change = candidate.row3 != candidate.row3_before;
    if (ndf ? change || !any_change : !change) kept.push_back(candidate);
  }
  for (const Candidate& candidate : candidates) {
    const bool change = candidate.row3 != candidate.row3_before;
    if (ndf && any_change && !change && step.ndf[index(candidate.row3)]) kept.push_back(candidate);
  }
  if (judge) ndf_checked_++;
  if (kept.empty()) {
    if (judge) {
      std::ostringstream text;
      text << "output head " << head << " sent H1 0x" << std::hex << int(step.value) << std::dec << " at tx cycle "
           << step.cycle << " without NDF, although its source in row 3 changes from " << candidates[0].row3_before
           << " to " << candidates[0].row3;
      fail(text.str());
    }
    return;
  }
  candidates = kept;
}

// Report a switch once every candidate has made it, measured from the latest
// condition change of either source to the output row in which it took effect
void SncpModel::report_switch(int head, const std::vector<Candidate>& candidates, const Entry& entry) {
  Head& state = heads_[head];
  uint32_t low = UINT32_MAX;
  for (const Candidate& candidate : candidates) low = std::min(low, candidate.state.switches);
  if (low == UINT32_MAX || low <= state.reported) return;
  state.reported = low;
  uint64_t first = UINT64_MAX, last = 0;
  for (const Candidate& candidate : candidates) {
    first = std::min(first, candidate.switch_first);
    last = std::max(last, candidate.switch_last);
  }
  switches_++;
  const double first_ns = tx_ns(first);
  const double last_ns = tx_ns(last);
  const Change* trigger = nullptr;
  int trigger_input = 0;
  for (int input : {entry.working, entry.protect}) {
    for (const Change& change : changes_[input]) {
      if (change.earliest_ns < last_ns && (!trigger || change.earliest_ns > trigger->earliest_ns)) {
        trigger = &change;
        trigger_input = input;
      }
    }
  }
  const int port = aoh::lane_port(head % 16, config_.mode);
  const uint64_t frame_start = frame_cycle_[port] > kLineAfterFs ? frame_cycle_[port] - kLineAfterFs : 0;
  const int first_row = static_cast<int>(((first + aoh::kCyclesPerFrame * 4 - frame_start) % aoh::kCyclesPerFrame) /
                                          aoh::kCyclesPerRow);
  const int last_row = static_cast<int>(((last + aoh::kCyclesPerFrame * 4 - frame_start) % aoh::kCyclesPerFrame) /
                                         aoh::kCyclesPerRow);
  const int now = output_source(candidates[0].state, entry);
  std::ostringstream text;
  text << "output head " << head << " moves to input " << now << " at output row " << first_row;
  if (last != first) text << " to " << last_row << " (tx cycles " << first << " to " << last << ")";
  else text << " (tx cycle " << first << ")";
  if (trigger) {
    // A condition older than the head's entry counts from the first snapshot under that entry
    const double entry_ns = tx_ns(heads_[head].entry_cycle > 48 ? heads_[head].entry_cycle - 48 : 0);
    const bool by_swap = entry_ns > trigger->earliest_ns;
    const double earliest_ns = std::max(trigger->earliest_ns, entry_ns);
    const double latest_ns = std::max(trigger->latest_ns, entry_ns);
    const double waited = trigger->after < trigger->before ? std::max(wtr_, hold_off_) : hold_off_;
    const double bound_ns = kFrameNs + waited * kFrameNs;
    const double shortest = first_ns - latest_ns;
    const double longest = last_ns - earliest_ns;
    text << ", " << std::llround(shortest / kPeriodNs) << " to " << std::llround(longest / kPeriodNs) << " cycles after "
         << name_of(trigger->before) << " to " << name_of(trigger->after) << " of input " << trigger_input
         << (by_swap ? " or the swap to the present entry after it" : "") << " (bound "
         << std::llround(bound_ns / kPeriodNs) << " cycles)";
    worst_shortest_ns_ = std::max(worst_shortest_ns_, shortest - waited * kFrameNs);
    worst_longest_ns_ = std::max(worst_longest_ns_, longest - waited * kFrameNs);
    if (shortest > bound_ns) fail(text.str() + ": later than the bound");

    // Sort the switch by whether its declaration made the first snapshot after it
    const double lead_ns = longest - waited * kFrameNs;
    if (lead_ns > kRowNs) missed_.push_back({trigger_input / 16, lead_ns - kRowNs});
    else made_.push_back({trigger_input / 16, lead_ns});
  }
  log_.push_back(text.str());
}

// SWITCH_COUNT and SEL_STATE of a head as the candidates give them at the read. Near a
// row start the block may have taken the row's step or not.
void SncpModel::judge_read(int head, const std::vector<Candidate>& candidates, const Step& step) {
  const int port = aoh::lane_port(head % 16, config_.mode);
  const uint64_t from_row = (step.cycle + aoh::kCyclesPerFrame - frame_cycle_[port] % aoh::kCyclesPerRow) %
                            aoh::kCyclesPerRow;
  const bool near = from_row < kReadNearRow || from_row + kReadNearRow > aoh::kCyclesPerRow;
  std::ostringstream what;
  what << "read of xc offset 0x" << std::hex << step.offset << std::dec << " at tx cycle " << step.cycle;
  reads_checked_++;
  if (step.offset >= AOH_XC_SWITCH_COUNT && step.offset < AOH_XC_SWITCH_COUNT + 4 * aoh::kSlots) {
    uint64_t low = UINT64_MAX, high = 0;
    for (const Candidate& candidate : candidates) {
      low = std::min<uint64_t>(low, candidate.state.switches);
      high = std::max<uint64_t>(high, candidate.state.switches);
    }
    if (near) {
      low = low > 0 ? low - 1 : 0;
      high++;
    }
    const uint64_t taken = switch_reads_[head];
    const uint64_t lowest = low > taken ? low - taken : 0;
    const uint64_t highest = high > taken ? high - taken : 0;
    const uint32_t seen = step.data & 0xFFFF;
    if (seen < lowest || seen > highest) {
      std::ostringstream text;
      text << what.str() << " returned " << seen << " switches, expected " << lowest;
      if (highest != lowest) text << " to " << highest;
      fail(text.str());
    }
    switch_reads_[head] += seen;
    return;
  }
  bool all = true, any = false;
  for (const Candidate& candidate : candidates) {
    all = all && candidate.state.protect;
    any = any || candidate.state.protect;
  }
  if (all != any || near) return;
  if ((step.data & AOH_XC_SEL_PROTECT) != (all ? 1u : 0u)) {
    std::ostringstream text;
    text << what.str() << " returned 0x" << std::hex << step.data << ", expected protect " << (all ? 1 : 0);
    fail(text.str());
  }
}

void SncpModel::judge(int head, uint64_t until_cycle) {
  Head& state = heads_[head];
  while (!state.log.empty() && state.log.front().cycle <= until_cycle) {
    apply(head, state.judged, state.log.front(), true);
    state.log.pop_front();
  }
}

void SncpModel::flush() {
  for (int port = 0; port < config_.ports(); port++) {
    for (int head : port_heads_[port]) judge(head, UINT64_MAX);
  }
}

void SncpModel::head_pointer(int slot, int column, uint8_t value, uint64_t tx_cycle) {
  if (column != 0 || members_[slot].empty()) return;
  Step step;
  step.kind = StepKind::pointer;
  step.cycle = tx_cycle;
  step.entry = bank_[active_][slot];
  step.value = value;
  step.through = slot_mode_[slot] == AOH_TXOH_MODE_THROUGH && may_send_ones;
  if (may_send_ones) {
    step.ones[0] = may_send_ones(step.entry.working);
    step.ones[1] = may_send_ones(step.entry.protect);
  }
  if (may_send_ndf) {
    step.ndf[0] = may_send_ndf(step.entry.working);
    step.ndf[1] = may_send_ndf(step.entry.protect);
  }
  heads_[slot].log.push_back(step);
  apply(slot, heads_[slot].live, step, false);
  follow_live(slot, tx_cycle);
}

// Take the sources of a head's members from its first live candidate, so that the
// payload checks follow what the line has shown so far
void SncpModel::follow_live(int head, uint64_t tx_cycle) {
  bool changed = false;
  for (int member : members_[head]) {
    const int source = output_source(heads_[head].live[0].state, bank_[active_][member]);
    changed = changed || source != sources_[member];
    sources_[member] = source;
  }
  if (!changed) return;
  changed_at_[head] = tx_cycle;
  for (int member : members_[head]) resyncs_[aoh::lane_port(member % 16, config_.mode)].push_back(member);
}

// Collect the first payload bytes of a head in a row whose source is open
bool SncpModel::watch(int slot, uint8_t byte, uint64_t tx_cycle) {
  Watch& watch = watches_[slot];
  if (watch.row < 0) return false;
  if (tx_cycle >= watch.until) {
    watch = Watch{};
    return false;
  }
  watch.bytes.push_back(byte);
  return watch.bytes.size() == kWatchBytes;
}

void SncpModel::payload_seen(int slot, const std::vector<int>& matches) {
  Watch& watch = watches_[slot];
  Step step;
  step.kind = StepKind::payload;
  step.cycle = watch.until - aoh::kCyclesPerRow;
  step.row = watch.row;
  step.entry = bank_[active_][slot];
  step.matches = matches;
  watch = Watch{};
  heads_[slot].log.push_back(step);
  apply(slot, heads_[slot].live, step, false);
  follow_live(slot, step.cycle);
}

std::vector<int> SncpModel::take_resyncs(int port) {
  std::vector<int> result;
  result.swap(resyncs_[port]);
  return result;
}

int SncpModel::source(int slot) const { return sources_[slot]; }

int SncpModel::source_head(int slot) const {
  if (slot_mode_[aoh::head_slot(slot, config_)] != AOH_TXOH_MODE_THROUGH || mode_written_[slot] != 0) return -1;
  return aoh::head_slot(sources_[slot], config_);
}

bool SncpModel::carried(int input) const {
  const int head = aoh::head_slot(input, config_);
  for (int slot = 0; slot < aoh::kSlots; slot++) {
    if (aoh::head_slot(sources_[slot], config_) == head) return true;
  }
  return false;
}

bool SncpModel::changed_recently(int slot, uint64_t tx_cycle) const {
  const uint64_t at = changed_at_[aoh::head_slot(slot, config_)];
  return at != 0 && tx_cycle < at + 4ull * aoh::kCyclesPerFrame;
}

void SncpModel::expect_response(const std::string& what, bool refused, bool either, int resp) {
  responses_checked_++;
  if (either && (resp == 0 || resp == 2)) return;
  const int want = refused ? 2 : 0;
  if (resp != want) fail(what + " answered " + std::to_string(resp) + ", expected " + std::to_string(want));
}

void SncpModel::axi(bool write, uint32_t offset, uint32_t data, int resp, uint64_t tx_cycle) {
  // Finish a copy or a swap whose time is up
  if (copy_busy_ && tx_cycle >= copy_ack_ + kCopyMax) {
    bank_[active_ ^ 1] = copy_source_;
    copy_busy_ = false;
  }
  if (swap_pending_ && swap_done_ != 0 && tx_cycle >= swap_done_ + kAxiSlack + kSnapshotSlack) {
    swap_pending_ = false;
    swap_done_ = 0;
  }
  const bool copy_sure = copy_busy_ && tx_cycle < copy_ack_ + kCopyMin;
  const bool copy_maybe = copy_busy_ && !copy_sure;
  const bool swap_maybe = swap_pending_ && swap_done_ != 0 && tx_cycle + kAxiSlack + kSnapshotSlack >= swap_done_;
  const bool swap_sure = swap_pending_ && !swap_maybe;
  std::ostringstream text;
  text << (write ? "write" : "read") << " of xc offset 0x" << std::hex << offset << std::dec << " at tx cycle " << tx_cycle;
  const std::string what = text.str();

  // A response in the window where the copy may have ended settles it
  const auto settle_copy = [&](bool accepted) {
    if (copy_maybe && accepted) {
      bank_[active_ ^ 1] = copy_source_;
      copy_busy_ = false;
    }
  };
  const auto settle_swap = [&](bool accepted) {
    if (swap_maybe && accepted) {
      swap_pending_ = false;
      swap_done_ = 0;
    }
  };

  if (write) {
    if (offset == AOH_XC_CTRL) {
      ctrl_ = data & 1;
      expect_response(what, false, false, resp);
    } else if (offset == AOH_XC_HOLD_OFF) {
      hold_off_ = data & 0xFFFFFF;
      expect_response(what, false, false, resp);
    } else if (offset == AOH_XC_WTR) {
      wtr_ = data & 0xFFFFFF;
      expect_response(what, false, false, resp);
    } else if (offset == AOH_XC_SWAP) {
      if (!(data & 1)) return;
      expect_response(what, copy_sure, copy_maybe, resp);
      settle_copy(resp == 0);
      if (resp != 0 || swap_pending_) return;
      swap_pending_ = true;
      swap_ack_ = tx_cycle;
      swap_done_ = 0;
    } else if (offset == AOH_XC_COPY) {
      if (!(data & 1)) return;
      expect_response(what, copy_sure || swap_sure, copy_maybe || swap_maybe, resp);
      settle_copy(resp == 0);
      settle_swap(resp == 0);
      if (resp != 0) return;
      copy_busy_ = true;
      copy_ack_ = tx_cycle;
      copy_source_ = bank_[active_];
    } else if (offset >= AOH_XC_MAP_STANDBY && offset < AOH_XC_MAP_STANDBY + 4 * aoh::kSlots) {
      const int slot = (offset - AOH_XC_MAP_STANDBY) / 4;
      const Entry entry{static_cast<int>(data & AOH_XC_MAP_WORKING_MASK),
                        static_cast<int>((data & AOH_XC_MAP_PROTECT_MASK) >> AOH_XC_MAP_PROTECT_SHIFT),
                        static_cast<int>((data & AOH_XC_MAP_MODE_MASK) >> AOH_XC_MAP_MODE_SHIFT)};
      const bool invalid = entry.working > 767 || entry.protect > 767 || entry.mode == 3;
      expect_response(what, invalid || copy_sure || swap_sure, !invalid && (copy_maybe || swap_maybe), resp);
      settle_copy(resp == 0);
      settle_swap(resp == 0);
      if (resp == 0) bank_[active_ ^ 1][slot] = entry;
    }
    return;
  }

  // Reads
  if (resp != 0) {
    fail(what + " answered " + std::to_string(resp));
    return;
  }
  const auto value_of = [](const Entry& entry) {
    return static_cast<uint32_t>(AOH_XC_MAP(entry.working, entry.protect, entry.mode));
  };
  const auto compare = [&](uint32_t want, uint32_t seen) {
    reads_checked_++;
    if (want != seen) {
      std::ostringstream message;
      message << what << " returned 0x" << std::hex << seen << ", expected 0x" << want;
      fail(message.str());
    }
  };
  if (offset >= AOH_XC_MAP_STANDBY && offset < AOH_XC_MAP_STANDBY + 4 * aoh::kSlots) {
    const int slot = (offset - AOH_XC_MAP_STANDBY) / 4;
    if (copy_busy_ || swap_maybe) return;
    compare(value_of(bank_[active_ ^ 1][slot]), data);
  } else if (offset >= AOH_XC_MAP_ACTIVE && offset < AOH_XC_MAP_ACTIVE + 4 * aoh::kSlots) {
    const int slot = (offset - AOH_XC_MAP_ACTIVE) / 4;
    if (swap_maybe) return;
    compare(value_of(bank_[active_][slot]), data);
  } else if (offset == AOH_XC_COPY) {
    if (copy_busy_ && !copy_sure) return;
    compare(copy_busy_ ? 1u : 0u, data & 1);
  } else if (offset == AOH_XC_SWAP) {
    if (swap_maybe) return;
    compare((swap_pending_ ? 1u : 0u) | static_cast<uint32_t>(active_) << AOH_XC_SWAP_ACTIVE_SHIFT,
            data & (AOH_XC_SWAP_PENDING | AOH_XC_SWAP_ACTIVE));
  } else if ((offset >= AOH_XC_SWITCH_COUNT && offset < AOH_XC_SWITCH_COUNT + 4 * aoh::kSlots) ||
             (offset >= AOH_XC_SEL_STATE && offset < AOH_XC_SEL_STATE + 4 * aoh::kSlots)) {
    // Judge selector reads with the steps around them
    const int slot = static_cast<int>((offset & 0xFFF) / 4);
    Step step;
    step.kind = StepKind::read;
    step.cycle = tx_cycle;
    step.offset = offset;
    step.data = data;
    if (!members_[slot].empty()) {
      heads_[slot].log.push_back(step);
    } else {
      judge_read(slot, heads_[slot].judged, step);
    }
  }
}

void SncpModel::txoh_write(uint32_t offset, uint32_t data, uint64_t tx_cycle) {
  if (offset < AOH_TXOH_SLOT_CFG || offset >= AOH_TXOH_SLOT_CFG + 4 * aoh::kSlots) return;
  const int slot = (offset - AOH_TXOH_SLOT_CFG) / 4;
  slot_mode_[slot] = (data & AOH_TXOH_SLOT_MODE_MASK) >> AOH_TXOH_SLOT_MODE_SHIFT;
  for (int member : members_[aoh::head_slot(slot, config_)]) mode_written_[member] = tx_cycle;
}

void SncpModel::add_request(uint16_t spe, uint32_t tag) {
  const int round = tag & 0x3F;
  if (round >= aoh::kRounds) return;
  for (int lane = 0; lane < aoh::kLanes; lane++) {
    if (spe >> lane & 1) add_bytes_[16 * round + lane]++;
  }
}

// A slot whose bytes come from the add bus or the unit itself, or may do so
bool SncpModel::local(int slot, uint64_t tx_cycle) const {
  const uint64_t written = mode_written_[slot];
  if (written != 0 && tx_cycle < written + 3ull * aoh::kCyclesPerFrame) return true;
  return slot_mode_[aoh::head_slot(slot, config_)] != AOH_TXOH_MODE_THROUGH;
}

// A slot that has been in add mode for 3 frames, so that its head generates G1
bool SncpModel::adding(int slot, uint64_t tx_cycle) const {
  const uint64_t written = mode_written_[slot];
  if (written != 0 && tx_cycle < written + 3ull * aoh::kCyclesPerFrame) return false;
  return slot_mode_[aoh::head_slot(slot, config_)] == AOH_TXOH_MODE_ADD;
}

bool SncpModel::through(int slot) const { return slot_mode_[aoh::head_slot(slot, config_)] == AOH_TXOH_MODE_THROUGH; }

// Every member of an add group asks for add bytes, and a through slot never does
void SncpModel::add_frame(int port, uint64_t tx_cycle) {
  for (int p = 0; p < config_.sts_per_port(); p++) {
    const int slot = aoh::position_slot(port, p, config_.mode);
    const uint32_t bytes = add_bytes_[slot];
    add_bytes_[slot] = 0;
    const uint64_t written = mode_written_[slot];
    if (written == 0 || tx_cycle < written + 3ull * aoh::kCyclesPerFrame) continue;
    const uint32_t mode = slot_mode_[aoh::head_slot(slot, config_)];
    const bool add = mode == AOH_TXOH_MODE_ADD;
    add_frames_checked_++;
    if (add ? bytes < 700 : bytes != 0) {
      std::ostringstream text;
      text << "slot " << slot << " (head " << aoh::head_slot(slot, config_) << ", mode " << mode << ") asked for "
           << bytes << " add bytes in the transmit frame ending at tx cycle " << tx_cycle;
      fail(text.str());
    }
  }
}

void SncpModel::check_snapshot_bracket() {
  if (bracket_cycles_ < 0) return;

  // Latest miss and earliest make of each round
  std::vector<double> missed(aoh::kRounds, -1.0);
  std::vector<double> made(aoh::kRounds, -1.0);
  for (const auto& [round, lead_ns] : missed_) missed[round] = std::max(missed[round], lead_ns);
  for (const auto& [round, lead_ns] : made_) {
    if (made[round] < 0.0 || lead_ns < made[round]) made[round] = lead_ns;
  }
  int best = -1;
  for (int round = 0; round < aoh::kRounds; round++) {
    if (missed[round] < 0.0 || made[round] < 0.0) continue;
    if (best < 0 || made[round] - missed[round] < made[best] - missed[best]) best = round;
  }

  std::ostringstream text;
  text << "snapshot bracket: " << missed_.size() << " switches missed the first snapshot after the declaration, "
       << made_.size() << " made it";
  if (best < 0) {
    fail(text.str() + ", and no input round has both");
    return;
  }
  const long long gap = std::llround((made[best] - missed[best]) / kPeriodNs);
  text << ". Round " << best << " missed it from " << std::llround(missed[best] / kPeriodNs)
       << " cycles before the out.tt row start and made it from " << std::llround(made[best] / kPeriodNs)
       << ", a gap of " << gap << " cycles";
  log_.push_back(text.str());
  if (gap > bracket_cycles_) fail(text.str() + ", wider than " + std::to_string(bracket_cycles_));
}

void SncpModel::report(std::ostream& out) const {
  for (const std::string& line : log_) out << "sncp: " << line << std::endl;
  out << "sncp: " << switches_ << " selector switches, " << ndf_checked_ << " NDF checks, " << ambiguous_rows_
      << " rows with two possible sources, " << payload_rows_ << " of them told by the payload, " << swaps_
      << " swaps, " << responses_checked_ << " write responses and " << reads_checked_ << " reads checked, "
      << add_frames_checked_ << " add group frames checked, " << state_checked_ << " PATH_STATE reads";
  if (switches_) {
    out << ", longest switch beyond its wait " << std::llround(worst_shortest_ns_ / kPeriodNs)
        << " cycles from the end of the declaration span (bound " << std::llround(kFrameNs / kPeriodNs) << ") and "
        << std::llround(worst_longest_ns_ / kPeriodNs) << " from its start";
  }
  out << std::endl;
}

}  // namespace aoh_model
