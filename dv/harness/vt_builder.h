// VT structure of the low-order lane
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "stim.h"
#include "vt_map.h"

namespace aoh {

// Builds the SPE bytes of the 48 slots of the low-order lane: fixed V1V2
// pointers, V5 with BIP-2, J2, N2, K4 and a payload pattern per VT.
class VtBuilder {
 public:
  VtBuilder(const RunConfig& config, int port);

  // Byte of SPE number spe of the slot of round r, at SPE column c and row, or
  // -1 for bytes that the frame builder keeps (the POH column of a head)
  int byte(int round, uint32_t spe, int c, int row);

  // H4 byte of the head of round r
  uint8_t h4(int round, uint32_t spe) const;

  // Scenario line "vt VT KIND [VALUE]" of this port
  void apply(const ScenarioEvent& event);

  const VtShape& shape() const { return shape_; }

  // Pointer of a VT at the start of the run
  static int initial_pointer(const VtShape& shape, int vt);

 private:
  enum class Move { none, inc, dec, ndf };

  struct Vt {
    int pointer = 0;
    int next_pointer = 0;
    Move move = Move::none;
    Move move_now = Move::none;
    bool ais = false;
    bool ais_now = false;
    bool resume = false;
    bool invalid = false;
    bool invalid_now = false;
    uint8_t v1 = 0;
    uint8_t v2 = 0;

    // VC stream
    int index = -1;
    int gap = 0;
    uint32_t vc = 0;
    uint8_t parity = 0;
    int bip2 = 0;
    int label = 2;
    bool rdi = false;
    bool rei = false;
    bool rfi = false;
    int bip_errors = 0;
    int bip_bits = 1;
    std::string j2;
  };

  uint8_t v_byte(Vt& vt, int frame);
  uint8_t vc_byte(Vt& vt, int number);

  const RunConfig& config_;
  int port_;
  VtShape shape_;
  std::vector<Vt> vts_;
  std::vector<bool> lom_;
};

}  // namespace aoh
