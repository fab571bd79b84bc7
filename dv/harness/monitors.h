// Line, drop and payload monitors
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "sonet.h"
#include "stim.h"

namespace aoh {

// Checks that the SPE bytes of every slot arrive once and in order, using the
// payload pattern of the frame builder.
class PayloadTracker {
 public:
  // With deferred set, every error waits for the slot's next pointer, which
  // may excuse it (see settle).
  PayloadTracker(const RunConfig& config, bool deferred);

  void spe_start(int slot, uint64_t frame);
  void spe_byte(int slot, uint8_t value, uint64_t frame);
  void disturb(int slot, uint64_t frame, int frames = 4, bool blind = false);

  // Keep a slot blind after its quiet frames until its marks return to the line's offset
  void wait_for_line_offset(int slot) { slots_[slot].wait_offset = true; }
  bool waiting(int slot, uint64_t frame) const {
    return slots_[slot].wait_offset && frame >= slots_[slot].blind_until;
  }
  void release(int slot) { slots_[slot].wait_offset = false; }
  bool waits_for_line_offset(int slot) const { return slots_[slot].wait_offset; }

  // A silent pointer jump on the line cut the SPE numbered spe short after unit bytes.
  // The receiver keeps the old framing until it accepts the new pointer, so the bytes
  // are followed in line order until a J1 mark meets the start of a line SPE. A slot
  // whose SPE number is not known yet is left alone for frames frames instead.
  void jump(int slot, uint32_t spe, int unit, uint64_t frame, int frames);

  // Take the pattern of another source group from here on
  void follow(int slot, int head, uint64_t frame);

  // Frames that a slot stays blind while the line waits for a new map
  static constexpr uint64_t kMapWait = 1u << 20;

  // Take the groups of a port from a new map, and leave its slots blind for frames frames
  void regroup(const RunConfig& config, int port, uint64_t frame, int frames);

  // Count or drop the held errors of a slot at its next pointer
  void settle(int slot, bool excused);

  // Check only the SPE length of a slot whose bytes carry VT structure
  void structured(int slot) { slots_[slot].structured = true; }

  // Print the restarts, starts and length errors of one slot (--trace-slot)
  int trace_slot = -1;
  const char* trace_name = "";
  int index_of(int slot) const { return slots_[slot].index; }
  uint64_t quiet_from(int slot) const { return slots_[slot].quiet_from; }

  uint64_t bytes_checked() const { return bytes_checked_; }
  uint64_t byte_errors() const { return byte_errors_; }
  uint64_t sequence_breaks() const { return sequence_breaks_; }
  uint64_t length_errors() const { return length_errors_; }
  uint64_t ones_bytes() const { return ones_bytes_; }
  std::string first_error;
  std::string first_break;

 private:
  struct Slot {
    int head = 0;
    int size = 1;
    int rank = 0;
    int index = -1;
    int spe = -1;
    int last_spe = -1;
    int other = -1;
    int other_count = 0;
    uint32_t ones = 0;
    uint32_t zeros = 0;
    uint32_t held_length = 0;
    uint32_t held_breaks = 0;
    uint32_t held_bytes = 0;
    uint64_t held_frame = 0;
    uint64_t quiet_from = 0;
    uint64_t blind_until = 0;
    bool follow = false;
    bool wait_offset = false;
    int cut_spe = -1;
    int cut_index = -1;
    int marked = 0;
    bool structured = false;
  };

  void error(const char* what, int slot, uint64_t frame);
  Slot& place(const RunConfig& config, int slot, std::map<int, int>& members);
  void byte_error(Slot& state, int slot, uint64_t frame);
  void length_error(Slot& state, int slot, uint64_t frame, const char* what);
  void sequence_break(Slot& state, int slot, uint64_t frame);
  void line_step(Slot& state);

