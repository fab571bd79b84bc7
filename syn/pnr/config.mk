# Layout of one unit

PNR_HOME  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(PNR_HOME)/../..)

# Unit and netlist
UNIT ?= csr
export PLATFORM            = asap7
export DESIGN_NAME         = aoh_$(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES ?= $(REPO_HOME)/build/synth/$(UNIT)/netlist.v
export SDC_FILE            = $(PNR_HOME)/unit.sdc

# Corners. The slow one drives the steps, and both are timed.
export CORNERS      = WC BC
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Clocks and port budgets in ps, a quarter of the period unless shared below
export PNR_CLOCK_PERIOD = 3215
export PNR_INPUT_MAX    = 804
export PNR_INPUT_MIN    = 20
export PNR_OUTPUT_MAX   = 804
export PNR_OUTPUT_MIN   = 0

# Shared budgets, a port pattern and the fraction of the period that becomes
# its maximum delay. A register-to-register path with logic on both sides of
# a unit boundary is timed by neither layout when both ports keep a quarter,
# because each unit may then spend three quarters of the period. The two
# maximum delays of such a pair must add up to the period. Both ports get
# half of it (1/2), or the port whose own side needs less than a quarter
# less 100 ps gets three quarters (3/4) and the other keeps the quarter.
# A port whose other side is a flop, with at most one gate before it, keeps
# the quarter. The depths were measured on the synthesized units at the slow
# corner with ideal clocks.
#
# Pairs at half the period: the consequent actions (ca.ca, ca.rdi_l,
# ca.rx_lost) into txoh and ptrgen, the line REI take (ca.rei_l_take) back
# into alarm and the VT actions (vt_ca.ca) into lo. Each has a side deeper
# than a quarter less 100 ps, or a path through the unit from another port
# (cfg_tx.ctype and rx_busy_tx in alarm, vt_ca.ca to add.data in lo) that
# three quarters would leave without time. The J1 marks of es (rd.j1) into
# ptrgen are at half as well, because the read select of their RAM bank left
# only 9 ps of a quarter by the synthesis estimate.
# Pairs at three quarters on the light side: the transmit region requests of
# csr, the trace read data into csr, the add bytes of lo into txoh and the
# drop AIS of lo into alarm.
SHARED_alarm  = ca.ca* 1/2 ca.rdi_l* 1/2 ca.rx_lost* 1/2 vt_ca.ca* 1/2 ca.rei_l_take* 1/2 \
                lo_drop.ais* 3/4
SHARED_txoh   = ca.ca* 1/2 ca.rdi_l* 1/2 ca.rx_lost* 1/2 ca.rei_l_take* 1/2 lo.data* 3/4 lo.own* 3/4
SHARED_ptrgen = ca.ca* 1/2 ca.rx_lost* 1/2 es.j1* 1/2
SHARED_lo     = vt_ca.ca* 1/2
SHARED_csr    = reg_alarm.req 3/4 reg_es.req 3/4 reg_ptrgen.req 3/4 reg_txoh.req 3/4 \
                reg_txoh_trace.req 3/4 reg_xc.req 3/4 reg_lo_tx.req 3/4 reg_txoh_trace.rdata* 3/4
SHARED_es     = rd.j1* 1/2
export PNR_SHARED_BUDGETS = $(SHARED_$(UNIT))

# Floorplan, with a unit's own utilization or density where it has one
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(UNIT)),45)
export PLACE_DENSITY    ?= $(or $(DENSITY_$(UNIT)),0.60)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Per-corner slack, worst paths and unrouted nets after extraction
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl

