// Registers of the low-order lane
#pragma once

#include <cstdint>
#include <set>
#include <string>

#include "axi.h"
#include "stim.h"
#include "vt_map.h"

namespace aoh {

// Enables the lane of --lo, writes the VT settings of the scenario and reads
// the VT tables while the run goes and at its end. The model judges the values.
class VtAgent {
 public:
  VtAgent(const RunConfig& config, AxiDriver& axi);

  bool enabled() const { return config_.lo_port >= 0; }
  void configure();
  void event(const ScenarioEvent& event);
  void poll(uint64_t frame);
  void final_reads();
  void print_summary() const;

 private:
  void read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);

  const RunConfig& config_;
  AxiDriver& axi_;
  VtShape shape_;
  std::set<int> watched_;
  uint64_t reads_ = 0;
  uint64_t errors_ = 0;
  uint32_t status_ = 0;
  int states_[3] = {};
  std::string first_error_;
};

}  // namespace aoh
