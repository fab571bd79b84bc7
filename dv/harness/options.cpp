// Command line and scenario files

#include "options.h"

#include <algorithm>
#include <fstream>
#include <sstream>
#include <stdexcept>
#include <vector>

namespace aoh {

namespace {

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream stream(text);
  while (std::getline(stream, part, separator)) {
    if (!part.empty()) parts.push_back(part);
  }
  return parts;
}

CType ctype_of(const std::string& name) {
  static const char* names[] = {"sts1", "sts3c", "sts12c", "sts48c", "sts192c", "sts768c"};
  for (int i = 0; i < 6; ++i) {
    if (name == names[i]) return static_cast<CType>(i);
  }
  throw std::runtime_error("--map: unknown group type '" + name + "'");
}

// Entries of the group of a given type placed at entry e
std::vector<int> group_entries(CType type, int entry, LineMode mode) {
  const int lane = entry / 16;
  const int r = entry % 16;
  std::vector<int> entries;
  switch (type) {
    case CType::sts1:
    case CType::sts3c: entries.push_back(entry); break;
    case CType::sts12c:
      for (int k = 0; k < 4; ++k) entries.push_back(16 * lane + r % 4 + 4 * k);
      break;
    case CType::sts48c:
      for (int k = 0; k < 16; ++k) entries.push_back(16 * lane + k);
      break;
    case CType::sts192c:
      for (int k = 0; k < 4; ++k) {
        const int member_lane = mode == LineMode::x1_768 ? lane % 4 + 4 * k : (lane & ~3) + k;
        for (int j = 0; j < 16; ++j) entries.push_back(16 * member_lane + j);
      }
      break;
    case CType::sts768c:
      for (int k = 0; k < 256; ++k) entries.push_back(k);
      break;
  }
  return entries;
}

// Enable one low-order lane and give its map entries the type of its mapping
void lo_lane_option(const std::string& text, RunConfig& config) {
  const size_t colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("--lo needs PORT:STS48");
  config.lo_port = std::stoi(text.substr(0, colon));
  config.lo_sts48 = std::stoi(text.substr(colon + 1));
  if (config.mode == LineMode::x1_768) config.lo_port = 0;
  const int lanes = config.mode == LineMode::x1_768 ? 16 : 4;
  if (config.lo_port >= config.ports() || config.lo_sts48 < 0 || config.lo_sts48 >= lanes)
    throw std::runtime_error("--lo out of range");
  const CType type = config.standard[config.lo_port] == Std::sdh ? CType::sts3c : CType::sts1;
  for (int r = 0; r < 16; ++r) config.map[16 * config.lo_lane() + r] = type;
}

}  // namespace

void parse_map(const std::string& text, RunConfig& config) {
  // Expand the list, remembering whether the last item fills the rest
  std::vector<CType> items;
  bool fill = false;
  for (const std::string& part : split(text, ',')) {
    if (part == "...") {
      fill = true;
      continue;
    }
    const size_t star = part.find('*');
    const CType type = ctype_of(part.substr(0, star));
    if (star == std::string::npos) {
      items.push_back(type);
    } else if (part.substr(star + 1) == "...") {
      items.push_back(type);
      fill = true;
    } else {
      const int count = std::stoi(part.substr(star + 1));
      if (count < 1) throw std::runtime_error("--map: bad repeat in '" + part + "'");
      items.insert(items.end(), count, type);
    }
  }
  if (items.empty()) throw std::runtime_error("--map: empty list");

  // Place each item at the first free entry, in entry order on the port's lanes,
  // that is a legal head for its type and leaves its whole group free. In
  // 4 x 192 mode the list describes one port and is applied to all four.
  const int ports = config.ports();
  for (int port = 0; port < ports; ++port) {
    std::vector<bool> used(kMapEntries, true);
    std::vector<int> order;
    for (int entry = 0; entry < kMapEntries; ++entry) {
      if (lane_port(entry / 16, config.mode) == port) {
        used[entry] = false;
        order.push_back(entry);
      }
    }

    auto place = [&](CType type) {
      if (type == CType::sts768c && config.mode != LineMode::x1_768)
        throw std::runtime_error("--map: sts768c needs --ports 1x768");
      for (int entry : order) {
        const auto entries = group_entries(type, entry, config.mode);
        if (*std::min_element(entries.begin(), entries.end()) != entry) continue;
        bool free = true;
        for (int e : entries) free = free && !used[e];
        if (!free) continue;
        for (int e : entries) {
          used[e] = true;
          config.map[e] = type;
        }
        return true;
      }
      return false;
    };

    // Take up to three sts1 items for one map entry
    for (size_t item = 0; item < items.size(); ++item) {
      if (!place(items[item]))
        throw std::runtime_error("--map: item " + std::to_string(item + 1) + " does not fit on port " +
                                 std::to_string(port));
      for (int taken = 1; items[item] == CType::sts1 && taken < 3 && item + 1 < items.size() &&
                          items[item + 1] == CType::sts1;
           ++taken) {
        ++item;
      }
    }
    if (fill) {
      while (place(items.back())) {
      }
    }
  }
}

