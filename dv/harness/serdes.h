// Receive SerDes model
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <vector>

#include "frame_builder.h"
#include "rng.h"
#include "stim.h"

namespace aoh {

// Serializes each port's frames onto its lanes of rx_data, starting at a random
// byte of the frame, and adds slips, loss of signal and random bit errors.
class Serdes {
 public:
  Serdes(RunConfig& config, uint64_t seed);

  // Next rx_clk word, lane l in data[l]
  void next_word(uint8_t data[kLanes], uint8_t& los);

  // Called with (port, frame) whenever a port starts serializing a new frame
  std::function<void(int, uint64_t)> on_frame;

  // Called with (port, frame) once the frame is built, before its first byte is sent
  std::function<void(int, uint64_t)> on_built;
  FrameBuilder& builder(int port) { return *ports_[port].builder; }

  uint64_t frames_started(int port) const { return ports_[port].frame; }
  uint64_t bit_errors() const { return bit_errors_; }
  uint64_t justifications() const;
  void set_ber(double ber);

 private:
  struct Port {
    std::unique_ptr<FrameBuilder> builder;
    std::vector<uint8_t> bytes;
    size_t next = 0;
    uint64_t frame = 0;
    bool los = false;

    // LOS pulse of a set length, which starts a set number of words after the frame start
    uint64_t los_wait = 0;
    uint64_t los_left = 0;
  };

  void start_frame(int port);

  RunConfig& config_;
  Rng rng_;
  std::vector<Port> ports_;
  int width_;
  double ber_ = 0.0;
  uint64_t error_gap_ = UINT64_MAX;
  uint64_t bit_errors_ = 0;
};

}  // namespace aoh
