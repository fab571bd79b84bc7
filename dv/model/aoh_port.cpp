// Byte-level model of one line port

#include "aoh_port.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace aoh_model {

namespace {

constexpr uint8_t kA1 = 0xf6;
constexpr uint8_t kA2 = 0x28;

int popcount8(uint8_t value) { return __builtin_popcount(value); }

}  // namespace

PortModel::PortModel(const aoh::RunConfig& config, int port, PayloadSink* sink)
    : config_(config), port_(port), sink_(sink) {
  n_ = config.sts_per_port();
  row_length_ = aoh::kCols * n_;
  frame_length_ = aoh::kRows * row_length_;

  // Build the frame-synchronous scrambler sequence, 1 + x^6 + x^7 from all ones
  scrambler_.assign(frame_length_ - 3 * n_, 0);
  unsigned state = 0x7f;
  for (auto& value : scrambler_) {
    uint8_t out = 0;
    for (int bit = 0; bit < 8; bit++) {
      const unsigned msb = (state >> 6) & 1;
      out = static_cast<uint8_t>((out << 1) | msb);
      const unsigned feedback = ((state >> 6) ^ (state >> 5)) & 1;
      state = ((state << 1) | feedback) & 0x7f;
    }
    value = out;
  }

  slot_.resize(n_);
  position_of_.assign(aoh::kSlots, -1);
  for (int p = 0; p < n_; p++) {
    slot_[p] = aoh::position_slot(port, p, config.mode);
    position_of_[slot_[p]] = p;
  }
  position_b1_ = aoh::sts_position(1, config.mode);
  position_k_ = position_b1_;
  position_m1_ = aoh::sts_position(3, config.mode);
  position_m0_ = aoh::sts_position(4, config.mode);
  configure(config);

  // Build the search pattern: the last A1 bytes and the first A2 bytes
  const int search = rules_.frame_search_bytes;
  for (int i = 0; i < 2 * search; i++) {
    pattern_ = (pattern_ << 8) | (i < search ? kA1 : kA2);
    pattern_mask_ = (pattern_mask_ << 8) | 0xff;
  }
  reset();
}

void PortModel::configure(const aoh::RunConfig& config) {
  config_.standard = config.standard;
  config_.vote = config.vote;
  config_.map = config.map;
  rules_ = rules_for(config_.standard[port_]);
  vote_ = config_.vote[port_];

  // Map interleave positions to group heads
  head_.assign(n_, 0);
  members_.assign(n_, {});
  for (int p = 0; p < n_; p++) {
    const int head_slot = aoh::head_slot(slot_[p], config_);
    const int head = position_of_[head_slot] >= 0 ? position_of_[head_slot] : p;
    head_[p] = head;
    members_[head].push_back(p);
  }
}

bool PortModel::ones_now(int slot) const {
  const int p = position_of_[slot];
  return p >= 0 && (slots_[head_[p]].flags & kSlotOnes) != 0;
}

// Pointer state and offset of a slot as they stand now, in the form of a frame record
uint32_t PortModel::live_signature(int slot) const {
  const int p = position_of_[slot];
  if (p < 0) return 0;
  const Slot& head = slots_[head_[p]];
  uint32_t flags = 0;
  if (head.pointer.state() == PtrState::ais) flags |= kSlotAis;
  if (head.pointer.state() == PtrState::lop) flags |= kSlotLop;
  if (head_[p] != p && slots_[p].ci.state() == CiState::ais) flags |= kSlotAisC;
  if (head_[p] != p && slots_[p].ci.state() == CiState::lop) flags |= kSlotLopC;
  return flags | static_cast<uint32_t>(head.pointer.offset()) << 16;
}

void PortModel::request_restart(const aoh::RunConfig& config) {
  pending_config_ = config;
  restart_pending_ = true;

  // Before the first alignment the block's timing runs freely, so a frame boundary
  // passes before any pointer is read
  if (!synced_) {
    restart_pending_ = false;
    configure(pending_config_);
    restart_slots();
    restarts_++;
  }
}

