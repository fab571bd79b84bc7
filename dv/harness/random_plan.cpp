// Random top-level runs

#include "random_plan.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <sstream>
#include <stdexcept>

#include "aoh_regs.h"
#include "options.h"
#include "rng.h"

namespace aoh {

namespace {

constexpr int64_t kFirstFrame = 8;
constexpr int64_t kTailFrames = 4;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

// Frames in which one resource is taken
class Timeline {
 public:
  explicit Timeline(int64_t frames = 0) : busy_(static_cast<size_t>(frames + 16), false) {}

  bool free(int64_t from, int64_t to) const {
    for (int64_t f = std::max<int64_t>(from, 0); f <= to; ++f) {
      if (f >= static_cast<int64_t>(busy_.size()) || busy_[f]) return false;
    }
    return true;
  }

  void take(int64_t from, int64_t to) {
    for (int64_t f = std::max<int64_t>(from, 0); f <= to && f < static_cast<int64_t>(busy_.size()); ++f) busy_[f] = true;
  }

 private:
  std::vector<bool> busy_;
};

class Planner {
 public:
  // SNCP takes its own stream, so the other events of a seed stay as they were
  Planner(RunConfig& config, const RandomDraw& draw)
      : config_(config),
        draw_(draw),
        rng_(config.seed * 0x9E3779B97F4A7C15ull + 0xA0C0ull),
        sncp_rng_(config.seed * 0xD1B54A32D192ED03ull + 0x5C9Full) {}

  std::string run();

 private:
  void draw_standards();
  void draw_map();
  std::string draw_port_map();
  void draw_port_episode(int port, int kind);
  void draw_path_episode(int port);
  void draw_swaps();
  std::vector<int64_t> draw_swap_frames();
  void draw_target(bool identity, bool multicast);
  void draw_sncp_groups(bool identity, int64_t swap, int64_t until);
  void draw_sncp_settings(int64_t frame);
  void draw_sncp_defects();
  int64_t sncp_episode(int slot, int64_t from, int64_t to);
  std::string source_text(int slot) const;
  void draw_reads();
  void add(int64_t frame, int port, int slot, const std::string& action, std::vector<std::string> args = {});
  int64_t pick_frame(int64_t length);
  int64_t last() const { return static_cast<int64_t>(config_.frames) - kTailFrames; }

  RunConfig& config_;
  RandomDraw draw_;
  Rng rng_;
  Rng sncp_rng_;
  std::vector<std::string> map_lists_;
  std::vector<std::vector<int>> heads_;
  std::vector<Timeline> disrupt_;
  std::vector<Timeline> paths_;
  std::vector<Timeline> line_;
  std::vector<Timeline> head_busy_;
  std::vector<int> tally_;
  std::array<uint8_t, kPorts> k1_{};
  std::array<uint8_t, kPorts> k2_{};

  // Map banks as the plan leaves them, entries of output heads only
  struct Entry {
    int working = 0;
    int protect = 0;
    uint32_t mode = AOH_XC_MODE_WORKING;
    bool operator==(const Entry& other) const {
      return working == other.working && protect == other.protect && mode == other.mode;
    }
  };
  std::vector<Entry> banks_[2];
  std::vector<Entry> target_;
  int active_ = 0;

