// Register programming and polling

#include "registers.h"

#include <cinttypes>
#include <cstdio>

#include "aoh_regs.h"

namespace aoh {

void RegisterAgent::check(const AxiAccess& access) {
  if (access.resp == 0 || access.resp == kDroppedByReset) return;
  ++errors;
  if (!first_error.empty()) return;
  char text[96];
  std::snprintf(text, sizeof text, "%s 0x%05x answered %d", access.write ? "write" : "read", access.addr, access.resp);
  first_error = text;
}

void RegisterAgent::read(uint32_t addr, std::function<void(uint32_t)> done) {
  axi_.read(addr, [this, done](const AxiAccess& access) {
    check(access);
    if (access.resp == 0 && done) done(access.data);
  });
}

void RegisterAgent::write(uint32_t addr, uint32_t data) {
  axi_.write(addr, data, [this](const AxiAccess& access) { check(access); });
}

// With changes_only, registers whose reset value already gives the run's setting are not
// written, so that a configuration after a reset restarts no port
void RegisterAgent::configure(bool changes_only) {
  const uint32_t csr = AOH_REGION_BASE(AOH_REGION_CSR);
  read(csr + AOH_CSR_ID, [this](uint32_t value) {
    id_ok = value == AOH_CSR_ID_VALUE;
    if (!id_ok) std::printf("registers: ID reads 0x%08x, expected 0x%08x\n", value, AOH_CSR_ID_VALUE);
  });

  // Write standards and the map under HOLD so that every port takes them together
  write(csr + AOH_CSR_CFG_CTRL, AOH_CSR_CFG_CTRL_HOLD);
  for (int port = 0; port < config_.ports(); ++port) {
    uint32_t value = config_.standard[port] == Std::sdh ? AOH_CSR_PORT_CFG_STD_SDH : 0;
    const uint32_t vote = config_.vote[port] == Vote::majority ? AOH_CSR_VOTE_MAJORITY : AOH_CSR_VOTE_8OF10;
    value |= vote << AOH_CSR_PORT_CFG_VOTE_SHIFT;
    const Vote standard_vote = config_.standard[port] == Std::sdh ? Vote::majority : Vote::eight_of_ten;
    if (changes_only && config_.standard[port] == Std::sonet && config_.vote[port] == standard_vote) continue;
    write(csr + AOH_CSR_PORT_CFG(port), value);
  }
  for (int entry = 0; entry < kMapEntries; ++entry) {
    if (config_.map[entry] != CType::sts1) write(csr + AOH_CSR_CONCAT(entry), static_cast<uint32_t>(config_.map[entry]));
  }
  write(csr + AOH_CSR_CFG_CTRL, 0);

  // Clear the events that reset left behind
  const uint32_t rxfrm = AOH_REGION_BASE(AOH_REGION_RXFRM);
  const uint32_t rxline = AOH_REGION_BASE(AOH_REGION_RXLINE);
  for (int port = 0; port < config_.ports(); ++port) {
    write(rxfrm + AOH_RXFRM_PORT(port) + AOH_RXFRM_EVENT, 0xFFFFFFFFu);
    write(rxline + AOH_RXLINE_PORT(port) + AOH_RXLINE_EVENT, 0xFFFFFFFFu);
  }

  // Select the 16-byte J1 format on the heads of SDH ports
  const uint32_t hopoh = AOH_REGION_BASE(AOH_REGION_HOPOH);
  for (int slot = 0; slot < kSlots; ++slot) {
    const int port = lane_port(slot % 16, config_.mode);
    if (port >= config_.ports() || config_.standard[port] != Std::sdh || head_slot(slot, config_) != slot) continue;
    write(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_SLOT_CFG, slot), 0x01 | AOH_HOPOH_CFG_TRACE_16);
  }
  read(csr + AOH_CSR_SCRATCH, [this](uint32_t) {
    configured = true;
    std::printf("registers: configuration written\n");
  });
}

