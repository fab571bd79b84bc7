// Top-level harness of aoh_top

#include <algorithm>
#include <array>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <ctime>
#include <cstdio>
#include <iostream>
#include <memory>
#include <sys/stat.h>

#include "Vaoh_top.h"
#include "axi.h"
#include "monitors.h"
#include "options.h"
#include "plan_cover.h"
#include "random_plan.h"
#include "registers.h"
#include "aoh_regs.h"
#include "rng.h"
#include "serdes.h"
#include "sonet.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "vt_agent.h"

#if __has_include("aoh_model.h")
#include "aoh_model.h"
#define AOH_HAVE_MODEL 1
#else
#define AOH_HAVE_MODEL 0
#endif

namespace aoh {
namespace {

constexpr double kNominalHz = 311.04e6;
constexpr uint64_t kAttoseconds = 1000000000000000000ull;
constexpr int kAddLatency = 4;
constexpr int kResetCycles = 16;
constexpr int kJumpSettleFrames = 7;

uint64_t period_of(double ppm) {
  return static_cast<uint64_t>(std::llround(static_cast<double>(kAttoseconds) / (kNominalHz * (1.0 + ppm * 1e-6))));
}

bool file_exists(const std::string& path) {
  struct stat info;
  return stat(path.c_str(), &info) == 0;
}

// One clock: rising edges at phase + k * period, falling edges half a period later
struct Clock {
  uint64_t period = 0;
  uint64_t next_edge = 0;
  bool level = false;
  uint64_t cycles = 0;

  uint64_t half() const { return level ? period - period / 2 : period / 2; }
};

class Harness {
 public:
  Harness(Options& options, VerilatedContext* context)
      : options_(options),
        config_(options.config),
        top_(std::make_unique<Vaoh_top>(context)),
        rng_(config_.seed ^ 0x5EEDull),
        serdes_(config_, config_.seed),
        tx_monitor_(config_),
        drop_monitor_(config_)
#if AOH_HAVE_MODEL
        ,
        model_(config_)
#endif
  {
    rx_.period = period_of(config_.ppm_rx);
    tx_.period = period_of(config_.ppm_tx);
    rx_.next_edge = rx_.period / 2;
    tx_.next_edge = tx_.period / 2 + rng_.below(tx_.period);
    serdes_.on_frame = [this](int port, uint64_t frame) { frame_started(port, frame); };
    serdes_.on_built = [this](int port, uint64_t frame) {
      if (config_.trace_slot >= 0 && lane_port(config_.trace_slot % 16, config_.mode) == port)
        std::printf("trace line port %d frame %" PRIu64 " built at rx cycle %" PRIu64 ", drop frame %" PRIu64
                    ", offset of slot %d now %d\n",
                    port, frame, rx_.cycles, drop_monitor_.frames, config_.trace_slot,
                    serdes_.builder(port).offset_of(config_.trace_slot));
      silent_jumps(port);
      line_regroup(port, frame);
    };
    map_pending_ = config_.map;
    tx_map_ = config_.map;
    drop_monitor_.payload.trace_slot = config_.trace_slot;
    drop_monitor_.payload.trace_name = "drop";
    tx_monitor_.payload.trace_slot = config_.trace_slot;
    tx_monitor_.payload.trace_name = "tx";
    drop_monitor_.line_offset = [this](int slot) { return serdes_.builder(lane_port(slot % 16, config_.mode)).offset_of(slot); };
#if AOH_HAVE_MODEL
    tx_monitor_.source_head = [this](int slot) { return model_.source_head(slot); };
#endif
    axi_.on_complete = [this](const AxiAccess& access) { axi_done(access); };
    if (config_.lo_port >= 0) {
      for (int round = 0; round < kRounds; ++round) {
        drop_monitor_.payload.structured(16 * round + config_.lo_lane());
        tx_monitor_.payload.structured(16 * round + config_.lo_lane());
      }
    }
  }

  int run();
#if AOH_HAVE_MODEL
  const aoh_model::Model& model() const { return model_; }
#endif

 private:
  void frame_started(int port, uint64_t frame);
  void rx_edge();
  void tx_edge(uint8_t sdcc_ready, uint8_t ldcc_ready);
  void drive_inputs_initial();
  void axi_done(const AxiAccess& access);
  void probe_read(uint32_t addr, const char* when);
  void expect_read(uint32_t addr, int64_t want, const std::string& label, uint64_t not_before = 0);
  void rx_ready_poll();
  void first_accesses(bool rx);
  void pje_burst(const ScenarioEvent& event);
  void bermon_snapshot(const ScenarioEvent& event);
  void port_read(const ScenarioEvent& event);
  void disturb_payload(const ScenarioEvent& event);
  void restart_payload(const ScenarioEvent& event);
  void silent_jumps(int port);
  void line_regroup(int port, uint64_t frame);
  void follow_map(const AxiAccess& access);
  void register_event(const ScenarioEvent& event);
  void xc_event(const ScenarioEvent& event);
  void path_event(const ScenarioEvent& event);
  void path_read(uint32_t slot);
  void trace_capture(uint32_t slot);
  std::vector<uint32_t> path_watch_;
  std::array<std::array<uint32_t, 2>, kSlots> path_seen_{};
  std::vector<int> group_members(int slot) const;
  std::vector<int> outputs_of(int input) const;
  uint64_t tx_frame(int slot) const { return tx_monitor_.stats(lane_port(slot % 16, config_.mode)).frames; }
  std::array<uint32_t, kSlots> path_cfg_ = [] {
    std::array<uint32_t, kSlots> reset{};
    reset.fill(0x001);
    return reset;
  }();
  void progress(uint64_t frame);
  bool finished() const;
  void fail(const std::string& reason);

  Options& options_;
  RunConfig& config_;
  std::unique_ptr<Vaoh_top> top_;
  Rng rng_;
  Serdes serdes_;
  TxMonitor tx_monitor_;
  DropMonitor drop_monitor_;
  AxiDriver axi_;
  RegisterAgent regs_{config_, axi_};
  PlanAgent plan_agent_{config_, axi_};
  VtAgent vt_agent_{config_, axi_};
#if AOH_HAVE_MODEL
  aoh_model::Model model_;
#endif

  Clock rx_;
  Clock tx_;
  uint64_t rx_reset_left_ = kResetCycles;
  uint64_t tx_reset_left_ = kResetCycles;
  bool rx_in_reset_ = true;
  bool tx_in_reset_ = true;
  uint64_t pm_high_left_ = 0;
  uint64_t pm_pulses_ = 0;
  bool irq_level_ = false;
  uint64_t irq_changes_ = 0;
  uint64_t rx_dcc_bytes_ = 0;
  uint64_t tx_dcc_bytes_ = 0;
  uint8_t tx_dcc_next_[2][kPorts] = {};
  uint64_t configure_at_ = 0;
  bool final_requested_ = false;
  bool rx_probe_ = false;
  bool rx_reset_seen_ = false;
  uint64_t tx_reset_delay_ = 0;
  uint64_t tx_reset_length_ = 0;
  bool tx_probe_ = false;
  uint64_t tx_release_cycle_ = 0;
  uint64_t pm_delay_ = 0;
  bool rx_reset_check_ = true;
  bool tx_reset_check_ = true;
  uint64_t probes_checked_ = 0;
  std::vector<std::string> failures_;
  std::array<bool, kSlots> tx_waits_{};

  // Map written to the block and not yet applied, the ports it touches, and the map
  // whose groups the transmit monitor checks
  std::array<CType, kMapEntries> map_pending_{};
  std::array<bool, kPorts> map_marked_{};
  bool map_hold_ = false;
  std::array<CType, kMapEntries> tx_map_{};

  // Register events held back by a number of receive rows
  std::vector<std::pair<uint64_t, ScenarioEvent>> delayed_;