void PortModel::restart_slots() {
  // Clear the line integrators of the port
  ais_l_ = false;
  rdi_l_ = false;
  ais_l_count_ = 0;
  ais_l_clear_ = 0;
  rdi_l_count_ = 0;
  rdi_l_clear_ = 0;

  for (int p = 0; p < n_; p++) {
    Slot& slot = slots_[p];
    const uint8_t b2_sum = slot.b2_sum;
    const uint8_t b2_previous = slot.b2_previous;
    const bool b2_valid = slot.b2_valid;
    if (slot.valid) sink_->resync(slot_[p]);
    slot = Slot{};
    slot.b2_sum = b2_sum;
    slot.b2_previous = b2_previous;
    slot.b2_valid = b2_valid;
    slot.pointer.reset();
    slot.ci.reset();
  }
}

void PortModel::reset() {
  slots_.assign(n_, Slot{});
  for (auto& slot : slots_) {
    slot.pointer.reset();
    slot.ci.reset();
  }
  synced_ = false;
  oof_ = true;
  lof_ = false;
  hold_ = true;
  pattern_error_ = false;
  bad_frames_ = 0;
  oof_frames_ = 0;
  if_frames_ = 0;
  free_check_word_ = -1;
  candidate_hits_ = 0;
  b1_valid_ = false;
  ais_l_ = false;
  rdi_l_ = false;
  ais_l_count_ = 0;
  ais_l_clear_ = 0;
  rdi_l_count_ = 0;
  rdi_l_clear_ = 0;
  record_ = FrameRecord{};
  for (int p = 0; p < n_; p++) sink_->resync(slot_[p]);
}

// The line word after the last one in reset is word 0 of the free timing, and the
// harness hands that word to the model as idle
void PortModel::idle(int count) {
  stream_bytes_ += count;
  free_origin_word_ = stream_bytes_ / (n_ / aoh::kRounds) - 1;
}

void PortModel::push(const uint8_t* bytes, int count, bool los, uint64_t cycle) {
  los_before_ = los_;
  los_ = los;
  cycle_ = cycle;
  for (int i = 0; i < count; i++) {
    word_byte_ = i;
    byte(bytes[i]);
  }
}

// LOS reaches hold with the output word that starts in its line word (receive framer,
// "LOS and hold"), so a byte of an output word that began in the line word before takes
// that word's LOS, not its own
bool PortModel::output_los() const {
  const int lanes = n_ / aoh::kRounds;
  return synced_ && word_byte_ < interleave_ % lanes ? los_before_ : los_;
}

// Cycles from the line word of the current byte to the framer's output word. That word
// leaves 4 cycles after the line word holding its first byte, which can be the word before.
int PortModel::output_lag() const {
  const int lanes = n_ / aoh::kRounds;
  return word_byte_ >= interleave_ % lanes ? 4 : 3;
}

