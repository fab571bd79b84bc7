// Pointer and concatenation indicator interpreters
#pragma once

#include <cstdint>

#include "aoh_rules.h"

namespace aoh_model {

enum class PtrState : uint8_t { norm, ais, lop };

// Outcome of one frame of one pointer
struct PtrStep {
  bool inc = false;
  bool dec = false;
  bool ndf = false;
  bool new_offset = false;
  bool ones = false;
  bool entered_ais = false;
  bool entered_lop = false;
  bool left_defect = false;
};

// Classification of one H1H2 word
struct PtrWord {
  uint16_t value = 0;

  int offset() const { return value & 0x3ff; }
  int ndf_bits() const { return value >> 12; }
  int zero_bits() const { return __builtin_popcount(static_cast<uint16_t>(~value)); }
  bool all_ones() const { return value == 0xffff; }
  bool ndf_normal() const { return __builtin_popcount((ndf_bits() ^ 0x6) & 0xf) <= 1; }
  bool ndf_enabled() const { return __builtin_popcount((ndf_bits() ^ 0x9) & 0xf) <= 1; }
  bool in_range(int last = 782) const { return offset() <= last; }
  bool concatenation() const { return ndf_enabled() && offset() == 0x3ff; }
};

// Head pointer interpreter of one slot group
class PointerInterpreter {
 public:
  void reset() {
    state_ = PtrState::lop;
    offset_ = 0;
    inv_count_ = 0;
    ndf_count_ = 0;
    ais_count_ = 0;
    new_count_ = 0;
    new_value_ = -1;
    since_adjust_ = 99;
    window_count_ = 0;
    normal_run_ = 0;
    ais_run_ = 0;
  }

  PtrStep step(uint16_t h1h2, aoh::Vote vote, const Rules& rules);

  PtrState state() const { return state_; }
  int offset() const { return offset_; }

  // Highest offset, 782 for STS pointers and 103 or 139 for VT pointers
  void set_last_offset(int last) { last_ = last; }

 private:
  bool adjust_vote(int received, bool increment, aoh::Vote vote) const;

  PtrState state_ = PtrState::lop;
  int offset_ = 0;
  int inv_count_ = 0;
  int ndf_count_ = 0;
  int ais_count_ = 0;
  int new_count_ = 0;
  int new_value_ = -1;
  int since_adjust_ = 99;
  int window_count_ = 0;
  int normal_run_ = 0;
  int ais_run_ = 0;
  int last_ = 782;
};

enum class CiState : uint8_t { conc, ais, lop };

// Concatenation indicator interpreter of one member slot
class CiInterpreter {
 public:
  void reset() {
    state_ = CiState::lop;
    inv_count_ = 0;
    ais_count_ = 0;
    conc_count_ = 0;
    window_count_ = 0;
    normal_run_ = 0;
    ais_run_ = 0;
  }

  PtrStep step(uint16_t h1h2, const Rules& rules);

  CiState state() const { return state_; }

 private:
  CiState state_ = CiState::lop;
  int inv_count_ = 0;
  int ais_count_ = 0;
  int conc_count_ = 0;
  int window_count_ = 0;
  int normal_run_ = 0;
  int ais_run_ = 0;
};

}  // namespace aoh_model
