// Receive frame builder
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "rng.h"
#include "sonet.h"
#include "stim.h"
#include "vt_builder.h"

namespace aoh {

enum class PtrAction { none, inc, dec, ndf, ais, invalid, jump, ones_once };

// One port of the upstream equipment: section, line and path terminations and a
// pointer generator per group. build() returns one scrambled frame.
class FrameBuilder {
 public:
  FrameBuilder(const RunConfig& config, int port, uint64_t seed);

  void build(uint64_t frame, const std::vector<ScenarioEvent>& events, std::vector<uint8_t>& out);

  int sts() const { return sts_; }
  size_t frame_bytes() const { return static_cast<size_t>(kRows) * kCols * sts_; }
  uint64_t justifications() const { return justifications_; }
  int offset_of(int slot) const { return groups_[group_of_[slot_position(slot, config_.mode)]].offset; }

  // SPE of a group that a silent pointer jump cut short, and the unit at which the new one began.
  // A jump whose offset passes the port's I/D vote against the old one is taken as a justification.
  struct Cut {
    int head;
    uint32_t spe;
    int unit;
    bool justification;
  };
  std::vector<Cut> take_cuts();

 private:
  struct Group {
    int head = 0;
    int size = 1;
    bool member_of_768 = false;
    uint16_t offset = 0;
    uint32_t spe = 0;
    int b = 0;
    uint8_t bip = 0;
    uint8_t b3 = 0;
    bool ais = false;
    bool was_ais = false;
    bool resume = false;
    int since_adjust = 10;
    double spe_ppm = 0.0;
    double drift = 0.0;
    PtrAction action = PtrAction::none;
    uint16_t action_value = 0;
    bool ci_bad = false;
    bool forced = false;
    bool silent = false;
    bool silent_adjust = false;
    uint64_t force_period = 0;
    int force_unit = 0;
    std::string j1;
    int j1_index = 0;
    uint8_t c2 = 0x01;
    uint8_t g1 = 0x00;
    bool uneq = false;
    int b3_flips = 0;
    int h4_stuck = -1;
  };

  void lay_out(const std::array<CType, kMapEntries>& map, bool fresh);
  void apply_event(const ScenarioEvent& event);
  void plan_pointers(uint64_t frame);
  uint16_t pointer_of(const Group& group, bool head) const;
  bool reads_as_justification(uint16_t from, uint16_t to) const;
  uint8_t stream_byte(Group& group);
  uint8_t overhead_byte(uint64_t frame, int row, int col, int p);
  uint8_t flip_bits(uint8_t value, int count);
  Group* group_of_slot(int slot);
  int lane_byte(const Group& group);

  const RunConfig& config_;
  int port_;
  int sts_;
  Rng rng_;
  std::vector<uint8_t> scrambler_;
  std::vector<Group> groups_;
  std::vector<int> group_of_;
  std::vector<int> rank_of_;
  std::vector<uint8_t> b2_bip_;
  uint8_t b1_bip_ = 0;
  uint64_t justifications_ = 0;
  std::vector<Cut> cuts_;
  std::unique_ptr<VtBuilder> vt_;

  // Section and line overhead sent
  std::string j0_;
  int j0_index_ = 0;
  uint8_t k1_ = 0x00;
  uint8_t k2_ = 0x00;
  uint8_t s1_ = 0x0F;
  uint8_t m1_ = 0x00;
  uint8_t m0_ = 0x00;
  bool ais_l_ = false;
  bool rdi_l_ = false;
  int oof_frames_ = 0;
  int b1_flips_ = 0;
  int b2_flips_ = 0;
  int b2_slot_ = -1;
  int b2_count_ = 0;
  int p_m1_ = 0;
  int p_m0_ = 0;
};

}  // namespace aoh
