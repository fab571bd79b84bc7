// Receive frame builder

#include "frame_builder.h"

#include "options.h"

#include <map>
#include <stdexcept>

namespace aoh {

namespace {

uint32_t number(const ScenarioEvent& event, size_t index) {
  if (event.args.size() <= index) throw std::runtime_error("scenario line " + std::to_string(event.line) + ": missing value");
  return static_cast<uint32_t>(std::stoul(event.args[index], nullptr, 0));
}

bool on_off(const ScenarioEvent& event) {
  if (event.args.empty()) throw std::runtime_error("scenario line " + std::to_string(event.line) + ": on or off expected");
  return event.args[0] == "on";
}

}  // namespace

FrameBuilder::FrameBuilder(const RunConfig& config, int port, uint64_t seed)
    : config_(config), port_(port), sts_(config.sts_per_port()), rng_(seed) {
  scrambler_ = scrambler_table(sts_);
  group_of_.assign(sts_, 0);
  rank_of_.assign(sts_, 0);
  b2_bip_.assign(sts_, 0);

  lay_out(config_.map, false);

  j0_ = default_j0(config_, port_);
  if (config_.lo_port == port_) vt_ = std::make_unique<VtBuilder>(config_, port_);
  p_m1_ = sts_position(3, config_.mode);
  p_m0_ = sts_position(4, config_.mode);
}

// Build the groups of the port from a map. A group with the same head and size as
// before runs on, and a new one starts with a new data flag, as a far end that was
// provisioned anew sends it.
void FrameBuilder::lay_out(const std::array<CType, kMapEntries>& map, bool fresh) {
  RunConfig layout = config_;
  layout.map = map;
  std::map<int, Group> running;
  for (const Group& group : groups_) running.emplace(group.head, group);
  groups_.clear();

  // Collect groups in time order
  std::map<int, int> index_of_head;
  for (int p = 0; p < sts_; ++p) {
    const int slot = position_slot(port_, p, config_.mode);
    const int head = head_slot(slot, layout);
    auto found = index_of_head.find(head);
    if (found == index_of_head.end()) {
      if (head != slot) throw std::runtime_error("map: group head of slot " + std::to_string(slot) + " is not first in time");
      Group group;
      group.head = head;
      group.size = 0;
      group.offset = static_cast<uint16_t>(rng_.below(kOffsets));
      if (config_.pointer >= 0) group.offset = static_cast<uint16_t>(config_.pointer);
      group.j1 = default_j1(config_, port_, head);
      group.resume = fresh;
      found = index_of_head.emplace(head, static_cast<int>(groups_.size())).first;
      groups_.push_back(group);
    }
    Group& group = groups_[found->second];
    group_of_[p] = found->second;
    rank_of_[p] = group.size++;
  }

  // Start every new stream so that its J1 lies at the group's offset
  for (auto& group : groups_) {
    const auto before = running.find(group.head);
    if (before != running.end() && before->second.size == group.size) {
      group = before->second;
      continue;
    }
    const int units = ((522 - group.offset) % kOffsets + kOffsets) % kOffsets;
    group.b = units * group.size;
    group.spe = static_cast<uint32_t>(rng_.below(256));
  }
}

FrameBuilder::Group* FrameBuilder::group_of_slot(int slot) {
  if (lane_port(slot % 16, config_.mode) != port_) return nullptr;
  const int p = slot_position(slot, config_.mode);
  return &groups_[group_of_[p]];
}

void FrameBuilder::apply_event(const ScenarioEvent& event) {
  const std::string& action = event.action;
  std::vector<Group*> targets;
  if (event.slot >= 0) {
    Group* group = group_of_slot(event.slot);
    if (!group) throw std::runtime_error("scenario line " + std::to_string(event.line) + ": slot not on port");
    targets.push_back(group);
  } else {
    for (auto& group : groups_) targets.push_back(&group);
  }

  if (action == "ptr") {
    if (event.args.empty()) throw std::runtime_error("scenario line " + std::to_string(event.line) + ": ptr needs a kind");
    const std::string& kind = event.args[0];
    for (Group* group : targets) {
      if (kind == "inc") group->action = PtrAction::inc;
      else if (kind == "dec") group->action = PtrAction::dec;
      else if (kind == "ndf") {
        group->action = PtrAction::ndf;
        group->action_value = static_cast<uint16_t>(number(event, 1));
      } else if (kind == "ais") group->ais = true;
      else if (kind == "normal") {
        if (group->ais) group->resume = true;
        group->ais = false;
      } else if (kind == "invalid") group->action = PtrAction::invalid;
      else if (kind == "offset") {
        group->action = PtrAction::jump;
        group->action_value = static_cast<uint16_t>(number(event, 1));
      } else if (kind == "ci_bad") group->ci_bad = true;
      else if (kind == "ones_once") group->action = PtrAction::ones_once;
      else throw std::runtime_error("scenario line " + std::to_string(event.line) + ": unknown ptr kind " + kind);
    }
  } else if (action == "vt") {
    if (!vt_) throw std::runtime_error("scenario line " + std::to_string(event.line) + ": vt needs --lo on this port");
    vt_->apply(event);
  } else if (action == "spe_ppm") {
    for (Group* group : targets) group->spe_ppm = std::stod(event.args.at(0));
  } else if (action == "c2") {
    for (Group* group : targets) group->c2 = static_cast<uint8_t>(number(event, 0));
  } else if (action == "g1") {
    for (Group* group : targets) group->g1 = static_cast<uint8_t>(number(event, 0));
  } else if (action == "uneq") {
    for (Group* group : targets) group->uneq = on_off(event);
  } else if (action == "h4") {
    // Hold the multiframe phase, which puts every later frame out of sequence
    for (Group* group : targets) group->h4_stuck = on_off(event) ? static_cast<int>(group->spe & 3) : -1;
  } else if (action == "b3") {
    for (Group* group : targets) group->b3_flips = static_cast<int>(number(event, 0));
  } else if (action == "j1") {
    // Text, then optionally the format where it is not the port's own and the byte to send first
    std::string text = event.args.empty() ? "" : event.args[0];
    const bool short_format = event.args.size() > 1 ? event.args[1] == "16" : config_.standard[port_] == Std::sdh;
    const int first = event.args.size() > 2 ? static_cast<int>(number(event, 2)) : 0;
    for (Group* group : targets) {
      group->j1 = short_format ? trace16(text) : trace64(text);
      group->j1_index = first % static_cast<int>(group->j1.size());
    }
  } else if (action == "j0") {
    std::string text = event.args.empty() ? "" : event.args[0];
    j0_ = config_.standard[port_] == Std::sdh ? trace16(text) : (text.size() == 1 ? text : trace16(text));
    j0_index_ = 0;
  } else if (action == "ais_l") {
    ais_l_ = on_off(event);
  } else if (action == "rdi_l") {
    rdi_l_ = on_off(event);
  } else if (action == "k1") {
    k1_ = static_cast<uint8_t>(number(event, 0));
  } else if (action == "k2") {
    k2_ = static_cast<uint8_t>(number(event, 0));
  } else if (action == "s1") {
    s1_ = static_cast<uint8_t>(number(event, 0));
  } else if (action == "m1") {
    m1_ = static_cast<uint8_t>(number(event, 0));
  } else if (action == "m0") {
    m0_ = static_cast<uint8_t>(number(event, 0));
  } else if (action == "oof") {
    oof_frames_ = static_cast<int>(number(event, 0));
  } else if (action == "b1") {
    b1_flips_ = static_cast<int>(number(event, 0));
  } else if (action == "b2") {
    // Bits to flip, then optionally the number of STS-1 of the port in line order that get them
    b2_flips_ = static_cast<int>(number(event, 0));
    b2_slot_ = event.slot >= 0 ? slot_position(event.slot, config_.mode) : -1;
    b2_count_ = event.slot < 0 && event.args.size() > 1 ? static_cast<int>(number(event, 1)) : sts_;
  }
}

void FrameBuilder::plan_pointers(uint64_t frame) {
  for (auto& group : groups_) {
    if (group.ais) {
      group.action = PtrAction::ais;
    } else if (group.resume) {
      group.resume = false;
      group.action = PtrAction::ndf;
      group.action_value = group.offset;
    } else if (group.action == PtrAction::none && group.spe_ppm != 0.0) {
      group.drift += group.spe_ppm * 1e-6 * kOffsets;
      if (group.since_adjust >= 3 && group.drift >= 1.0) {
        group.action = PtrAction::dec;
        group.drift -= 1.0;
      } else if (group.since_adjust >= 3 && group.drift <= -1.0) {
        group.action = PtrAction::inc;
        group.drift += 1.0;
      }
    }

    ++group.since_adjust;
    switch (group.action) {
      case PtrAction::inc:
      case PtrAction::dec:
        group.since_adjust = 0;
        ++justifications_;
        break;
      case PtrAction::ndf:
      case PtrAction::jump:
        group.since_adjust = 0;
        group.forced = true;
        group.silent = group.action == PtrAction::jump;

        // Vote against the offset sent before the jump. An offset in rows 0 to 2 is
        // cut in the next frame, after the group has taken the new offset.
        group.silent_adjust = group.silent && reads_as_justification(group.offset, group.action_value);
        group.force_period = frame;
        group.force_unit = group.action_value % kOffsets;
        break;
      default:
        break;
    }
  }
}

uint16_t FrameBuilder::pointer_of(const Group& group, bool head) const {
  if (group.action == PtrAction::ais || group.action == PtrAction::ones_once) return 0xFFFF;
  if (!head) {
    if (group.ci_bad) return pointer_word(kNdfNormal, group.offset);
    return kConcatWord;
  }
  switch (group.action) {
    case PtrAction::inc: return pointer_word(kNdfNormal, group.offset ^ kIBits);
    case PtrAction::dec: return pointer_word(kNdfNormal, group.offset ^ kDBits);
    case PtrAction::ndf: return pointer_word(kNdfNew, group.action_value);
    case PtrAction::jump: return pointer_word(kNdfNormal, group.action_value);
    case PtrAction::invalid: {
      // Set offset bits 9 and 8, and bits 7 and 6 when the rest stays below 15,
      // so that the word is out of range and flips at most two I and two D bits.
      // An in-range word would be a new pointer, and three of them a jump.
      uint16_t value = group.offset;
      if (!(value & 0x200)) value ^= 0x200;
      if (!(value & 0x100)) value ^= 0x100;
      if ((value & 0xFF) <= 0x0E) value ^= 0x0C0;
      return pointer_word(kNdfNormal, value);
    }
    default: return pointer_word(kNdfNormal, group.offset);
  }
}

// Apply the I/D vote of the pointer interpreter to a new offset against the active one
bool FrameBuilder::reads_as_justification(uint16_t from, uint16_t to) const {
  const int flipped = (from ^ to) & 0x3FF;
  const int i_bits = __builtin_popcount(flipped & kIBits);
  const int d_bits = __builtin_popcount(flipped & kDBits);
  if (config_.vote[port_] == Vote::majority) return (i_bits >= 3 && d_bits <= 2) || (d_bits >= 3 && i_bits <= 2);
  return i_bits + 5 - d_bits >= 8 || d_bits + 5 - i_bits >= 8;
}

std::vector<FrameBuilder::Cut> FrameBuilder::take_cuts() {
  std::vector<Cut> cuts;
  cuts.swap(cuts_);
  return cuts;
}

uint8_t FrameBuilder::flip_bits(uint8_t value, int count) {
  for (int i = 0; i < count && i < 8; ++i) value ^= static_cast<uint8_t>(0x80 >> i);
  return value;
}

// VT-structured byte of a slot of the low-order lane, or -1
int FrameBuilder::lane_byte(const Group& group) {
  if (!vt_ || group.head % 16 != config_.lo_lane() || group.uneq) return -1;
  const int row_bytes = 87 * group.size;
  const int column = group.b % row_bytes;
  const int round = group.head / 16 + 16 * (column % group.size);
  return vt_->byte(round, group.spe, column / group.size, group.b / row_bytes);
}

uint8_t FrameBuilder::stream_byte(Group& group) {
  const int row_bytes = 87 * group.size;
  const int column = group.b % row_bytes;
  const int lane_value = lane_byte(group);
  const bool lane = vt_ && group.head % 16 == config_.lo_lane();
  uint8_t value;
  if (lane_value >= 0) {
    value = static_cast<uint8_t>(lane_value);
  } else if (column == 0) {
    switch (group.b / row_bytes) {
      case kJ1: value = group.uneq ? 0 : static_cast<uint8_t>(group.j1[group.j1_index++ % group.j1.size()]); break;
      case kB3:
        value = flip_bits(group.b3, group.b3_flips);
        group.b3_flips = 0;
        break;
      case kC2: value = group.uneq ? 0 : group.c2; break;
      case kG1: value = group.g1; break;
      case kH4:
        value = group.uneq ? 0
                : lane     ? vt_->h4(group.head / 16, group.spe)
                           : static_cast<uint8_t>(0xFC | (group.h4_stuck >= 0 ? group.h4_stuck : group.spe & 3));
        break;
      default: value = 0; break;
    }
  } else if (group.uneq || fixed_stuff(column, group.size)) {
    value = 0;
  } else {
    value = payload_byte(group.head, group.spe, group.b);
  }

  group.bip ^= value;
  if (++group.b == kOffsets * group.size) {
    group.b = 0;
    group.b3 = group.bip;
    group.bip = 0;
    ++group.spe;
  }
  return value;
}

uint8_t FrameBuilder::overhead_byte(uint64_t frame, int row, int col, int p) {
  const bool first = p == 0;
  const uint8_t dcc = static_cast<uint8_t>((port_ << 6) ^ (frame * 12));
  switch (row) {
    case 0:
      if (col < 2) {
        if (oof_frames_ > 0) return 0x00;
        return col == 0 ? kA1 : kA2;
      }
      if (first) return static_cast<uint8_t>(j0_[j0_index_ % j0_.size()]);
      return config_.standard[port_] == Std::sdh ? 0xCC : static_cast<uint8_t>(position_sts(p, config_.mode));
    case 1:
      if (!first) return 0;
      if (col == 1) return static_cast<uint8_t>(frame);
      if (col == 2) return static_cast<uint8_t>(frame * 3 + port_);
      return 0;
    case 2:
      return first ? static_cast<uint8_t>(dcc + col) : 0;
    case 4:
      if (col == 0) {
        uint8_t value = b2_bip_[p];
        if (b2_slot_ == p || (b2_slot_ < 0 && p < b2_count_)) value = flip_bits(value, b2_flips_);
        return value;
      }
      if (!first) return 0;
      if (col == 1) return k1_;
      return rdi_l_ ? static_cast<uint8_t>((k2_ & 0xF8) | 0x6) : k2_;
    case 5:
    case 6:
    case 7:
      return first ? static_cast<uint8_t>(dcc + 3 + (row - 5) * 3 + col) : 0;
    case 8:
      if (col == 1) {
        if (p == p_m1_) return m1_;
        if (p == p_m0_) return m0_;
        return 0;
      }
      if (!first) return 0;
      return col == 0 ? s1_ : static_cast<uint8_t>(frame * 5 + 1);
    default:
      return 0;
  }
}

void FrameBuilder::build(uint64_t frame, const std::vector<ScenarioEvent>& events, std::vector<uint8_t>& out) {
  const int n = sts_;
  out.assign(frame_bytes(), 0);

  // Apply this frame's events
  for (auto& group : groups_) {
    group.action = PtrAction::none;
    group.ci_bad = false;
  }
  for (const auto& event : events) {
    if (event.frame == frame && event.port == port_ && event.action == "regroup")
      lay_out(port_map(config_, port_, event.args.at(0)), true);
  }
  for (const auto& event : events) {
    if (event.frame == frame && event.port == port_) apply_event(event);
  }
  plan_pointers(frame);

  std::vector<uint16_t> head_word(groups_.size());
  std::vector<uint16_t> member_word(groups_.size());
  for (size_t g = 0; g < groups_.size(); ++g) {
    head_word[g] = pointer_of(groups_[g], true);
    member_word[g] = pointer_of(groups_[g], false);
  }

  // Build the frame in line order
  size_t i = 0;
  for (int row = 0; row < kRows; ++row) {
    for (int col = 0; col < kCols; ++col) {
      if (col < kTohCols && row != kRowH1) {
        for (int p = 0; p < n; ++p) out[i++] = overhead_byte(frame, row, col, p);
        if (row == 0 && col == 2) ++j0_index_;
        continue;
      }

      if (col < kTohCols) {
        for (int p = 0; p < n; ++p) {
          Group& group = groups_[group_of_[p]];
          const uint16_t word = rank_of_[p] == 0 ? head_word[group_of_[p]] : member_word[group_of_[p]];
          if (col == 0) out[i++] = static_cast<uint8_t>(word >> 8);
          else if (col == 1) out[i++] = static_cast<uint8_t>(word);
          else if (group.action == PtrAction::ais) out[i++] = 0xFF;
          else if (group.action == PtrAction::dec) out[i++] = stream_byte(group);
          else out[i++] = 0x00;
        }
        continue;
      }

      const int unit = row >= kRowH1 ? (row - kRowH1) * 87 + col - kTohCols : 522 + row * 87 + col - kTohCols;
      const int64_t period = row >= kRowH1 ? static_cast<int64_t>(frame) : static_cast<int64_t>(frame) - 1;
      for (int p = 0; p < n; ++p) {
        Group& group = groups_[group_of_[p]];
        if (row >= kRowH1 ? group.action == PtrAction::ais : group.was_ais) {
          out[i++] = 0xFF;
          continue;
        }
        if (row == kRowH1 && col == kTohCols && group.action == PtrAction::inc) {
          out[i++] = 0x00;
          continue;
        }
        if (rank_of_[p] == 0 && group.forced && static_cast<int64_t>(group.force_period) == period &&
            group.force_unit == unit) {
          group.forced = false;
          if (group.b != 0 && group.silent)
            cuts_.push_back({group.head, group.spe, group.b / group.size, group.silent_adjust});
          if (group.b != 0) {
            group.b3 = group.bip;
            group.bip = 0;
            group.b = 0;
            ++group.spe;
          }
        }
        out[i++] = stream_byte(group);
      }
    }
  }

  // Update pointers that moved this frame
  for (auto& group : groups_) {
    group.was_ais = group.action == PtrAction::ais;
    if (group.action == PtrAction::inc) group.offset = static_cast<uint16_t>((group.offset + 1) % kOffsets);
    if (group.action == PtrAction::dec) group.offset = static_cast<uint16_t>((group.offset + kOffsets - 1) % kOffsets);
    if (group.action == PtrAction::ndf || group.action == PtrAction::jump) group.offset = group.action_value % kOffsets;
  }

  // Insert B1 and line AIS
  out[static_cast<size_t>(kRowB1) * kCols * n] = flip_bits(b1_bip_, b1_flips_);
  b1_flips_ = 0;
  b2_flips_ = 0;
  if (ais_l_) {
    for (int row = 0; row < kRows; ++row) {
      for (int col = 0; col < kCols; ++col) {
        if (row < kRowH1 && col < kTohCols) continue;
        std::fill_n(out.begin() + (static_cast<size_t>(row) * kCols + col) * n, n, 0xFF);
      }
    }
  }
  if (oof_frames_ > 0) --oof_frames_;

  // Compute B2 over the line part, then scramble and compute B1
  std::fill(b2_bip_.begin(), b2_bip_.end(), 0);
  for (int row = 0; row < kRows; ++row) {
    for (int col = row < kRowH1 ? kTohCols : 0; col < kCols; ++col) {
      const uint8_t* bytes = &out[(static_cast<size_t>(row) * kCols + col) * n];
      for (int p = 0; p < n; ++p) b2_bip_[p] ^= bytes[p];
    }
  }
  uint8_t bip = 0;
  for (size_t k = 0; k < out.size(); ++k) {
    out[k] ^= scrambler_[k];
    bip ^= out[k];
  }
  b1_bip_ = bip;
}

}  // namespace aoh