std::array<CType, kMapEntries> port_map(const RunConfig& config, int port, const std::string& text) {
  RunConfig laid_out = config;
  laid_out.map.fill(CType::sts1);
  parse_map(text, laid_out);
  std::array<CType, kMapEntries> map = config.map;
  for (int entry = 0; entry < kMapEntries; ++entry) {
    if (lane_port(entry / 16, config.mode) == port) map[entry] = laid_out.map[entry];
  }
  return map;
}

std::string map_text(const RunConfig& config) {
  std::string text;
  for (int port = 0; port < config.ports(); ++port) {
    text += "map port " + std::to_string(port) + ":";
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lane_port(lane, config.mode) != port) continue;
      text += " ";
      for (int r = 0; r < 16; ++r) text += static_cast<char>('0' + static_cast<int>(config.map[16 * lane + r]));
    }
    text += "\n";
  }
  return text;
}

void load_scenario(const std::string& path, RunConfig& config) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("scenario file not found: " + path);
  std::string text;
  int line = 0;
  while (std::getline(file, text)) {
    ++line;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream words(text);
    std::vector<std::string> tokens;
    std::string token;
    while (words >> token) tokens.push_back(token);
    if (tokens.empty()) continue;

    // Parse "frame F port P [sts S] action args", where @ takes --port or --sts
    ScenarioEvent event;
    event.line = line;
    size_t i = 0;
    auto expect = [&](const char* word) {
      if (i >= tokens.size() || tokens[i] != word)
        throw std::runtime_error(path + ":" + std::to_string(line) + ": expected '" + word + "'");
      ++i;
    };
    auto value = [&]() -> const std::string& {
      if (i >= tokens.size()) throw std::runtime_error(path + ":" + std::to_string(line) + ": missing value");
      return tokens[i++];
    };
    expect("frame");
    event.frame = std::stoull(value());
    expect("port");
    const std::string port = value();
    event.port = port == "@" ? config.port : std::stoi(port);
    if (i < tokens.size() && tokens[i] == "sts") {
      ++i;
      const std::string sts = value();
      const int number = sts == "@" ? config.sts : std::stoi(sts);
      if (number < 1 || number > config.sts_per_port())
        throw std::runtime_error(path + ":" + std::to_string(line) + ": STS-1 number out of range");
      event.slot = sts_slot(event.port, number, config.mode);
    }
    if (event.port < 0 || event.port >= config.ports())
      throw std::runtime_error(path + ":" + std::to_string(line) + ": port out of range");
    event.action = value();
    while (i < tokens.size()) event.args.push_back(tokens[i++]);

    static const char* known[] = {"ptr",  "spe_ppm", "c2",  "g1",       "uneq",     "b3",    "j1",   "j0",
                                  "ais_l", "rdi_l",  "k1",  "k2",       "s1",       "m1",    "m0",   "oof",
                                  "b1",   "b2",      "los", "slip",     "ber",      "rx_reset", "tx_reset",
                                  "write", "read",   "pm",  "xc_swap",  "check",    "xc",    "bermon", "txoh",
                                  "ais_sweep", "vt", "h4",  "poh",      "pje",     "port_read", "sncp_snapshot",
                                  "regroup"};
    bool found = false;
    for (const char* name : known) found = found || event.action == name;
    if (!found) throw std::runtime_error(path + ":" + std::to_string(line) + ": unknown action '" + event.action + "'");

    // Check a new group layout of the line here, so that a bad list stops the run before it starts
    if (event.action == "regroup") {
      if (event.args.size() != 1) throw std::runtime_error(path + ":" + std::to_string(line) + ": regroup needs one map list");
      try {
        port_map(config, event.port, event.args[0]);
      } catch (const std::exception& error) {
        throw std::runtime_error(path + ":" + std::to_string(line) + ": " + error.what());
      }
    }
    config.events.push_back(event);
  }
}

std::string usage() {
  return "usage: aoh_sim [--ports 4x192|1x768] [--std sonet,sdh,...] [--frames N] [--ber X] [--seed N]\n"
         "               [--map LIST] [--ppm RX,TX] [--rx-phase WORD,...] [--scenario NAME|random] [--port N] [--sts N]\n"
         "               [--vote 8of10|majority,...] [--pm-frames N] [--progress N] [--quiet]\n"
         "               [--pointer OFFSET] [--reset-values] [--vt-tables]\n"
         "               [--lo PORT:STS48 [--lo-alarm]] [--coverage FILE] [--trace-slot SLOT]\n";
}

