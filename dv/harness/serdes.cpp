// Receive SerDes model

#include "serdes.h"

#include <stdexcept>

namespace aoh {

Serdes::Serdes(RunConfig& config, uint64_t seed) : config_(config), rng_(seed) {
  width_ = config_.mode == LineMode::x1_768 ? kLanes : kLanes / kQuarters;
  ports_.resize(config_.ports());
  for (int port = 0; port < config_.ports(); ++port) {
    Port& state = ports_[port];
    state.builder = std::make_unique<FrameBuilder>(config_, port, seed * 1000003u + static_cast<uint64_t>(port) + 1);
    start_frame(port);

    // Start at a random byte of the first frame, or a set number of words before the next one
    state.next = rng_.below(state.bytes.size());
    const size_t lead = static_cast<size_t>(config_.rx_phase[port]) * width_;
    if (lead > 0) state.next = (state.bytes.size() - lead % state.bytes.size()) % state.bytes.size();
    config_.rx_byte_offset[port] = static_cast<int>((state.bytes.size() - state.next) % width_);
  }
  set_ber(config_.ber);
}

void Serdes::set_ber(double ber) {
  ber_ = ber;
  error_gap_ = rng_.geometric(ber_);
}

uint64_t Serdes::justifications() const {
  uint64_t total = 0;
  for (const auto& port : ports_) total += port.builder->justifications();
  return total;
}

void Serdes::start_frame(int port) {
  Port& state = ports_[port];
  const uint64_t frame = state.frame;
  if (on_frame) on_frame(port, frame);

  state.builder->build(frame, config_.events, state.bytes);
  state.next = 0;
  if (on_built) on_built(port, frame);

  // Apply line events of this frame
  for (const auto& event : config_.events) {
    if (event.frame != frame || event.port != port) continue;
    if (event.action == "los" && !event.args.empty() && event.args[0] == "pulse") {
      state.los_wait = std::stoull(event.args.at(1));
      state.los_left = std::stoull(event.args.at(2));
    } else if (event.action == "los") {
      state.los = !event.args.empty() && event.args[0] == "on";
    } else if (event.action == "slip") {
      const int amount = std::stoi(event.args.at(0));
      if (amount > 0) {
        std::vector<uint8_t> extra(amount);
        for (auto& byte : extra) byte = static_cast<uint8_t>(rng_.next());
        state.bytes.insert(state.bytes.begin(), extra.begin(), extra.end());
      } else if (amount < 0) {
        state.next = static_cast<size_t>(-amount);
      }
    } else if (event.action == "ber") {
      set_ber(std::stod(event.args.at(0)));
    }
  }
  ++state.frame;
}

void Serdes::next_word(uint8_t data[kLanes], uint8_t& los) {
  los = 0;
  for (int port = 0; port < config_.ports(); ++port) {
    Port& state = ports_[port];
    const int first_lane = port * width_;
    for (int k = 0; k < width_; ++k) {
      if (state.next >= state.bytes.size()) start_frame(port);
      data[first_lane + k] = state.bytes[state.next++];
    }
    // Count the words of a pulse from the word that holds the first byte of its frame
    bool pulse = false;
    if (state.los_wait > 0) {
      --state.los_wait;
    } else if (state.los_left > 0) {
      --state.los_left;
      pulse = true;
    }
    if (state.los || pulse) {
      for (int k = 0; k < width_; ++k) data[first_lane + k] = 0;
      los |= static_cast<uint8_t>(1u << port);
    }
  }

  // Add random bit errors at the configured rate
  constexpr uint64_t kBits = 8 * kLanes;
  uint64_t bit = 0;
  while (error_gap_ < kBits - bit) {
    bit += error_gap_;
    data[bit / 8] ^= static_cast<uint8_t>(0x80 >> (bit % 8));
    ++bit_errors_;
    ++bit;
    error_gap_ = rng_.geometric(ber_);
  }
  if (error_gap_ != UINT64_MAX) error_gap_ -= kBits - bit;
}

}  // namespace aoh