  // Add requests waiting for their data, one entry per tx cycle
  struct AddRequest {
    uint16_t spe = 0;
    uint16_t j1 = 0;
    uint32_t tag = 0;
  };
  AddRequest add_pipe_[kAddLatency + 1];
};

// Verilator starts inputs at random values like every other signal
void Harness::drive_inputs_initial() {
  top_->line_mode = config_.mode == LineMode::x1_768;
  top_->rx_rst_n = 0;
  top_->tx_rst_n = 0;
  top_->rx_clk = 0;
  top_->tx_clk = 0;
  top_->pm_strobe = 0;
  top_->rx_los = 0;
  for (int w = 0; w < 4; ++w) {
    top_->rx_data[w] = 0;
    top_->add_data[w] = 0;
  }
  top_->tx_sdcc_data = 0;
  top_->tx_sdcc_valid = 0;
  top_->tx_ldcc_data = 0;
  top_->tx_ldcc_valid = 0;
  top_->s_axi_awaddr = 0;
  top_->s_axi_awprot = 0;
  top_->s_axi_awvalid = 0;
  top_->s_axi_wdata = 0;
  top_->s_axi_wstrb = 0;
  top_->s_axi_wvalid = 0;
  top_->s_axi_bready = 0;
  top_->s_axi_araddr = 0;
  top_->s_axi_arprot = 0;
  top_->s_axi_arvalid = 0;
  top_->s_axi_rready = 0;
  top_->eval();
}

void Harness::fail(const std::string& reason) {
  if (failures_.size() < 20) failures_.push_back(reason);
}

void Harness::frame_started(int port, uint64_t frame) {
  // A line event restarts the payload of its own port, whose frame can begin up to a
  // frame before or after that of port 0, so it is applied at its port's frame start
  for (const auto& event : config_.events) {
    if (event.frame == frame && event.port == port) restart_payload(event);
  }
  if (port != 0) return;
  if (frame > 0 && options_.progress_frames && frame % options_.progress_frames == 0) {
    progress(frame);
    if (regs_.configured) regs_.poll();
  }
  if (frame > 0 && regs_.configured) vt_agent_.poll(frame);
  plan_agent_.frame(frame);

  // Scenario events that act on the harness rather than on the line
  for (const auto& event : config_.events) {
    if (event.frame != frame) continue;
    disturb_payload(event);
    vt_agent_.event(event);
    const bool probe = event.args.size() > 1 && event.args[1] == "probe";
    if (plan_agent_.handles(event)) {
      plan_agent_.start(event, frame);
    } else if (event.action == "rx_reset") {
      rx_reset_left_ = event.args.empty() ? 1 : std::stoull(event.args[0]);
      rx_reset_check_ = true;
      std::printf("frame %" PRIu64 ": rx reset for %" PRIu64 " cycles%s\n", frame, rx_reset_left_,
                  probe ? ", with accesses at both ends" : "");
      if (probe) probe_read(AOH_REGION_BASE(AOH_REGION_RXFRM) + AOH_RXFRM_STATUS, "rx reset asserts");
      rx_probe_ = probe;
    } else if (event.action == "tx_reset") {
      // Give a probe read a few cycles to be accepted before the reset lands
      tx_reset_length_ = event.args.empty() ? 1 : std::stoull(event.args[0]);
      tx_reset_check_ = true;
      tx_reset_delay_ = probe ? 4 : 1;
      std::printf("frame %" PRIu64 ": tx reset for %" PRIu64 " cycles%s\n", frame, tx_reset_length_,
                  probe ? ", with accesses at both ends" : "");
      if (probe) probe_read(AOH_REGION_BASE(AOH_REGION_RXFRM) + AOH_RXFRM_STATUS, "tx reset asserts");
      tx_probe_ = probe;
    } else if (event.action == "write" || event.action == "read" || event.action == "xc" || event.action == "bermon" ||
               event.action == "txoh" || event.action == "poh" || event.action == "pje" ||
               event.action == "port_read") {
      auto row = std::find(event.args.begin(), event.args.end(), "row");
      const bool by_row = row != event.args.end();
      if (!by_row) row = std::find(event.args.begin(), event.args.end(), "cycle");
      if (row != event.args.end() && row + 1 != event.args.end()) {
        const uint64_t count = std::stoull(*(row + 1));
        ScenarioEvent held = event;
        held.args.erase(held.args.begin() + (row - event.args.begin()), held.args.begin() + (row - event.args.begin()) + 2);
        delayed_.emplace_back(rx_.cycles + (by_row ? count * kCyclesPerRow : count), held);
      } else {
        register_event(event);
      }
    } else if (event.action == "pm") {
      const auto cycle = std::find(event.args.begin(), event.args.end(), "cycle");
      const auto hold = std::find(event.args.begin(), event.args.end(), "hold");
      if (cycle != event.args.end() && cycle + 1 != event.args.end()) {
        pm_delay_ = std::stoull(*(cycle + 1));
      } else if (hold != event.args.end() && hold + 1 != event.args.end()) {
        pm_high_left_ = std::stoull(*(hold + 1));
        std::printf("frame %" PRIu64 ": pm_strobe high for %" PRIu64 " rx cycles\n", frame, pm_high_left_);
      } else {
        pm_high_left_ = 8;
      }
    }
  }
  if (options_.pm_frames && frame > 0 && frame % options_.pm_frames == 0) pm_high_left_ = 8;

  // Read the watched path slots once a frame
  for (uint32_t slot : path_watch_) path_read(slot);
}

// A write of the port configuration or the map restarts the port and recenters its
// stores, which breaks the payload of every slot of the event's port on both sides.
// The write is made at the frame start of port 0.
void Harness::disturb_payload(const ScenarioEvent& event) {
  if (event.action == "write" && !event.args.empty()) {
    const uint32_t addr = static_cast<uint32_t>(std::stoul(event.args[0], nullptr, 16));
    if (addr >= AOH_CSR_PORT_CFG(0) && addr < AOH_CSR_CONCAT(kMapEntries)) {
      const uint64_t tx_frame = tx_monitor_.stats(event.port).frames;
      for (int slot = 0; slot < kSlots; ++slot) {
        if (lane_port(slot % 16, config_.mode) != event.port) continue;
        drop_monitor_.payload.disturb(slot, drop_monitor_.frames, 6, true);
        tx_monitor_.payload.disturb(slot, tx_frame, 7, true);
      }
    }
  }
}

// Pointer and line events restart the SPE on purpose, so the drop tracker
// stops judging length and order of the slots they touch for a few frames.
// The transmit tracker sees the restart in the regenerated pointer itself.
// The event reaches the line at the frame start of its port.
void Harness::restart_payload(const ScenarioEvent& event) {
  static const char* restarts[] = {"ptr", "los", "slip", "oof", "ais_l", "uneq", "rx_reset"};
  bool restart = false;
  for (const char* name : restarts) restart = restart || event.action == name;
  if (event.action == "ptr" && !event.args.empty() &&
      (event.args[0] == "inc" || event.args[0] == "dec" || event.args[0] == "offset"))
    restart = false;
  if (!restart) return;

  // Until a slip is followed by OOF, a new alignment and a new pointer, the block
  // reads misaligned bytes, so neither tracker judges the port for that long. A
  // garbage offset taken before OOF can leave the real pointer as an increment or
  // decrement indication, so the drop tracker also waits for a mark at the line's
  // offset.
  //
  // A LOS pulse shorter than a frame can end before the AIS action of a slot reaches its
  // next transmit H1, so the bytes of the line under LOS go out unexcused. The transmit
  // tracker skips the port's outputs for a few frames, and the model checks those bytes.
  const bool slip = event.action == "slip";
  const bool pulse = event.action == "los" && !event.args.empty() && event.args[0] == "pulse";
  for (int slot = 0; slot < kSlots; ++slot) {
    if (lane_port(slot % 16, config_.mode) != event.port) continue;
    if (event.slot >= 0 && head_slot(slot, config_) != head_slot(event.slot, config_)) continue;
    drop_monitor_.payload.disturb(slot, drop_monitor_.frames, slip ? 10 : 4, slip);
    if (pulse) {
      for (int output : outputs_of(slot)) tx_monitor_.payload.disturb(output, tx_frame(output), 4, true);
    }
    if (!slip) continue;
    drop_monitor_.payload.wait_for_line_offset(slot);
    for (int output : outputs_of(slot)) tx_monitor_.payload.disturb(output, tx_frame(output), 11, true);
    tx_waits_[slot] = true;
  }
}

// A silent jump keeps the old framing at the receiver, so both trackers follow the
// line order across it instead of restarting at the next J1
void Harness::silent_jumps(int port) {
  // Keep the transmit trackers fed by a slot blind while its drop tracker waits for the
  // line's offset, and for two frames more for the elastic store and the transmit frame
  for (int slot = 0; slot < kSlots; ++slot) {
    if (!tx_waits_[slot] || lane_port(slot % 16, config_.mode) != port) continue;
    for (int output : outputs_of(slot)) tx_monitor_.payload.disturb(output, tx_frame(output), 2, true);
    tx_waits_[slot] = drop_monitor_.payload.waits_for_line_offset(slot);
  }

  for (const auto& cut : serdes_.builder(port).take_cuts()) {
    for (int slot = 0; slot < kSlots; ++slot) {
      if (lane_port(slot % 16, config_.mode) != port || head_slot(slot, config_) != cut.head) continue;

      // Skip a jump taken as a justification until the plan's quiet frames are over and the
      // drop bus marks the new offset. The receiver moves its framing by one byte at each
      // justification it takes before the new offset is accepted, which the line order
      // does not show.
      if (cut.justification) {
        drop_monitor_.payload.disturb(slot, drop_monitor_.frames, kJumpSettleFrames, true);
        drop_monitor_.payload.wait_for_line_offset(slot);
        tx_waits_[slot] = true;
        continue;
      }
      drop_monitor_.payload.jump(slot, cut.spe, cut.unit, drop_monitor_.frames, kJumpSettleFrames);
    }
    for (int output : outputs_of(cut.head)) {
      if (cut.justification) tx_monitor_.payload.disturb(output, tx_frame(output), kJumpSettleFrames + 1, true);
      else tx_monitor_.payload.jump(output, cut.spe, cut.unit, tx_frame(output), kJumpSettleFrames + 1);
    }
  }
}

// The far end lays out the groups of a port afresh. The drop tracker takes them at once
// and waits for the new marks. Until the block's map follows, the transmit side carries
// the line under the old groups, which no tracker can follow, so the port's outputs stay
// blind until the transmit monitor takes a new map.
void Harness::line_regroup(int port, uint64_t frame) {
  for (const auto& event : config_.events) {
    if (event.frame != frame || event.port != port || event.action != "regroup") continue;
    config_.map = port_map(config_, port, event.args.at(0));
    drop_monitor_.payload.regroup(config_, port, drop_monitor_.frames, 6);
    std::printf("rx frame %" PRIu64 ": line of port %d regrouped as %s\n", frame, port, event.args.at(0).c_str());
    bool followed = true;
    for (int entry = 0; entry < kMapEntries; ++entry) {
      if (lane_port(entry / 16, config_.mode) == port) followed = followed && tx_map_[entry] == config_.map[entry];
    }
    if (followed) continue;
    for (int p = 0; p < config_.sts_per_port(); ++p) {
      const int slot = position_slot(port, p, config_.mode);
      tx_monitor_.payload.disturb(slot, tx_frame(slot), PayloadTracker::kMapWait + 1, true);
    }
  }
}

// Follow the map writes as the block applies them: at the first frame boundary after a
// write, or after HOLD is cleared
void Harness::follow_map(const AxiAccess& access) {
  if (!access.write || access.resp != 0) return;
  const uint32_t base = AOH_REGION_BASE(AOH_REGION_CSR);
  if (access.addr == base + AOH_CSR_CFG_CTRL) {
    map_hold_ = access.data & AOH_CSR_CFG_CTRL_HOLD;
  } else if (access.addr >= base + AOH_CSR_CONCAT(0) && access.addr < base + AOH_CSR_CONCAT(kMapEntries)) {
    const int entry = static_cast<int>(access.addr - base - AOH_CSR_CONCAT(0)) / 4;
    map_pending_[entry] = static_cast<CType>(access.data & 7);
    map_marked_[lane_port(entry / 16, config_.mode)] = true;
  } else {
    return;
  }
  if (map_hold_) return;
  for (int port = 0; port < config_.ports(); ++port) {
    if (!map_marked_[port]) continue;
    map_marked_[port] = false;
    bool same = true;
    for (int entry = 0; entry < kMapEntries; ++entry) {
      if (lane_port(entry / 16, config_.mode) != port) continue;
      same = same && tx_map_[entry] == map_pending_[entry];
      tx_map_[entry] = map_pending_[entry];
    }
    if (same) continue;
    tx_monitor_.regroup(port, map_pending_);
    std::printf("tx frame %" PRIu64 ": map of port %d rewritten, transmit groups follow at the next frame\n",
                tx_monitor_.stats(port).frames, port);
  }
}

void Harness::register_event(const ScenarioEvent& event) {
  if (event.action == "write") {
    axi_.write(static_cast<uint32_t>(std::stoul(event.args.at(0), nullptr, 16)),
               static_cast<uint32_t>(std::stoul(event.args.at(1), nullptr, 16)));
  } else if (event.action == "read") {
    axi_.read(static_cast<uint32_t>(std::stoul(event.args.at(0), nullptr, 16)), [](const AxiAccess& access) {
      std::printf("read 0x%05x = 0x%08x resp %d\n", access.addr, access.data, access.resp);
    });
  } else if (event.action == "xc") {
    xc_event(event);
  } else if (event.action == "pje") {
    pje_burst(event);
  } else if (event.action == "port_read") {
    port_read(event);
  } else if (event.action == "poh") {
    path_event(event);
  } else if (event.action == "txoh") {
    // Slot mode and add pointer of the event's slot alone: through, add, uneq or ais, then the pointer
    const std::string& mode_text = event.args.at(0);
    const uint32_t mode = mode_text == "through" ? AOH_TXOH_MODE_THROUGH
                          : mode_text == "add"   ? AOH_TXOH_MODE_ADD
                          : mode_text == "uneq"  ? AOH_TXOH_MODE_UNEQ
                                                 : AOH_TXOH_MODE_AIS;
    const uint32_t pointer = event.args.size() > 1 ? std::stoul(event.args[1]) : 522u;
    const uint32_t addr = AOH_REGION_BASE(AOH_REGION_TXOH) + AOH_TXOH_SLOT_CFG + 4u * static_cast<uint32_t>(event.slot);
    axi_.write(addr, mode << AOH_TXOH_SLOT_MODE_SHIFT | pointer << AOH_TXOH_SLOT_POINTER_SHIFT);
    std::printf("rx frame %" PRIu64 ": slot %d set to %s mode\n", drop_monitor_.frames, event.slot, mode_text.c_str());
  } else if (event.action == "bermon") {
    // Path integrator settings: path_exc or path_deg WINDOW SET CLEAR, or path_cfg VALUE
    const uint32_t base = AOH_REGION_BASE(AOH_REGION_BERMON);
    const std::string& what = event.args.at(0);
    if (what == "snapshot") {
      bermon_snapshot(event);
      return;
    }
    if (what == "path_cfg") {
      axi_.write(base + AOH_BERMON_PATH_CFG, static_cast<uint32_t>(std::stoul(event.args.at(1), nullptr, 0)));
    } else {
      const bool exc = what == "path_exc";
      if (!exc && what != "path_deg") throw std::runtime_error("bermon: unknown setting " + what);
      axi_.write(base + (exc ? AOH_BERMON_PATH_EXC_WINDOW : AOH_BERMON_PATH_DEG_WINDOW), std::stoul(event.args.at(1)));
      axi_.write(base + (exc ? AOH_BERMON_PATH_EXC_SET : AOH_BERMON_PATH_DEG_SET), std::stoul(event.args.at(2)));
      axi_.write(base + (exc ? AOH_BERMON_PATH_EXC_CLEAR : AOH_BERMON_PATH_DEG_CLEAR), std::stoul(event.args.at(3)));
    }
    std::printf("rx frame %" PRIu64 ": bermon %s\n", drop_monitor_.frames, what.c_str());
  }
}

// Slots of the group that holds a slot, in interleave order
std::vector<int> Harness::group_members(int slot) const {
  std::vector<int> members;
  const int port = lane_port(slot % 16, config_.mode);
  const int head = head_slot(slot, config_);
  for (int p = 0; p < config_.sts_per_port(); ++p) {
    const int other = position_slot(port, p, config_.mode);
    if (head_slot(other, config_) == head) members.push_back(other);
  }
  return members;
}

// Output slots that carry the group of an input slot in the current transmit frame
std::vector<int> Harness::outputs_of(int input) const {
  const int head = head_slot(input, config_);
  std::vector<int> outputs;
  for (int port = 0; port < config_.ports(); ++port) {
    for (int p = 0; p < config_.sts_per_port(); ++p) {
      const int slot = position_slot(port, p, config_.mode);
      const int source = tx_monitor_.source_head ? tx_monitor_.source_head(slot) : head_slot(slot, config_);
      if (source == head) outputs.push_back(slot);
    }
  }
  return outputs;
}

// Cross-connect requests; sources are written PORT:STS, or @ for the event's slot
void Harness::xc_event(const ScenarioEvent& event) {
  const uint32_t base = AOH_REGION_BASE(AOH_REGION_XC);
  const std::string& what = event.args.at(0);
  const auto source = [&](const std::string& text) {
    if (text == "@") return event.slot;
    const size_t colon = text.find(':');
    if (colon == std::string::npos) throw std::runtime_error("xc: source must be PORT:STS, not " + text);
    return sts_slot(std::stoi(text.substr(0, colon)), std::stoi(text.substr(colon + 1)), config_.mode);
  };
  const auto report = [what](const AxiAccess& access) {
    std::printf("xc %s: %s 0x%05x = 0x%08x, response %d, tx cycle %" PRIu64 "\n", what.c_str(),
                access.write ? "write" : "read", access.addr, access.data, access.resp, access.done);
  };
  if (what == "map") {
    // Write the standby entries of the whole output group, member k from member k of each source group
    const std::string& mode_text = event.args.at(3);
    const uint32_t mode = mode_text == "working" ? AOH_XC_MODE_WORKING
                          : mode_text == "protect" ? AOH_XC_MODE_PROTECT
                          : mode_text == "sncp"    ? AOH_XC_MODE_SNCP
                                                   : 3u;
    const auto outputs = group_members(event.slot);
    const auto working = group_members(source(event.args.at(1)));
    const auto protect = group_members(source(event.args.at(2)));
    for (size_t k = 0; k < outputs.size(); ++k) {
      const int w = working[std::min(k, working.size() - 1)];
      const int p = protect[std::min(k, protect.size() - 1)];
      axi_.write(base + AOH_XC_SLOT(AOH_XC_MAP_STANDBY, outputs[k]), AOH_XC_MAP(w, p, mode), report);
    }
  } else if (what == "swap") {
    axi_.write(base + AOH_XC_SWAP, AOH_XC_SWAP_REQUEST, report);
  } else if (what == "copy") {
    axi_.write(base + AOH_XC_COPY, AOH_XC_COPY_REQUEST, report);
  } else if (what == "revertive" || what == "nonrevertive") {
    axi_.write(base + AOH_XC_CTRL, what == "revertive" ? AOH_XC_CTRL_REVERTIVE : 0u, report);
  } else if (what == "hold_off") {
    axi_.write(base + AOH_XC_HOLD_OFF, std::stoul(event.args.at(1)), report);
  } else if (what == "wtr") {
    axi_.write(base + AOH_XC_WTR, std::stoul(event.args.at(1)), report);
  } else if (what == "read") {
    const std::string& table = event.args.at(1);
    const uint32_t offset = table == "standby"  ? AOH_XC_SLOT(AOH_XC_MAP_STANDBY, event.slot)
                            : table == "active" ? AOH_XC_SLOT(AOH_XC_MAP_ACTIVE, event.slot)
                            : table == "state"  ? AOH_XC_SLOT(AOH_XC_SEL_STATE, event.slot)
                            : table == "count"  ? AOH_XC_SLOT(AOH_XC_SWITCH_COUNT, event.slot)
                            : table == "swap"   ? AOH_XC_SWAP
                            : table == "copy"   ? AOH_XC_COPY
                                                : throw std::runtime_error("xc read: unknown table " + table);
    axi_.read(base + offset, report);
  } else {
    throw std::runtime_error("xc: unknown request " + what);
  }
  std::printf("rx frame %" PRIu64 ": xc %s\n", drop_monitor_.frames, what.c_str());
}

// Path overhead settings and state of the event's slot: exp_c2 VALUE, exp_j1 TEXT [16|64],
// trace 16|64 tim on|off, read (path status, alarm state and events, then clear the events)
// or capture (the accepted trace)
void Harness::path_event(const ScenarioEvent& event) {
  const std::string& what = event.args.at(0);
  const uint32_t slot = static_cast<uint32_t>(event.slot);
  if (event.slot < 0) throw std::runtime_error("poh: needs a slot");
  const uint32_t cfg_addr = AOH_REGION_BASE(AOH_REGION_HOPOH) + AOH_HOPOH_SLOT(AOH_HOPOH_SLOT_CFG, slot);
  uint32_t& cfg = path_cfg_[slot];
  if (what == "exp_c2") {
    cfg = (cfg & ~AOH_HOPOH_CFG_EXP_C2_MASK) | (std::stoul(event.args.at(1), nullptr, 0) & 0xFF);
    axi_.write(cfg_addr, cfg);
  } else if (what == "exp_j1") {
    // Write the expected trace in the format that the frame builder sends
    const std::string text = event.args.size() > 1 ? event.args[1] : "";
    const bool short_format = event.args.size() > 2 ? event.args[2] == "16" : config_.standard[event.port] == Std::sdh;
    const std::string trace = short_format ? trace16(text) : trace64(text);
    const uint32_t base = AOH_REGION_BASE(AOH_REGION_HOPOH_EXP) + AOH_HOPOH_TRACE_OFFSET(slot, 0);
    for (size_t byte = 0; byte < trace.size(); byte += 4) {
      uint32_t word = 0;
      for (size_t k = 0; k < 4; ++k) word |= static_cast<uint32_t>(static_cast<uint8_t>(trace[byte + k])) << (8 * k);
      axi_.write(base + static_cast<uint32_t>(byte), word);
    }
  } else if (what == "trace") {
    cfg &= ~(AOH_HOPOH_CFG_TRACE_16 | AOH_HOPOH_CFG_TIM_EN);
    if (event.args.at(1) == "16") cfg |= AOH_HOPOH_CFG_TRACE_16;
    if (event.args.size() > 3 && event.args[2] == "tim" && event.args[3] == "on") cfg |= AOH_HOPOH_CFG_TIM_EN;
    axi_.write(cfg_addr, cfg);
  } else if (what == "read") {
    path_read(slot);
  } else if (what == "watch") {
    path_watch_.push_back(slot);
  } else if (what == "capture") {
    trace_capture(slot);
  } else {
    throw std::runtime_error("poh: unknown request " + what);
  }
  std::printf("rx frame %" PRIu64 ": poh %s on slot %u\n", drop_monitor_.frames, what.c_str(), slot);
}

// Read the path state of a slot and clear the events it shows; the model judges the values
void Harness::path_read(uint32_t slot) {
  const uint32_t frame = static_cast<uint32_t>(drop_monitor_.frames);
  const uint32_t alarm = AOH_REGION_BASE(AOH_REGION_ALARM);
  uint32_t* last = &path_seen_[slot][0];
  const auto report = [frame, slot, last](const char* name, int index) {
    return [frame, slot, name, last, index](const AxiAccess& access) {
      if (access.data != last[index])
        std::printf("rx frame %u: slot %u %s = 0x%08x\n", frame, slot, name, access.data);
      last[index] = access.data;
    };
  };
  axi_.read(AOH_REGION_BASE(AOH_REGION_HOPOH) + AOH_HOPOH_SLOT(AOH_HOPOH_SLOT_STATUS, slot), report("path status", 0));
  axi_.read(alarm + AOH_ALARM_SLOT_STATE(slot), report("alarm state", 1));
  axi_.read(alarm + AOH_ALARM_SLOT_EVENT(slot), [this, frame, slot, alarm](const AxiAccess& access) {
    if (access.data) std::printf("rx frame %u: slot %u alarm events = 0x%08x\n", frame, slot, access.data);
    if (access.resp == 0 && access.data) axi_.write(alarm + AOH_ALARM_SLOT_EVENT(slot), access.data);
  });
}

// Read the 64 bytes of a slot's accepted trace and print them; the model judges each word
void Harness::trace_capture(uint32_t slot) {
  const uint32_t frame = static_cast<uint32_t>(drop_monitor_.frames);
  const uint32_t base = AOH_REGION_BASE(AOH_REGION_HOPOH_ACC) + AOH_HOPOH_TRACE_OFFSET(slot, 0);
  auto text = std::make_shared<std::string>();
  for (uint32_t byte = 0; byte < 64; byte += 4) {
    axi_.read(base + byte, [frame, slot, byte, text](const AxiAccess& access) {
      for (int k = 0; k < 4; ++k) {
        const char c = static_cast<char>(access.data >> (8 * k));
        *text += c >= 0x20 && c < 0x7f ? c : '.';
      }
      if (byte == 60) std::printf("rx frame %u: slot %u accepted trace \"%s\"\n", frame, slot, text->c_str());
    });
  }
}

// Read the PJE counter of a slot back to back, so that a read meets the slot's own update
void Harness::pje_burst(const ScenarioEvent& event) {
  if (event.slot < 0) throw std::runtime_error("pje: needs a slot");
  const bool increments = event.args.at(0) == "inc";
  const int count = std::stoi(event.args.at(1));
  const uint32_t table = increments ? AOH_HOPTR_PJE_INC : AOH_HOPTR_PJE_DEC;
  const uint32_t addr = AOH_REGION_BASE(AOH_REGION_HOPTR) + table + 4u * static_cast<uint32_t>(event.slot);
  const int slot = event.slot;
  for (int k = 0; k < count; ++k) {
    axi_.read(addr, [slot, increments, k, count](const AxiAccess& access) {
      if (access.data || access.resp)
        std::printf("pje: slot %d %s read %d of %d returns %u, response %d, tx cycles %" PRIu64 " to %" PRIu64 "\n",
                    slot, increments ? "PJE_INC" : "PJE_DEC", k + 1, count, access.data, access.resp, access.issued,
                    access.done);
    });
  }
  std::printf("rx frame %" PRIu64 ": %d reads of %s of slot %d\n", drop_monitor_.frames, count,
              increments ? "PJE_INC" : "PJE_DEC", slot);
}

// Read the snapshot tables, the state and the alerts of the heads of a port (or of one slot)
void Harness::bermon_snapshot(const ScenarioEvent& event) {
  const uint32_t base = AOH_REGION_BASE(AOH_REGION_BERMON);
  axi_.read(base + AOH_BERMON_STATUS);
  axi_.read(base + AOH_BERMON_TCA_SUMMARY);
  static const uint32_t tables[] = {AOH_BERMON_PATH_N_EBC,   AOH_BERMON_PATH_F_EBC,   AOH_BERMON_PATH_N_DS,
                                    AOH_BERMON_PATH_F_DS,    AOH_BERMON_PATH_PJC_POS, AOH_BERMON_PATH_PJC_NEG,
                                    AOH_BERMON_PATH_STATE,   AOH_BERMON_PATH_TCA};
  uint32_t heads = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    if (lane_port(slot % 16, config_.mode) != event.port || head_slot(slot, config_) != slot) continue;
    if (event.slot >= 0 && slot != event.slot) continue;
    ++heads;
    for (uint32_t table : tables) axi_.read(base + AOH_BERMON_SLOT(table, static_cast<uint32_t>(slot)));
  }
  std::printf("rx frame %" PRIu64 ": bermon snapshot of %u heads of port %d\n", drop_monitor_.frames, heads,
              event.port);
}

// Read the configuration of a port and the path configuration and counts of its heads; the model
// judges every value
void Harness::port_read(const ScenarioEvent& event) {
  const uint32_t csr = AOH_REGION_BASE(AOH_REGION_CSR);
  const uint32_t hoptr = AOH_REGION_BASE(AOH_REGION_HOPTR);
  const uint32_t hopoh = AOH_REGION_BASE(AOH_REGION_HOPOH);
  const int port = event.port;
  const auto print = [port](const AxiAccess& access) {
    if (access.resp) std::printf("port_read: port %d 0x%05x answered %d\n", port, access.addr, access.resp);
  };
  axi_.read(csr + AOH_CSR_CFG_CTRL, print);
  axi_.read(csr + AOH_CSR_PORT_CFG(port), print);
  for (int entry = 0; entry < kMapEntries; ++entry) {
    if (lane_port(entry / 16, config_.mode) == port) axi_.read(csr + AOH_CSR_CONCAT(entry), print);
  }
  int heads = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    if (lane_port(slot % 16, config_.mode) != port || head_slot(slot, config_) != slot) continue;
    ++heads;
    const uint32_t index = static_cast<uint32_t>(slot);
    axi_.read(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_SLOT_CFG, index), print);
    axi_.read(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_B3_COUNT, index), print);
    axi_.read(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_REI_COUNT, index), print);
    axi_.read(hoptr + AOH_HOPTR_PJE_INC + 4u * index, print);
    axi_.read(hoptr + AOH_HOPTR_PJE_DEC + 4u * index, print);
  }
  std::printf("rx frame %" PRIu64 ": configuration and counts of %d heads of port %d read\n", drop_monitor_.frames,
              heads, port);
}

