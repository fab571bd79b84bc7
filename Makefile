# Alora-OHP build and test

BUILD ?= default
SEED  ?= 1
JOBS  ?= $(shell nproc)
SPEED_CPU ?= 0

.DEFAULT_GOAL := all

include tools/flow.mk

ifeq ($(BUILD),default)
FLIST := rtl/aoh.f
else ifeq ($(BUILD),macros)
FLIST := rtl/aoh.f
else
FLIST := rtl/aoh_$(BUILD).f
endif

# The macro build maps large arrays to the ASAP7 RAM macros and simulates their models
MACRO_ARGS  := +define+AOH_MACROS -f dv/macros/macros.f
MACRO_UNITS := bermon esgen hopoh hoptr lo txoh xc
BUILD_ARGS  := $(if $(filter macros,$(BUILD)),$(MACRO_ARGS))

BUILDS    := default nolo noxc
UNITS     := $(sort $(notdir $(patsubst %/tests.list,%,$(wildcard dv/tb/*/tests.list))))
OUT       := build/$(BUILD)
SIM_BIN   := $(OUT)/aoh_sim
CPP_SRC   := $(wildcard dv/harness/*.cpp dv/model/*.cpp)
CPP_HDR   := $(wildcard dv/harness/*.h dv/model/*.h include/*.h include/aoh/*.h)
RTL_SRC   := $(shell cat rtl/*.f rtl/*/*.f 2>/dev/null | grep -v '^-' | grep '\.sv')
CHK_FLIST := -f dv/checkers/checkers.f $(if $(filter noxc,$(BUILD)),,-f dv/checkers/checkers_xc.f) \
             $(if $(filter default,$(BUILD)),-f dv/checkers/checkers_lo.f)

VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt
VERILATOR_SIM  := verilator --cc --exe --build -O3 -j $(JOBS) --x-assign unique --x-initial unique \
                  --assert -Wno-fatal -Irtl --top-module aoh_top

# C++ compiler and optimization of the harness build: hot model code, once-only code,
# runtime library. The model runs as fast at -O1 as at -O2 and builds in half the time.
# clang++ builds with less CPU time than g++ and gives the same results, so it is
# taken where it is installed.
SIM_CXX        ?= $(if $(shell command -v clang++ 2>/dev/null),clang++,g++)
SIM_OPT_FAST   ?= -O1
SIM_OPT_SLOW   ?= -O0
SIM_OPT_GLOBAL ?= -O3
SIM_MAKEFLAGS  := -MAKEFLAGS CXX=$(SIM_CXX) -MAKEFLAGS OPT_FAST=$(SIM_OPT_FAST) \
                  -MAKEFLAGS OPT_SLOW=$(SIM_OPT_SLOW) -MAKEFLAGS OPT_GLOBAL=$(SIM_OPT_GLOBAL)
SIM_CFLAGS     := -CFLAGS "-std=c++17 -Wno-unknown-warning-option -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/model -I$(CURDIR)/include"

# Profile-guided build of the default harness, which runs nearly all of the top-level
# time of make test. An instrumented harness makes one short training run, and the fast
# model code and the harness are then compiled again with its profile, which gives 1.5 to
# 1.8 times the receive cycles per CPU second. The other builds run one short run each in
# CI, where the training would cost more than it saves.
SIM_PGO       ?= $(if $(filter default,$(BUILD)),yes,no)
SIM_PGO_ARGS  ?= --ports 4x192 --std sonet,sdh,sonet,sdh --ppm +100,-100 --frames 2 --ber 1e-3 --seed 11
LLVM_PROFDATA ?= llvm-profdata
SIM_PGO_MAKE  := $(MAKE) --no-print-directory -C $(OUT)/obj -f Vaoh_top.mk -j $(JOBS) CXX=$(SIM_CXX) LINK=$(SIM_CXX) \
                 OPT_SLOW=$(SIM_OPT_SLOW) OPT_GLOBAL=$(SIM_OPT_GLOBAL)
ifneq ($(findstring clang,$(SIM_CXX)),)
PGO_GEN := -fprofile-instr-generate
PGO_USE := -fprofile-instr-use=$(CURDIR)/$(OUT)/pgo.profdata -Wno-profile-instr-unprofiled -Wno-profile-instr-out-of-date
else
PGO_GEN := -fprofile-generate
PGO_USE := -fprofile-use -fprofile-partial-training -Wno-missing-profile
endif

# Builds run in one pool by make test, and the CI extras that join it
TEST_BUILDS  ?= $(BUILD)
TEST_STEPS   ?=
TEST_MUTANTS ?= no

# The per-landing lists; make regress adds the long tests of the regress lists
UNIT_LISTS ?= tests.list
TOP_LISTS  ?= dv/tests/top.list

# A mutant must elaborate in slang before its test runs. slang reads the whole design in
# about a second, where the Verilator lint of every build stays in make lint.
MUTANT_ARGS  := --unit-cmd '$(SIM_UNIT_CMD)' --build-cmd '$(SIM_UNIT_BUILD_CMD)' \
                --lint-cmd 'slang --quiet -f rtl/aoh.f --top aoh_top'

.PHONY: all lint lint-format test regress test-units test-units-macros test-top elab synth synth-block pnr equiv mutants mutants-draw sim speed coverage clean \
        netlist-reset sim-netlist sim-netlist-all

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for b in $(BUILDS); do \
	  f=rtl/aoh.f; [ $$b = default ] || f=rtl/aoh_$$b.f; \
	  echo "lint: $$b build, Verilator -Wall"; \
	  $(VERILATOR_LINT) -f $$f --top-module aoh_top; \
	  echo "lint: $$b build, slang"; \
	  slang --quiet -f $$f --top aoh_top; \
	done
	@echo "lint: all builds clean"
	@$(MAKE) --no-print-directory lint-format

# Check that every RTL file is formatted; a file that does not parse fails too
lint-format:
	@mkdir -p build; set -e; bad=0; for f in $(sort $(RTL_SRC)); do \
	  verible-verilog-format --verify $$f > /dev/null 2> build/format.err || bad=1; \
	  if [ -s build/format.err ]; then echo "lint: $$f is not formatted"; bad=1; fi; \
	done; \
	[ $$bad = 0 ] || exit 1; \
	echo "lint: all RTL files formatted"

# Build the top-level harness for one build; the default build is also build/aoh_sim
sim: $(SIM_BIN) $(if $(filter default,$(BUILD)),build/aoh_sim)

build/aoh_sim: build/default/aoh_sim
	ln -sfn default/aoh_sim $@

ifeq ($(SIM_PGO),yes)
$(SIM_BIN): $(FLIST) $(RTL_SRC) $(CPP_SRC) $(CPP_HDR) $(wildcard dv/checkers/*.sv)
	@rm -rf $(OUT)/obj $(OUT)/pgo* $(SIM_BIN); mkdir -p $(OUT)
	@echo "sim: building $(SIM_BIN) with a training profile"
	$(filter-out --build,$(VERILATOR_SIM)) $(BUILD_ARGS) -f $(FLIST) $(CHK_FLIST) $(CPP_SRC) $(SIM_CFLAGS) \
	  -Mdir $(OUT)/obj -o $(CURDIR)/$(SIM_BIN) > $(OUT)/build.log 2>&1 || (tail -40 $(OUT)/build.log; exit 1)

# Build the instrumented harness under another name, so that a failed training leaves no harness
	$(SIM_PGO_MAKE) OPT_FAST="$(SIM_OPT_FAST) $(PGO_GEN)" USER_LDFLAGS="$(PGO_GEN)" \
	  >> $(OUT)/build.log 2>&1 || (tail -40 $(OUT)/build.log; exit 1)
	mv $(SIM_BIN) $(OUT)/pgo_sim

# Train on a short run, whose verdict is ignored but which must reach its cycle count
	@echo "sim: training run $(SIM_PGO_ARGS)"
	LLVM_PROFILE_FILE=$(CURDIR)/$(OUT)/pgo.profraw $(OUT)/pgo_sim $(SIM_PGO_ARGS) > $(OUT)/pgo_train.log 2>&1 || true
	@grep -q '^cycles:' $(OUT)/pgo_train.log || (tail -20 $(OUT)/pgo_train.log; echo "sim: training run failed"; exit 1)
	$(if $(findstring clang,$(SIM_CXX)),$(LLVM_PROFDATA) merge -o $(OUT)/pgo.profdata $(OUT)/pgo.profraw)

# Compile the fast model code and the harness again, keeping the slow and runtime objects
	find $(OUT)/obj \( -name '*.o' ! -name '*Slow*' ! -name 'verilated*' \) -o -name '*.fast.gch' -o -name '*.a' | xargs rm -f
	$(SIM_PGO_MAKE) OPT_FAST="$(SIM_OPT_FAST) $(PGO_USE)" \
	  >> $(OUT)/build.log 2>&1 || (tail -40 $(OUT)/build.log; exit 1)
else
$(SIM_BIN): $(FLIST) $(RTL_SRC) $(CPP_SRC) $(CPP_HDR) $(wildcard dv/checkers/*.sv)
	@mkdir -p $(OUT)
	@echo "sim: building $(SIM_BIN)"
	$(VERILATOR_SIM) $(BUILD_ARGS) -f $(FLIST) $(CHK_FLIST) $(CPP_SRC) $(SIM_CFLAGS) \
	  $(SIM_MAKEFLAGS) \
	  -Mdir $(OUT)/obj -o $(CURDIR)/$(SIM_BIN) > $(OUT)/build.log 2>&1 || (tail -40 $(OUT)/build.log; exit 1)
endif

# Unit testbenches (with the default build) and the top-level runs of every
# build in TEST_BUILDS, in one pool that also builds the harnesses
test:
	python3 dv/run_tests.py $(if $(filter default,$(TEST_BUILDS)),--units $(UNITS)) --unit-cmd '$(SIM_UNIT_CMD)' \
	  --unit-lists $(UNIT_LISTS) --top-list $(TOP_LISTS) --builds $(TEST_BUILDS) \
	  --build-cmd 'make -s sim BUILD={build} JOBS={jobs}' \
	  $(foreach step,$(TEST_STEPS),--step $(step) 'make --no-print-directory $(step)') \
	  $(if $(filter yes,$(TEST_MUTANTS)),--mutants "$(MUTANT_ARGS)") --jobs $(JOBS)

# Everything: the per-landing suite, the long unit tests and top-level runs, the
# macro build and its unit tests, lint, synthesis lint and the mutants, then one
# top-level run with each unit netlist and coverage. The netlist runs follow the
# pool, one at a time, because a netlist build takes several GB and up to an
# hour. Coverage runs last, even when an earlier step fails, because its runs
# take hours, longer than the pool's time-out of one job.
REGRESS_COV_JOBS := $(if $(filter command line,$(origin COV_JOBS)),$(COV_JOBS),$(JOBS))

regress:
	@status=0; \
	$(MAKE) --no-print-directory test UNIT_LISTS="tests.list regress.list" \
	  TOP_LISTS="dv/tests/top.list dv/tests/regress.list" TEST_BUILDS="default nolo noxc macros" \
	  TEST_STEPS="lint elab formal test-units-macros" TEST_MUTANTS=yes || status=1; \
	$(MAKE) --no-print-directory sim-netlist-all || status=1; \
	$(MAKE) --no-print-directory coverage COV_PARTS= COV_JOBS=$(REGRESS_COV_JOBS) || status=1; \
	[ $$status = 0 ] || echo "regress: FAIL"; \
	exit $$status

test-units:
	python3 dv/run_tests.py --units $(UNITS) --unit-cmd '$(SIM_UNIT_CMD)' --unit-lists $(UNIT_LISTS) --jobs $(JOBS)

# Unit testbenches of the units that hold a macro, in the macro build
test-units-macros:
	python3 dv/run_tests.py --units $(MACRO_UNITS) --unit-cmd '$(SIM_UNIT_CMD) $(MACRO_ARGS)' \
	  --unit-lists $(UNIT_LISTS) --log-dir build/logs_macros --jobs $(JOBS)

test-top: $(SIM_BIN)
	python3 dv/run_tests.py --top-list $(TOP_LISTS) --builds $(BUILD) --jobs $(JOBS)

# Receive cycles per second of one fixed short run on one core. The run's own
# verdict is ignored here, but a run that ends without its cycle count fails.
speed: $(SIM_BIN)
	taskset -c $(SPEED_CPU) $(SIM_BIN) --ports 4x192 --std sonet,sdh,sonet,sdh --frames 8 --ber 1e-3 --seed 11 \
	  > $(OUT)/speed.log 2>&1 || true
	@grep -q '^cycles:' $(OUT)/speed.log || (tail -20 $(OUT)/speed.log; exit 1)
	@sed -n 's/^cycles: \(.*\)/speed: $(BUILD) build, \1/p' $(OUT)/speed.log

# Line and branch coverage in Verilator: the default build with its checkers,
# a short subset of the top-level runs and the unit testbenches that Verilator builds
COV_OUT      := build/coverage
COV_BIN      := $(COV_OUT)/aoh_sim
COV_FLAGS    := --coverage-line --coverage-user
COV_CHECKERS := -f dv/checkers/checkers.f -f dv/checkers/checkers_xc.f -f dv/checkers/checkers_lo.f
COV_JOBS     ?= 2
COV_PARTS    ?=

# The unit testbenches run about seven times slower at -O0
COV_UNIT_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# COV_PARTS="esgen lo" runs those unit lists again ('top' for the harness runs) and
# merges them with the data that the other parts left
coverage: $(if $(COV_PARTS),$(if $(filter top,$(COV_PARTS)),$(COV_BIN)),$(COV_BIN))
	python3 dv/coverage/coverage.py --sim $(COV_BIN) --out $(COV_OUT) --jobs $(COV_JOBS) \
	  --parts '$(COV_PARTS)' \
	  --top-files 'rtl/aoh.f $(subst -f ,,$(COV_CHECKERS)) $(CPP_SRC) $(CPP_HDR)' \
	  --unit-build 'verilator --binary --timing $(COV_FLAGS) --assert -Wno-fatal -Wno-lint -Wno-style -j 1 \
	  --x-assign unique --x-initial unique -Irtl $(COV_UNIT_OPT)'

$(COV_BIN): rtl/aoh.f $(RTL_SRC) $(CPP_SRC) $(CPP_HDR) $(wildcard dv/checkers/*.sv)
	@mkdir -p $(COV_OUT)
	@echo "coverage: building $(COV_BIN)"
	$(VERILATOR_SIM) $(COV_FLAGS) -f rtl/aoh.f $(COV_CHECKERS) $(CPP_SRC) \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	  $(SIM_MAKEFLAGS) \
	  -Mdir $(COV_OUT)/obj -o $(CURDIR)/$(COV_BIN) > $(COV_OUT)/build.log 2>&1 || (tail -40 $(COV_OUT)/build.log; exit 1)

# Synthesis lint of each shipped build
elab:
	@mkdir -p build
	@set -e; for b in $(BUILDS); do \
	  f=rtl/aoh.f; [ $$b = default ] || f=rtl/aoh_$$b.f; \
	  echo "elab: $$b build"; \
	  $(ELAB_CMD) -f $$f > build/elab_$$b.log 2>&1 || (tail -40 build/elab_$$b.log; exit 1); \
	  tail -3 build/elab_$$b.log; \
	done
	@echo "elab: all builds clean"

# Synthesis and timing of every unit at the slow corner, and the block's figures
synth:
	$(SYNTH_CMD) $(if $(filter command line,$(origin UNITS)),--units $(UNITS))

# The units and the whole block as one design, which takes about 15 minutes more
synth-block:
	$(SYNTH_BLOCK_CMD)

# Reset of each unit netlist of make synth from unknown flops; UNITS selects,
# and NETLIST_RTL=1 runs the RTL behind the same ports instead
NETLIST_UNITS ?= $(if $(filter command line,$(origin UNITS)),$(UNITS))

netlist-reset:
	python3 dv/netlist/netlist.py reset $(if $(NETLIST_UNITS),--units $(NETLIST_UNITS)) $(if $(NETLIST_RTL),--rtl) \
	  --sim-cmd '$(NETLIST_SIM_CMD)'

# Top-level harness with the netlist of one unit in place of its RTL
# (UNIT=rxfrm). The checkers bound into that unit are left out.
NETLIST_OUT  := build/netlist_$(UNIT)
NETLIST_BIN  := $(NETLIST_OUT)/aoh_sim
NETLIST_ARGS ?= --ports 4x192 --std sonet,sdh,sonet,sdh --frames 8 --ber 1e-3 --seed 11

sim-netlist:
	@test -n "$(UNIT)" || (echo "sim-netlist: set UNIT"; exit 1)
	@$(MAKE) --no-print-directory $(NETLIST_BIN)
	$(NETLIST_BIN) $(NETLIST_ARGS)

# Synthesize a unit whose netlist is missing or older than its own sources.
# Remove the netlist of a failed synthesis, which would otherwise count as current.
.SECONDEXPANSION:
build/synth/%/netlist.v: $$(shell python3 dv/netlist/netlist.py sources --unit $$*)
	$(SYNTH_CMD) --units $* || { rm -f $@; exit 1; }

# Build the netlist harness with the simulator's Verilator interface, and compile
# only after its front end has ended, so that its memory is free by then.
$(NETLIST_BIN): build/synth/$(UNIT)/netlist.v dv/netlist/netlist.py $(RTL_SRC) $(CPP_SRC) $(CPP_HDR) \
                $(wildcard dv/checkers/*.sv)
	@mkdir -p $(NETLIST_OUT)
	python3 dv/netlist/netlist.py harness --unit $(UNIT) --out $(NETLIST_OUT) --checkers $(subst -f ,,$(CHK_FLIST))
	@echo "sim-netlist: building $(NETLIST_BIN)"
	$(NETLIST_VERILATE) $(filter-out verilator --build,$(VERILATOR_SIM)) -Wno-lint -Wno-style -f $(NETLIST_OUT)/files.f $(CPP_SRC) \
	  $(SIM_CFLAGS) \
	  -Mdir $(NETLIST_OUT)/obj -o $(CURDIR)/$(NETLIST_BIN) > $(NETLIST_OUT)/build.log 2>&1 || (tail -40 $(NETLIST_OUT)/build.log; exit 1)
	$(MAKE) -C $(NETLIST_OUT)/obj -f Vaoh_top.mk -j $(JOBS) CXX=$(SIM_CXX) OPT_FAST=$(SIM_OPT_FAST) \
	  OPT_SLOW=$(SIM_OPT_SLOW) OPT_GLOBAL=$(SIM_OPT_GLOBAL) >> $(NETLIST_OUT)/build.log 2>&1 || (tail -40 $(NETLIST_OUT)/build.log; exit 1)

# The run above with every unit netlist in turn (UNITS selects), as make regress does
sim-netlist-all:
	python3 dv/netlist/netlist.py top $(if $(NETLIST_UNITS),--units $(NETLIST_UNITS)) \
	  --make '$(MAKE) --no-print-directory JOBS=$(JOBS)'

# Formal proofs of every proof set in dv/formal
.PHONY: formal
formal:
	python3 dv/formal/run_formal.py

# Protocol models of dv/protocol, outside CI; each has five minutes on two threads
.PHONY: model
model:
	python3 dv/protocol/run_models.py --threads 2 --limit 300

# Place and route of each unit and the table of its figures; UNITS selects
pnr:
	$(PNR_CMD)

# Equivalence of each routed unit netlist with its RTL; UNITS selects
equiv:
	$(EQUIV_CMD)

# One-line RTL faults of every unit whose own tests pass
mutants:
	python3 dv/mutants/mutants.py run $(MUTANT_ARGS) --jobs $(JOBS)

mutants-draw:
	python3 dv/mutants/mutants.py draw --unit $(UNIT) $(if $(CONTROL),--control $(CONTROL)) $(if $(DATA),--data $(DATA))

clean:
	rm -rf build
