// VT structure of the low-order lane

#include "vt_builder.h"

#include <stdexcept>

#include "sonet.h"

namespace aoh {

namespace {

constexpr uint8_t kNpi[3] = {0x9B, 0xE0, 0x00};

std::string where(const ScenarioEvent& event) { return "scenario line " + std::to_string(event.line) + ": "; }

uint8_t vt_payload(int vt, uint32_t vc, int index) {
  uint32_t x = static_cast<uint32_t>(vt) * 0x9E3779B1u ^ vc * 0x85EBCA77u ^ static_cast<uint32_t>(index) * 0xC2B2AE3Du;
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  x ^= x >> 13;
  return static_cast<uint8_t>(x);
}

}  // namespace

int VtBuilder::initial_pointer(const VtShape& shape, int vt) {
  // Keep V5 out of the V1 frame, so that V5 stays in place when LOM shifts every SPE to frame 0
  return (vt * 37 + 5) % (3 * shape.vc_per_frame());
}

VtBuilder::VtBuilder(const RunConfig& config, int port) : config_(config), port_(port) {
  shape_.tu12 = config.standard[port] == Std::sdh;
  vts_.resize(shape_.vts());
  lom_.assign(kRounds, false);
  for (int v = 0; v < shape_.vts(); ++v) {
    Vt& vt = vts_[v];
    vt.pointer = initial_pointer(shape_, v);
    vt.vc = static_cast<uint32_t>(v) * 7;
    char text[32];
    std::snprintf(text, sizeof text, "AOH VT %04d", v);
    vt.j2 = shape_.tu12 ? trace16(text) : trace64(text);
  }
}

uint8_t VtBuilder::h4(int round, uint32_t spe) const {
  if (lom_[round]) return 0xFC;
  return static_cast<uint8_t>(0xFC | (spe & 3));
}

void VtBuilder::apply(const ScenarioEvent& event) {
  if (event.args.size() < 2) throw std::runtime_error(where(event) + "vt needs a VT number and a kind");
  const int number = std::stoi(event.args[0]);
  if (number < 0 || number >= shape_.vts()) throw std::runtime_error(where(event) + "VT number out of range");
  Vt& vt = vts_[number];
  const std::string& kind = event.args[1];
  const std::string value = event.args.size() > 2 ? event.args[2] : "";
  const bool on = value == "on";
  if (kind == "ais") {
    if (vt.ais && !on) vt.resume = true;
    vt.ais = on;
  } else if (kind == "invalid") {
    vt.invalid = on;
  } else if (kind == "ndf") {
    vt.move = Move::ndf;
    vt.next_pointer = std::stoi(value);
  } else if (kind == "inc") {
    vt.move = Move::inc;
  } else if (kind == "dec") {
    vt.move = Move::dec;
  } else if (kind == "label") {
    vt.label = std::stoi(value) & 7;
  } else if (kind == "rdi") {
    vt.rdi = on;
  } else if (kind == "rei") {
    vt.rei = on;
  } else if (kind == "rfi") {
    vt.rfi = on;
  } else if (kind == "bip2") {
    vt.bip_errors = std::stoi(value);
    vt.bip_bits = event.args.size() > 3 ? std::stoi(event.args[3]) : 1;
  } else if (kind == "j2") {
    vt.j2 = shape_.tu12 ? trace16(value) : trace64(value);
  } else if (kind == "exp_label") {
    // Register write, made by the harness
  } else if (kind == "lom") {
    const int round = number / shape_.per_slot();
    lom_[shape_.tu12 ? round % 16 : round] = on;
  } else {
    throw std::runtime_error(where(event) + "unknown vt kind " + kind);
  }
}

uint8_t VtBuilder::vc_byte(Vt& vt, int index) {
  uint8_t value;
  if (index < 0) {
    // Fill the bytes before the first V5 at a new pointer with payload, so that a
    // receiver that takes one of them as V5 counts its REI-V and BIP-2 bits
    value = vt_payload(static_cast<int>(&vt - vts_.data()), vt.vc, 1000 + vt.gap++);
  } else if (index >= shape_.vc_bytes()) {
    value = 0;
  } else if (index == 0) {
    // Close the previous VC into BIP-2 and start the next one
    vt.bip2 = bip2_of(vt.parity);
    vt.parity = 0;
    ++vt.vc;
    int bip2 = vt.bip2;
    if (vt.bip_errors > 0) {
      bip2 ^= vt.bip_bits >= 2 ? 3 : 2;
      --vt.bip_errors;
    }
    value = static_cast<uint8_t>(bip2 << 6 | vt.rei << 5 | vt.rfi << 4 | vt.label << 1 | vt.rdi);
  } else if (index == shape_.j2_byte()) {
    value = static_cast<uint8_t>(vt.j2[vt.vc % vt.j2.size()]);
  } else if (index == shape_.k4_byte()) {
    value = 0x00;
  } else {
    value = vt_payload(static_cast<int>(&vt - vts_.data()), vt.vc, index);
  }
  vt.parity ^= value;
  return value;
}

uint8_t VtBuilder::v_byte(Vt& vt, int frame) {
  switch (frame) {
    case 0: {
      // Choose this multiframe's pointer word
      vt.ais_now = vt.ais;
      vt.invalid_now = vt.invalid;
      vt.move_now = vt.move;
      vt.move = Move::none;
      if (vt.resume && !vt.ais) {
        vt.resume = false;
        vt.move_now = Move::ndf;
        vt.next_pointer = vt.pointer;
      }
      uint16_t offset = static_cast<uint16_t>(vt.pointer);
      int ndf = kNdfNormal;
      if (vt.invalid_now) offset |= 0x300;
      else if (vt.move_now == Move::inc) offset ^= kIBits;
      else if (vt.move_now == Move::dec) offset ^= kDBits;
      else if (vt.move_now == Move::ndf) {
        offset = static_cast<uint16_t>(vt.next_pointer);
        ndf = kNdfNew;
      }
      const int size_bits = shape_.tu12 ? 2 : 3;
      const uint16_t word = static_cast<uint16_t>(ndf << 12 | size_bits << 10 | (offset & 0x3FF));
      vt.v1 = static_cast<uint8_t>(word >> 8);
      vt.v2 = static_cast<uint8_t>(word);
      return vt.ais_now ? 0xFF : vt.v1;
    }
    case 1:
      // Place the VC at a new pointer from the byte after V2
      if (vt.move_now == Move::ndf) {
        vt.pointer = vt.next_pointer;
        vt.index = -1;
      }
      return vt.ais_now ? 0xFF : vt.v2;
    case 2: {
      // Apply the justification of this multiframe from V3 on
      uint8_t value = 0x00;
      const int count = shape_.vc_bytes();
      if (vt.move_now == Move::inc) {
        vt.pointer = (vt.pointer + 1) % count;
      } else if (vt.move_now == Move::dec) {
        vt.pointer = (vt.pointer + count - 1) % count;
        if (vt.index >= 0) value = vc_byte(vt, ++vt.index);
      }
      return vt.ais_now ? 0xFF : value;
    }
    default:
      return vt.ais_now ? 0xFF : 0x00;
  }
}

int VtBuilder::byte(int round, uint32_t spe, int c, int row) {
  if (shape_.tu12) {
    if (c == 0) return round < 16 ? -1 : 0x00;
    if (c == 1) return row < 3 ? kNpi[row] : 0x00;
    if (c == 2) return 0x00;
  } else {
    if (c == 0) return -1;
    if (c == 29 || c == 58) return 0x00;
  }

  const VtPlace place = vt_place(shape_, round, c, row);
  Vt& vt = vts_[place.vt];
  const int frame = static_cast<int>((spe + 3) & 3);
  if (place.byte == 0) return v_byte(vt, frame);

  // Skip the stuff byte after V3 of an increment
  if (frame == 2 && place.byte == 1 && vt.move_now == Move::inc) return vt.ais_now ? 0xFF : 0x00;
  const int position = vt_position(shape_, frame, place.byte);
  if (position == vt.pointer) vt.index = 0;
  else if (vt.index >= 0) ++vt.index;
  const uint8_t value = vc_byte(vt, vt.index);
  return vt.ais_now ? 0xFF : value;
}

}  // namespace aoh