// A read whose answer the specification fixes: OKAY, and the value unless want is negative
void Harness::expect_read(uint32_t addr, int64_t want, const std::string& label, uint64_t not_before) {
  axi_.read(addr, [this, want, label, not_before](const AxiAccess& access) {
    ++probes_checked_;
    std::printf("probe (%s): read 0x%05x = 0x%08x, response %d, accepted at tx cycle %" PRIu64 ", answered at %" PRIu64
                "\n", label.c_str(), access.addr, access.data, access.resp, access.accepted, access.done);
    char text[192];
    if (access.resp != 0 || (want >= 0 && access.data != static_cast<uint32_t>(want))) {
      std::snprintf(text, sizeof text, "%s: read 0x%05x answered 0x%08x with response %d, expected 0x%08x with OKAY",
                    label.c_str(), access.addr, access.data, access.resp, static_cast<uint32_t>(want));
      fail(text);
    }
    if (not_before && access.accepted < not_before) {
      std::snprintf(text, sizeof text, "%s: read 0x%05x accepted at tx cycle %" PRIu64 ", before cycle %" PRIu64,
                    label.c_str(), access.addr, access.accepted, not_before);
      fail(text);
    }
  }, true);
}

// Poll STATUS until the receive domain leaves reset, then access its regions at once
void Harness::rx_ready_poll() {
  axi_.read(AOH_REGION_BASE(AOH_REGION_CSR) + AOH_CSR_STATUS, [this](const AxiAccess& access) {
    if (access.resp == 0 && (access.data & AOH_CSR_STATUS_RX_BUSY)) {
      rx_ready_poll();
      return;
    }
    std::printf("probe: STATUS.RX_BUSY reads 0 at tx cycle %" PRIu64 "\n", access.done);
    first_accesses(true);
  }, true);
}

