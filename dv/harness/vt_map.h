// VT positions of a low-order lane
#pragma once

#include "stim.h"

namespace aoh {

// VT1.5 in an STS-1 or TU-12 in a TUG-3
struct VtShape {
  bool tu12 = false;
  int per_slot() const { return tu12 ? 21 : 28; }
  int columns() const { return tu12 ? 4 : 3; }
  int frame_bytes() const { return 9 * columns(); }
  int vc_per_frame() const { return frame_bytes() - 1; }
  int vc_bytes() const { return 4 * vc_per_frame(); }
  int max_offset() const { return vc_bytes() - 1; }
  int j2_byte() const { return vc_per_frame(); }
  int n2_byte() const { return 2 * vc_per_frame(); }
  int k4_byte() const { return 3 * vc_per_frame(); }
  int vts() const { return kRounds * per_slot(); }
};

// Place of one SPE byte of a lane slot: the VT number within the lane and the
// byte number within the VT frame, or vt -1 for bytes of no VT
struct VtPlace {
  int vt = -1;
  int byte = 0;
};

// Column c (0 to 86) and row of the SPE of the slot in round r
inline VtPlace vt_place(const VtShape& shape, int round, int c, int row) {
  VtPlace place;
  int i;
  if (shape.tu12) {
    if (c < 3) return place;
    i = c - 3;
  } else {
    if (c == 0 || c == 29 || c == 58) return place;
    i = c - 1 - (c > 29) - (c > 58);
  }
  const int group = i % 7;
  const int j = i / 7;
  const int per_group = shape.tu12 ? 3 : 4;
  const int member = j % per_group;
  const int column = j / per_group;
  place.vt = shape.per_slot() * round + per_group * group + member;
  place.byte = shape.columns() * row + column;
  return place;
}

// Multiframe position counted from the byte after V2, for VT frame f and byte n >= 1
inline int vt_position(const VtShape& shape, int frame, int byte) {
  return ((frame + 3) % 4) * shape.vc_per_frame() + byte - 1;
}

// BIP-2 of a parity byte: bit 1 over the odd bits and bit 0 over the even bits
inline int bip2_of(uint8_t parity) {
  return (__builtin_popcount(parity & 0xAA) & 1) << 1 | (__builtin_popcount(parity & 0x55) & 1);
}

// Lane slot of round r
inline int lo_slot(const RunConfig& config, int round) { return 16 * round + config.lo_lane(); }

}  // namespace aoh
