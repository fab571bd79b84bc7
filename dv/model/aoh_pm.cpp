// Performance monitor of the paths

#include "aoh_pm.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <sstream>

#include "aoh_regs.h"

namespace aoh_model {

namespace {

constexpr double kPeriodNs = 3.215;
constexpr double kFrameNs = 125000.0;

// A record this close to an accepted edge may fall in either second. It covers the
// path record pipeline and the strobe synchronizer of the block.
constexpr double kEdgeSlackNs = 400 * kPeriodNs;

// A read this close to an edge may see either snapshot
constexpr double kReadSlackNs = 3000.0;

// Span in which a crossing or a clear may or may not be seen by a read
constexpr double kTcaSlackNs = 3000.0;

constexpr uint32_t kSaturation[kPmKinds] = {65535, 65535, 1, 1, 8191, 8191};
const char* const kNames[kPmKinds] = {"N_EBC", "F_EBC", "N_DS", "F_DS", "PJC_POS", "PJC_NEG"};
const uint32_t kTables[kPmKinds] = {AOH_BERMON_PATH_N_EBC, AOH_BERMON_PATH_F_EBC,   AOH_BERMON_PATH_N_DS,
                                    AOH_BERMON_PATH_F_DS,  AOH_BERMON_PATH_PJC_POS, AOH_BERMON_PATH_PJC_NEG};

bool defect_second(int kind) { return kind == static_cast<int>(PmKind::n_ds) || kind == static_cast<int>(PmKind::f_ds); }

}  // namespace

PmModel::PmModel(const aoh::RunConfig& config) : config_(config) {
  head_.assign(aoh::kSlots, false);
  head_port_.assign(aoh::kSlots, -1);
  for (int port = 0; port < config.ports(); port++) {
    for (int p = 0; p < config.sts_per_port(); p++) {
      const int slot = aoh::position_slot(port, p, config.mode);
      head_port_[slot] = port;
      if (aoh::head_slot(slot, config) == slot) head_[slot] = true;
    }
  }
  pending_b3_.assign(aoh::kSlots, 0);
  pending_rei_.assign(aoh::kSlots, 0);
  for (auto& kind : events_) kind.assign(aoh::kSlots, {});
  threshold_log_.assign(kPmKinds, {{0.0, 0u}});
}

void PmModel::fail(const std::string& what) {
  failures_++;
  if (messages_++ < 30) std::printf("MODEL MISMATCH: pm: %s\n", what.c_str());
}

// Start from the state after reset; the reads made so far are judged first
void PmModel::reset(double time_ns) {
  for (const Read& read : reads_) judge(read);
  judge_pairs();
  reads_.clear();
  second_reads_.clear();
  clears_.clear();
  edges_.clear();
  for (auto& kind : events_) kind.assign(aoh::kSlots, {});
  std::fill(pending_b3_.begin(), pending_b3_.end(), 0);
  std::fill(pending_rei_.begin(), pending_rei_.end(), 0);
  for (int kind = 0; kind < kPmKinds; kind++) {
    threshold_[kind] = 0;
    threshold_log_[kind] = {{time_ns, 0u}};
  }
}

void PmModel::edge(double time_ns) { edges_.push_back(time_ns); }

// B3 and REI-P of an SPE are counted by the monitor when its path record arrives after H4
void PmModel::count(int head, CountKind kind, int value, double time_ns) {
  if (head < 0 || head >= aoh::kSlots || !head_[head]) return;
  if (kind == CountKind::b3) pending_b3_[head] += value;
  else if (kind == CountKind::rei_p) pending_rei_[head] += value;
  else if (kind == CountKind::pje_inc && !edges_.empty()) events_[4][head].push_back({time_ns, 1});
  else if (kind == CountKind::pje_dec && !edges_.empty()) events_[5][head].push_back({time_ns, 1});
}

// A J1 mark starts the counts of the next record, held or not
void PmModel::spe_start(int head) {
  if (head < 0 || head >= aoh::kSlots) return;
  pending_b3_[head] = 0;
  pending_rei_[head] = 0;
}

void PmModel::path_record(int port, int head, double time_ns) {
  if (head < 0 || head >= aoh::kSlots || !head_[head]) return;
  const bool blocks = config_.standard[port] == aoh::Std::sdh;
  const int b3 = pending_b3_[head];
  const int rei = pending_rei_[head];
  pending_b3_[head] = 0;
  pending_rei_[head] = 0;
  if (edges_.empty()) return;
  if (b3) events_[0][head].push_back({time_ns, blocks ? 1 : b3});
  if (rei) events_[1][head].push_back({time_ns, blocks ? 1 : rei});
}

// Defect seconds, noted once per frame in which the head shows the defect
void PmModel::frame(int port, const FrameRecord& record, double h2_ns) {
  if (edges_.empty()) return;
  for (int slot = 0; slot < aoh::kSlots; slot++) {
    if (!head_[slot] || head_port_[slot] != port) continue;
    const uint16_t flags = record.slot_flags[slot];
    const int erdi = record.erdi[slot];
    if (flags & (kSlotAis | kSlotLop | kSlotUneq | kSlotPlm | kSlotTim | kSlotVcAis))
      events_[2][slot].push_back({h2_ns, 1});
    if ((flags & kSlotRdiP) || erdi == 5 || erdi == 6) events_[3][slot].push_back({h2_ns, 1});
  }
}

int PmModel::kind_of(uint32_t offset) const {
  for (int kind = 0; kind < kPmKinds; kind++) {
    if (offset >= kTables[kind] && offset < kTables[kind] + 4 * aoh::kSlots) return kind;
  }
  return -1;
}

void PmModel::write(uint32_t offset, uint32_t data, double time_ns) {
  if (offset >= AOH_BERMON_TCA_PATH_N_EBC && offset <= AOH_BERMON_TCA_PATH_PJC_NEG) {
    const int kind = static_cast<int>((offset - AOH_BERMON_TCA_PATH_N_EBC) / 4);
    threshold_[kind] = data & 0xFFFF;
    threshold_log_[kind].push_back({time_ns, threshold_[kind]});
  } else if (offset >= AOH_BERMON_PATH_TCA && offset < AOH_BERMON_PATH_TCA + 4 * aoh::kSlots) {
    clears_.push_back({static_cast<int>((offset - AOH_BERMON_PATH_TCA) / 4), data & 0x3F, time_ns});
  }
}

void PmModel::read(uint32_t offset, uint32_t value, double time_ns) {
  const bool table = kind_of(offset) >= 0 || (offset >= AOH_BERMON_PATH_TCA && offset < AOH_BERMON_PATH_TCA + 4 * aoh::kSlots);
  if (table || offset == AOH_BERMON_TCA_SUMMARY || offset == AOH_BERMON_STATUS) reads_.push_back({offset, value, time_ns});
}

bool PmModel::near_edge(double time_ns) const {
  for (double edge : edges_) {
    if (time_ns > edge - kReadSlackNs && time_ns < edge + kReadSlackNs) return true;
  }
  return false;
}

// Accepted edges at or before a time
int PmModel::second_of(double time_ns) const {
  return static_cast<int>(std::upper_bound(edges_.begin(), edges_.end(), time_ns) - edges_.begin());
}

void PmModel::count_range(int head, int kind, double from_ns, double to_ns, uint64_t& low, uint64_t& high) const {
  const double slack = defect_second(kind) ? kFrameNs : kEdgeSlackNs;
  low = 0;
  high = 0;
  for (const Event& event : events_[kind][head]) {
    if (event.time_ns >= from_ns + slack && event.time_ns < to_ns - slack) low += event.value;
    if (event.time_ns >= from_ns - slack && event.time_ns < to_ns + slack) high += event.value;
  }
  low = std::min<uint64_t>(low, kSaturation[kind]);
  high = std::min<uint64_t>(high, kSaturation[kind]);
}

// Sticky crossings of a head at a time, and whether every bit is certain there
uint32_t PmModel::tca_at(int head, double time_ns, bool& sure) const {
  sure = true;
  uint32_t bits = 0;
  for (int kind = 0; kind < kPmKinds; kind++) {
    if (defect_second(kind)) continue;

    // Find the crossing times of the kind, second by second
    std::vector<double> crossings;
    for (size_t second = 1; second <= edges_.size(); second++) {
      const double from = edges_[second - 1];
      const double to = second < edges_.size() ? edges_[second] : 1e300;
      uint64_t sum = 0;
      for (const Event& event : events_[kind][head]) {
        if (event.time_ns < from || event.time_ns >= to) continue;
        uint32_t threshold = 0;
        for (const auto& entry : threshold_log_[kind])
          if (entry.first <= event.time_ns) threshold = entry.second;
        const uint64_t before = sum;
        sum = std::min<uint64_t>(sum + event.value, kSaturation[kind]);
        if (threshold && before < threshold && sum >= threshold) crossings.push_back(event.time_ns);
        if (std::abs(event.time_ns - from) < kEdgeSlackNs && threshold) sure = false;
      }
    }

    // A bit stays until a clear of it comes after the crossing
    const uint32_t bit = 1u << kind;
    for (double crossing : crossings) {
      if (crossing > time_ns + kTcaSlackNs) continue;
      bool cleared = false;
      for (const Clear& clear : clears_) {
        if (clear.head != head || !(clear.bits & bit)) continue;
        if (clear.time_ns > crossing && clear.time_ns <= time_ns) cleared = true;
        if (std::abs(clear.time_ns - crossing) < kTcaSlackNs || std::abs(clear.time_ns - time_ns) < kTcaSlackNs)
          sure = false;
      }
      if (std::abs(crossing - time_ns) < kTcaSlackNs) sure = false;
      if (!cleared && crossing <= time_ns) bits |= bit;
    }
  }
  return bits;
}

void PmModel::judge(const Read& read) {
  const int seconds = second_of(read.time_ns);
  const bool valid = seconds >= 2;
  std::ostringstream text;
  text << "region 8 offset 0x" << std::hex << read.offset << std::dec << " read 0x" << std::hex << read.value
       << std::dec;

  if (read.offset == AOH_BERMON_STATUS) {
    if (near_edge(read.time_ns)) return;
    reads_checked_++;
    const uint32_t want = (seconds >= 1 ? AOH_BERMON_STATUS_COUNTING : 0) | (valid ? AOH_BERMON_STATUS_SNAP_VALID : 0) |
                          (static_cast<uint32_t>(seconds & 0xFFFF) << AOH_BERMON_STATUS_SECONDS_SHIFT);
    if (read.value != want) {
      text << ", model 0x" << std::hex << want;
      fail(text.str());
    }
    return;
  }

  if (read.offset == AOH_BERMON_TCA_SUMMARY) {
    uint32_t want = 0;
    uint32_t unsure = 0;
    for (int slot = 0; slot < aoh::kSlots; slot++) {
      if (!head_[slot]) continue;
      bool sure = true;
      if (tca_at(slot, read.time_ns, sure)) want |= 1u << (slot / 32);
      if (!sure) unsure |= 1u << (slot / 32);
    }
    summary_checked_++;
    if ((read.value & 0xFFFFFF & ~unsure) != (want & ~unsure)) {
      text << ", model 0x" << std::hex << want << " (unsure 0x" << unsure << ")";
      fail(text.str());
    }
    return;
  }

  if (read.offset >= AOH_BERMON_PATH_TCA && read.offset < AOH_BERMON_PATH_TCA + 4 * aoh::kSlots) {
    const int slot = static_cast<int>((read.offset - AOH_BERMON_PATH_TCA) / 4);
    bool sure = true;
    const uint32_t want = head_[slot] ? tca_at(slot, read.time_ns, sure) : 0;
    if (!sure) {
      reads_skipped_++;
      return;
    }
    reads_checked_++;
    const uint32_t judged = ~((threshold_[2] ? AOH_BERMON_TCA_N_DS : 0u) | (threshold_[3] ? AOH_BERMON_TCA_F_DS : 0u));
    if ((read.value & judged) != (want & judged)) {
      text << " (PATH_TCA of slot " << slot << "), model 0x" << std::hex << want;
      fail(text.str());
    }
    return;
  }

  const int kind = kind_of(read.offset);
  const int slot = static_cast<int>((read.offset - kTables[kind]) / 4);
  if (head_port_[slot] < 0) return;
  if (near_edge(read.time_ns)) {
    reads_skipped_++;
    return;
  }
  uint64_t low = 0, high = 0;
  if (valid && head_[slot]) count_range(slot, kind, edges_[seconds - 2], edges_[seconds - 1], low, high);
  reads_checked_++;
  if (read.value < low || read.value > high) {
    text << " (" << kNames[kind] << " of slot " << slot << ", second " << seconds - 1 << "), model " << low;
    if (high != low) text << " to " << high;
    fail(text.str());
  }
  if (valid && head_[slot]) second_reads_.push_back({slot, kind, seconds - 1, read.value});
}

// Two snapshots read on either side of an edge must hold every record of both seconds exactly
// once, and the records of one lane must fall in the old second up to one round and in the new
// one from there.
void PmModel::judge_pairs() {
  std::map<std::tuple<int, int, int>, uint32_t> value;
  for (const SecondRead& read : second_reads_) value[{read.head, read.kind, read.second}] = read.value;

  // Side of each record that lies close to an edge, per edge and lane
  std::map<std::pair<int, int>, std::vector<std::pair<double, bool>>> sides;
  for (const auto& [key, first] : value) {
    const auto [head, kind, second] = key;
    const auto next = value.find({head, kind, second + 1});
    if (next == value.end() || second + 1 > static_cast<int>(edges_.size()) - 1) continue;
    const double from = edges_[second - 1];
    const double middle = edges_[second];
    const double to = edges_[second + 1];
    uint64_t low = 0, high = 0;
    count_range(head, kind, from, to, low, high);
    pairs_checked_++;
    const uint64_t sum = uint64_t(first) + next->second;
    if (sum < low || sum > high) {
      std::ostringstream text;
      text << kNames[kind] << " of slot " << head << " reads " << first << " and " << next->second
           << " in seconds " << second << " and " << second + 1 << ", model " << low << (high != low ? " to " : "")
           << (high != low ? std::to_string(high) : "") << " over both";
      fail(text.str());
    }
    if (kind != static_cast<int>(PmKind::n_ebc)) continue;

    // Take the side of a single record near the middle edge when the rest is certain
    uint64_t certain = 0;
    std::vector<Event> close;
    for (const Event& event : events_[kind][head]) {
      if (event.time_ns >= from + kEdgeSlackNs && event.time_ns < middle - kEdgeSlackNs) certain += event.value;
      if (std::abs(event.time_ns - middle) < kEdgeSlackNs) close.push_back(event);
    }
    if (close.size() != 1) continue;
    const bool before = first == certain + static_cast<uint64_t>(std::min<int>(close[0].value, kSaturation[kind]));
    if (!before && first != certain) continue;
    sides[{second, head % 16}].push_back({close[0].time_ns, before});
  }

  for (auto& [key, list] : sides) {
    std::sort(list.begin(), list.end());
    size_t ahead = 0;
    bool ordered = true;
    for (size_t k = 0; k < list.size(); k++) {
      if (list[k].second) ahead++;
      if (k > 0 && list[k].second && !list[k - 1].second) ordered = false;
    }
    std::ostringstream text;
    text << "edge " << key.first << ", lane " << key.second << ": " << ahead << " of " << list.size()
         << " records before the edge";
    if (ahead > 0 && ahead < list.size()) straddled_++;
    if (!ordered) fail(text.str() + ", not in round order");
    splits_.push_back(text.str());
  }
  second_reads_.clear();
}

void PmModel::finish() {
  if (finished_) return;
  finished_ = true;
  for (const Read& read : reads_) judge(read);
  judge_pairs();

  // A run that asks for a straddled edge fails without one
  for (const auto& event : config_.events) {
    if (event.action == "pm" && !event.args.empty() && event.args[0] == "straddle" && straddled_ == 0)
      fail("no lane had its records on both sides of an edge");
  }
}

void PmModel::report(std::ostream& out) const {
  out << "pm: " << edges_.size() << " accepted edges, " << reads_checked_ << " snapshot and alert reads checked, "
      << reads_skipped_ << " too close to an edge, " << pairs_checked_ << " pairs of seconds, " << summary_checked_
      << " summary reads, " << straddled_ << " lanes straddling an edge" << std::endl;
  for (const auto& split : splits_) out << "pm: " << split << std::endl;
}

}  // namespace aoh_model