// The first accesses after a reset go to per-slot tables, whose units clear them after reset.
// They are queued ahead of everything else, last one first.
void Harness::first_accesses(bool rx) {
  const int slot = 16 * 5 + 1;
  const std::string when = rx ? "first access after RX_BUSY" : "first access after tx reset";
  if (rx) {
    expect_read(AOH_REGION_BASE(AOH_REGION_BERMON) + AOH_BERMON_SLOT(AOH_BERMON_PATH_N_EBC, slot), 0, when);
    expect_read(AOH_REGION_BASE(AOH_REGION_HOPTR) + AOH_HOPTR_PJE_INC + 4u * slot, -1, when);
    expect_read(AOH_REGION_BASE(AOH_REGION_HOPOH) + AOH_HOPOH_SLOT(AOH_HOPOH_SLOT_CFG, slot), 0x001, when);
    return;
  }
  expect_read(AOH_REGION_BASE(AOH_REGION_HOPTR) + AOH_HOPTR_PJE_INC + 4u * slot, -1, when);
  expect_read(AOH_REGION_BASE(AOH_REGION_XC) + AOH_XC_SLOT(AOH_XC_MAP_ACTIVE, slot),
              AOH_XC_MAP(slot, slot, AOH_XC_MODE_WORKING), when);
  expect_read(AOH_REGION_BASE(AOH_REGION_CSR) + AOH_CSR_ID, AOH_CSR_ID_VALUE, when);

  // The read is driven from the cycle in which tx_rst_n is first high, and its address
  // handshake must not come at the edge that ends that cycle
  expect_read(AOH_REGION_BASE(AOH_REGION_TXOH) + AOH_TXOH_SLOT_CFG + 4u * slot, 0x020A0100, when,
              tx_release_cycle_ + 1);
}

