// Low-order lane of the reference model
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <ostream>
#include <string>
#include <vector>

#include "aoh_pointer.h"
#include "aoh_rules.h"
#include "stim.h"
#include "vt_map.h"

namespace aoh_model {

// Receive side of the VTs of one lane: multiframe, V1V2, V5 and K4 of every
// VT from the line bytes, the records and actions they give, and the checks of
// the drop bus and of the VT registers against them.
class VtModel {
 public:
  explicit VtModel(const aoh::RunConfig& config);

  bool lane_slot(int slot) const { return slot % 16 == lane_ && port_ >= 0; }

  // Receive SPE bytes of a lane slot in line order
  void line_byte(int slot, uint8_t byte, bool j1, bool held, uint64_t rx_cycle);
  void resync(int slot);

  // Drop bus byte of a lane slot
  void drop_byte(int slot, uint8_t byte, bool spe, bool j1, bool v5, bool ais, uint64_t rx_cycle);

  // Register accesses, with the receive cycle at their completion
  void axi(bool write, uint32_t addr, uint32_t data, int resp, uint64_t rx_cycle);
  void pm_strobe(uint64_t rx_cycle);
  void rx_reset();

  // Transmit SPE bytes of a lane slot in line order
  void tx_byte(int slot, uint8_t byte, bool j1, uint64_t tx_cycle, uint64_t rx_cycle);
  void tx_resync(int slot);

  void report(std::ostream& out);
  bool alarm_checks() const { return alarm_; }
  uint64_t failures() const { return failures_; }

 private:
  // Action of a VT: AIS-V, RDI-V and the ERDI-V code
  struct Action {
    bool ais = true;
    bool rdi = true;
    int erdi = 0;
    uint32_t bits() const { return (ais ? 1u : 0u) | (rdi ? 2u : 0u) | static_cast<uint32_t>(erdi) << 2; }
  };

  // Register values of a VT over time
  struct Seen {
    uint64_t cycle;
    uint32_t status;
    uint32_t pointer;
    uint32_t state;
  };

  struct Record {
    uint64_t cycle;
    int bip2;
    int rei;
    bool near_defect;
    bool far_defect;
  };

  struct Vt {
    PointerInterpreter pointer;
    bool v1_ok = false;
    uint8_t v1 = 0;
    int size_bits = 0;

    // Placement of V5, taken at V2 for a new offset and at V3 otherwise
    bool pending = false;
    PtrStep step;
    int active_offset = 0;
    bool active_norm = false;
    bool stuff_now = false;

    // VC in progress
    bool vc_started = false;
    bool vc_ok = false;
    int index = 0;
    uint8_t parity = 0;

    // V5 and K4 integrators
    int label_last = -1;
    int label_count = 0;
    int label = 0;
    bool label_valid = false;
    bool rdi = false;
    int rdi_count = 0;
    bool rfi = false;
    int rfi_count = 0;
    int erdi_last = -1;
    int erdi_count = 0;
    int erdi = 0;
    int bip2 = 0;
    int rei = 0;
    uint64_t j2_bytes = 0;

    // Latest record
    int records = 0;
    bool acquired = false;
    bool lom = false;
    Action action;
    std::vector<Seen> seen;
    std::vector<std::pair<uint64_t, uint32_t>> pje;
    uint64_t pje_read = 0;
    uint64_t pje_inc = 0;
    uint64_t pje_dec = 0;
    std::vector<Record> history;
    uint64_t declared = 0;
    bool awaiting_ais = false;
    int expected_label = 1;

    // Transmit VC
    int tx_pointer = -1;
    uint8_t tx_v1 = 0;
    bool tx_v1_ok = false;
    bool tx_norm = false;
    int tx_vcs = 0;
    int tx_index = -1;
    uint8_t tx_parity = 0;
    uint64_t tx_rei = 0;
    uint64_t tx_last_v5 = 0;
  };

  struct Slot {
    int count = -1;
    bool valid = false;
    int frame = 0;
    bool lom = false;
    std::vector<std::pair<uint64_t, uint32_t>> mf;

    // Drop expectation in line order
    struct Expect {
      uint8_t byte;
      bool j1;
      int vt;
      int ais;
      int v5;
    };
    std::deque<Expect> queue;
    bool synced = false;
    bool reported = false;

    // Transmit position and multiframe
    int tx_count = -1;
    int tx_frame = -1;
    int tx_h4 = -1;
  };

  struct Head {
    bool have = false;
    int phase = 0;
    bool lom = false;
    int expected = -1;
    int bad = 0;
    int good = 0;
  };

  void fail(const std::string& what);
  void h4_byte(int round, uint8_t value, uint64_t rx_cycle);
  void vt_byte(Slot& slot, int round, int c, int row, uint8_t byte, Slot::Expect& expect, uint64_t rx_cycle);
  void v5_byte(Vt& vt, uint8_t value);
  void vc_byte(Vt& vt, uint8_t value);
  void record(int number, bool lom, uint64_t rx_cycle);
  Action action_of(const Vt& vt, bool lom, bool uneq, bool plm, bool vc_ais) const;
  void note(int number, uint64_t rx_cycle);
  uint32_t status_bits(const Vt& vt, bool lom) const;
  uint32_t pointer_bits(const Vt& vt) const;
  uint32_t state_bits(const Vt& vt, bool lom) const;
  void check_table(const char* name, int number, uint32_t value, uint32_t mask, uint64_t from, uint64_t to, int field);
  void check_pje(int number, uint32_t value, uint64_t rx_cycle);
  void check_ebc(int number, uint32_t value, uint64_t rx_cycle);
  int head_round(int round) const { return shape_.tu12 ? round % 16 : round; }
  void tx_vt_byte(Slot& slot, int round, int c, int row, uint8_t byte, uint64_t rx_cycle);
  void tx_v5(Vt& vt, int number, uint8_t value, uint64_t rx_cycle);
  bool action_seen(const Vt& vt, uint64_t from, uint64_t to, int bit, int value) const;

  const aoh::RunConfig& config_;
  int port_ = -1;
  int lane_ = -1;
  aoh::VtShape shape_;
  Rules rules_;
  aoh::Vote vote_;
  bool sonet_ = true;
  bool active_ = false;
  bool alarm_ = false;
  bool tx_active_ = false;
  uint64_t active_from_ = 0;
  uint32_t ca_enable_ = 1;
  std::vector<Vt> vts_;
  std::vector<Slot> slots_;
  std::vector<Head> heads_;

  // PM seconds of the bermon unit
  std::vector<uint64_t> strobes_;

  // Results
  uint64_t failures_ = 0;
  std::map<std::string, uint64_t> kinds_;
  uint64_t records_ = 0;
  uint64_t bip2_total_ = 0;
  uint64_t rei_total_ = 0;
  uint64_t drop_checked_ = 0;
  uint64_t drop_ais_bytes_ = 0;
  uint64_t v5_marks_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t alarm_reads_ = 0;
  uint64_t pm_reads_ = 0;
  uint64_t onsets_ = 0;
  double worst_onset_us_ = 0.0;
  uint64_t tx_v5_checked_ = 0;
  uint64_t tx_rdi_seen_ = 0;
  uint64_t tx_rei_seen_ = 0;
  uint64_t tx_k4_checked_ = 0;
  std::vector<std::string> declarations_;
};

}  // namespace aoh_model