# Units with one clock name it and its port, and time every port on it.
# The RAM macros of a unit are listed by name.
CLOCKS_rxfrm  = rx_clk clk
CLOCKS_rxline = rx_clk clk
CLOCKS_hoptr  = rx_clk clk
MACROS_hoptr  = fakeregfile_64x64
CLOCKS_hopoh  = rx_clk clk
MACROS_hopoh  = fakeregfile_64x64
CLOCKS_bermon = rx_clk clk
MACROS_bermon = fakeregfile_64x64
ASYNC_bermon  = pm_strobe
# The 252 and 148 register files have all their pins on one narrow edge and
# need open channels beside it, as in the elastic stores
UTILIZATION_hopoh  = 30
UTILIZATION_bermon = 30
CLOCKS_ptrgen = tx_clk clk
CLOCKS_txoh   = tx_clk clk
MACROS_txoh   = fakeram7_256x32 fakeregfile_64x64
PLACEMENT_txoh = $(PNR_HOME)/macro_columns.tcl
ARRANGE_txoh   = grid
# Lanes 0 to 7 of the consequent actions and slot types enter on the top
# edge and lanes 8 to 15 on the bottom, one stretch a lane, so that each lane
# is fed from above or below its own part of the die
PINS_txoh      = $(PNR_HOME)/pin_sides.tcl
SIDES_txoh     = ca.ca* top+bottom cfg.ctype* top+bottom
CLOCKS_xc     = tx_clk clk
MACROS_xc     = fakeram7_256x32
# The 192 RAM macros stand in rows of column pairs with open channels between
# them, on a die about 500 um wide
UTILIZATION_xc = 40
PLACEMENT_xc   = $(PNR_HOME)/macro_columns.tcl
ARRANGE_xc     = grid
# Spread the 1,536 selector inputs over the top and bottom edges and the 768
# slot types over the left edge, one stretch a lane
PINS_xc        = $(PNR_HOME)/pin_sides.tcl
SIDES_xc       = ca.sel_sf* top ca.sel_sd* bottom cfg.ctype* left
# Spread the cells over the channels
DENSITY_xc     = 0.50

# Elastic stores
CLOCKS_es     = rx_clk rx_clk tx_clk tx_clk
MACROS_es     = fakeregfile_64x64
# At 45% the macro placer narrowed the gaps between the 96 macros to 0.27 um,
# and detailed routing could not reach their pins without spacing faults
UTILIZATION_es = 30
# The macros are placed by script instead, in pairs of columns with a 14 um
# channel beside every pin edge
PLACEMENT_es  = $(PNR_HOME)/macro_columns.tcl
IN_RX_es      = rx_xrst_n in.*
IN_TX_es      = tx_rst_n tx_xrst_n cfg_tx.* regs.req regs.we regs.addr* regs.wdata* \
                rd.round* rd.read* rd.poll* rd.quiet* rd.center* rd.adjust* rd.delta*
OUT_TX_es     = regs.ack regs.err regs.rdata* rd.data* rd.j1* rd.fill* rd.slip*

# Registers and register bridge
CSR_RX_REGIONS = reg_rxfrm reg_rxline reg_hoptr reg_hopoh reg_hopoh_exp reg_hopoh_acc reg_bermon reg_lo
CSR_TX_REGIONS = reg_alarm reg_es reg_ptrgen reg_txoh reg_txoh_trace reg_xc reg_lo_tx
CLOCKS_csr     = rx_clk rx_clk tx_clk tx_clk
IN_RX_csr      = rx_rst_n rx_xrst_n rx_frame_start* \
                 $(foreach region,$(CSR_RX_REGIONS),$(region).ack $(region).err $(region).rdata*)
OUT_RX_csr     = cfg_rx.* $(foreach region,$(CSR_RX_REGIONS),$(region).req $(region).we $(region).addr* $(region).wdata*)
IN_TX_csr      = tx_rst_n tx_xrst_n rx_busy_tx tx_frame_start pm_strobe \
                 s_axi_awaddr* s_axi_awprot* s_axi_awvalid s_axi_wdata* s_axi_wstrb* s_axi_wvalid \
                 s_axi_bready s_axi_araddr* s_axi_arprot* s_axi_arvalid s_axi_rready \
                 $(foreach region,$(CSR_TX_REGIONS),$(region).ack $(region).err $(region).rdata*)
OUT_TX_csr     = cfg_tx.* s_axi_awready s_axi_wready s_axi_bresp* s_axi_bvalid s_axi_arready \
                 s_axi_rdata* s_axi_rresp* s_axi_rvalid \
                 $(foreach region,$(CSR_TX_REGIONS),$(region).req $(region).we $(region).addr* $(region).wdata*)
BOTH_csr       = line_mode
# The die of 45% is too small for the 2,964 pins at every second track
UTILIZATION_csr = 30
ASYNC_csr      = pm_strobe