void Harness::probe_read(uint32_t addr, const char* when) {
  const std::string label = when;
  axi_.read(addr, [label](const AxiAccess& access) {
    std::printf("probe (%s): read 0x%05x = 0x%08x, response %d, cycles %" PRIu64 " to %" PRIu64 "\n", label.c_str(),
                access.addr, access.data, access.resp, access.issued, access.done);
  }, true);
}

void Harness::axi_done(const AxiAccess& access) {
#if AOH_HAVE_MODEL
  model_.axi(access.write, access.addr, access.data, access.resp, tx_.cycles);
#endif
  follow_map(access);
  if (access.resp == -1) fail(axi_.first_error);
}

void Harness::progress(uint64_t frame) {
  if (options_.quiet) return;
  std::printf("frame %4" PRIu64 "  rx %9" PRIu64 "  tx %9" PRIu64 " cycles", frame, rx_.cycles, tx_.cycles);
  for (int port = 0; port < config_.ports(); ++port) {
    const auto& stats = tx_monitor_.stats(port);
    std::printf("  | tx%d %s b1 %" PRIu64 " b2 %" PRIu64 " ptr %" PRIu64 "/%" PRIu64 " ais %" PRIu64, port,
                stats.in_frame ? "in" : "OOF", stats.b1_errors, stats.b2_errors, stats.increments, stats.decrements,
                stats.ais_frames);
  }
  std::printf("  | drop spe %" PRIu64 "\n", drop_monitor_.spe_bytes);
  if (regs_.polls) regs_.print_progress();
  std::fflush(stdout);
}

