# Tool commands of the flow

# Unit testbenches run in the simulator; {flist} {top} {seed} {args} are filled in per test.
# One build thread saves about a fifth of the CPU time of a short test, and the
# cache under build/ of the working folder keeps the compiled testbench for the
# next test of the same unit. The cache holds one entry per testbench and is
# checked against the sources, so a mutant copy builds anew in its own folder.
SIM_UNIT_CMD ?= poppy sim --threads 1 --build-threads 1 --cache build/sim_cache --stop-after-errors 20 -f {flist} --top {top} --seed {seed} -initreg random:{seed} {args}

# Compile a unit testbench only, to tell a build error from a test failure
SIM_UNIT_BUILD_CMD ?= poppy sim --lint-only -f {flist} --top {top}

# Synthesis lint of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CMD ?= gatesyn lint --rules chip --no-latches --check-all --top aoh_top

# Tools that CI needs on the machine
TOOLS_USED = poppy gatesyn

tool-versions:
	@poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis and timing of every unit at the slow corner (make synth)
SYNTH_CMD ?= python3 tools/synth.py --jobs 3 --threads 2

# Synthesis of every unit and of the whole block as one design (make synth-block)
SYNTH_BLOCK_CMD ?= python3 tools/synth.py --jobs 2 --threads 2 --whole-top --timeout 3600

# Layout of each unit in the stock ASAP7 flow, and the table of its figures
# (make pnr). UNITS selects the units and NUM_CORES the threads of each run.
PNR_CMD ?= $(MAKE) --no-print-directory -f tools/pnr.mk pnr

# Equivalence of each routed unit netlist with its RTL (make equiv)
EQUIV_CMD ?= $(MAKE) --no-print-directory -f tools/pnr.mk eqcheck

# Top-level harness with one unit netlist (make sim-netlist): Poppy's Verilator
# interface takes the Verilator options and the C++ harness. Verilator's own front
# end did not finish the xc netlist in 50 minutes, where Poppy built it in one.
NETLIST_VERILATE ?= poppy verilate

# Unit netlists from unknown flops, with the cell models' delays and checks
# off; {flist} and {top} are filled in per unit (make netlist-reset)
NETLIST_SIM_CMD ?= poppy sim -nospecify --threads 1 --build-threads 1 -f {flist} --top {top}
