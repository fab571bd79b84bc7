// Command line and scenario files
#pragma once

#include <array>
#include <string>

#include "stim.h"

namespace aoh {

struct Options {
  RunConfig config;
  std::string map_text;
  std::string std_text = "sonet";
  std::string scenario_dir;
  std::string coverage_file;
  uint64_t pm_frames = 8000;
  uint64_t progress_frames = 8;
  bool quiet = false;
  bool reset_values = false;
  bool vt_tables = false;
  bool frames_given = false;
  bool std_given = false;
};

// Parse argv into options, throwing std::runtime_error with a message on error
Options parse_options(int argc, char** argv);

// Fill the concatenation map from a --map list
void parse_map(const std::string& text, RunConfig& config);

// Map with the entries of one port laid out afresh from a --map list, the others kept
std::array<CType, kMapEntries> port_map(const RunConfig& config, int port, const std::string& text);

// Map entries of each lane as digits of the group type, one line per port
std::string map_text(const RunConfig& config);

// Read dv/tests/cases/NAME.scn into config.events
void load_scenario(const std::string& path, RunConfig& config);

std::string usage();

}  // namespace aoh
