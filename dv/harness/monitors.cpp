// Line, drop and payload monitors

#include "monitors.h"

#include <algorithm>
#include <cstdio>
#include <map>

namespace aoh {

PayloadTracker::PayloadTracker(const RunConfig& config, bool deferred) : slots_(kSlots), deferred_(deferred) {
  std::map<int, int> members;
  for (int port = 0; port < config.ports(); ++port) {
    for (int p = 0; p < config.sts_per_port(); ++p) place(config, position_slot(port, p, config.mode), members);
  }
}

// Give a slot its group from the map, ranked among the members placed so far
PayloadTracker::Slot& PayloadTracker::place(const RunConfig& config, int slot, std::map<int, int>& members) {
  Slot& state = slots_[slot];
  state.head = head_slot(slot, config);
  state.size = group_size(config.map[slot_entry(slot)]);
  state.rank = members[state.head]++;
  return state;
}

void PayloadTracker::regroup(const RunConfig& config, int port, uint64_t frame, int frames) {
  std::map<int, int> members;
  for (int p = 0; p < config.sts_per_port(); ++p) {
    const int slot = position_slot(port, p, config.mode);
    Slot& state = place(config, slot, members);
    state.follow = false;
    state.wait_offset = false;
    state.cut_spe = -1;
    state.held_length = 0;
    state.held_breaks = 0;
    state.held_bytes = 0;

    // End the open-ended blindness of a line that ran ahead of the map
    if (state.blind_until > kMapWait) state.blind_until = 0;
    disturb(slot, frame, frames, true);
  }
}

void PayloadTracker::error(const char* what, int slot, uint64_t frame) {
  const bool order = std::string(what) != "payload byte";
  if (!first_error.empty() && (!order || !first_break.empty())) return;
  char text[160];
  std::snprintf(text, sizeof text, "%s at slot %d, frame %llu", what, slot, static_cast<unsigned long long>(frame));
  if (first_error.empty()) first_error = text;
  if (order && first_break.empty()) first_break = text;
}

void PayloadTracker::disturb(int slot, uint64_t frame, int frames, bool blind) {
  Slot& state = slots_[slot];
  if (slot == trace_slot && (state.index >= 0 || state.quiet_from != frame + frames))
    std::printf("trace %s slot %d frame %llu: restart, quiet for %d frames%s at index %d\n", trace_name, slot,
                static_cast<unsigned long long>(frame), frames, blind ? " (blind)" : "", state.index);
  state.follow = false;
  state.quiet_from = frame + frames;
  if (blind) state.blind_until = std::max(state.blind_until, frame + frames);
  state.index = -1;
  state.spe = -1;
  state.last_spe = -1;
  state.zeros = 0;
}

void PayloadTracker::follow(int slot, int head, uint64_t frame) {
  if (slots_[slot].head == head) return;
  slots_[slot].head = head;
  disturb(slot, frame);
}

void PayloadTracker::byte_error(Slot& state, int slot, uint64_t frame) {
  if (deferred_) {
    ++state.held_bytes;
    state.held_frame = frame;
    return;
  }
  ++byte_errors_;
  error("payload byte", slot, frame);
}

void PayloadTracker::length_error(Slot& state, int slot, uint64_t frame, const char* what) {
  if (slot == trace_slot)
    std::printf("trace %s slot %d frame %llu: %s at index %d\n", trace_name, slot, static_cast<unsigned long long>(frame),
                what, state.index);
  if (deferred_) {
    ++state.held_length;
    state.held_frame = frame;
    return;
  }
  ++length_errors_;
  error(what, slot, frame);
}

void PayloadTracker::sequence_break(Slot& state, int slot, uint64_t frame) {
  if (deferred_) {
    ++state.held_breaks;
    state.held_frame = frame;
    return;
  }
  ++sequence_breaks_;
  error("SPE sequence break", slot, frame);
}

void PayloadTracker::settle(int slot, bool excused) {
  Slot& state = slots_[slot];
  if (!excused && (state.held_length || state.held_breaks || state.held_bytes)) {
    length_errors_ += state.held_length;
    sequence_breaks_ += state.held_breaks;
    byte_errors_ += state.held_bytes;
    error(state.held_length ? "SPE length" : state.held_breaks ? "SPE sequence break" : "payload byte", slot,
          state.held_frame);
  }
  state.held_length = 0;
  state.held_breaks = 0;
  state.held_bytes = 0;
}

void PayloadTracker::jump(int slot, uint32_t spe, int unit, uint64_t frame, int frames) {
  Slot& state = slots_[slot];
  if (state.spe < 0 && state.last_spe >= 0) state.spe = (state.last_spe + 1) & 0xFF;

  // Restart a slot whose SPE number is not known yet after the new offset is taken,
  // because the SPE that ends at the first new J1 has no regular length.
  if (state.index < 0 || state.spe < 0) {
    disturb(slot, frame, frames);
    return;
  }
  state.follow = true;
  state.cut_spe = static_cast<int>(spe & 0xFF);
  state.cut_index = unit;
  state.marked = state.index;
}

// Move a followed slot to the line position of its next byte
void PayloadTracker::line_step(Slot& state) {
  if (state.index == kOffsets || (state.spe == state.cut_spe && state.index == state.cut_index)) {
    if (state.index != kOffsets) state.cut_spe = -1;
    state.last_spe = state.spe;
    state.spe = (state.spe + 1) & 0xFF;
    state.index = 0;
  }
}

void PayloadTracker::spe_start(int slot, uint64_t frame) {
  Slot& state = slots_[slot];

  // Leave the length of an add slot alone, because its bytes are not counted either
  if (frame < state.blind_until || state.head < 0) return;
  if (state.follow) {
    // Leave the line order once the cut is passed and a mark starts a line SPE
    line_step(state);
    if (state.index != 0 || state.cut_spe >= 0) {
      if (state.marked != kOffsets && frame >= state.quiet_from) length_error(state, slot, frame, "SPE length");
      state.marked = 0;
      return;
    }
    state.follow = false;
    state.ones = 0;
    state.spe = -1;
    return;
  }
  if (state.index >= 0 && state.index != kOffsets && frame >= state.quiet_from) length_error(state, slot, frame, "SPE length");
  state.last_spe = state.index >= 0 && state.ones == 0 ? state.spe : -1;
  state.ones = 0;
  state.index = 0;
  state.spe = -1;
}

void PayloadTracker::spe_byte(int slot, uint8_t value, uint64_t frame) {
  Slot& state = slots_[slot];
  if (state.index < 0 || state.head < 0) return;
  if (state.follow) {
    line_step(state);
    ++state.marked;
  }
  const int b = state.rank + state.size * state.index;
  ++state.index;
  if (state.index > kOffsets) {
    if (state.index == kOffsets + 1 && frame >= state.quiet_from) length_error(state, slot, frame, "SPE too long");
    return;
  }
  const int column = b % (87 * state.size);
  if (column == 0 || fixed_stuff(column, state.size) || state.structured) return;

  // Skip the drop bytes of a disturbed slot until its quiet frames are over. A
  // silent pointer jump is only accepted at the third new pointer, so the
  // bytes taken at the old offset before that are not the payload.
  if (!deferred_ && frame < state.quiet_from) return;

  const uint8_t base = pattern_base(state.head, b);
  const int implied = static_cast<uint8_t>(value - base);
  ++bytes_checked_;

  // Take the SPE number from the previous SPE, or from the first byte. Three
  // consecutive bytes that agree on another number move it, so that line bit
  // errors count as byte errors and not as breaks in the sequence.
  if (state.spe < 0 && state.last_spe < 0 && value == 0xFF) {
    ++state.ones;
    ++ones_bytes_;
    return;
  }

  // Take no number from the zero bytes of an unequipped path. Three zero
  // pattern bytes in a row are too rare to expect, so from the third one on
  // they count as wrong.
  if (state.spe < 0 && state.last_spe < 0 && value == 0x00) {
    if (++state.zeros >= 3) byte_error(state, slot, frame);
    return;
  }
  state.zeros = 0;
  if (state.spe < 0) {
    state.spe = state.last_spe >= 0 ? (state.last_spe + 1) & 0xFF : implied;
    state.other = -1;
  }
  if (implied == state.spe) {
    state.other = -1;
    return;
  }

  // Take all-ones bytes as AIS that the line carried or that AIS-P forced
  // before its H1H2 showed it. The model checks where AIS belongs.
  if (value == 0xFF) {
    ++state.ones;
    ++ones_bytes_;
    return;
  }
  byte_error(state, slot, frame);

  // Keep zero bytes out of the vote. An unequipped path sends zeros in place of
  // the pattern, and in a large group three of them in a row can imply the same
  // wrong SPE number.
  if (value == 0x00) return;
  if (implied != state.other) {
    state.other = implied;
    state.other_count = 1;
    return;
  }
  if (++state.other_count < 3) return;
  if (deferred_) state.held_bytes = state.held_bytes >= 3 ? state.held_bytes - 3 : 0;
  else byte_errors_ -= 3;
  state.spe = implied;
  state.other = -1;
  if (state.last_spe >= 0 && frame >= state.quiet_from) sequence_break(state, slot, frame);
}

TxMonitor::TxMonitor(const RunConfig& config) : payload(config, true), config_(config) {
  sts_ = config.sts_per_port();
  width_ = config.mode == LineMode::x1_768 ? kLanes : kLanes / kQuarters;
  scrambler_ = scrambler_table(sts_);
  ports_.resize(config.ports());
  group_of_.resize(config.ports());
  rank_of_.resize(config.ports());
  members_.resize(config.ports());
  for (int port = 0; port < config.ports(); ++port) {
    Port& state = ports_[port];
    state.b2_running.assign(sts_, 0);
    state.b2_previous.assign(sts_, 0);
    state.h1.assign(sts_, 0);
    lay_out(port, config);
  }
}

void TxMonitor::lay_out(int port, const RunConfig& config) {
  std::map<int, int> index_of_head;
  std::map<int, int> members;
  group_of_[port].assign(sts_, 0);
  rank_of_[port].assign(sts_, 0);
  for (int p = 0; p < sts_; ++p) {
    const int head = head_slot(position_slot(port, p, config.mode), config);
    auto found = index_of_head.emplace(head, static_cast<int>(index_of_head.size())).first;
    group_of_[port][p] = found->second;
    rank_of_[port][p] = members[head]++;
  }
  ports_[port].groups.assign(index_of_head.size(), GroupState());
  members_[port].assign(index_of_head.size(), {});
  for (int p = 0; p < sts_; ++p) members_[port][group_of_[port][p]].push_back(position_slot(port, p, config.mode));
}

void TxMonitor::regroup(int port, const std::array<CType, kMapEntries>& map) {
  ports_[port].regroup = true;
  ports_[port].map = map;
}

void TxMonitor::reset() {
  for (auto& state : ports_) {
    state.in_frame = false;
    state.hunt_a1 = 0;
    state.have_previous = false;
    state.dcc_next[0] = -1;
    state.dcc_next[1] = -1;
    for (auto& group : state.groups) group = GroupState();
  }
  for (int slot = 0; slot < kSlots; ++slot) payload.disturb(slot, 0);
}

void TxMonitor::word(const uint8_t data[kLanes]) {
  for (int port = 0; port < config_.ports(); ++port) {
    for (int k = 0; k < width_; ++k) byte(port, data[port * width_ + k]);
  }
}

void TxMonitor::violation(Port& state, int port, int slot, const char* what) {
  char text[160];
  std::snprintf(text, sizeof text, "port %d slot %d frame %llu: %s", port, slot,
                static_cast<unsigned long long>(state.frame), what);
  if (++violations_ <= 8) std::printf("tx line: %s\n", text);
  ++state.stats.pointer_violations;
  if (first_error.empty()) first_error = text;
}

void TxMonitor::pointer(Port& state, int port, int p, uint8_t h1, uint8_t h2) {
  const int slot = position_slot(port, p, config_.mode);
  GroupState& group = state.groups[group_of_[port][p]];
  const uint16_t word = static_cast<uint16_t>(h1 << 8 | h2);

  // Check members against the head's state
  if (rank_of_[port][p] != 0) {
    if (word == 0xFFFF) {
      if (!group.ais && group.locked) violation(state, port, slot, "member all-ones while head is not");
    } else if ((word & 0xF3FF) != 0x93FF) {
      violation(state, port, slot, "member without concatenation indicator");
    }
    return;
  }

  // A J1 found away from the announced pointer is followed by NDF one frame
  // later, so errors held for the group are excused by an NDF or by AIS.
  const bool restarts = word == 0xFFFF || (word >> 12) == kNdfNew;
  if (source_head) {
    for (int member : members_[port][group_of_[port][p]]) payload.follow(member, source_head(member), state.frame);
  }
  for (int member : members_[port][group_of_[port][p]]) payload.settle(member, restarts);

  group.inc = false;
  group.dec = false;
  if (word == 0xFFFF) {
    if (!group.ais) {
      ++state.stats.ais_frames;
      for (int member : members_[port][group_of_[port][p]]) payload.disturb(member, state.frame);
    }
    group.ais = true;
    group.locked = false;
    return;
  }

  const int ndf = word >> 12;
  const int value = word & 0x3FF;
  const bool was_ais = group.ais;
  group.ais = false;
  if (!group.locked) {
    // Acquire on three equal normal pointers, or at once on NDF
    if ((ndf == kNdfNew || (value == group.candidate && ndf == kNdfNormal)) && value < kOffsets) {
      if (ndf == kNdfNew || ++group.candidate_count >= 2) {
        group.locked = true;
        group.offset = value;
        group.last_adjust = ndf == kNdfNew ? state.frame + 1 : 0;
        group.last_ndf = ndf == kNdfNew;
        if (ndf == kNdfNew) ++state.stats.new_pointers;
      }
    } else {
      group.candidate = value;
      group.candidate_count = 0;
    }
    if (was_ais || !group.locked) {
      for (int member : members_[port][group_of_[port][p]]) payload.disturb(member, state.frame);
    }
    return;
  }

  if (ndf == kNdfNew) {
    if (value >= kOffsets) {
      violation(state, port, slot, "NDF with an invalid offset");
      return;
    }
    ++state.stats.new_pointers;
    group.offset = value;
    group.last_adjust = state.frame + 1;
    group.last_ndf = true;
    for (int member : members_[port][group_of_[port][p]]) payload.disturb(member, state.frame);
    return;
  }
  if (ndf != kNdfNormal) {
    violation(state, port, slot, "NDF neither normal nor enabled");
    return;
  }
  if (value == group.offset) return;

  const int flipped = value ^ group.offset;
  if (flipped == kIBits || flipped == kDBits) {
    // No increment or decrement in the 3 frames after an increment, a decrement or an NDF
    if (group.last_adjust && state.frame < group.last_adjust + 3) {
      char text[96];
      std::snprintf(text, sizeof text, "%s %llu frames after %s", flipped == kIBits ? "increment" : "decrement",
                    static_cast<unsigned long long>(state.frame + 1 - group.last_adjust),
                    group.last_ndf ? "an NDF" : "an adjustment");
      violation(state, port, slot, text);
    }
    group.last_adjust = state.frame + 1;
    group.last_ndf = false;
    if (flipped == kIBits) {
      group.inc = true;
      ++state.stats.increments;
      group.offset = (group.offset + 1) % kOffsets;
    } else {
      group.dec = true;
      ++state.stats.decrements;
      group.offset = (group.offset + kOffsets - 1) % kOffsets;
    }
    return;
  }
  violation(state, port, slot, "pointer changed without NDF or justification");
}

// The harness offers each port a counting byte sequence, so the non-idle DCC
// bytes on the line must count up by one.
void TxMonitor::dcc(Port& state, int port, int line, uint8_t value) {
  int& next = state.dcc_next[line];
  if (value == kDccIdle && value != next) return;
  ++state.stats.dcc_bytes[line];
  if (next >= 0 && value != next) {
    ++state.stats.dcc_errors;
    if (first_error.empty()) {
      char text[128];
      std::snprintf(text, sizeof text, "port %d frame %llu: %s DCC byte %02x where %02x was next", port,
                    static_cast<unsigned long long>(state.frame), line ? "line" : "section", value, next);
      first_error = text;
    }
  }
  next = (value + 1) & 0xFF;
}

void TxMonitor::byte(int port, uint8_t raw) {
  Port& state = ports_[port];
  const int n = sts_;

  // Hunt for the A1 to A2 boundary
  if (!state.in_frame) {
    if (raw == kA1) {
      ++state.hunt_a1;
      return;
    }
    if (raw == kA2 && state.hunt_a1 >= 8) {
      state.in_frame = true;
      state.bad_frames = 0;
      state.row = 0;
      state.col = 1;
      state.p = 0;
      state.index = static_cast<size_t>(n);
      state.frame_bad = false;
      state.have_previous = false;
      state.b1_running = 0;
      std::fill(state.b2_running.begin(), state.b2_running.end(), 0);
    } else {
      state.hunt_a1 = 0;
      return;
    }
  }

  const int row = state.row;
  const int col = state.col;
  const int p = state.p;
  const uint8_t value = raw ^ scrambler_[state.index];
  state.b1_running ^= raw;

  if (row == 0 && col < 2) {
    if (raw != (col == 0 ? kA1 : kA2)) state.frame_bad = true;
  } else if (col < kTohCols) {
    if (row >= kRowH1) state.b2_running[p] ^= value;
    const bool first = p == 0;
    if (row == 0 && col == 2 && first) state.stats.j0 = value;
    if (row == kRowB1 && col == 0 && first && state.have_previous && value != state.b1_previous) ++state.stats.b1_errors;
    if (row == kRowH1) {
      if (col == 0) state.h1[p] = value;
      if (col == 1) pointer(state, port, p, state.h1[p], value);
      if (col == 2) {
        // Start the SPE on H3 when a decrement has just taken the pointer from 0 to 782
        const GroupState& group = state.groups[group_of_[port][p]];
        const int slot = position_slot(port, p, config_.mode);
        if (group.locked && group.dec && group.offset == kOffsets - 1) payload.spe_start(slot, state.frame);
        if (group.locked && group.dec) payload.spe_byte(slot, value, state.frame);
      }
    }
    if (row == kRowB2 && col == 0 && state.have_previous && value != state.b2_previous[p]) ++state.stats.b2_errors;
    if (first && (row == kRowD1 || (row >= kRowD4 && row < kRowS1))) dcc(state, port, row == kRowD1 ? 0 : 1, value);
    if (row == kRowB2 && first && col == 1) state.stats.k1 = value;
    if (row == kRowB2 && first && col == 2) state.stats.k2 = value;
    if (row == kRowS1 && first && col == 0) state.stats.s1 = value;
    if (row == kRowS1 && col == 1 && p == sts_position(3, config_.mode)) state.stats.m1 = value;
    if (row == kRowS1 && col == 1 && p == sts_position(4, config_.mode)) state.stats.m0 = value;
  } else {
    state.b2_running[p] ^= value;
    const GroupState& group = state.groups[group_of_[port][p]];
    if (group.locked && !group.ais) {
      const int slot = position_slot(port, p, config_.mode);
      const int unit = row >= kRowH1 ? (row - kRowH1) * 87 + col - kTohCols : 522 + row * 87 + col - kTohCols;
      const bool stuff = row == kRowH1 && col == kTohCols && group.inc;
      if (!stuff) {
        if (unit == group.offset) payload.spe_start(slot, state.frame);
        payload.spe_byte(slot, value, state.frame);
      }
    }
  }

  // Advance the frame position
  ++state.index;
  if (++state.p < n) return;
  state.p = 0;
  if (++state.col < kCols) return;
  state.col = 0;
  if (++state.row < kRows) return;
  state.row = 0;
  state.index = 0;
  ++state.frame;
  ++state.stats.frames;
  state.b1_previous = state.b1_running;
  state.b1_running = 0;
  state.b2_previous.swap(state.b2_running);
  std::fill(state.b2_running.begin(), state.b2_running.end(), 0);
  state.have_previous = true;

  // Take the new groups at the frame boundary at which the block takes its map
  if (state.regroup) {
    state.regroup = false;
    RunConfig layout = config_;
    layout.map = state.map;
    lay_out(port, layout);
    payload.regroup(layout, port, state.frame, 2);
  }
  if (state.frame_bad) {
    ++state.stats.a1a2_errors;
    if (++state.bad_frames >= 2) {
      state.in_frame = false;
      state.hunt_a1 = 0;
      ++state.stats.frame_losses;
      for (auto& group : state.groups) group = GroupState();
      for (int m = 0; m < sts_; ++m) payload.disturb(position_slot(port, m, config_.mode), state.frame);
    }
  } else {
    state.bad_frames = 0;
  }
  state.frame_bad = false;
  state.stats.in_frame = state.in_frame;
}

void DropMonitor::word(const uint8_t data[kLanes], uint16_t spe, uint16_t j1, uint16_t ais,
                       const uint32_t tag[kQuarters]) {
  if ((tag[0] >> 17 & 1) && tag[0] != last_tag_) ++frames;
  last_tag_ = tag[0];
  for (int lane = 0; lane < kLanes; ++lane) {
    const uint32_t position = tag[lane / 4];
    const int round = position & 0x3F;
    const int slot = 16 * round + lane;
    if (lane_port(lane, config_.mode) >= config_.ports()) continue;
    const bool traced = slot == config_.trace_slot;
    if (traced) {
      const bool is_ais = ais >> lane & 1;
      const bool is_spe = !is_ais && (spe >> lane & 1);
      const int row = position >> 13 & 0xF;
      const int col = position >> 6 & 0x7F;
      if (is_ais != trace_ais_ || is_spe != trace_spe_ || (is_spe && (j1 >> lane & 1))) {
        const int unit = row >= kRowH1 ? (row - kRowH1) * 87 + col - kTohCols : 522 + row * 87 + col - kTohCols;
        std::printf("trace drop slot %d frame %llu row %d col %d unit %d:%s%s%s%s, index %d, quiet from %llu\n", slot,
                    static_cast<unsigned long long>(frames), row, col, unit, is_ais ? " ais" : "",
                    is_spe ? " spe" : " no spe", is_spe && (j1 >> lane & 1) ? " j1" : "",
                    line_offset ? (" line offset " + std::to_string(line_offset(slot))).c_str() : "",
                    payload.index_of(slot), static_cast<unsigned long long>(payload.quiet_from(slot)));
      }
      trace_ais_ = is_ais;
      trace_spe_ = is_spe;
    }
    if (ais >> lane & 1) {
      ++ais_bytes;
      payload.disturb(slot, frames);
      continue;
    }
    if (!(spe >> lane & 1)) continue;
    ++spe_bytes;

    // Release a waiting slot at a mark on the line's offset
    if (payload.waiting(slot, frames)) {
      const int row = position >> 13 & 0xF;
      const int col = position >> 6 & 0x7F;
      const int unit = row >= kRowH1 ? (row - kRowH1) * 87 + col - kTohCols : 522 + row * 87 + col - kTohCols;
      if (!(j1 >> lane & 1) || col < kTohCols || !line_offset || unit != line_offset(slot)) continue;
      payload.release(slot);
    }
    if (j1 >> lane & 1) payload.spe_start(slot, frames);
    payload.spe_byte(slot, data[lane], frames);
  }
}

}  // namespace aoh