  // SNCP output groups and the frames in which their entry is active
  struct SncpGroup {
    int head = 0;
    int working = 0;
    int protect = 0;
    int64_t from = 0;
    int64_t until = 0;
  };
  std::vector<SncpGroup> sncp_;
  bool sncp_settings_ = false;
  uint32_t hold_off_ = 0;
  uint32_t wtr_ = 0;
  bool revertive_ = false;
};

void Planner::draw_standards() {
  for (int port = 0; port < kPorts; ++port) {
    config_.standard[port] = rng_.below(2) ? Std::sdh : Std::sonet;
    config_.vote[port] = config_.standard[port] == Std::sonet ? Vote::eight_of_ten : Vote::majority;
  }
  if (config_.mode == LineMode::x1_768) {
    for (int port = 1; port < kPorts; ++port) {
      config_.standard[port] = config_.standard[0];
      config_.vote[port] = config_.vote[0];
    }
  }
}

// Draw a --map list for one port, biggest groups first so that it always fits
std::string Planner::draw_port_map() {
  std::vector<std::pair<const char*, int>> items;
  if (config_.mode == LineMode::x1_768) {
    if (rng_.below(10) == 0) return "sts768c";
    items = {{"sts192c", static_cast<int>(rng_.below(3))}, {"sts48c", static_cast<int>(rng_.below(4))},
             {"sts12c", static_cast<int>(rng_.below(7))}, {"sts3c", static_cast<int>(rng_.below(11))}};
  } else {
    if (rng_.below(8) == 0) return "sts192c";
    items = {{"sts48c", static_cast<int>(rng_.below(3))}, {"sts12c", static_cast<int>(rng_.below(5))},
             {"sts3c", static_cast<int>(rng_.below(9))}};
  }
  std::string text;
  for (const auto& item : items) {
    if (item.second == 0) continue;
    text += item.first;
    if (item.second > 1) text += "*" + std::to_string(item.second);
    text += ",";
  }
  return text + "sts1*...";
}

void Planner::draw_map() {
  config_.map.fill(CType::sts1);
  for (int port = 0; port < config_.ports(); ++port) {
    // Place the list on a scratch copy and keep this port's lanes
    std::string list;
    RunConfig scratch = config_;
    for (int attempt = 0;; ++attempt) {
      list = draw_port_map();
      try {
        scratch.map.fill(CType::sts1);
        parse_map(list, scratch);
        break;
      } catch (const std::runtime_error&) {
        if (attempt == 20) throw;
      }
    }
    for (int entry = 0; entry < kMapEntries; ++entry) {
      if (lane_port(entry / 16, config_.mode) == port) config_.map[entry] = scratch.map[entry];
    }
    map_lists_.push_back(list);
  }
}

void Planner::add(int64_t frame, int port, int slot, const std::string& action, std::vector<std::string> args) {
  ScenarioEvent event;
  event.frame = static_cast<uint64_t>(frame);
  event.port = port;
  event.slot = slot;
  event.action = action;
  event.args = std::move(args);
  event.line = static_cast<int>(config_.events.size()) + 1;
  config_.events.push_back(event);
}

// First frame of an episode that takes `length` frames and ends before the tail
int64_t Planner::pick_frame(int64_t length) {
  const int64_t latest = last() - length;
  if (latest < kFirstFrame) return -1;
  return kFirstFrame + static_cast<int64_t>(rng_.below(static_cast<uint64_t>(latest - kFirstFrame + 1)));
}

// Line episodes: AIS-L and LOS disturb every path of the port, so no path
// episode may overlap them. RDI-L, K1/K2 and S1 share the line overhead.
void Planner::draw_port_episode(int port, int kind) {
  const bool sonet = config_.standard[port] == Std::sonet;
  switch (kind) {
    case 0: {
      const int64_t length = 6 + static_cast<int64_t>(rng_.below(4));
      const int64_t f = pick_frame(length + 6);
      if (f < 0 || !disrupt_[port].free(f - 2, f + length + 6) || !paths_[port].free(f - 2, f + length + 6) ||
          !line_[port].free(f - 1, f + length + 6))
        return;
      disrupt_[port].take(f - 2, f + length + 6);
      line_[port].take(f - 1, f + length + 6);
      add(f, port, -1, "ais_l", {"on"});
      add(f + length, port, -1, "ais_l", {"off"});
      ++tally_[0];
      return;
    }
    case 1: {
      const int64_t length = 2 + static_cast<int64_t>(rng_.below(3));
      const int64_t f = pick_frame(length + 8);
      if (f < 0 || !disrupt_[port].free(f - 2, f + length + 8) || !paths_[port].free(f - 2, f + length + 8) ||
          !line_[port].free(f - 1, f + length + 8))
        return;
      disrupt_[port].take(f - 2, f + length + 8);
      line_[port].take(f - 1, f + length + 8);
      add(f, port, -1, "los", {"on"});
      add(f + length, port, -1, "los", {"off"});
      ++tally_[1];
      return;
    }
    case 2: {
      const int64_t length = 7 + static_cast<int64_t>(rng_.below(3));
      const int64_t f = pick_frame(length + 6);
      if (f < 0 || !disrupt_[port].free(f - 1, f + length + 6) || !line_[port].free(f - 1, f + length + 6)) return;
      line_[port].take(f - 1, f + length + 6);
      add(f, port, -1, "rdi_l", {"on"});
      add(f + length, port, -1, "rdi_l", {"off"});
      ++tally_[2];
      return;
    }
    case 3: {
      // Keep K2[2:0] off the AIS-L and RDI-L codes
      const int64_t f = pick_frame(7);
      if (f < 0 || !disrupt_[port].free(f - 1, f + 6) || !line_[port].free(f - 1, f + 6)) return;
      line_[port].take(f - 1, f + 6);
      k1_[port] = static_cast<uint8_t>(rng_.next());
      k2_[port] = static_cast<uint8_t>((rng_.next() & 0xF8) | rng_.below(6));
      add(f, port, -1, "k1", {hex(k1_[port])});
      add(f, port, -1, "k2", {hex(k2_[port])});
      add(f + 5, port, -1, "check", {"aps", hex(k1_[port] | k2_[port] << 8)});
      ++tally_[3];
      return;
    }
    case 4: {
      const int64_t wait = sonet ? 11 : 6;
      const int64_t f = pick_frame(wait + 2);
      if (f < 0 || !disrupt_[port].free(f - 1, f + wait + 1) || !line_[port].free(f - 1, f + wait + 1)) return;
      line_[port].take(f - 1, f + wait + 1);
      const uint8_t s1 = static_cast<uint8_t>(rng_.next());
      add(f, port, -1, "s1", {hex(s1)});
      add(f + wait, port, -1, "check", {"ssm", hex(s1)});
      ++tally_[4];
      return;
    }
    default: {
      const int64_t f = pick_frame(2);
      if (f < 0 || !disrupt_[port].free(f - 1, f + 1)) return;
      add(f, port, -1, kind == 5 ? "b1" : "b2", {std::to_string(1 + rng_.below(8))});
      ++tally_[kind];
      return;
    }
  }
}

// Path episodes on one head, spaced so that every pointer change meets the
// 3-frame rule of the interpreter and every defect has time to clear.
void Planner::draw_path_episode(int port) {
  const auto& heads = heads_[port];
  const int slot = heads[rng_.below(heads.size())];
  Timeline& head = head_busy_[slot];
  const int kind = static_cast<int>(rng_.below(10));

  int64_t length = 0;
  int64_t settle = 0;
  switch (kind) {
    case 0: case 1: case 2: length = 1; settle = 4; break;
    case 3: length = 1; settle = 6; break;
    case 4: length = 4 + static_cast<int64_t>(rng_.below(4)); settle = 4; break;
    case 5: length = 9 + static_cast<int64_t>(rng_.below(2)); settle = 5; break;
    case 6: length = 13; settle = 5; break;
    case 7: length = 7 + static_cast<int64_t>(rng_.below(3)); settle = 6; break;
    case 8: length = 1; settle = 1; break;
    default: length = 1 + static_cast<int64_t>(rng_.below(3)); settle = 1; break;
  }
  const int64_t f = pick_frame(length + settle);
  const int64_t end = f + length + settle - 1;
  const int64_t quiet = kind == 6 ? 7 : 1;
  if (f < 0 || !head.free(f - quiet, end) || !disrupt_[port].free(f - 1, end)) return;
  head.take(f - 1, end);
  paths_[port].take(f - 1, end);

  const std::string offset = std::to_string(rng_.below(kOffsets));
  switch (kind) {
    case 0: add(f, port, slot, "ptr", {"inc"}); break;
    case 1: add(f, port, slot, "ptr", {"dec"}); break;
    case 2: add(f, port, slot, "ptr", {"ndf", offset}); break;
    case 3: add(f, port, slot, "ptr", {"offset", offset}); break;
    case 4:
      add(f, port, slot, "ptr", {"ais"});
      add(f + length, port, slot, "ptr", {"normal"});
      break;
    case 5:
      for (int64_t k = 0; k < length; ++k) add(f + k, port, slot, "ptr", {"invalid"});
      break;
    case 6:
      // Restart the LOP window at a known frame with one NDF and three normal
      // pointers, so that the window and the 8-NDF rule both give LOP at the
      // eighth NDF of the run
      add(f, port, slot, "ptr", {"ndf", offset});
      for (int64_t k = 4; k < length; ++k) add(f + k, port, slot, "ptr", {"ndf", offset});
      break;
    case 7:
      add(f, port, slot, "uneq", {"on"});
      add(f + length, port, slot, "uneq", {"off"});
      break;
    case 8: add(f, port, slot, "b3", {std::to_string(1 + rng_.below(8))}); break;
    default:
      add(f, port, slot, "g1", {hex(static_cast<uint32_t>(1 + rng_.below(8)) << 4)});
      add(f + length, port, slot, "g1", {"0x0"});
      break;
  }
  ++tally_[7 + kind];
}

// Swap frames, at least 7 apart, the first drawn among frames that already carry events
std::vector<int64_t> Planner::draw_swap_frames() {
  std::vector<int64_t> busy;
  for (const auto& event : config_.events) {
    const int64_t f = static_cast<int64_t>(event.frame);
    if (f >= kFirstFrame && f <= last() - 3) busy.push_back(f);
  }

  const int count = static_cast<int>(2 + rng_.below(3));
  Timeline swaps(static_cast<int64_t>(config_.frames));
  std::vector<int64_t> frames;
  for (int k = 0; k < 4 * count && static_cast<int>(frames.size()) < count; ++k) {
    const bool shared = !busy.empty() && (frames.empty() || rng_.below(2) == 0);
    const int64_t f = shared ? busy[rng_.below(busy.size())] : pick_frame(3);
    if (f < 0 || !swaps.free(f - 3, f + 3)) continue;
    swaps.take(f - 3, f + 3);
    frames.push_back(f);
  }
  std::sort(frames.begin(), frames.end());
  return frames;
}

// Draw the next active map: a permutation among a few groups of each type and
// a multicast of one input group, within a budget of slots, or the identity
void Planner::draw_target(bool identity, bool multicast) {
  target_.assign(kSlots, Entry{});
  for (int slot = 0; slot < kSlots; ++slot) target_[slot] = Entry{slot, slot, AOH_XC_MODE_WORKING};
  if (identity) return;

  // Output groups take input groups of their own type, so heads are drawn by type
  std::vector<std::vector<int>> by_type(6);
  for (const auto& heads : heads_) {
    for (const int head : heads) by_type[static_cast<int>(config_.map[slot_entry(head)])].push_back(head);
  }
  int budget = 384;
  std::vector<int> moved;
  for (int type = 0; type < 6; ++type) {
    auto heads = by_type[type];
    const int size = group_size(static_cast<CType>(type));
    if (heads.size() < 2 || rng_.below(3) == 0) continue;
    for (size_t k = heads.size(); k > 1; --k) std::swap(heads[k - 1], heads[rng_.below(k)]);
    const int count = std::min<int>({static_cast<int>(heads.size()), static_cast<int>(2 + rng_.below(7)), budget / size});
    if (count < 2) continue;
    budget -= count * size;

    // Rotate the drawn heads, so that every one of them changes source
    for (int k = 0; k < count; ++k) {
      target_[heads[k]].working = heads[(k + 1) % count];
      moved.push_back(heads[k]);
    }
  }

  if (multicast) {
    std::vector<int> types;
    for (int type = 0; type < 6; ++type) {
      const int size = group_size(static_cast<CType>(type));
      if (by_type[type].size() >= 3 && (size <= 12 || 2 * size <= budget)) types.push_back(type);
    }
    if (!types.empty()) {
      auto heads = by_type[types[rng_.below(types.size())]];
      for (size_t k = heads.size(); k > 1; --k) std::swap(heads[k - 1], heads[rng_.below(k)]);
      const int count = std::min<int>(static_cast<int>(heads.size()), static_cast<int>(3 + rng_.below(3)));
      for (int k = 1; k < count; ++k) {
        target_[heads[k]].working = heads[0];
        moved.push_back(heads[k]);
      }
      ++tally_[20];
    }
  }

  // Give some moved heads protect mode with another working source
  std::sort(moved.begin(), moved.end());
  moved.erase(std::unique(moved.begin(), moved.end()), moved.end());
  for (const int head : moved) {
    Entry& entry = target_[head];
    entry.protect = entry.working;
    if (rng_.below(4) != 0) continue;
    const auto& heads = by_type[static_cast<int>(config_.map[slot_entry(head)])];
    entry.working = heads[rng_.below(heads.size())];
    entry.mode = AOH_XC_MODE_PROTECT;
  }
}

// Put one to four output groups of a drawn map into SNCP mode, each with a
// working and a protect input group of its own type
void Planner::draw_sncp_groups(bool identity, int64_t swap, int64_t until) {
  // Keep the groups of the swap before in three quarters of the swaps
  const bool keep = sncp_rng_.below(4) != 0;
  for (SncpGroup& group : sncp_) {
    if (!keep || group.until != swap) continue;
    target_[group.head] = Entry{group.working, group.protect, AOH_XC_MODE_SNCP};
    group.until = until;
  }
  if (identity || sncp_rng_.below(5) == 0) return;
  std::vector<std::vector<int>> by_type(6);
  for (const auto& heads : heads_) {
    for (const int head : heads) by_type[static_cast<int>(config_.map[slot_entry(head)])].push_back(head);
  }
  std::vector<int> types;
  for (int type = 0; type < 6; ++type) {
    if (by_type[type].size() >= 2 && group_size(static_cast<CType>(type)) <= 48) types.push_back(type);
  }
  if (types.empty()) return;

  int budget = 96;
  const int count = static_cast<int>(1 + sncp_rng_.below(4));
  for (int k = 0; k < count; ++k) {
    const auto& heads = by_type[types[sncp_rng_.below(types.size())]];
    const int size = group_size(config_.map[slot_entry(heads[0])]);
    const int output = heads[sncp_rng_.below(heads.size())];
    if (size > budget || target_[output].mode == AOH_XC_MODE_SNCP) continue;
    const size_t working = sncp_rng_.below(heads.size());
    const size_t protect = (working + 1 + sncp_rng_.below(heads.size() - 1)) % heads.size();
    if (!sncp_settings_) draw_sncp_settings(swap);
    target_[output] = Entry{heads[working], heads[protect], AOH_XC_MODE_SNCP};
    sncp_.push_back(SncpGroup{output, heads[working], heads[protect], swap, until});
    budget -= size;
    ++tally_[22];
  }
}

// Selector settings, written once before the first swap into SNCP mode
void Planner::draw_sncp_settings(int64_t frame) {
  sncp_settings_ = true;
  static const uint32_t hold_offs[] = {0, 0, 1, 2};
  hold_off_ = hold_offs[sncp_rng_.below(4)];
  wtr_ = static_cast<uint32_t>(sncp_rng_.below(3));
  revertive_ = sncp_rng_.below(2) == 0;
  add(frame, 0, -1, "xc", {"hold_off", std::to_string(hold_off_)});
  add(frame, 0, -1, "xc", {"wtr", std::to_string(wtr_)});
  add(frame, 0, -1, "xc", {revertive_ ? "revertive" : "nonrevertive"});
}

// One AIS-P or LOP-P episode on an input head that ends by frame `to`, if the head
// and its port are free. AIS-P is declared at the third all-ones pointer and LOP-P
// at the eighth invalid one, and both clear three frames after the last. Returns the
// last frame of the episode, or -1.
int64_t Planner::sncp_episode(int slot, int64_t from, int64_t to) {
  const int port = lane_port(slot % 16, config_.mode);
  const int64_t room = to - from - 3;
  const bool lop = room >= 10 && sncp_rng_.below(4) == 0;
  const int64_t length = lop ? 9 + static_cast<int64_t>(sncp_rng_.below(2))
                             : std::min<int64_t>(room, 3 + hold_off_ + static_cast<int64_t>(sncp_rng_.below(3)));
  const int64_t end = from + length + 3;
  if (length < 3 || !head_busy_[slot].free(from - 1, end) || !disrupt_[port].free(from - 1, end)) return -1;
  head_busy_[slot].take(from - 1, end);
  paths_[port].take(from - 1, end);
  if (lop) {
    for (int64_t k = 0; k < length; ++k) add(from + k, port, slot, "ptr", {"invalid"});
  } else {
    add(from, port, slot, "ptr", {"ais"});
    add(from + length, port, slot, "ptr", {"normal"});
  }
  ++tally_[23];
  return end;
}

// Defects on the sources of every SNCP group, on the working and the protect
// source in turn, a third of them overlapping the one before
void Planner::draw_sncp_defects() {
  for (const SncpGroup& group : sncp_) {
    const int64_t to = group.until - 1;
    int64_t next = group.from + 2 + static_cast<int64_t>(sncp_rng_.below(2));
    int64_t last_start = -1;
    for (int k = 0; k < 3 && next < to; ++k) {
      const bool overlap = last_start >= 0 && sncp_rng_.below(3) == 0;
      const int64_t from = overlap ? last_start + 1 + static_cast<int64_t>(sncp_rng_.below(2)) : next;
      const int source = (k % 2 == 0) != (sncp_rng_.below(5) == 0) ? group.working : group.protect;
      const int64_t end = sncp_episode(source, from, to);
      if (end < 0) {
        next += 2;
        continue;
      }
      last_start = from;
      next = std::max(next, end + 1 + static_cast<int64_t>(wtr_));
    }

    // Read the selector back before the entry can change
    const int64_t read = std::min(to, last() + 1);
    const int port = lane_port(group.head % 16, config_.mode);
    add(read, port, group.head, "xc", {"read", "count"});
    add(read, port, group.head, "xc", {"read", "state"});
  }
}

// PORT:STS of a slot, as xc events name their sources
std::string Planner::source_text(int slot) const {
  const int port = lane_port(slot % 16, config_.mode);
  return std::to_string(port) + ":" + std::to_string(position_sts(slot_position(slot, config_.mode), config_.mode));
}

// Bank swaps: write the standby entries that differ from the drawn map, whole
// groups at a time, then request the swap. The standby bank holds the map that
// was active before the previous swap.
void Planner::draw_swaps() {
  banks_[0].assign(kSlots, Entry{});
  for (int slot = 0; slot < kSlots; ++slot) banks_[0][slot] = Entry{slot, slot, AOH_XC_MODE_WORKING};
  banks_[1] = banks_[0];
  active_ = 0;

  const auto frames = draw_swap_frames();
  static const char* modes[] = {"working", "protect", "sncp"};
  for (size_t k = 0; k < frames.size(); ++k) {
    const bool identity = k > 0 && (k + 1 == frames.size() || rng_.below(4) == 0);
    draw_target(identity, k == 0);
    draw_sncp_groups(identity, frames[k], k + 1 < frames.size() ? frames[k + 1] : last());
    auto& standby = banks_[active_ ^ 1];
    for (const auto& heads : heads_) {
      for (const int head : heads) {
        const Entry& entry = target_[head];
        if (standby[head] == entry) continue;
        standby[head] = entry;
        add(frames[k], lane_port(head % 16, config_.mode), head, "xc",
            {"map", source_text(entry.working), source_text(entry.protect), modes[entry.mode]});
        if (entry.working != head || entry.protect != head) ++tally_[19];
      }
    }
    add(frames[k], 0, -1, "xc_swap");
    active_ ^= 1;
    ++tally_[identity ? 18 : 17];
  }
}

// Reads of status and counters that the model compares with its own state
void Planner::draw_reads() {
  const int count = static_cast<int>(3 + rng_.below(6));
  for (int k = 0; k < count; ++k) {
    const int port = static_cast<int>(rng_.below(config_.ports()));
    const auto& heads = heads_[port];
    const int head = heads[rng_.below(heads.size())];
    const int slot = position_slot(port, static_cast<int>(rng_.below(config_.sts_per_port())), config_.mode);
    uint32_t addr = 0;
    switch (rng_.below(9)) {
      case 0: addr = AOH_REGION_BASE(AOH_REGION_RXFRM) + AOH_RXFRM_PORT(port) + AOH_RXFRM_STATUS; break;
      case 1: addr = AOH_REGION_BASE(AOH_REGION_RXFRM) + AOH_RXFRM_PORT(port) + AOH_RXFRM_B1_COUNT; break;
      case 2: addr = AOH_REGION_BASE(AOH_REGION_RXLINE) + AOH_RXLINE_PORT(port) + AOH_RXLINE_STATUS; break;
      case 3: addr = AOH_REGION_BASE(AOH_REGION_RXLINE) + AOH_RXLINE_PORT(port) + AOH_RXLINE_B2_COUNT; break;
      case 4: addr = AOH_REGION_BASE(AOH_REGION_HOPTR) + AOH_HOPTR_STATUS + 4u * slot; break;
      case 5: addr = AOH_REGION_BASE(AOH_REGION_HOPTR) + AOH_HOPTR_PJE_INC + 4u * head; break;
      case 6: addr = AOH_REGION_BASE(AOH_REGION_HOPTR) + AOH_HOPTR_PJE_DEC + 4u * head; break;
      case 7: addr = AOH_REGION_BASE(AOH_REGION_HOPOH) + AOH_HOPOH_SLOT(AOH_HOPOH_REI_COUNT, head); break;
      default: addr = AOH_REGION_BASE(AOH_REGION_ALARM) + AOH_ALARM_PORT_STATE(port); break;
    }
    add(kFirstFrame + static_cast<int64_t>(rng_.below(config_.frames - kFirstFrame)), 0, -1, "read", {hex(addr)});
    ++tally_[21];
  }
}

std::string Planner::run() {
  if (draw_.standard) draw_standards();
  if (draw_.map) draw_map();
  if (config_.frames < static_cast<uint64_t>(kFirstFrame + kTailFrames + 4))
    throw std::runtime_error("--scenario random needs at least 16 frames");

  // Collect the group heads of every port
  const int64_t frames = static_cast<int64_t>(config_.frames);
  heads_.assign(config_.ports(), {});
  for (int port = 0; port < config_.ports(); ++port) {
    for (int p = 0; p < config_.sts_per_port(); ++p) {
      const int slot = position_slot(port, p, config_.mode);
      if (head_slot(slot, config_) == slot) heads_[port].push_back(slot);
    }
  }
  disrupt_.assign(config_.ports(), Timeline(frames));
  paths_.assign(config_.ports(), Timeline(frames));
  line_.assign(config_.ports(), Timeline(frames));
  head_busy_.assign(kSlots, Timeline(frames));
  tally_.assign(24, 0);

  // Draw line episodes first, then fill the free frames with path episodes
  config_.events.clear();
  const int port_tries = static_cast<int>(config_.frames / 6);
  const int path_tries = static_cast<int>(config_.frames / (config_.ports() == 1 ? 1 : 2));
  for (int port = 0; port < config_.ports(); ++port) {
    if (rng_.below(config_.ports() == 1 ? 4 : 2) == 0) draw_port_episode(port, static_cast<int>(rng_.below(2)));
    for (int k = 0; k < port_tries; ++k) draw_port_episode(port, 2 + static_cast<int>(rng_.below(5)));
  }
  for (int port = 0; port < config_.ports(); ++port) {
    for (int k = 0; k < path_tries; ++k) draw_path_episode(port);
  }
  draw_swaps();
  draw_sncp_defects();
  draw_reads();
  std::stable_sort(config_.events.begin(), config_.events.end(),
                   [](const ScenarioEvent& a, const ScenarioEvent& b) { return a.frame < b.frame; });

  // Write the plan in the scenario syntax
  std::ostringstream text;
  text << "# random plan of seed " << config_.seed << ", " << config_.frames << " frames\n";
  text << "# std";
  for (int port = 0; port < config_.ports(); ++port) text << (config_.standard[port] == Std::sdh ? " sdh" : " sonet");
  text << "\n";
  for (size_t port = 0; port < map_lists_.size(); ++port) text << "# map port " << port << ": " << map_lists_[port] << "\n";
  static const char* names[] = {"AIS-L", "LOS", "RDI-L", "K1/K2", "S1", "B1", "B2", "inc", "dec", "NDF", "jump",
                                "AIS-P", "LOP invalid", "LOP NDF", "UNEQ", "B3", "REI-P", "swap", "swap to identity",
                                "group moved", "multicast", "read", "SNCP group", "SNCP defect"};
  text << "# drawn:";
  for (size_t k = 0; k < tally_.size(); ++k) text << " " << names[k] << " " << tally_[k] << (k + 1 < tally_.size() ? "," : "");
  text << "\n";
  for (const auto& event : config_.events) {
    text << "frame " << event.frame << " port " << event.port;
    if (event.slot >= 0) text << " sts " << position_sts(slot_position(event.slot, config_.mode), config_.mode);
    text << " " << event.action;
    for (const auto& arg : event.args) text << " " << arg;
    text << "\n";
  }
  return text.str();
}

}  // namespace

std::string draw_random_plan(RunConfig& config, const RandomDraw& draw) {
  Planner planner(config, draw);
  return planner.run();
}

// Slot of an xc source written PORT:STS, or @ for the event's own slot
int PlanAgent::source_slot(const std::string& text, int slot) const {
  if (text == "@") return slot;
  const size_t colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("xc: source must be PORT:STS, not " + text);
  return sts_slot(std::stoi(text.substr(0, colon)), std::stoi(text.substr(colon + 1)), config_.mode);
}

bool PlanAgent::handles(const ScenarioEvent& event) const {
  return event.action == "xc_swap" || event.action == "check";
}

void PlanAgent::fail(const std::string& what) {
  std::printf("plan check FAILED: %s\n", what.c_str());
  failures_.push_back(what);
}

void PlanAgent::expect(uint32_t addr, uint32_t mask, uint32_t want, int resp, const std::string& what) {
  axi_.read(addr, [this, mask, want, resp, what](const AxiAccess& access) {
    ++checks_;
    char text[200];
    if (access.resp != resp) {
      std::snprintf(text, sizeof text, "%s: read 0x%05x answered %d, expected %d", what.c_str(), access.addr,
                    access.resp, resp);
      fail(text);
    } else if (resp == 0 && (access.data & mask) != want) {
      std::snprintf(text, sizeof text, "%s: read 0x%05x = 0x%08x, expected 0x%x under mask 0x%x", what.c_str(),
                    access.addr, access.data, want, mask);
      fail(text);
    } else {
      ++passed_;
    }
  });
}

void PlanAgent::start(const ScenarioEvent& event, uint64_t frame) {
  if (event.action == "check" && event.args.at(0) == "reg") {
    // check reg ADDR VALUE [MASK]: one read of a register, all hexadecimal
    const uint32_t addr = static_cast<uint32_t>(std::stoul(event.args.at(1), nullptr, 16));
    const uint32_t want = static_cast<uint32_t>(std::stoul(event.args.at(2), nullptr, 16));
    const uint32_t mask = event.args.size() > 3 ? static_cast<uint32_t>(std::stoul(event.args[3], nullptr, 16)) : 0xFFFFFFFFu;
    std::printf("frame %" PRIu64 ": check register 0x%05x, expect 0x%x under mask 0x%x\n", frame, addr, want, mask);
    expect(addr, mask, want & mask, 0, "frame " + std::to_string(frame) + " register");
    return;
  }
  if (event.action == "check") {
    const uint32_t base = AOH_REGION_BASE(AOH_REGION_RXLINE) + AOH_RXLINE_PORT(event.port);
    const uint32_t want = static_cast<uint32_t>(std::stoul(event.args.at(1), nullptr, 16));
    const bool aps = event.args.at(0) == "aps";
    const std::string what = "frame " + std::to_string(frame) + " port " + std::to_string(event.port) +
                             (aps ? " accepted K1/K2" : " accepted S1");
    std::printf("frame %" PRIu64 ": check %s of port %d, expect 0x%x\n", frame, aps ? "APS" : "SSM", event.port, want);
    expect(base + (aps ? AOH_RXLINE_APS : AOH_RXLINE_SSM), aps ? 0xFFFFu : 0xFFu, want, 0, what);
    return;
  }

  // Bank swap: learn from BUILD whether the cross-connect is there
  const uint32_t csr = AOH_REGION_BASE(AOH_REGION_CSR);
  axi_.read(csr + AOH_CSR_BUILD, [this, frame](const AxiAccess& access) {
    const uint32_t xc = AOH_REGION_BASE(AOH_REGION_XC);
    has_xc_ = access.resp == 0 && (access.data & AOH_CSR_BUILD_HAS_XC) ? 1 : 0;
    if (!has_xc_) {
      std::printf("frame %" PRIu64 ": bank swap without the cross-connect, region 14 must answer DECERR\n", frame);
      axi_.write(xc + AOH_XC_SWAP, AOH_XC_SWAP_REQUEST, [this](const AxiAccess& write) {
        ++checks_;
        if (write.resp != 3) fail("SWAP write without the cross-connect answered " + std::to_string(write.resp));
        else ++passed_;
      });
      expect(xc + AOH_XC_SWAP_COUNT, 0, 0, 3, "SWAP_COUNT without the cross-connect");
      return;
    }

    // Note the head entries that the xc map events of this frame wrote
    written_.clear();
    for (const auto& map : config_.events) {
      if (map.frame != frame || map.action != "xc" || map.args.size() < 4 || map.args[0] != "map") continue;
      const uint32_t mode = map.args[3] == "protect" ? AOH_XC_MODE_PROTECT
                            : map.args[3] == "sncp"  ? AOH_XC_MODE_SNCP
                                                     : AOH_XC_MODE_WORKING;
      const int head = head_slot(map.slot, config_);
      written_.emplace_back(head, AOH_XC_MAP(head_slot(source_slot(map.args[1], map.slot), config_),
                                             head_slot(source_slot(map.args[2], map.slot), config_), mode));
    }
    std::printf("frame %" PRIu64 ": bank swap from bank %d after %zu group entries written\n", frame, active_bank_,
                written_.size());
    axi_.write(xc + AOH_XC_SWAP, AOH_XC_SWAP_REQUEST, [this](const AxiAccess& write) {
      ++checks_;
      if (write.resp != 0) fail("SWAP request answered " + std::to_string(write.resp));
      else ++passed_;
    });
    ++swaps_requested_;
    ++swaps_unread_;
    verify_at_ = frame + 2;
  });
}

void PlanAgent::verify_swap() {
  const uint32_t xc = AOH_REGION_BASE(AOH_REGION_XC);
  active_bank_ ^= 1;
  std::printf("bank swap: expect bank %d active, %d swaps counted\n", active_bank_, swaps_unread_);
  expect(xc + AOH_XC_SWAP, AOH_XC_SWAP_PENDING | AOH_XC_SWAP_ACTIVE,
         static_cast<uint32_t>(active_bank_) << AOH_XC_SWAP_ACTIVE_SHIFT, 0, "SWAP after the swap");
  expect(xc + AOH_XC_SWAP_COUNT, 0xFFFFFFFFu, static_cast<uint32_t>(swaps_unread_), 0, "SWAP_COUNT");
  swaps_unread_ = 0;
  for (size_t k = 0; k < written_.size() && k < 8; ++k) {
    const auto& entry = written_[k];
    expect(xc + AOH_XC_SLOT(AOH_XC_MAP_ACTIVE, entry.first), 0xFFFFFFFFu, entry.second, 0,
           "MAP_ACTIVE of slot " + std::to_string(entry.first));
  }
}

void PlanAgent::frame(uint64_t frame) {
  if (verify_at_ && frame == verify_at_) {
    verify_at_ = 0;
    verify_swap();
  }
}

void PlanAgent::print_summary() const {
  if (checks_ == 0 && failures_.empty()) return;
  std::printf("plan checks: %" PRIu64 " accesses checked, %" PRIu64 " as expected, %zu failed; %d bank swaps%s\n", checks_,
              passed_, failures_.size(), swaps_requested_, has_xc_ == 0 ? " (no cross-connect, DECERR checked)" : "");
}

}  // namespace aoh