  std::vector<Slot> slots_;
  bool deferred_;
  uint64_t bytes_checked_ = 0;
  uint64_t byte_errors_ = 0;
  uint64_t sequence_breaks_ = 0;
  uint64_t length_errors_ = 0;
  uint64_t ones_bytes_ = 0;
};

// Frames, descrambles and checks the transmit line of each port, interprets
// every slot's pointer and hands the SPE bytes to a payload tracker.
class TxMonitor {
 public:
  // DCC bytes sent when a port has nothing buffered
  static constexpr uint8_t kDccIdle = 0x7E;

  explicit TxMonitor(const RunConfig& config);

  void word(const uint8_t data[kLanes]);
  void reset();

  // Check a port against the groups of a new map from its next frame on
  void regroup(int port, const std::array<CType, kMapEntries>& map);

  struct PortStats {
    bool in_frame = false;
    uint64_t frames = 0;
    uint64_t frame_losses = 0;
    uint64_t a1a2_errors = 0;
    uint64_t b1_errors = 0;
    uint64_t b2_errors = 0;
    uint8_t k1 = 0;
    uint8_t k2 = 0;
    uint8_t s1 = 0;
    uint8_t m1 = 0;
    uint8_t m0 = 0;
    uint8_t j0 = 0;
    uint64_t pointer_violations = 0;
    uint64_t increments = 0;
    uint64_t decrements = 0;
    uint64_t new_pointers = 0;
    uint64_t ais_frames = 0;
    uint64_t dcc_bytes[2] = {};
    uint64_t dcc_errors = 0;
  };

  const PortStats& stats(int port) const { return ports_[port].stats; }
  PayloadTracker payload;

  // Head of the input group that feeds an output slot, when a cross-connect model is present
  std::function<int(int)> source_head;
  std::string first_error;

 private:
  struct GroupState {
    bool locked = false;
    bool ais = false;
    int offset = 0;
    int candidate = -1;
    int candidate_count = 0;
    bool inc = false;
    bool dec = false;
    uint64_t last_adjust = 0;
    bool last_ndf = false;
  };

  struct Port {
    int hunt_a1 = 0;
    bool in_frame = false;
    int bad_frames = 0;
    int row = 0;
    int col = 0;
    int p = 0;
    size_t index = 0;
    bool frame_bad = false;
    bool have_previous = false;
    uint8_t b1_running = 0;
    uint8_t b1_previous = 0;
    std::vector<uint8_t> b2_running;
    std::vector<uint8_t> b2_previous;
    std::vector<uint8_t> h1;
    std::vector<GroupState> groups;
    uint64_t frame = 0;
    int dcc_next[2] = {-1, -1};
    PortStats stats;
    bool regroup = false;
    std::array<CType, kMapEntries> map{};
  };

  void byte(int port, uint8_t raw);
  void lay_out(int port, const RunConfig& config);
  void pointer(Port& state, int port, int p, uint8_t h1, uint8_t h2);
  void violation(Port& state, int port, int slot, const char* what);
  void dcc(Port& state, int port, int line, uint8_t value);

  const RunConfig& config_;
  int sts_;
  int width_;
  std::vector<uint8_t> scrambler_;
  std::vector<int> slot_of_;
  std::vector<std::vector<int>> group_of_;
  std::vector<std::vector<int>> rank_of_;
  std::vector<std::vector<std::vector<int>>> members_;
  std::vector<Port> ports_;
  uint64_t violations_ = 0;
};

// Collects the drop bus per slot and checks its payload order.
class DropMonitor {
 public:
  explicit DropMonitor(const RunConfig& config) : payload(config, false), config_(config) {}

  void word(const uint8_t data[kLanes], uint16_t spe, uint16_t j1, uint16_t ais, const uint32_t tag[kQuarters]);

  PayloadTracker payload;

  // Offset of the group that holds a slot, as the line carries it now
  std::function<int(int)> line_offset;
  uint64_t spe_bytes = 0;
  uint64_t ais_bytes = 0;
  uint64_t frames = 0;

 private:
  const RunConfig& config_;
  uint32_t last_tag_ = 0;
  bool trace_spe_ = false;
  bool trace_ais_ = false;
};

}  // namespace aoh
