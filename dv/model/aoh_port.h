// Byte-level model of one line port
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "aoh_pointer.h"
#include "aoh_rules.h"
#include "stim.h"

namespace aoh_model {

// Per-slot flags of one frame
enum SlotFlag : uint16_t {
  kSlotAis = 1 << 0,
  kSlotLop = 1 << 1,
  kSlotAisC = 1 << 2,
  kSlotLopC = 1 << 3,
  kSlotInc = 1 << 4,
  kSlotDec = 1 << 5,
  kSlotNdf = 1 << 6,
  kSlotUneq = 1 << 7,
  kSlotPlm = 1 << 8,
  kSlotVcAis = 1 << 9,
  kSlotPdi = 1 << 10,
  kSlotRdiP = 1 << 11,
  kSlotOnes = 1 << 12,
  kSlotLom = 1 << 13,
  kSlotGroupC = 1 << 14,
  kSlotTim = 1 << 15,
};

// Port results of one frame
struct FrameRecord {
  int64_t index = 0;
  uint64_t end_cycle = 0;
  bool processed = false;
  bool los = false;
  bool oof = false;
  bool lof = false;
  bool ais_l = false;
  bool rdi_l = false;
  bool b1_checked = false;
  bool b2_checked = false;
  int b1_errors = 0;
  int b2_errors = 0;
  int m1 = -1;
  int m0 = -1;
  int rei_l = 0;
  uint8_t k1 = 0;
  uint8_t k2 = 0;
  std::vector<uint16_t> slot_flags;
  std::vector<int16_t> b3_errors;
  std::vector<int8_t> rei_p;
  std::vector<int8_t> erdi;
  std::vector<int16_t> offset;
  std::vector<uint64_t> path_cycle;
};

// Counters that software reads, with the byte at which the block adds them
enum class CountKind : uint8_t { b1, b2, rei_l, b3, rei_p, pje_inc, pje_dec };
constexpr int kCountKinds = 7;

// Receiver of the payload bytes of every slot, in line order
class PayloadSink {
 public:
  virtual ~PayloadSink() = default;
  virtual void spe(int slot, uint8_t byte, bool j1) = 0;
  virtual void resync(int slot) = 0;
  virtual void frame(const FrameRecord& record) = 0;
  virtual void line(int, uint8_t) {}
  virtual void count(int, CountKind, int) {}
  virtual void pointer_start(int) {}
  virtual void pointer_word(int, uint16_t) {}
  virtual void head_pointer(int, int, uint8_t) {}
  virtual void poh(int, int, uint8_t) {}
};

class PortModel {
 public:
  PortModel(const aoh::RunConfig& config, int port, PayloadSink* sink);

  void reset();
  void configure(const aoh::RunConfig& config);
  void request_restart(const aoh::RunConfig& config);
  void push(const uint8_t* bytes, int count, bool los, uint64_t cycle);
  void idle(int count);

  int port() const { return port_; }
  int sts() const { return n_; }
  const Rules& rules() const { return rules_; }
  bool oof() const { return oof_; }
  bool lof() const { return lof_; }
  bool in_frame() const { return synced_ && !oof_; }
  bool held() const { return hold_; }
  int output_lag() const;
  bool ais_l() const { return ais_l_; }
  bool ones_now(int slot) const;
  uint32_t live_signature(int slot) const;
  bool rdi_l() const { return rdi_l_; }
  int64_t frame_index() const { return frame_index_; }
  int row() const { return row_; }
  int slot_of(int position) const { return slot_[position]; }
  bool is_head(int position) const { return head_[position] == position; }
  const std::vector<FrameRecord>& history() const { return history_; }
  uint64_t realignments() const { return realignments_; }
  uint64_t restarts() const { return restarts_; }
  uint64_t restart_cycle() const { return restart_cycle_; }
  const aoh::RunConfig& active() const { return config_; }

  // Name of the line side in the --trace-slot lines of the port
  void set_trace_side(const char* side) { trace_side_ = side; }

  // Path settings of a slot, written through region 5 (SLOT_CFG) and region 6 (expected trace)
  void set_path_config(int slot, uint32_t value);
  void set_expected_trace(int slot, int byte, uint8_t value);

  // Accepted trace RAM of a slot with the last two writes of each byte, and the
  // J1 bytes at which its TIM and TRACE_STABLE changed
  struct TraceRam {
    std::array<uint8_t, 64> value{};
    std::array<uint8_t, 64> before{};
    std::array<uint64_t, 64> cycle{};
    uint64_t known = 0;
    uint64_t known_before = 0;
  };
  struct TraceState {
    uint64_t cycle;
    bool tim;
    bool stable;
  };
  const TraceRam& trace_ram(int slot) const { return trace_ram_[slot]; }
  const std::vector<TraceState>& trace_history(int slot) const { return trace_history_[slot]; }
  uint64_t oof_events() const { return oof_events_; }

 private:
  // The fields that every payload byte reads come first, with the pointer
  // interpreter whose offset it also reads, and a slot starts a cache line, so
  // that a byte touches one line.
  struct alignas(64) Slot {
    // Payload stream
    uint8_t b2_sum = 0;
    bool valid = false;
    bool started = false;
    bool held = false;
    uint8_t parity = 0;
    uint8_t parity_previous = 0;
    bool parity_valid = false;
    int stream_anchor = -1;
    int count = -1;
    int stream_action = 0;
    int poh_place = 9;
    bool poh_started = false;

