// Registers of the low-order lane

#include "vt_agent.h"

#include <cinttypes>
#include <cstdio>

#include "aoh_regs.h"

namespace aoh {

namespace {

const uint32_t kLo = AOH_REGION_BASE(AOH_REGION_LO);
const uint32_t kAlarm = AOH_REGION_BASE(AOH_REGION_ALARM);
const uint32_t kBermon = AOH_REGION_BASE(AOH_REGION_BERMON);

}  // namespace

VtAgent::VtAgent(const RunConfig& config, AxiDriver& axi) : config_(config), axi_(axi) {
  if (!enabled()) return;
  shape_.tu12 = config.standard[config.lo_port] == Std::sdh;
  for (const auto& event : config.events) {
    if (event.action == "vt" && !event.args.empty()) watched_.insert(std::stoi(event.args[0]));
  }
}

void VtAgent::read(uint32_t addr) {
  axi_.read(addr, [this](const AxiAccess& access) {
    ++reads_;
    if (access.resp == 0 || access.resp == kDroppedByReset) {
      if ((access.addr & 0xFFFFF) == kLo + AOH_LO_STATUS) status_ = access.data;
      const uint32_t offset = access.addr & 0xFFFF;
      if ((access.addr >> 16) == AOH_REGION_LO && offset >= AOH_LO_VT_STATUS &&
          offset < AOH_LO_VT_STATUS + 4u * shape_.vts() && (access.data & 3) < 3)
        ++states_[access.data & 3];
      return;
    }
    ++errors_;
    if (first_error_.empty()) {
      char text[64];
      std::snprintf(text, sizeof text, "read 0x%05x answered %d", access.addr, access.resp);
      first_error_ = text;
    }
  });
}

void VtAgent::write(uint32_t addr, uint32_t data) {
  axi_.write(addr, data, [this](const AxiAccess& access) {
    if (access.resp == 0 || access.resp == kDroppedByReset) return;
    ++errors_;
    if (first_error_.empty()) first_error_ = "write answered " + std::to_string(access.resp);
  });
}

void VtAgent::configure() {
  if (!enabled()) return;
  const uint32_t port = config_.mode == LineMode::x1_768 ? 0 : static_cast<uint32_t>(config_.lo_port);
  write(kLo + AOH_LO_CFG, AOH_LO_CFG_ENABLE | port << AOH_LO_CFG_PORT_SHIFT | static_cast<uint32_t>(config_.lo_sts48));

  // Build the same lane on the transmit side from the add slots
  if (config_.lo_alarm) {
    const uint32_t txoh = AOH_REGION_BASE(AOH_REGION_TXOH);
    // A VC-4 takes the mode of its head
    for (int round = 0; round < (shape_.tu12 ? 16 : kRounds); ++round) {
      const uint32_t slot = static_cast<uint32_t>(lo_slot(config_, round));
      write(txoh + AOH_TXOH_SLOT_CFG + 4u * slot,
            AOH_TXOH_MODE_ADD << AOH_TXOH_SLOT_MODE_SHIFT | 522u << AOH_TXOH_SLOT_POINTER_SHIFT);
    }
    write(AOH_REGION_BASE(AOH_REGION_LO_TX) + AOH_LO_TX_CFG,
          AOH_LO_CFG_ENABLE | port << AOH_LO_CFG_PORT_SHIFT | static_cast<uint32_t>(config_.lo_sts48));
  }
  std::printf("low-order lane %d enabled (port %d, STS-48 %d, %s)%s\n", config_.lo_lane(), config_.lo_port,
              config_.lo_sts48, shape_.tu12 ? "TU-12" : "VT1.5", config_.lo_alarm ? " on both sides" : "");
}

// Register kinds of "vt VT KIND VALUE": the expected label of a VT
void VtAgent::event(const ScenarioEvent& event) {
  if (!enabled() || event.action != "vt" || event.args.size() < 3) return;
  const int vt = std::stoi(event.args[0]);
  if (event.args[1] == "exp_label") {
    write(kLo + AOH_LO_VT(AOH_LO_VT_CFG, vt), static_cast<uint32_t>(std::stoul(event.args[2], nullptr, 0)) & 7);
    std::printf("VT %d: expected label %s\n", vt, event.args[2].c_str());
  }
}

void VtAgent::poll(uint64_t) {
  if (!enabled()) return;
  read(kLo + AOH_LO_STATUS);
  for (int vt : watched_) {
    read(kLo + AOH_LO_VT(AOH_LO_VT_STATUS, vt));
    read(kLo + AOH_LO_VT(AOH_LO_VT_POINTER, vt));
    read(kLo + AOH_LO_VT(AOH_LO_VT_PJE, vt));
    read(kLo + AOH_LO_SLOT_MF(vt / shape_.per_slot()));
    if (!config_.lo_alarm) continue;
    read(kAlarm + AOH_LO_VT(AOH_ALARM_VT_STATE, vt));
    read(kBermon + AOH_LO_VT(AOH_BERMON_VT_EBC, vt));
  }
}

void VtAgent::final_reads() {
  if (!enabled()) return;
  read(kLo + AOH_LO_STATUS);
  for (int vt = 0; vt < shape_.vts(); ++vt) {
    read(kLo + AOH_LO_VT(AOH_LO_VT_STATUS, vt));
    read(kLo + AOH_LO_VT(AOH_LO_VT_POINTER, vt));
    if (watched_.count(vt) || vt % 7 == 0) {
      read(kLo + AOH_LO_VT(AOH_LO_VT_PJE, vt));
      if (config_.lo_alarm) read(kAlarm + AOH_LO_VT(AOH_ALARM_VT_STATE, vt));
    }
  }
  for (int round = 0; round < kRounds; ++round) read(kLo + AOH_LO_SLOT_MF(round));
}

void VtAgent::print_summary() const {
  if (!enabled()) return;
  std::printf("low-order registers: %" PRIu64 " reads, %" PRIu64 " error responses%s%s; LO_STATUS 0x%03x; VT_STATUS "
              "read NORM %d, AIS %d, LOP %d\n",
              reads_, errors_, first_error_.empty() ? "" : ", first: ", first_error_.c_str(), status_, states_[0],
              states_[1], states_[2]);
}

}  // namespace aoh