# Consequent actions, status channel and interrupts
CLOCKS_alarm  = rx_clk rx_clk tx_clk tx_clk
MACROS_alarm  = fakeregfile_64x64
IN_RX_alarm   = rx_rst_n rx_xrst_n cfg_rx.* line_st.* ptr_evt.* poh_evt.* sfsd.* rx.* lo_drop.* vt_evt.*
OUT_RX_alarm  = drop_*
IN_TX_alarm   = tx_rst_n tx_xrst_n rx_busy_tx cfg_tx.* regs.req regs.we regs.addr* regs.wdata* tx_tt.* \
                ca.rei_p_take* ca.rei_p_round* ca.rei_l_take* vt_ca.req vt_ca.vt* vt_ca.take
OUT_TX_alarm  = regs.ack regs.err regs.rdata* ca.ca* ca.rdi_l* ca.rx_lost* ca.pass* ca.rei_p_count* \
                ca.rei_l_count* ca.sel_sf* ca.sel_sd* vt_ca.ca* vt_ca.rei irq

# Low-order processor
CLOCKS_lo     = rx_clk rx_clk tx_clk tx_clk
MACROS_lo     = fakeregfile_64x64
# The 840 macros are placed by script in pairs of columns with a 14 um
# channel beside every pin edge. At 40% and without streets global routing
# stalled at about 11,000 tracks of overflow, because only M6 crosses the
# macro block. A street of 30 um crosses the columns after every 7 macros
# (three in a column of 25 on this die), the die is made larger, and global
# routing takes 35% of the tracks off instead of 50%.
UTILIZATION_lo  = 30
PLACEMENT_lo    = $(PNR_HOME)/macro_columns.tcl
STREET_EVERY_lo = 7
STREET_lo       = 30
LAYER_ADJUST_lo = 0.35
IN_RX_lo      = rx_rst_n cfg_rx.* regs.req regs.we regs.addr* regs.wdata* in.* h4.*
OUT_RX_lo     = regs.ack regs.err regs.rdata* drop.* vt_evt.*
IN_TX_lo      = tx_rst_n cfg_tx.* regs_tx.req regs_tx.we regs_tx.addr* regs_tx.wdata* add.pre_tag* \
                add.pre_spe* add.pre_j1* add.add_data* vt_ca.ca* vt_ca.rei
OUT_TX_lo     = regs_tx.ack regs_tx.err regs_tx.rdata* add.req_own* add.req_spe* add.req_v5* add.own* \
                add.data* vt_ca.req vt_ca.vt* vt_ca.take

# Settings of the unit chosen, for the constraints
export PNR_CLOCKS       = $(CLOCKS_$(UNIT))
export PNR_INPUTS_rx_clk  = $(IN_RX_$(UNIT))
export PNR_OUTPUTS_rx_clk = $(OUT_RX_$(UNIT))
export PNR_INPUTS_tx_clk  = $(IN_TX_$(UNIT))
export PNR_OUTPUTS_tx_clk = $(OUT_TX_$(UNIT))
export PNR_BOTH_CLOCK_INPUTS = $(BOTH_$(UNIT))
export PNR_ASYNC_INPUTS = $(ASYNC_$(UNIT))
export IO_CONSTRAINTS = $(PINS_$(UNIT))
export PIN_SIDES      = $(SIDES_$(UNIT))

# Macros placed in channelled columns by script (macro_columns.tcl), packed
# from the left of the core or spread over it in a grid
export MACRO_PLACEMENT_TCL = $(PLACEMENT_$(UNIT))
export MACRO_ARRANGE       = $(or $(ARRANGE_$(UNIT)),pack)
export MACRO_CHANNEL       = $(or $(CHANNEL_$(UNIT)),14)
export MACRO_STREET_EVERY  = $(or $(STREET_EVERY_$(UNIT)),0)
export MACRO_STREET        = $(or $(STREET_$(UNIT)),0)
ifneq ($(LAYER_ADJUST_$(UNIT)),)
export ROUTING_LAYER_ADJUSTMENT = $(LAYER_ADJUST_$(UNIT))
endif

ifneq ($(MACROS_$(UNIT)),)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS_$(UNIT)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS_$(UNIT)),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif

ifeq ($(PNR_CLOCKS),)
$(error no layout settings for unit $(UNIT))
endif
