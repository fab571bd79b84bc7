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
const uint32_t kLoTx = AOH_REGION_BASE(AOH_REGION_LO_TX);

// Per-VT entries written by the table check, every defined field used
uint32_t rx_entry(int vt) {
  return static_cast<uint32_t>((vt * 5 + 2) & 7) | static_cast<uint32_t>((vt * 29 + 3) & 0xFF) << 8 |
         static_cast<uint32_t>(vt & 1) << 16;
}

uint32_t tx_entry(int vt) {
  return static_cast<uint32_t>(vt % 104) | static_cast<uint32_t>((vt * 3 + 1) & 7) << 8 |
         static_cast<uint32_t>((vt >> 1) & 1) << 11 | static_cast<uint32_t>((vt * 17 + 5) & 0xFF) << 12 |
         static_cast<uint32_t>(vt % 3) << 20;
}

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

void VtAgent::check_tables() {
  tables_started_ = true;
  table_vts_ = {0, 1, 27, 28, 1343, static_cast<int>(2 + (config_.seed * 0x9E3779B97F4A7C15ull >> 33) % 1341)};
  std::printf("VT tables: waiting for the clearing sweeps, then VTs");
  for (int vt : table_vts_) std::printf(" %d", vt);
  std::printf("\n");

  // Read BUILD first, which also tells the model that regions 9 and 15 exist
  axi_.read(AOH_REGION_BASE(AOH_REGION_CSR) + AOH_CSR_BUILD, [this](const AxiAccess& access) {
    if (access.resp != 0 || !(access.data & AOH_CSR_BUILD_HAS_LO)) {
      tables_error_ = "BUILD does not show the low-order unit";
      return;
    }
    wait_for_sweeps();
  });
}

// Poll LO_STATUS and TX_STATUS until neither shows CLEARING
void VtAgent::wait_for_sweeps() {
  axi_.read(kLo + AOH_LO_STATUS, [this](const AxiAccess& rx) {
    axi_.read(kLoTx + AOH_LO_TX_STATUS, [this, rx](const AxiAccess& tx) {
      const bool clearing = (rx.data | tx.data) & AOH_LO_ST_CLEARING;
      if (rx.resp == 3 || tx.resp == 3) {
        tables_error_ = "LO_STATUS or TX_STATUS answered DECERR";
        return;
      }
      if (rx.resp != 0 || tx.resp != 0 || clearing) {
        wait_for_sweeps();
        return;
      }
      std::printf("VT tables: LO_STATUS 0x%03x and TX_STATUS 0x%03x, sweeps done at tx cycle %" PRIu64 "\n", rx.data,
                  tx.data, tx.done);
      table_reads("after the sweeps", false);
      for (int vt : table_vts_) {
        write(kLo + AOH_LO_VT(AOH_LO_VT_CFG, vt), rx_entry(vt));
        write(kLoTx + AOH_LO_VT(AOH_LO_TX_VT_CFG, vt), tx_entry(vt));
      }
      table_reads("after the writes", true);
      axi_.read(kLo + AOH_LO_STATUS, [this](const AxiAccess&) {
        tables_done_ = true;
        std::printf("VT tables: %" PRIu64 " reads, %" PRIu64 " wrong%s%s\n", table_reads_, table_wrong_,
                    tables_error_.empty() ? "" : ", first: ", tables_error_.c_str());
      });
    });
  });
}

void VtAgent::table_reads(const char* when, bool written) {
  for (int vt : table_vts_) {
    expect(kLo + AOH_LO_VT(AOH_LO_VT_CFG, vt), written ? rx_entry(vt) : 0x001u, when);
    expect(kLoTx + AOH_LO_VT(AOH_LO_TX_VT_CFG, vt), written ? tx_entry(vt) : 0x100u, when);
  }
}

void VtAgent::expect(uint32_t addr, uint32_t want, const char* when) {
  axi_.read(addr, [this, want, when](const AxiAccess& access) {
    ++table_reads_;
    if (access.resp == 0 && access.data == want) return;
    ++table_wrong_;
    char text[160];
    std::snprintf(text, sizeof text, "0x%05x reads 0x%08x response %d %s, expected 0x%08x", access.addr, access.data,
                  access.resp, when, want);
    if (table_wrong_ <= 8) std::printf("VT tables: %s\n", text);
    if (tables_error_.empty()) tables_error_ = text;
  });
}

void VtAgent::print_summary() const {
  if (!enabled()) return;
  std::printf("low-order registers: %" PRIu64 " reads, %" PRIu64 " error responses%s%s; LO_STATUS 0x%03x; VT_STATUS "
              "read NORM %d, AIS %d, LOP %d\n",
              reads_, errors_, first_error_.empty() ? "" : ", first: ", first_error_.c_str(), status_, states_[0],
              states_[1], states_[2]);
}

}  // namespace aoh