void PortModel::byte(uint8_t raw) {
  stream_bytes_++;
  shift_ = (shift_ << 8) | raw;

  // Count the check words of the timing that runs from reset until the first alignment.
  // Its word at row 0, column 1 is formed from line word 46 after the release, because
  // the aligner takes each word two cycles after the line.
  if (!synced_ && word_byte_ == 0) {
    const int word_bytes = n_ / aoh::kRounds;
    const uint64_t word = (stream_bytes_ - 1) / word_bytes;
    const uint64_t frame_words = frame_length_ / word_bytes;
    if ((word - free_origin_word_) % frame_words == aoh::kRounds - 2) {
      free_check_word_ = static_cast<int64_t>(word);
      lof_tick();
    }
  }
  hold_ = oof_ || output_los() || lof_;

  if (synced_) {
    b1_sum_ ^= raw;
    uint8_t value = raw;
    if (row_ != 0 || column_ >= 3) value = raw ^ scrambler_[scramble_index_++];

    // Check the framing pattern of the current alignment
    const int check = rules_.frame_check_bytes;
    if (row_ == 0 && column_ == 0 && interleave_ >= n_ - check && raw != kA1) pattern_error_ = true;
    if (row_ == 0 && column_ == 1 && interleave_ < check) {
      if (raw != kA2) pattern_error_ = true;
      if (interleave_ == check - 1) frame_pattern_done();
    }
    if (column_ >= 3) sink_->line(slot_[interleave_], value);
    const bool was_held = hold_;
    hold_ = oof_ || output_los() || lof_;
    if (hold_ != was_held && config_.trace_slot >= 0 && aoh::lane_port(config_.trace_slot % 16, config_.mode) == port_)
      std::printf("trace model %s port %d cycle %llu: hold %d from row %d col %d position %d (byte %d of the line word)\n",
                  trace_side_, port_, static_cast<unsigned long long>(cycle_), hold_, row_, column_, interleave_,
                  word_byte_);
    if (hold_) {
      record_.processed = false;
      frame_processed_ = false;
    } else if (row_ >= 3 || column_ >= 3) {
      slots_[interleave_].b2_sum ^= value;
    }

    // Marks go on at the held offset, so only the overhead waits for the hold
    if (column_ >= 3) {
      const int index = (row_ >= 3 ? row_ - 3 : row_ + 6) * 87 + column_ - 3;
      spe_byte(interleave_, value, index);
    } else if (!hold_) {
      toh_byte(value);
    } else if (row_ == 3 && column_ == 2) {
      pointer_byte(value);
    }
  }

  if (!synced_ || oof_) hunt(raw);

  // Advance the frame position
  if (synced_) {
    if (++interleave_ == n_) {
      interleave_ = 0;
      if (++column_ == aoh::kCols) {
        column_ = 0;
        if (++row_ == aoh::kRows) {
          row_ = 0;
          frame_end();
        }
      }
    }
  }
}

void PortModel::hunt(uint8_t) {
  const uint64_t index = stream_bytes_ - 1;
  if (candidate_hits_ > 0 && index > candidate_ + frame_length_) candidate_hits_ = 0;
  if ((shift_ & pattern_mask_) != pattern_) return;
  if (candidate_hits_ > 0 && index == candidate_ + frame_length_) {
    candidate_hits_++;
  } else if (candidate_hits_ == 0) {
    candidate_hits_ = 1;
  } else {
    return;
  }
  candidate_ = index;
  if (candidate_hits_ >= rules_.inframe_frames) start_alignment(index);
}

void PortModel::start_alignment(uint64_t a2_end) {
  const int check = rules_.frame_check_bytes;
  const int search = rules_.frame_search_bytes;
  const bool same = synced_ && row_ == 0 && column_ == 1 && interleave_ == search - 1;

  // Count a check word of the free timing once when the confirming word replaces it
  const auto first_a2_word = static_cast<int64_t>((a2_end - (search - 1)) / (n_ / aoh::kRounds));
  const bool counted = !synced_ && free_check_word_ >= first_a2_word;
  if (!same && !counted) lof_tick();
  if (!same) {
    realignments_++;
    b1_valid_ = false;
    // Keep each slot's pointer state, marks and POH place. The marks go on at the active
    // offset in the new timing, so the next SPE start is found by its offset, not by count.
    for (int p = 0; p < n_; p++) {
      Slot& slot = slots_[p];
      slot.b2_valid = false;
      slot.b2_sum = 0;
      if (!slot.valid) continue;
      sink_->resync(slot_[p]);
      slot.held = true;
      slot.stream_anchor = slots_[head_[p]].pointer.offset();
    }
    row_ = 0;
    column_ = 1;
    interleave_ = search - 1;
    scramble_index_ = 0;
    b1_sum_ = 0;
    for (int i = 0; i < 2 * search; i++) b1_sum_ ^= static_cast<uint8_t>(shift_ >> (8 * i));
    frame_start_byte_ = a2_end - (n_ + search - 1);
    if (!skip_known_) {
      skip_known_ = true;
      line_skip_ = (frame_length_ - frame_start_byte_ % frame_length_) % frame_length_;
    }
    frame_processed_ = false;
    record_ = FrameRecord{};
    record_.processed = false;
  }
  (void)check;
  synced_ = true;
  oof_ = false;
  bad_frames_ = 0;
  pattern_error_ = false;
  candidate_hits_ = 0;
}

