// Registers of the low-order lane
#pragma once

#include <cstdint>
#include <set>
#include <string>
#include <vector>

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

  // Reset values and read-back of VT_CFG and TX_VT_CFG of a few VTs, after both sweeps
  void check_tables();
  bool tables_started() const { return tables_started_; }
  bool tables_done() const { return tables_done_; }
  const std::string& tables_error() const { return tables_error_; }

 private:
  void read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  void wait_for_sweeps();
  void table_reads(const char* when, bool written);
  void expect(uint32_t addr, uint32_t want, const char* when);

  const RunConfig& config_;
  AxiDriver& axi_;
  VtShape shape_;
  std::set<int> watched_;
  uint64_t reads_ = 0;
  uint64_t errors_ = 0;
  uint32_t status_ = 0;
  int states_[3] = {};
  std::string first_error_;

  std::vector<int> table_vts_;
  bool tables_started_ = false;
  bool tables_done_ = false;
  uint64_t table_reads_ = 0;
  uint64_t table_wrong_ = 0;
  std::string tables_error_;
};

}  // namespace aoh