void Harness::rx_edge() {
  ++rx_.cycles;

  // Release held register events
  for (size_t k = 0; k < delayed_.size();) {
    if (delayed_[k].first > rx_.cycles) {
      ++k;
      continue;
    }
    register_event(delayed_[k].second);
    delayed_.erase(delayed_.begin() + static_cast<long>(k));
  }

  // Sample the receive-domain outputs
  uint8_t drop[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) drop[lane] = static_cast<uint8_t>(top_->drop_data[lane / 4] >> (8 * (lane % 4)));
  uint32_t tag[kQuarters];
  for (int q = 0; q < kQuarters; ++q) {
    const int bit = 18 * q;
    uint64_t wide = top_->drop_tag[bit / 32] >> (bit % 32);
    if (bit % 32 > 14 && bit / 32 + 1 < 3) wide |= static_cast<uint64_t>(top_->drop_tag[bit / 32 + 1]) << (32 - bit % 32);
    tag[q] = static_cast<uint32_t>(wide & 0x3FFFF);
  }
  const uint16_t spe = top_->drop_spe;
  const uint16_t j1 = top_->drop_j1;
  const uint16_t ais = top_->drop_ais;
  if (!rx_in_reset_) drop_monitor_.word(drop, spe, j1, ais, tag);
#if AOH_HAVE_MODEL
  model_.drop_v5(top_->drop_v5);
  model_.drop_word(drop, spe, j1, ais, tag);
  model_.rx_reset(rx_in_reset_);
  for (int port = 0; port < kPorts; ++port) {
    if (top_->rx_sdcc_valid >> port & 1) model_.dcc_rx(port, false, static_cast<uint8_t>(top_->rx_sdcc_data >> (8 * port)));
    if (top_->rx_ldcc_valid >> port & 1) model_.dcc_rx(port, true, static_cast<uint8_t>(top_->rx_ldcc_data >> (8 * port)));
  }
#endif
  rx_dcc_bytes_ += __builtin_popcount(top_->rx_sdcc_valid) + __builtin_popcount(top_->rx_ldcc_valid);

  // Drive the reset and the next line word
  if (rx_in_reset_ && rx_reset_left_ == 0 && rx_probe_) {
    rx_probe_ = false;
    probe_read(AOH_REGION_BASE(AOH_REGION_RXFRM) + AOH_RXFRM_STATUS, "first cycle after rx reset");
    rx_ready_poll();
  }
  rx_in_reset_ = rx_reset_left_ > 0;
  rx_reset_seen_ = rx_reset_seen_ || rx_in_reset_;
  if (rx_reset_left_) --rx_reset_left_;
  top_->rx_rst_n = !rx_in_reset_;

  uint8_t data[kLanes];
  uint8_t los = 0;
  serdes_.next_word(data, los);
  for (int w = 0; w < 4; ++w) {
    top_->rx_data[w] = static_cast<uint32_t>(data[4 * w]) | static_cast<uint32_t>(data[4 * w + 1]) << 8 |
                       static_cast<uint32_t>(data[4 * w + 2]) << 16 | static_cast<uint32_t>(data[4 * w + 3]) << 24;
  }
  top_->rx_los = los;
#if AOH_HAVE_MODEL
  model_.rx_word(data, los);
#endif

  // Hold the PM strobe high for a few cycles of the slower clock
  if (pm_delay_ && --pm_delay_ == 0) pm_high_left_ = 8;
  if (pm_high_left_) {
    if (!top_->pm_strobe) {
      ++pm_pulses_;
#if AOH_HAVE_MODEL
      model_.pm_strobe(rx_.cycles);
#endif
    }
    top_->pm_strobe = 1;
    --pm_high_left_;
  } else {
    top_->pm_strobe = 0;
  }
}

void Harness::tx_edge(uint8_t sdcc_ready, uint8_t ldcc_ready) {
  ++tx_.cycles;

  // Sample the transmit line and the add requests
  uint8_t data[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) data[lane] = static_cast<uint8_t>(top_->tx_data[lane / 4] >> (8 * (lane % 4)));
  if (!tx_in_reset_) tx_monitor_.word(data);
#if AOH_HAVE_MODEL
  model_.tx_word(data);
  model_.tx_reset(tx_in_reset_);
#endif

  for (int k = kAddLatency; k > 0; --k) add_pipe_[k] = add_pipe_[k - 1];
  add_pipe_[0].spe = top_->add_req_spe;
  add_pipe_[0].j1 = top_->add_req_j1;
  add_pipe_[0].tag = top_->add_tag;

  // Return add bytes for the request made ADD_LATENCY cycles ago
  const AddRequest& due = add_pipe_[kAddLatency];
  uint8_t add[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    const int round = due.tag & 0x3F;
    add[lane] = (due.spe >> lane & 1) ? payload_byte(16 * round + lane, (due.tag >> 13) & 0xF, (due.tag >> 6) & 0x7F) : 0;
  }
  for (int w = 0; w < 4; ++w) {
    top_->add_data[w] = static_cast<uint32_t>(add[4 * w]) | static_cast<uint32_t>(add[4 * w + 1]) << 8 |
                        static_cast<uint32_t>(add[4 * w + 2]) << 16 | static_cast<uint32_t>(add[4 * w + 3]) << 24;
  }
#if AOH_HAVE_MODEL
  model_.add_word(add, due.spe, due.j1, due.tag);
#endif

  // Transmit DCC: a byte moves when valid and ready were both high at this edge
  for (int port = 0; port < kPorts; ++port) {
    for (int line = 0; line < 2; ++line) {
      const bool ready = (line ? ldcc_ready : sdcc_ready) >> port & 1;
      const bool valid = (line ? top_->tx_ldcc_valid : top_->tx_sdcc_valid) >> port & 1;
      if (ready && valid) {
        ++tx_dcc_bytes_;
#if AOH_HAVE_MODEL
        model_.dcc_tx(port, line, tx_dcc_next_[line][port]);
#endif
        ++tx_dcc_next_[line][port];
      }
    }
  }

  // Interrupt changes
  if (static_cast<bool>(top_->irq) != irq_level_) {
    irq_level_ = top_->irq;
    ++irq_changes_;
#if AOH_HAVE_MODEL
    model_.irq(irq_level_, tx_.cycles);
#endif
  }

  // Program the block a while after both domains leave reset
  if (tx_reset_delay_ && --tx_reset_delay_ == 0) tx_reset_left_ = tx_reset_length_;
  const bool was_busy = tx_in_reset_ || rx_reset_seen_;
  rx_reset_seen_ = rx_in_reset_;
  if (tx_in_reset_ && tx_reset_left_ == 0) tx_monitor_.reset();
  if (tx_in_reset_ && tx_reset_left_ == 0) tx_release_cycle_ = tx_.cycles + 1;
  if (tx_in_reset_ && tx_reset_left_ == 0 && tx_probe_) {
    tx_probe_ = false;
    first_accesses(false);
  }
  tx_in_reset_ = tx_reset_left_ > 0;
  if (tx_reset_left_) --tx_reset_left_;
  top_->tx_rst_n = !tx_in_reset_;
  if (tx_in_reset_ || rx_reset_seen_) configure_at_ = 0;
  else if (was_busy) configure_at_ = tx_.cycles + 256;
  if (configure_at_ && tx_.cycles == configure_at_) {
    configure_at_ = 0;
    if (options_.reset_values) regs_.reset_values(rx_reset_check_, tx_reset_check_, true, true);
    rx_reset_check_ = false;
    tx_reset_check_ = false;
    regs_.configure(options_.reset_values);
    vt_agent_.configure();
    if (options_.vt_tables && !vt_agent_.tables_started()) vt_agent_.check_tables();
  }

  // Offer DCC bytes on every port, two of three cycles
  uint32_t sdcc = 0, ldcc = 0;
  uint8_t sdcc_valid = 0, ldcc_valid = 0;
  for (int port = 0; port < kPorts; ++port) {
    sdcc |= static_cast<uint32_t>(tx_dcc_next_[0][port]) << (8 * port);
    ldcc |= static_cast<uint32_t>(tx_dcc_next_[1][port]) << (8 * port);
    if (rng_.below(3)) sdcc_valid |= static_cast<uint8_t>(1u << port);
    if (rng_.below(3)) ldcc_valid |= static_cast<uint8_t>(1u << port);
  }
  top_->tx_sdcc_data = sdcc;
  top_->tx_ldcc_data = ldcc;
  top_->tx_sdcc_valid = sdcc_valid;
  top_->tx_ldcc_valid = ldcc_valid;
}