// Read back every register whose reset value the register map gives, for the domains
// that were reset. Live status, events and counters are left to the model.
void RegisterAgent::reset_values(bool rx, bool tx, bool has_lo, bool has_xc) {
  struct Range {
    bool rx;
    uint32_t region;
    uint32_t offset;
    int count;
    uint32_t stride;
    uint32_t value;
    uint32_t mask;
  };
  const uint32_t all = 0xFFFFFFFFu;
  std::vector<Range> ranges = {
      {false, AOH_REGION_CSR, AOH_CSR_ID, 1, 4, AOH_CSR_ID_VALUE, all},
      {false, AOH_REGION_CSR, AOH_CSR_VERSION, 1, 4, AOH_CSR_VERSION_VALUE, all},
      {false, AOH_REGION_CSR, AOH_CSR_BUILD, 1, 4,
       (config_.mode == LineMode::x1_768 ? AOH_CSR_BUILD_LINE_MODE : 0u) | AOH_CSR_BUILD_HAS_BERMON |
           (has_lo ? AOH_CSR_BUILD_HAS_LO : 0u) | (has_xc ? AOH_CSR_BUILD_HAS_XC : 0u),
       AOH_CSR_BUILD_LINE_MODE | AOH_CSR_BUILD_HAS_LO | AOH_CSR_BUILD_HAS_BERMON | AOH_CSR_BUILD_HAS_XC},
      {false, AOH_REGION_CSR, AOH_CSR_SCRATCH, 1, 4, 0, all},
      {false, AOH_REGION_CSR, AOH_CSR_PM_SECONDS, 1, 4, 0, all},
      {false, AOH_REGION_CSR, AOH_CSR_CFG_CTRL, 1, 4, 0, all},
      {false, AOH_REGION_CSR, AOH_CSR_PORT_CFG(0), 4, 4, 0, all},
      {false, AOH_REGION_CSR, AOH_CSR_CONCAT(0), kMapEntries, 4, 0, all},
      {false, AOH_REGION_ALARM, AOH_ALARM_IRQ_CTRL, 1, 4, 0, all},
      {false, AOH_REGION_ALARM, AOH_ALARM_SLOT_MASK, 1, 4, 0, all},
      {false, AOH_REGION_ALARM, AOH_ALARM_PORT_MASK, 1, 4, 0, all},
      {false, AOH_REGION_ALARM, AOH_ALARM_CA_ENABLE, 1, 4, AOH_ALARM_CA_ENABLE_RESET, all},
      {false, AOH_REGION_PTRGEN, AOH_PTRGEN_INC_LEVEL, 1, 4, 5, all},
      {false, AOH_REGION_PTRGEN, AOH_PTRGEN_DEC_LEVEL, 1, 4, 11, all},
      {false, AOH_REGION_PTRGEN, AOH_PTRGEN_MIN_SPACING, 1, 4, 3, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_PORT_CTRL(0), 4, 0x40, 0, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_K1K2(0), 4, 0x40, 0, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_S1Z0(0), 4, 0x40, 0xCC00, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_USER(0), 4, 0x40, 0, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_DCC_IDLE(0), 4, 0x40, 0x7E7E, all},
      {false, AOH_REGION_TXOH, AOH_TXOH_SLOT_CFG, kSlots, 4, 0x020A0100, all},
      {false, AOH_REGION_TXOH_TRACE, 0, kSlots * 16, 4, 0, all},
      {true, AOH_REGION_HOPOH, AOH_HOPOH_SLOT_CFG, kSlots, 4, 0x001, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_STATUS, 2, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_CFG, 1, 4, 0x7, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_EXC_WINDOW, 1, 4, 8, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_EXC_SET, 1, 4, 16, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_EXC_CLEAR, 1, 4, 6, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_DEG_WINDOW, 1, 4, 8000, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_DEG_SET, 1, 4, 25, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_DEG_CLEAR, 1, 4, 8, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_DEGEB_BLOCKS, 1, 4, 2400, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_DEGEB_SECONDS, 1, 4, 7, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_CFG, 1, 4, 0x7, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_EXC_WINDOW, 1, 4, 8, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_EXC_SET, 1, 4, 3072, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_EXC_CLEAR, 1, 4, 1152, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_DEG_WINDOW, 1, 4, 8000, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_DEG_SET, 1, 4, 4800, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_DEG_CLEAR, 1, 4, 1536, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_DEGEB_BLOCKS, 1, 4, 2400, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_LINE_DEGEB_SECONDS, 1, 4, 7, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_TCA_PATH_N_EBC, 6, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_TCA_LINE_B1_EBC, 5, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_N_EBC, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_F_EBC, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_N_DS, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_F_DS, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_PJC_POS, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_PJC_NEG, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_STATE, kSlots, 4, 0, all},
      {true, AOH_REGION_BERMON, AOH_BERMON_PATH_TCA, kSlots, 4, 0, all},
  };
  for (int port = 0; port < kPorts; ++port) {
    ranges.push_back({true, AOH_REGION_RXFRM, AOH_RXFRM_PORT(port) + AOH_RXFRM_CFG, 1, 4, 0, all});
    ranges.push_back({true, AOH_REGION_RXFRM, AOH_RXFRM_PORT(port) + AOH_RXFRM_J0_EXP(0), 4, 4, 0, all});
    ranges.push_back({true, AOH_REGION_RXLINE, AOH_RXLINE_PORT(port) + AOH_RXLINE_CFG, 1, 4, 0, all});
    ranges.push_back({false, AOH_REGION_TXOH, AOH_TXOH_J0(port, 0), 4, 4, 0, all});
    ranges.push_back({true, AOH_REGION_BERMON, AOH_BERMON_PORT(port), 7, 4, 0, all});
  }
  if (has_xc) {
    for (uint32_t offset : {AOH_XC_CTRL, AOH_XC_HOLD_OFF, AOH_XC_WTR, AOH_XC_SWAP, AOH_XC_SWAP_COUNT, AOH_XC_COPY})
      ranges.push_back({false, AOH_REGION_XC, offset, 1, 4, 0, all});
  }
  if (has_lo) {
    ranges.push_back({false, AOH_REGION_ALARM, AOH_ALARM_VT_MASK, 1, 4, 0, all});
    ranges.push_back({true, AOH_REGION_BERMON, AOH_BERMON_VT_CFG, 1, 4, 0x3, all});
    ranges.push_back({true, AOH_REGION_LO, AOH_LO_CFG, 1, 4, 0, all});
    ranges.push_back({true, AOH_REGION_LO, AOH_LO_CA_ENABLE, 1, 4, 0x1, all});
    ranges.push_back({true, AOH_REGION_LO, AOH_LO_J2_SELECT, 1, 4, 0, all});
    ranges.push_back({true, AOH_REGION_LO, AOH_LO_VT_CFG, 1344, 4, 0x001, all});
    ranges.push_back({false, AOH_REGION_LO_TX, AOH_LO_TX_CFG, 1, 4, 0, all});
    ranges.push_back({false, AOH_REGION_LO_TX, AOH_LO_TX_J2_SEL, 1, 4, 0, all});
    ranges.push_back({false, AOH_REGION_LO_TX, AOH_LO_TX_VT_CFG, 1344, 4, 0x100, all});
  }

  std::printf("registers: reading the reset values of the%s%s registers\n", rx ? " receive" : "", tx ? " transmit" : "");
  for (const Range& range : ranges) {
    if (range.rx ? !rx : !tx) continue;
    for (int k = 0; k < range.count; ++k) {
      const uint32_t addr = AOH_REGION_BASE(range.region) + range.offset + range.stride * static_cast<uint32_t>(k);
      axi_.read(addr, [this, range](const AxiAccess& access) {
        ++reset_reads;
        if (access.resp == 0 && (access.data & range.mask) == range.value) return;
        ++reset_wrong;
        if (!first_reset_error.empty()) return;
        char text[128];
        std::snprintf(text, sizeof text, "0x%05x reads 0x%08x response %d after reset, specified 0x%08x", access.addr,
                      access.data, access.resp, range.value);
        first_reset_error = text;
      });
    }
  }

  // Both banks of the cross-connect map start with every output on its own input
  if (has_xc && tx) {
    for (uint32_t table : {AOH_XC_MAP_STANDBY, AOH_XC_MAP_ACTIVE}) {
      for (int slot = 0; slot < kSlots; ++slot) {
        const uint32_t want = AOH_XC_MAP(slot, slot, AOH_XC_MODE_WORKING);
        axi_.read(AOH_REGION_BASE(AOH_REGION_XC) + AOH_XC_SLOT(table, slot), [this, want](const AxiAccess& access) {
          ++reset_reads;
          if (access.resp == 0 && access.data == want) return;
          ++reset_wrong;
          if (!first_reset_error.empty()) return;
          char text[128];
          std::snprintf(text, sizeof text, "0x%05x reads 0x%08x response %d after reset, specified 0x%08x",
                        access.addr, access.data, access.resp, want);
          first_reset_error = text;
        });
      }
    }
  }
}