void PortModel::lof_tick() {
  if (oof_) {
    oof_frames_ = std::min(oof_frames_ + 1, rules_.lof_frames);
    if_frames_ = 0;
    if (oof_frames_ >= rules_.lof_frames && !lof_) {
      lof_ = true;
    }
  } else {
    if_frames_ = std::min(if_frames_ + 1, rules_.lof_clear_frames);
    if (if_frames_ >= rules_.lof_clear_frames) {
      oof_frames_ = 0;
      lof_ = false;
    }
  }
}

void PortModel::frame_pattern_done() {
  lof_tick();
  if (!oof_) {
    bad_frames_ = pattern_error_ ? bad_frames_ + 1 : 0;
    if (bad_frames_ >= rules_.oof_frames) {
      oof_ = true;
      oof_events_++;
      candidate_hits_ = 0;
    }
  }
  pattern_error_ = false;
}

void PortModel::frame_end() {
  // Close the BIP frames
  b1_previous_ = b1_sum_;
  b1_sum_ = 0;
  const bool covered = frame_processed_;
  b1_valid_ = covered;
  for (auto& slot : slots_) {
    slot.b2_previous = slot.b2_sum;
    slot.b2_valid = covered;
    slot.b2_sum = 0;
  }
  scramble_index_ = 0;

  // Number the frame as the line numbers it, where frame 0 is the partial one at the start
  record_.index = std::llround(static_cast<double>(frame_start_byte_ + line_skip_) / frame_length_);
  record_.end_cycle = cycle_;
  record_.los = los_;
  record_.oof = oof_;
  record_.lof = lof_;
  record_.ais_l = ais_l_;
  record_.rdi_l = rdi_l_;
  record_.slot_flags.assign(aoh::kSlots, 0);
  record_.b3_errors.assign(aoh::kSlots, 0);
  record_.rei_p.assign(aoh::kSlots, 0);
  record_.erdi.assign(aoh::kSlots, 0);
  record_.offset.assign(aoh::kSlots, -1);
  record_.path_cycle.assign(aoh::kSlots, 0);
  // A member in LOP-C or AIS-C gives its whole group the action of LOP-P
  std::vector<bool> group_c(n_, false);
  for (int p = 0; p < n_; p++) {
    if (head_[p] != p && slots_[p].ci.state() != CiState::conc) group_c[head_[p]] = true;
  }
  for (int p = 0; p < n_; p++) {
    Slot& slot = slots_[p];
    const Slot& head = slots_[head_[p]];
    uint16_t flags = slot.flags;
    if (group_c[head_[p]] && head.pointer.state() == PtrState::norm) flags |= kSlotGroupC;
    if (head.pointer.state() == PtrState::ais) flags |= kSlotAis;
    if (head.pointer.state() == PtrState::lop) flags |= kSlotLop;
    if (head_[p] != p && slot.ci.state() == CiState::ais) flags |= kSlotAisC;
    if (head_[p] != p && slot.ci.state() == CiState::lop) flags |= kSlotLopC;
    flags |= head.path_flags;
    if (head.flags & kSlotOnes) flags |= kSlotOnes;
    const int s = slot_[p];
    record_.slot_flags[s] = flags;
    record_.b3_errors[s] = slot.b3_errors;
    record_.rei_p[s] = slot.rei_p;
    record_.erdi[s] = static_cast<int8_t>(head.path_erdi);
    record_.offset[s] = static_cast<int16_t>(head.pointer.offset());
    record_.path_cycle[s] = head.path_cycle;
    slot.flags = 0;
    slot.b3_errors = 0;
    slot.rei_p = 0;
  }
  history_.push_back(record_);
  sink_->frame(record_);

  // Take a pending configuration at the frame boundary
  if (restart_pending_) {
    restart_pending_ = false;
    configure(pending_config_);
    restart_slots();
    restarts_++;
    restart_cycle_ = cycle_;
  }

  // Start the next frame
  frame_start_byte_ = stream_bytes_;
  frame_index_ = record_.index + 1;
  record_ = FrameRecord{};
  record_.processed = !hold_;
  frame_processed_ = !hold_;
}

