# =============================================================================
# Makefile : lint, elaboration and test entry points
# =============================================================================

ROOT   := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILDS := offload inline
PYTHON ?= python3
ARGS   ?=

# Yosys's abc can hang on a long TMPDIR, so every yosys run uses /tmp.
YOSYS := TMPDIR=/tmp yosys

.PHONY: all lint elab test mutants clean format-check soak
.PHONY: accuracy coverage formal synth pnr

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	cd $(ROOT) && dv/scripts/lint.sh $(BUILDS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@cd $(ROOT) && mkdir -p build/elab && status=0; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  echo "elab $$build: yosys read_slang, log in build/elab/$$build.log"; \
	  if $(YOSYS) -q -l build/elab/$$build.log \
	       -p "read_slang -f rtl/spb_$$build.f --top spb_$$build; script dv/scripts/elab.ys"; then \
	    echo "elab $$build: clean ($$(( $$(date +%s) - start )) s)"; \
	  else \
	    echo "elab $$build: FAILED ($$(( $$(date +%s) - start )) s)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_tests.py $(ARGS)

mutants:
	cd $(ROOT) && $(PYTHON) dv/scripts/mutants.py run $(ARGS)

# Reconfiguration soak on both builds, outside make test. The test list run
# builds the tops and runs the short soak variants, then the long runs go side
# by side with their logs in the build folder's logs. SOAK_ARGS passes more
# test options (--bad-percent 0, --trace 1).
SOAK_FRAMES  ?= 10000
SOAK_SEED    ?= 51
SOAK_TIMEOUT ?= 14400
SOAK_ARGS    ?=

soak:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_tests.py --filter '^soak_'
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

# Fixed-point model against floating-point BP, 5,000 frames per point
accuracy:
	cd $(ROOT) && $(PYTHON) dv/scripts/accuracy.py --frames 5000

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------
# UNIT=<module> runs one unit, otherwise both builds. The OpenROAD flow writes
# into a build folder outside the repository (SYN_WORK, /tmp/spb_syn by default).
UNIT ?=

synth pnr:
	cd $(ROOT) && syn/flow.sh $@ $(UNIT)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
formal:
	cd $(ROOT) && dv/scripts/formal.sh

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Builds into build/cov and fails under 90% or on a cover point not hit
coverage:
	cd $(ROOT) && $(PYTHON) dv/scripts/run_coverage.py $(ARGS)

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------
format-check:
	@cd $(ROOT) && status=0; \
	for file in rtl/*.sv; do \
	  verible-verilog-format --verify "$$file" >/dev/null 2>&1 || { echo "format-check: $$file would change"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(ROOT)/build