void RegisterAgent::poll() {
  ++polls;
  const uint32_t rxfrm = AOH_REGION_BASE(AOH_REGION_RXFRM);
  const uint32_t rxline = AOH_REGION_BASE(AOH_REGION_RXLINE);
  const uint32_t alarm = AOH_REGION_BASE(AOH_REGION_ALARM);
  for (int port = 0; port < config_.ports(); ++port) {
    PortTotals& totals = ports_[port];
    read(rxfrm + AOH_RXFRM_PORT(port) + AOH_RXFRM_STATUS, [&totals](uint32_t value) { totals.rxfrm_status = value; });
    read(rxfrm + AOH_RXFRM_PORT(port) + AOH_RXFRM_EVENT, [this, &totals, rxfrm, port](uint32_t value) {
      if (value & AOH_RXFRM_EVENT_OOF) ++totals.oof_events;
      if (value & AOH_RXFRM_EVENT_LOF) ++totals.lof_events;
      if (value) write(rxfrm + AOH_RXFRM_PORT(port) + AOH_RXFRM_EVENT, value);
    });
    read(rxfrm + AOH_RXFRM_PORT(port) + AOH_RXFRM_B1_COUNT, [&totals](uint32_t value) { totals.b1 += value; });
    read(rxline + AOH_RXLINE_PORT(port) + AOH_RXLINE_STATUS, [&totals](uint32_t value) { totals.rxline_status = value; });
    read(rxline + AOH_RXLINE_PORT(port) + AOH_RXLINE_B2_COUNT, [&totals](uint32_t value) { totals.b2 += value; });
    read(rxline + AOH_RXLINE_PORT(port) + AOH_RXLINE_REI_COUNT, [&totals](uint32_t value) { totals.rei_l += value; });
    read(alarm + AOH_ALARM_PORT_STATE(port), [&totals](uint32_t value) { totals.alarm_state = value; });
  }
  const uint32_t es = AOH_REGION_BASE(AOH_REGION_ES);
  read(es + AOH_ES_SLIP_COUNT, [this](uint32_t value) { slips += value; });
  read(es + AOH_ES_REALIGN_COUNT, [this](uint32_t value) { realigns += value; });
}