void PortModel::toh_byte(uint8_t value) {
  const int p = interleave_;
  Slot& slot = slots_[p];

  if (row_ == 3) {
    pointer_byte(value);
    return;
  }
  if (row_ == 1 && column_ == 0 && p == position_b1_) {
    record_.b1_checked = b1_valid_;
    if (b1_valid_) record_.b1_errors = popcount8(value ^ b1_previous_);
    if (record_.b1_errors) sink_->count(-1, CountKind::b1, record_.b1_errors);
    return;
  }
  if (row_ == 4 && column_ == 0) {
    if (slot.b2_valid) {
      record_.b2_checked = true;
      record_.b2_errors += popcount8(value ^ slot.b2_previous);
    }
    return;
  }
  if (row_ == 4 && p == position_k_ && column_ == 1) {
    record_.k1 = value;
    return;
  }
  if (row_ == 4 && p == position_k_ && column_ == 2) {
    record_.k2 = value;
    const int code = value & 7;

    // Integrate AIS-L and RDI-L from K2 bits 6 to 8
    ais_l_count_ = code == 7 ? ais_l_count_ + 1 : 0;
    ais_l_clear_ = code != 7 ? ais_l_clear_ + 1 : 0;
    if (ais_l_count_ >= rules_.ais_l_frames) ais_l_ = true;
    if (ais_l_clear_ >= rules_.ais_l_clear_frames) ais_l_ = false;
    rdi_l_count_ = code == 6 ? rdi_l_count_ + 1 : 0;
    rdi_l_clear_ = code != 6 ? rdi_l_clear_ + 1 : 0;
    if (rdi_l_count_ >= rules_.rdi_l_frames) rdi_l_ = true;
    if (rdi_l_clear_ >= rules_.rdi_l_clear_frames) rdi_l_ = false;
    return;
  }
  if (row_ == 8 && column_ == 1 && p == position_m0_) record_.m0 = value;
  if (row_ == 8 && column_ == 1 && p == position_m1_) {
    record_.m1 = value;

    // Decode REI-L and add the frame counts at the M1 byte
    int rei = value;
    if (n_ == 768) {
      rei = record_.m0 >= 0 ? record_.m0 * 256 + value : 0;
      if (rei > 6144) rei = 0;
    }
    record_.rei_l = rei;
    if (record_.b2_errors) sink_->count(-1, CountKind::b2, record_.b2_errors);
    if (rei) sink_->count(-1, CountKind::rei_l, rei);
  }
}

