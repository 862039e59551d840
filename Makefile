# =============================================================================
# Makefile : lint, elaboration and test entry points
# =============================================================================

ROOT   := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILDS := offload inline
PYTHON ?= python3
ARGS   ?=

# Yosys's abc can hang on a long TMPDIR, so every yosys run uses /tmp.
YOSYS := TMPDIR=/tmp yosys

.PHONY: all lint elab test mutants clean format soak measure
.PHONY: accuracy coverage formal synth pnr xcheck netlist_top help

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Every RTL and checker file is in the layout of verible_format.flags. The
# schedule ROM is generated, and lint compares it with its generator instead.
FORMATTED = $(filter-out rtl/spb_fb_sched_rom.sv,$(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/rtl/*.sv $(ROOT)/dv/checkers/*.sv)))
VERIBLE   = verible-verilog-format --flagfile=dv/scripts/verible_format.flags

lint:
	cd $(ROOT) && FORMATTED="$(FORMATTED)" dv/scripts/lint.sh $(BUILDS)

format:
	cd $(ROOT) && $(VERIBLE) --inplace $(FORMATTED)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# Both builds are read side by side
elab:
	@cd $(ROOT) && mkdir -p build/elab && pids=""; \
	for build in $(BUILDS); do \
	  ( start=$$(date +%s); \
	    if $(YOSYS) -q -l build/elab/$$build.log \
	         -p "read_slang -f rtl/spb_$$build.f --top spb_$$build; script dv/scripts/elab.ys"; then \
	      echo "elab $$build: clean ($$(( $$(date +%s) - start )) s, log in build/elab/$$build.log)"; \
	    else \
	      echo "elab $$build: FAILED ($$(( $$(date +%s) - start )) s, log in build/elab/$$build.log)"; \
	      exit 1; \
	    fi ) & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_tests.py $(ARGS)

# Simulation models, one per testbench and one per build. Every model carries
# line, branch and cover-point coverage, and every test run leaves its data
# in the build folder's coverage folder for make coverage. COVERAGE=0 builds
# without it. Verilator skips a model whose sources are unchanged.
BUILD_DIR ?= $(or $(SPB_BUILD_DIR),build)
COVERAGE  ?= 1
CORES     := $(shell nproc)
TOP_JOBS  ?= $(or $(SPB_TOP_JOBS),$(if $(filter 1 2 3,$(CORES)),$(CORES),4))
TB_JOBS   ?= $(if $(filter 1,$(CORES)),1,2)

SIM_FLAGS := -Wno-fatal --assert --x-initial unique --x-assign unique -O2 \
             --output-groups 0 -CFLAGS -fpch-preprocess -CFLAGS -I$(ROOT)/dv/model -CFLAGS -I$(ROOT)/dv/tb/common
COV_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt \
             dv/coverage/spb_cov_dump.sv dv/coverage/spb_cov_dump.cpp
# Every model compiles at -O1 and its one-time construction code without
# optimization. The FB unit testbench took about 70% more CPU time to build at
# -O2 and ran no faster, and gcc takes many times longer at -O2 on the tops.
TB_OPT    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TOP_OPT   := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

cov_flags = $(if $(filter 1,$(COVERAGE)),$(COV_FLAGS) +define+SPB_COV_TOP=$(1))

# Compiler cache
# Verilator writes every generated file anew, so make compiles a model in full
# even where the text did not change. With ccache, a file whose text was
# compiled before is taken from the cache: a mutant copy takes every file but
# those of its mutated module from the test step, and a rebuild after a
# harness change compiles only the harness. Paths under the repository are
# hashed relative to the compile folder, which a mutant copy inside the build
# folder shares. The precompiled headers need -fpch-preprocess and the
# pch_defines and time_macros sloppiness to be cached.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE          ?= ccache
export CCACHE_BASEDIR    ?= $(ROOT)
export CCACHE_DIR        ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE    ?= 20G
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Hierarchical models free their shared units in their final blocks, so their
# testbenches write the coverage data before calling final() instead.
COV_HIER_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt dv/coverage/spb_cov_dump.cpp \
                  -CFLAGS -I$(ROOT)/dv/coverage
cov_hier_flags = $(if $(filter 1,$(COVERAGE)),$(COV_HIER_FLAGS))
file_flags = $(shell sed 's/\#.*//' $(1) 2>/dev/null)

# Units listed in a hier.vlt are verilated on their own and shared by their
# instances. Verilator's own make rules regenerate a unit twice at once under
# -j, so the verilation runs serially and only the C++ compile in parallel.
define hier_build
verilator --cc --exe --hierarchical $(1) && \
$(MAKE) -C $(2) -f V$(3)_hier.mk -j 1 hier_verilation && \
$(MAKE) -C $(2) -f V$(3)_hier.mk -j $(4) hier_build $(5)
endef

.PHONY: FORCE
FORCE:

$(BUILD_DIR)/tb/%/model: FORCE
	@mkdir -p $(@D)
	cd $(ROOT) && $(if $(wildcard dv/tb/$*/hier.vlt),$(call hier_build,\
	  $(SIM_FLAGS) --top-module tb_$* -Mdir $(@D) $(call file_flags,dv/tb/$*/flags) \
	  $(cov_hier_flags) -f dv/tb/$*/files.f $(wildcard dv/tb/$*/*.cpp) dv/tb/$*/hier.vlt,\
	  $(@D),tb_$*,$(TB_JOBS),$(TB_OPT) $(filter OPT_%,$(call file_flags,dv/tb/$*/flags))),\
	verilator $(if $(wildcard dv/tb/$*/*.cpp),--cc --exe --build,--binary --no-timing) -j $(TB_JOBS) \
	  $(SIM_FLAGS) $(addprefix -MAKEFLAGS ,$(TB_OPT)) --top-module tb_$* -Mdir $(@D) \
	  $(call file_flags,dv/tb/$*/flags) $(call cov_flags,tb_$*) -f dv/tb/$*/files.f $(wildcard dv/tb/$*/*.cpp))

# The same testbenches against the RAM macro simulation models: SPB_SYNTH_MACROS
# makes the RAM wrappers map their arrays to ASAP7 macros as in synthesis.
# These models carry no coverage. The tops are built on the same macro models
# with coverage.
MACRO_FLAGS := +define+SPB_SYNTH_MACROS -f dv/netlist/macros/macros.f

$(BUILD_DIR)/tbm/%/model: FORCE
	@mkdir -p $(@D)
	cd $(ROOT) && verilator $(if $(wildcard dv/tb/$*/*.cpp),--cc --exe --build,--binary --no-timing) -j $(TB_JOBS) \
	  $(SIM_FLAGS) $(addprefix -MAKEFLAGS ,$(TB_OPT)) --top-module tb_$* -Mdir $(@D) \
	  $(call file_flags,dv/tb/$*/flags) $(MACRO_FLAGS) -f dv/tb/$*/files.f \
	  $(wildcard dv/tb/$*/*.cpp)

# Each top is built once, on the RAM macro models, so that every top-level
# test runs on the arrays that synthesis maps to. Binds to a module absent
# from a build do not elaborate, so each build has its own checker list.
$(BUILD_DIR)/top/%/model: FORCE
	@mkdir -p $(@D)
	cd $(ROOT) && $(call hier_build,\
	  $(SIM_FLAGS) --top-module spb_$* -Mdir $(@D) -CFLAGS -I$(ROOT)/dv/harness -CFLAGS -I$(ROOT)/sw \
	  -CFLAGS -DSPB_BUILD_$(shell echo $* | tr a-z A-Z) $(cov_hier_flags) $(MACRO_FLAGS) dv/harness/hier.vlt \
	  -f rtl/spb_$*.f -f dv/checkers/checkers_$*.f $(wildcard dv/harness/*.cpp dv/model/*.cpp),\
	  $(@D),spb_$*,$(TOP_JOBS),$(TOP_OPT))

mutants:
	cd $(ROOT) && $(PYTHON) dv/scripts/mutants.py run $(ARGS)

# Reconfiguration soak on both builds, outside make test. The test list run
# builds the tops and runs the short soak variants, then the long runs go side
# by side with their logs in the build folder's logs. SOAK_ARGS passes more
# test options (--bad-percent 0, --trace 1).
SOAK_FRAMES  ?= 10000
SOAK_SEED    ?= 51
SOAK_TIMEOUT ?= 21600
SOAK_ARGS    ?=

soak:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_tests.py --filter '^soak_.*(offload|inline)$$'
	@cd $(ROOT) && dir=$${SPB_BUILD_DIR:-build}; mkdir -p $$dir/logs; status=0; pids=""; \
	for build in $(BUILDS); do \
	  log=$$dir/logs/soak_$(SOAK_FRAMES)_$$build.log; \
	  echo "soak $$build: $(SOAK_FRAMES) frames, seed $(SOAK_SEED), log in $$log"; \
	  ( start=$$(date +%s); \
	    timeout $(SOAK_TIMEOUT) $$dir/top/$$build/Vspb_$$build --test soak_$$build --seed $(SOAK_SEED) \
	      --frames $(SOAK_FRAMES) $(SOAK_ARGS) > $$log 2>&1; \
	    code=$$?; \
	    result=$$(grep -m1 -E '^(PASS|FAIL)' $$log || echo "no result line, exit code $$code"); \
	    echo "soak $$build: $$result ($$(( $$(date +%s) - start )) s)"; \
	    [ $$code -eq 0 ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log ) & \
	  pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

# Long measurements without a target, outside make test
measure:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_tests.py --testlist dv/tests/measurelist.txt $(ARGS)

# Fixed-point model against floating-point BP, 5,000 frames per point
accuracy:
	cd $(ROOT) && $(PYTHON) dv/scripts/accuracy.py --frames 5000

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------
# UNIT=<module> runs one unit. Without it, make synth synthesizes both builds
# block by block and times each linked in OpenSTA (syn/hier.py), and make pnr
# lays out every unit of syn/units.txt, PNR_JOBS (3) at a time within
# PNR_MEMORY_GB (24). Synthesis stops after SYN_TIMEOUT (2,400 s) and a layout
# after PNR_TIMEOUT (10,800 s). SYN_REDUCED=1 synthesizes a reduced unit at the
# parameters of its line. A change to syn/config.mk, syn/constraint.sdc or the
# unit's parameters deletes the unit's earlier results, and make pnr lays a unit
# out anew unless PNR_REUSE=1 and the finished layout has the same netlist and
# settings, so make pnr can resume the list. The OpenROAD flow writes into a
# build folder outside the repository (SYN_WORK, /tmp/spb_syn by default).
UNIT ?=

synth pnr:
	cd $(ROOT) && syn/flow.sh $@ $(UNIT)

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# make xcheck synthesizes a unit with syn/flow.sh into SYN_WORK at its default
# parameters and simulates the netlist in Icarus with the platform's ASAP7 cell
# models and the RAM macro models. Every flop starts at X, every input but the
# resets and the held inputs is driven from X, and a control output still
# unknown after reset fails the unit (UNIT, or every unit of
# dv/netlist/units.txt but the tops). ARGS="--netlists <files>" checks given
# block netlists instead. The tops are checked only that way, with the lane
# blocks as stubs (ARGS="--netlists <files> --stubs <blocks>"). The testbench
# and logs go in the build folder's netlist folder.
# make netlist_top builds the harness of one top (NETLIST_BUILD) in Verilator
# from synthesized netlists (NETLISTS: files, folders or lists of paths, by
# default the block netlists that make synth leaves for the top) instead of the
# RTL, without checkers or coverage, and runs one test (NETLIST_TEST).
# Every block under the glue is verilated alone into a library, which both
# tops share where the netlists are the same. Verilator takes the platform's
# combinational cell models with the flop models of dv/netlist/asap7_flops.v.
NETLIST_BUILD ?= inline
NETLIST_TEST  ?= e2e_small64_$(NETLIST_BUILD)
NETLISTS      ?= $(or $(SYN_WORK),/tmp/spb_syn)/spb_$(NETLIST_BUILD)/netlists

xcheck:
	cd $(ROOT) && $(PYTHON) dv/netlist/netlist.py xcheck $(UNIT) $(ARGS)

netlist_top:
	cd $(ROOT) && $(PYTHON) dv/netlist/netlist.py top --build $(NETLIST_BUILD) --test $(NETLIST_TEST) \
	  --netlists $(NETLISTS) $(ARGS)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
formal:
	cd $(ROOT) && dv/scripts/formal.sh

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Merges the data of the last make test, fails under 90% of the RTL's lines or
# branches and on a cover point not hit
coverage:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_coverage.py

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------
clean:
	rm -rf $(ROOT)/build

help:
	@echo "make lint       Verilator and slang lint, Verible layout, schedule ROM check"
	@echo "make format     Verible layout of the RTL and checker files"
	@echo "make elab       Yosys elaboration checks of both builds"
	@echo "make test       unit and top-level tests (ARGS passes run_tests.py options)"
	@echo "make coverage   line, branch and cover-point coverage of the last make test"
	@echo "make formal     SymbiYosys proofs"
	@echo "make mutants    deliberate RTL test bugs against their tests"
	@echo "make soak       reconfiguration soak of both builds"
	@echo "make measure    long measurements without a target (dv/tests/measurelist.txt)"
	@echo "make accuracy   fixed-point model against floating-point BP"
	@echo "make synth      ASAP7 synthesis of both tops by blocks, timed linked (UNIT=<module> for one unit)"
	@echo "make pnr        ASAP7 layout of every unit in syn/units.txt (UNIT=<module> for one unit)"
	@echo "make xcheck     netlist started from X, control outputs known after reset"
	@echo "make netlist_top one top-level test on the netlists of a top (NETLISTS) in Verilator"
	@echo "make clean      remove the build folder"