bool Harness::finished() const { return final_requested_ && axi_.idle(); }

int Harness::run() {
  drive_inputs_initial();

  const auto start = std::chrono::steady_clock::now();
  const std::clock_t cpu_start = std::clock();
  const uint64_t limit = (config_.frames + 4) * static_cast<uint64_t>(kCyclesPerFrame) * 11 / 10 + 100000;
  bool watchdog = false;

  while (!finished()) {
    if (!final_requested_ && serdes_.frames_started(0) > config_.frames + 1) {
      final_requested_ = true;
      regs_.final_reads();
      vt_agent_.final_reads();
    }
    if (rx_.cycles > limit || tx_.cycles > limit) {
      watchdog = true;
      break;
    }

    const uint64_t now = std::min(rx_.next_edge, tx_.next_edge);
    const bool rx_now = rx_.next_edge == now;
    const bool tx_now = tx_.next_edge == now;
    const bool rx_rise = rx_now && !rx_.level;
    const bool tx_rise = tx_now && !tx_.level;

    // Sample the AXI and DCC handshakes as they stand before the edge
    AxiSample sample;
    uint8_t sdcc_ready = 0;
    uint8_t ldcc_ready = 0;
    if (tx_rise) {
      sdcc_ready = top_->tx_sdcc_ready;
      ldcc_ready = top_->tx_ldcc_ready;
      sample.awready = top_->s_axi_awready;
      sample.wready = top_->s_axi_wready;
      sample.bvalid = top_->s_axi_bvalid;
      sample.bresp = top_->s_axi_bresp;
      sample.arready = top_->s_axi_arready;
      sample.rvalid = top_->s_axi_rvalid;
      sample.rresp = top_->s_axi_rresp;
      sample.rdata = top_->s_axi_rdata;
    }

    if (rx_now) {
      rx_.next_edge += rx_.half();
      rx_.level = !rx_.level;
      top_->rx_clk = rx_.level;
    }
    if (tx_now) {
      tx_.next_edge += tx_.half();
      tx_.level = !tx_.level;
      top_->tx_clk = tx_.level;
    }
    top_->eval();

    if (rx_rise) rx_edge();
    if (tx_rise) {
      tx_edge(sdcc_ready, ldcc_ready);
      axi_.edge(sample, tx_.cycles, tx_in_reset_);
      const AxiDrive& drive = axi_.drive();
      top_->s_axi_awvalid = drive.awvalid;
      top_->s_axi_awaddr = drive.awaddr;
      top_->s_axi_awprot = 0;
      top_->s_axi_wvalid = drive.wvalid;
      top_->s_axi_wdata = drive.wdata;
      top_->s_axi_wstrb = 0xF;
      top_->s_axi_bready = drive.bready;
      top_->s_axi_arvalid = drive.arvalid;
      top_->s_axi_araddr = drive.araddr;
      top_->s_axi_arprot = 0;
      top_->s_axi_rready = drive.rready;
    }
  }
  const double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  const double cpu = static_cast<double>(std::clock() - cpu_start) / CLOCKS_PER_SEC;
  top_->final();

  // Summary
  if (watchdog) fail("cycle watchdog expired");
  std::printf("\n== run summary\n");
  std::printf("cycles: rx %" PRIu64 ", tx %" PRIu64 "; wall %.1f s; %.0f rx cycles/s; cpu %.1f s; %.0f rx cycles per cpu s\n",
              rx_.cycles, tx_.cycles, wall, wall > 0 ? rx_.cycles / wall : 0.0, cpu, cpu > 0 ? rx_.cycles / cpu : 0.0);
  std::printf("line: %" PRIu64 " bit errors injected, %" PRIu64 " justifications sent\n", serdes_.bit_errors(),
              serdes_.justifications());
  for (int port = 0; port < config_.ports(); ++port) {
    const auto& s = tx_monitor_.stats(port);
    std::printf("tx port %d: %s, %" PRIu64 " frames, %" PRIu64 " framing losses, A1A2 %" PRIu64 ", B1 %" PRIu64
                ", B2 %" PRIu64 ", K1 %02x K2 %02x S1 %02x M1 %02x, inc %" PRIu64 " dec %" PRIu64 " ndf %" PRIu64
                ", pointer violations %" PRIu64 ", DCC %" PRIu64 "+%" PRIu64 " bytes %" PRIu64 " out of order\n",
                port, s.in_frame ? "in frame" : "out of frame", s.frames, s.frame_losses, s.a1a2_errors, s.b1_errors,
                s.b2_errors, s.k1, s.k2, s.s1, s.m1, s.increments, s.decrements, s.new_pointers,
                s.pointer_violations, s.dcc_bytes[0], s.dcc_bytes[1], s.dcc_errors);
    if (!s.in_frame) fail("tx port " + std::to_string(port) + " not in frame at the end");
    if (s.b1_errors || s.b2_errors) fail("tx port " + std::to_string(port) + " B1/B2 errors on the transmit line");
  }
  std::printf("tx payload: %" PRIu64 " bytes checked, %" PRIu64 " wrong, %" PRIu64 " all-ones, %" PRIu64
              " sequence breaks, %" PRIu64 " length errors\n",
              tx_monitor_.payload.bytes_checked(), tx_monitor_.payload.byte_errors(), tx_monitor_.payload.ones_bytes(),
              tx_monitor_.payload.sequence_breaks(), tx_monitor_.payload.length_errors());
  std::printf("drop: %" PRIu64 " SPE bytes, %" PRIu64 " AIS bytes, %" PRIu64 " checked, %" PRIu64 " wrong, %" PRIu64
              " all-ones, %" PRIu64 " sequence breaks, %" PRIu64 " length errors\n",
              drop_monitor_.spe_bytes, drop_monitor_.ais_bytes, drop_monitor_.payload.bytes_checked(),
              drop_monitor_.payload.byte_errors(), drop_monitor_.payload.ones_bytes(),
              drop_monitor_.payload.sequence_breaks(), drop_monitor_.payload.length_errors());
  std::printf("dcc: %" PRIu64 " received bytes, %" PRIu64 " sent bytes; irq changes %" PRIu64 "; pm strobes %" PRIu64
              "; axi %" PRIu64 " accesses\n",
              rx_dcc_bytes_, tx_dcc_bytes_, irq_changes_, pm_pulses_, axi_.completed);
  if (!tx_monitor_.first_error.empty()) fail("tx line: " + tx_monitor_.first_error);
  // Payload bytes may carry the line's own bit errors, but never break order.
  // UNEQ sends zero bytes, and a silent pointer jump gives two frames taken at
  // the old offset, so both leave the byte check to the model.
  bool line_errors = config_.ber > 0;
  for (const auto& event : config_.events) {
    const bool jump = event.action == "ptr" && !event.args.empty() && event.args[0] == "offset";
    line_errors = line_errors || event.action == "ber" || event.action == "uneq" || jump;
  }
  const auto payload_failed = [line_errors](const PayloadTracker& tracker) {
    return tracker.sequence_breaks() || tracker.length_errors() || (tracker.byte_errors() && !line_errors);
  };
  const auto payload_error = [](const PayloadTracker& tracker) {
    return tracker.first_break.empty() ? tracker.first_error : tracker.first_break;
  };
  if (payload_failed(tx_monitor_.payload)) fail("tx payload: " + payload_error(tx_monitor_.payload));
  if (payload_failed(drop_monitor_.payload)) fail("drop payload: " + payload_error(drop_monitor_.payload));
  if (axi_.timeouts) fail("AXI: " + axi_.first_error);
  regs_.print_summary();
  plan_agent_.print_summary();
  vt_agent_.print_summary();
  for (const auto& reason : plan_agent_.failures()) fail("plan check: " + reason);
  if (!regs_.id_ok) fail("ID register did not read back its value");

  // Every head's B3 count is read at the end, and none may count on a line without errors
  std::printf("registers: %" PRIu64 " of %" PRIu64 " heads' B3 counts read at the end\n", regs_.path_count_reads,
              regs_.path_count_heads);
  if (regs_.path_count_reads != regs_.path_count_heads) fail("B3 counts of some heads were not read at the end");
  uint64_t b3_total = 0;
  for (int port = 0; port < config_.ports(); ++port) b3_total += regs_.totals(port).b3;
  if (config_.ber == 0 && config_.events.empty() && b3_total)
    fail("B3 counts read " + std::to_string(b3_total) + " violations on a line without errors");
  if (options_.vt_tables && !vt_agent_.tables_error().empty()) fail("VT tables: " + vt_agent_.tables_error());
  else if (options_.vt_tables && !vt_agent_.tables_done()) fail("VT tables: the check did not finish");
  if (options_.reset_values) {
    std::printf("registers: %" PRIu64 " reset values read, %" PRIu64 " wrong%s%s\n", regs_.reset_reads,
                regs_.reset_wrong, regs_.first_reset_error.empty() ? "" : ", first: ",
                regs_.first_reset_error.c_str());
    if (regs_.reset_wrong) fail("reset values: " + regs_.first_reset_error);
    if (regs_.reset_reads == 0) fail("reset values: no register was read");
  }
  if (probes_checked_) std::printf("probes: %" PRIu64 " accesses after a reset checked\n", probes_checked_);

  // Target figures of the requirements
  const bool quiet_line = config_.events.empty();
  uint64_t oof = 0, lop = 0, pje = 0;
  for (int port = 0; port < config_.ports(); ++port) {
    const auto& t = regs_.totals(port);
    oof += t.oof_events;
    lop += t.lop_slots;
    pje += t.pje_inc + t.pje_dec;
  }
  uint64_t tx_adjust = 0;
  for (int port = 0; port < config_.ports(); ++port)
    tx_adjust += tx_monitor_.stats(port).increments + tx_monitor_.stats(port).decrements;
  std::printf("target 1 (random errors): %" PRIu64 " OOF events, %" PRIu64 " LOP slots, %" PRIu64
              " pointer events received against %" PRIu64 " sent\n",
              oof, lop, pje, serdes_.justifications());
  std::printf("target 3 (clock offset): %" PRIu64 " elastic-store slips, %" PRIu64 " transmit justifications\n",
              regs_.slips, tx_adjust);
  if (quiet_line && config_.ber > 0 && (oof || lop || pje != serdes_.justifications()))
    fail("target 1 missed: OOF, LOP or false pointer events under random errors");
  if (quiet_line && regs_.slips) fail("target 3 missed: elastic-store slips");

#if AOH_HAVE_MODEL
  std::printf("\n== model\n");
  model_.report(std::cout);
  std::cout.flush();
  if (model_.failures() != 0) fail("model: " + std::to_string(model_.failures()) + " mismatches");
#else
  fail("reference model not linked (dv/model/aoh_model.h missing)");
#endif

  for (const auto& reason : failures_) std::printf("FAIL: %s\n", reason.c_str());
  std::printf("%s\n", failures_.empty() ? "PASS" : "FAIL");
  return failures_.empty() ? 0 : 1;
}

}  // namespace
}  // namespace aoh

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  aoh::Options options;
  try {
    options = aoh::parse_options(argc, argv);
    if (options.config.scenario == "random") {
      // Draw the run from the seed and print it as a scenario file
      if (!options.frames_given) options.config.frames = 32;
      aoh::RandomDraw draw;
      draw.standard = !options.std_given;
      draw.map = options.map_text.empty();
      std::printf("%s", aoh::draw_random_plan(options.config, draw).c_str());
    } else if (!options.config.scenario.empty()) {
      std::string dir = options.scenario_dir;
      if (dir.empty()) {
        const std::string exe = argv[0];
        const size_t slash = exe.rfind('/');
        const std::string from_exe = (slash == std::string::npos ? std::string(".") : exe.substr(0, slash)) + "/../dv/tests/cases";
        dir = aoh::file_exists("dv/tests/cases") ? "dv/tests/cases" : from_exe;
      }
      aoh::load_scenario(dir + "/" + options.config.scenario + ".scn", options.config);

      // Without --frames, run 16 frames past the last event
      if (!options.frames_given) {
        for (const auto& event : options.config.events)
          options.config.frames = std::max<uint64_t>(options.config.frames, event.frame + 16);
      }
    }
  } catch (const std::exception& error) {
    std::fprintf(stderr, "aoh_sim: %s\n", error.what());
    std::printf("FAIL\n");
    return 2;
  }

  const auto& config = options.config;
  std::printf("aoh_sim: %s, std", config.mode == aoh::LineMode::x1_768 ? "1x768" : "4x192");
  for (int port = 0; port < config.ports(); ++port)
    std::printf(" %s", config.standard[port] == aoh::Std::sdh ? "sdh" : "sonet");
  std::printf(", %" PRIu64 " frames, ber %g, seed %" PRIu64 ", ppm %+g,%+g", config.frames, config.ber, config.seed,
              config.ppm_rx, config.ppm_tx);
  if (!config.scenario.empty())
    std::printf(", scenario %s (%zu events), port %d, sts %d (slot %d)", config.scenario.c_str(), config.events.size(),
                config.port, config.sts, config.slot);
  std::printf("\n%s", aoh::map_text(config).c_str());

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(config.seed & 0x7FFFFFFF));
  context->commandArgs(argc, argv);

  aoh::Harness harness(options, context.get());
  for (int port = 0; port < config.ports(); ++port)
    std::printf("rx port %d: frame starts at byte offset %d of its lanes\n", port, config.rx_byte_offset[port]);
  const int status = harness.run();

  // Write the coverage counts of a failed run too, so that its verdict decides
  if (!options.coverage_file.empty()) {
#if VM_COVERAGE
#if AOH_HAVE_MODEL
    aoh::add_plan_counts(context->coveragep(), harness.model(), config);
#endif
    context->coveragep()->write(options.coverage_file);
    std::printf("coverage: written to %s\n", options.coverage_file.c_str());
#else
    std::printf("FAIL: --coverage needs a build with coverage (make coverage)\n");
    return 2;
#endif
  }
  return status;
}