void PortModel::pointer_byte(uint8_t value) {
  const int p = interleave_;
  Slot& slot = slots_[p];
  Slot& head = slots_[head_[p]];
  const bool is_head = head_[p] == p;

  if (column_ == 0) {
    slot.h1 = value;
    if (is_head) sink_->pointer_start(slot_[p]);
    if (is_head) sink_->head_pointer(slot_[p], 0, value);
    return;
  }

  if (column_ == 1) {
    const uint16_t word = static_cast<uint16_t>((slot.h1 << 8) | value);
    if (is_head) sink_->pointer_word(slot_[p], word);
    if (is_head) {
      sink_->head_pointer(slot_[p], 1, value);
      const PtrStep step = slot.pointer.step(word, vote_, rules_);
      slot.action = step.inc ? 1 : step.dec ? 2 : 0;
      slot.norm = slot.pointer.state() == PtrState::norm;
      sink_->head_pointer(slot_[p], 2, static_cast<uint8_t>(slot.pointer.state()));
      slot.anchor = (step.ndf || step.new_offset || step.left_defect) ? slot.pointer.offset() : -1;
      if (step.inc) {
        slot.flags |= kSlotInc;
        sink_->count(slot_[p], CountKind::pje_inc, 1);
      }
      if (step.dec) {
        slot.flags |= kSlotDec;
        sink_->count(slot_[p], CountKind::pje_dec, 1);
      }
      if (step.ndf) slot.flags |= kSlotNdf;
      if (step.ones) slot.flags |= kSlotOnes;
      if (slot_[p] == config_.trace_slot)
        std::printf("trace model %s slot %d cycle %llu: pointer %04x, offset %d%s%s%s\n", trace_side_, slot_[p],
                    static_cast<unsigned long long>(cycle_), word, slot.pointer.offset(), step.inc ? " inc" : "",
                    step.dec ? " dec" : "", step.ndf ? " ndf" : "");
    } else {
      const PtrStep step = slot.ci.step(word, rules_);
      if (step.ones) slot.flags |= kSlotOnes;
    }
    return;
  }

  // Take this frame's stream control from the head at H3
  const bool valid = head.norm && (is_head || slot.ci.state() == CiState::conc);
  const int action = hold_ ? 0 : head.action;
  const int anchor = hold_ ? -1 : head.anchor;
  if (!valid) {
    if (slot.valid) sink_->resync(slot_[p]);
    slot.valid = false;
    slot.parity_valid = false;
    slot.started = false;
    slot.count = -1;
    slot.stream_anchor = -1;
    return;
  }
  slot.valid = true;
  slot.stream_action = action;
  if (anchor >= 0 && slot.count >= 0) sink_->resync(slot_[p]);
  if (anchor >= 0 || slot.count < 0) slot.stream_anchor = head.pointer.offset();
  if (slot.stream_action == 2) spe_byte(p, value, -1);
}

void PortModel::spe_byte(int position, uint8_t value, int index) {
  Slot& slot = slots_[position];
  if (!slot.valid) return;

  // Skip the stuff byte of an increment, which carries no mark
  if (slot.stream_action == 1 && index == 0) return;

  bool j1 = false;
  if (slot.stream_anchor >= 0 && index == slot.stream_anchor) {
    j1 = true;
    slot.stream_anchor = -1;
  } else if (slot.count >= 0) {
    slot.count++;
    if (slot.count == 783 && slot.stream_anchor < 0) j1 = true;
  }

  // Number the POH bytes of a head by their place after its J1 mark
  if (head_[position] == position) {
    const int column = slot.pointer.offset() % 87;
    const bool poh = j1 || (index < 0 ? column == 86 : index % 87 == column);

    // Count held marks as well, because the marks go on at the held offset
    if (j1) slot.poh_place = 0;
    else if (poh && slot.poh_place <= 8) slot.poh_place++;
    if (j1 && !hold_) slot.poh_started = true;
    if (poh && slot.poh_place <= 8 && slot.poh_started && !hold_) poh_byte(position, value, slot.poh_place);
  }
  if (!j1 && slot.count < 0) return;

  // Keep the B3 parity from one mark to the byte before the next
  if (j1 && slot_[position] == config_.trace_slot)
    std::printf("trace model %s slot %d cycle %llu: j1 at row %d col %d index %d%s, closes an SPE %s%s\n", trace_side_,
                slot_[position], static_cast<unsigned long long>(cycle_), row_, column_, index, hold_ ? " in hold" : "",
                slot.started ? "started" : "not started", slot.held ? " with held bytes" : "");
  if (j1) {
    slot.parity_valid = slot.started && !slot.held;
    slot.parity_previous = slot.parity;
    slot.parity = value;
    slot.started = true;
    slot.held = hold_;
    slot.count = 0;
  } else {
    slot.parity ^= value;
    if (hold_) slot.held = true;
  }
  sink_->spe(slot_[position], value, j1);
}