    // Head pointer results for this frame
    PointerInterpreter pointer;
    CiInterpreter ci;
    int action = 0;
    int anchor = -1;
    bool norm = false;
    bool resync = false;
    uint8_t h1 = 0;
    uint8_t b2_previous = 0;
    bool b2_valid = false;

    // Path overhead integrators of a head
    int c2_last = -1;
    int c2_count = 0;
    uint8_t c2_accepted = 0xff;
    bool c2_known = false;
    int rdi_count = 0;
    bool rdi_p = false;
    int h4_expected = -1;
    int h4_bad = 0;
    int h4_good = 0;
    int erdi_last = -1;
    int erdi_count = 0;
    int erdi = 0;
    bool lom = false;

    // J1 trace of a head
    int trace_position = -1;
    bool trace_whole = false;
    bool trace_cr = false;
    bool trace_differs = false;
    int tim_bad = 0;
    int tim_good = 0;
    bool tim = false;
    bool trace_overwritten = false;
    int trace_messages = 0;
    int trace_same = 0;
    bool trace_stable = false;

    // Path record of a head as the block sends it after the H4 byte
    uint16_t path_flags = 0;
    int path_erdi = 0;
    uint64_t path_cycle = 0;

    // Frame results
    uint16_t flags = 0;
    int16_t b3_errors = 0;
    int8_t rei_p = 0;
  };

  void byte(uint8_t raw);
  void hunt(uint8_t raw);
  void frame_pattern_done();
  void lof_tick();
  void frame_end();
  void toh_byte(uint8_t value);
  void pointer_byte(uint8_t value);
  void spe_byte(int position, uint8_t value, int index);
  void poh_byte(int position, uint8_t value, int place);
  void start_alignment(uint64_t a2_end);
  void restart_slots();
  void trace_byte(int position, uint8_t value);
  void trace_message_end(Slot& slot, int position);
  void trace_write(Slot& slot, int slot_number, int index, uint8_t value, bool sure);
  void trace_note(const Slot& slot, int slot_number);
  uint16_t label_flags(int position) const;

  aoh::RunConfig config_;
  aoh::RunConfig pending_config_;
  bool restart_pending_ = false;
  uint64_t restarts_ = 0;
  uint64_t restart_cycle_ = 0;
  int port_;
  PayloadSink* sink_;
  Rules rules_;
  aoh::Vote vote_;
  int n_;
  int row_length_;
  int frame_length_;
  std::vector<uint8_t> scrambler_;
  std::vector<int> slot_;
  std::vector<int> position_of_;
  std::vector<int> head_;
  std::vector<std::vector<int>> members_;
  std::vector<Slot> slots_;
  int position_b1_ = 0;
  int position_k_ = 0;
  int position_m1_ = 0;
  int position_m0_ = 0;

  // Framer
  uint64_t stream_bytes_ = 0;
  uint64_t cycle_ = 0;
  int word_byte_ = 0;
  bool los_ = false;
  // LOS of the line word before the current one, which the bytes of an output word
  // that started there take
  bool los_before_ = false;
  const char* trace_side_ = "rx";
  bool output_los() const;
  bool synced_ = false;
  bool oof_ = true;
  bool lof_ = false;
  bool pattern_error_ = false;
  int bad_frames_ = 0;
  int oof_frames_ = 0;
  int if_frames_ = 0;
  uint64_t free_origin_word_ = 0;
  int64_t free_check_word_ = -1;
  uint64_t shift_ = 0;
  uint64_t pattern_ = 0;
  uint64_t pattern_mask_ = 0;
  uint64_t candidate_ = 0;
  int candidate_hits_ = 0;
  uint64_t realignments_ = 0;
  uint64_t oof_events_ = 0;

  // Position within the frame
  int row_ = 0;
  int column_ = 0;
  int interleave_ = 0;
  int scramble_index_ = 0;
  bool hold_ = true;
  bool frame_processed_ = false;
  int64_t frame_index_ = 0;
  uint64_t frame_start_byte_ = 0;
  uint64_t line_skip_ = 0;
  bool skip_known_ = false;

  // Section and line
  uint8_t b1_sum_ = 0;
  uint8_t b1_previous_ = 0;
  bool b1_valid_ = false;
  uint8_t k2_last_ = 0;
  int ais_l_count_ = 0;
  int ais_l_clear_ = 0;
  int rdi_l_count_ = 0;
  int rdi_l_clear_ = 0;
  bool ais_l_ = false;
  bool rdi_l_ = false;
  FrameRecord record_;
  std::vector<FrameRecord> history_;

  // Region 5 and 6 contents by slot, which a restart keeps
  struct PathConfig {
    uint8_t exp_c2 = 0x01;
    bool trace16 = false;
    bool tim_en = false;
    std::array<uint8_t, 64> trace{};
  };
  std::vector<PathConfig> path_config_ = std::vector<PathConfig>(aoh::kSlots);
  std::vector<TraceRam> trace_ram_ = std::vector<TraceRam>(aoh::kSlots);
  std::vector<std::vector<TraceState>> trace_history_ = std::vector<std::vector<TraceState>>(aoh::kSlots);
};

}  // namespace aoh_model