Options parse_options(int argc, char** argv) {
  Options options;
  RunConfig& config = options.config;
  std::string ports_text = "4x192";
  std::string vote_text;
  std::string ppm_text;
  std::string phase_text;
  std::string lo_text;
  for (int i = 1; i < argc; ++i) {
    const std::string name = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error(name + " needs a value");
      return argv[++i];
    };
    if (name == "--ports") ports_text = value();
    else if (name == "--std") {
      options.std_text = value();
      options.std_given = true;
    }
    else if (name == "--frames") {
      config.frames = std::stoull(value());
      options.frames_given = true;
    }
    else if (name == "--ber") config.ber = std::stod(value());
    else if (name == "--seed") config.seed = std::stoull(value());
    else if (name == "--map") options.map_text = value();
    else if (name == "--ppm") ppm_text = value();
    else if (name == "--rx-phase") phase_text = value();
    else if (name == "--scenario") config.scenario = value();
    else if (name == "--port") config.port = std::stoi(value());
    else if (name == "--sts") config.sts = std::stoi(value());
    else if (name == "--vote") vote_text = value();
    else if (name == "--pm-frames") options.pm_frames = std::stoull(value());
    else if (name == "--progress") options.progress_frames = std::stoull(value());
    else if (name == "--scenario-dir") options.scenario_dir = value();
    else if (name == "--quiet") options.quiet = true;
    else if (name == "--reset-values") options.reset_values = true;
    else if (name == "--vt-tables") options.vt_tables = true;
    else if (name == "--pointer") {
      config.pointer = std::stoi(value());
      if (config.pointer < 0 || config.pointer >= kOffsets) throw std::runtime_error("--pointer must be 0 to 782");
    }
    else if (name == "--coverage") options.coverage_file = value();
    else if (name == "--lo") lo_text = value();
    else if (name == "--lo-alarm") config.lo_alarm = true;
    else if (name == "--trace-slot") config.trace_slot = std::stoi(value());
    else if (name == "--help" || name == "-h") throw std::runtime_error(usage());
    else if (name.rfind("+verilator", 0) == 0) continue;
    else throw std::runtime_error("unknown option " + name + "\n" + usage());
  }

  if (ports_text == "4x192") config.mode = LineMode::x4_192;
  else if (ports_text == "1x768") config.mode = LineMode::x1_768;
  else throw std::runtime_error("--ports must be 4x192 or 1x768");

  // Standards and votes, the last one repeated
  const auto standards = split(options.std_text, ',');
  if (standards.empty()) throw std::runtime_error("--std needs a value");
  for (int port = 0; port < kPorts; ++port) {
    const std::string& text = standards[std::min<size_t>(port, standards.size() - 1)];
    if (text == "sonet") config.standard[port] = Std::sonet;
    else if (text == "sdh") config.standard[port] = Std::sdh;
    else throw std::runtime_error("--std: unknown standard '" + text + "'");
    config.vote[port] = config.standard[port] == Std::sonet ? Vote::eight_of_ten : Vote::majority;
  }
  if (!vote_text.empty()) {
    const auto votes = split(vote_text, ',');
    for (int port = 0; port < kPorts; ++port) {
      const std::string& text = votes[std::min<size_t>(port, votes.size() - 1)];
      if (text == "8of10") config.vote[port] = Vote::eight_of_ten;
      else if (text == "majority") config.vote[port] = Vote::majority;
      else throw std::runtime_error("--vote: unknown rule '" + text + "'");
    }
  }

  if (!ppm_text.empty()) {
    const auto parts = split(ppm_text, ',');
    if (parts.size() != 2) throw std::runtime_error("--ppm needs RX,TX");
    config.ppm_rx = std::stod(parts[0]);
    config.ppm_tx = std::stod(parts[1]);
  }

  if (!phase_text.empty()) {
    const auto phases = split(phase_text, ',');
    for (int port = 0; port < kPorts; ++port) {
      config.rx_phase[port] = std::stoi(phases[std::min<size_t>(port, phases.size() - 1)]);
      if (config.rx_phase[port] < 1 || config.rx_phase[port] > kCyclesPerFrame)
        throw std::runtime_error("--rx-phase must be 1 to " + std::to_string(kCyclesPerFrame));
    }
  }

  if (config.port < 0 || config.port >= config.ports()) throw std::runtime_error("--port out of range");
  if (config.sts != 0) {
    if (config.sts < 1 || config.sts > config.sts_per_port()) throw std::runtime_error("--sts out of range");
    config.slot = sts_slot(config.port, config.sts, config.mode);
  }

  config.map.fill(CType::sts1);
  if (!options.map_text.empty()) parse_map(options.map_text, config);
  if (!lo_text.empty()) lo_lane_option(lo_text, config);
  if (config.lo_alarm && config.lo_port < 0) throw std::runtime_error("--lo-alarm needs --lo");
  return options;
}

}  // namespace aoh