void PortModel::poh_byte(int position, uint8_t value, int place) {
  Slot& slot = slots_[position];
  sink_->poh(slot_[position], place, value);
  if (place == 0) {
    trace_byte(position, value);
    return;
  }

  // Check B3 against the members' parity of the previous SPE
  if (place == 1) {
    uint8_t expected = 0;
    const bool traced = slot_[position] == config_.trace_slot;
    for (int member : members_[position]) {
      if (!slots_[member].parity_valid) {
        if (traced)
          std::printf("trace model %s slot %d cycle %llu: B3 byte at row %d not compared\n", trace_side_,
                      slot_[position], static_cast<unsigned long long>(cycle_), row_);
        return;
      }
      expected ^= slots_[member].parity_previous;
    }
    const uint8_t difference = expected ^ value;
    const int errors = popcount8(difference);
    if (traced)
      std::printf("trace model %s slot %d cycle %llu: B3 byte at row %d, %02x against %02x, %d errors\n", trace_side_,
                  slot_[position], static_cast<unsigned long long>(cycle_), row_, value, expected, errors);
    slot.b3_errors += errors;
    if (errors) sink_->count(slot_[position], CountKind::b3, errors);
    return;
  }

  // Follow the H4 multiframe phase
  if (place == 5) {
    const int phase = value & 3;
    if (slot.h4_expected >= 0) {
      const bool in_sequence = phase == slot.h4_expected;
      slot.h4_bad = in_sequence ? 0 : slot.h4_bad + 1;
      slot.h4_good = in_sequence ? slot.h4_good + 1 : 0;
      if (slot.h4_bad >= rules_.lom_frames) slot.lom = true;
      if (slot.h4_good >= 2) slot.lom = false;
    }
    slot.h4_expected = (phase + 1) & 3;

    // Send the path record, which carries the label, RDI-P and LOM as they stand now
    uint16_t flags = 0;
    if (slot.c2_known && slot.c2_accepted == 0x00) flags |= kSlotUneq;
    if (slot.c2_known && config_.standard[port_] == aoh::Std::sdh && slot.c2_accepted == 0xff) flags |= kSlotVcAis;
    if (slot.c2_known && config_.standard[port_] == aoh::Std::sonet && slot.c2_accepted >= 0xe1 &&
        slot.c2_accepted <= 0xfc)
      flags |= kSlotPdi;
    flags |= label_flags(position);
    if (slot.rdi_p) flags |= kSlotRdiP;
    if (slot.lom) flags |= kSlotLom;
    slot.path_flags = flags;
    slot.path_erdi = slot.erdi;
    slot.path_cycle = cycle_;
    return;
  }

  // Accept C2 after persistence
  if (place == 2) {
    if (value == slot.c2_last) {
      slot.c2_count++;
    } else {
      slot.c2_last = value;
      slot.c2_count = 1;
    }
    if (slot.c2_count >= rules_.c2_frames) {
      slot.c2_accepted = value;
      slot.c2_known = true;
    }
    return;
  }

  // Take REI-P and integrate RDI-P from G1
  if (place == 3) {
    const int rei = value >> 4;
    slot.rei_p = static_cast<int8_t>(rei <= 8 ? rei : 0);
    if (slot.rei_p) sink_->count(slot_[position], CountKind::rei_p, slot.rei_p);
    const int erdi = (value >> 1) & 7;
    slot.erdi_count = erdi == slot.erdi_last ? slot.erdi_count + 1 : 1;
    slot.erdi_last = erdi;
    if (slot.erdi_count >= 10 && config_.standard[port_] == aoh::Std::sonet) slot.erdi = erdi;
    const bool rdi = (value & 0x08) != 0;
    slot.rdi_count = rdi != slot.rdi_p ? slot.rdi_count + 1 : 0;
    const int needed = slot.rdi_p ? rules_.rdi_p_clear_frames : rules_.rdi_p_frames;
    if (slot.rdi_count >= needed) {
      slot.rdi_p = rdi;
      slot.rdi_count = 0;
    }
  }
}

}  // namespace aoh_model