void RegisterAgent::final_reads() {
  poll();
  const uint32_t hoptr = AOH_REGION_BASE(AOH_REGION_HOPTR);
  const uint32_t hopoh = AOH_REGION_BASE(AOH_REGION_HOPOH);
  for (int slot = 0; slot < kSlots; ++slot) {
    const int port = lane_port(slot % 16, config_.mode);
    if (port >= config_.ports()) continue;
    PortTotals& totals = ports_[port];
    read(hoptr + AOH_HOPTR_STATUS + 4u * slot, [&totals](uint32_t value) {
      const uint32_t state = (value & AOH_HOPTR_STATUS_STATE_MASK) >> AOH_HOPTR_STATUS_STATE_SHIFT;
      if (state == AOH_HOPTR_STATE_LOP) ++totals.lop_slots;
      if (state == AOH_HOPTR_STATE_AIS) ++totals.ais_slots;
    });
    read(hoptr + AOH_HOPTR_PJE_INC + 4u * slot, [&totals](uint32_t value) { totals.pje_inc += value; });
    read(hoptr + AOH_HOPTR_PJE_DEC + 4u * slot, [&totals](uint32_t value) { totals.pje_dec += value; });
    if (head_slot(slot, config_) != slot) continue;
    ++path_count_heads;
    read(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_B3_COUNT, slot), [this, &totals](uint32_t value) {
      totals.b3 += value;
      ++path_count_reads;
    });
    read(hopoh + AOH_HOPOH_SLOT(AOH_HOPOH_REI_COUNT, slot), [&totals](uint32_t value) { totals.rei_p += value; });
  }
  const uint32_t csr = AOH_REGION_BASE(AOH_REGION_CSR);
  read(csr + AOH_CSR_PM_SECONDS, [](uint32_t value) { std::printf("registers: PM_SECONDS reads %u at the end\n", value); });
  read(csr + AOH_CSR_SCRATCH, [this](uint32_t) { final_done = true; });
}

void RegisterAgent::print_progress() const {
  for (int port = 0; port < config_.ports(); ++port) {
    const PortTotals& t = ports_[port];
    std::printf("    port %d: %s%s%s%s%s%s B1 %" PRIu64 " B2 %" PRIu64 " REI-L %" PRIu64 "\n", port,
                t.rxfrm_status & AOH_RXFRM_STATUS_LOS ? "LOS " : "", t.rxfrm_status & AOH_RXFRM_STATUS_OOF ? "OOF " : "",
                t.rxfrm_status & AOH_RXFRM_STATUS_LOF ? "LOF " : "",
                t.rxline_status & AOH_RXLINE_STATUS_AIS_L ? "AIS-L " : "",
                t.rxline_status & AOH_RXLINE_STATUS_RDI_L ? "RDI-L " : "",
                (t.rxfrm_status & 7) == 0 && (t.rxline_status & 3) == 0 ? "ok " : "", t.b1, t.b2, t.rei_l);
  }
}

void RegisterAgent::print_summary() const {
  std::printf("registers: %" PRIu64 " polls, %" PRIu64 " error responses%s%s\n", polls, errors,
              first_error.empty() ? "" : ", first: ", first_error.c_str());
  for (int port = 0; port < config_.ports(); ++port) {
    const PortTotals& t = ports_[port];
    std::printf("port %d PM: B1 %" PRIu64 ", B2 %" PRIu64 ", REI-L %" PRIu64 ", B3 %" PRIu64 ", REI-P %" PRIu64
                ", PJE +%" PRIu64 " -%" PRIu64 "; OOF events %" PRIu64 ", LOF events %" PRIu64 "; at end %" PRIu64
                " LOP and %" PRIu64 " AIS-P slots\n",
                port, t.b1, t.b2, t.rei_l, t.b3, t.rei_p, t.pje_inc, t.pje_dec, t.oof_events, t.lof_events, t.lop_slots,
                t.ais_slots);
  }
  std::printf("elastic stores: %" PRIu64 " slips, %" PRIu64 " realignments\n", slips, realigns);
}

}  // namespace aoh
