# Gridley-GNSS: lint, tests, synthesis lint and mutants

include tools/flow.mk

BUILD ?= build
BUILDS ?= grd_gnss_small grd_gnss_large
T ?=
X ?=
J ?= 4
TIMEOUT ?= 900

TEST_OUT = $(BUILD)/test/$(SIM)

.PHONY: all ci lint test test-verilator snr elab mutants tools-check build-lists clean

all: ci

# Every step runs even after an earlier one fails, and the run fails if any did.
# The closing line adds up the test runs of both simulators.
ci:
	@status=0; \
	rm -f $(BUILD)/test/*/summary.txt; \
	for step in lint test test-verilator elab mutants; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	cat $(BUILD)/test/*/summary.txt 2> /dev/null | \
	  awk '{ p += $$1; f += $$3; n++ } END { if (n < 2) exit 1; print p " passed, " f " failed" }' || \
	  { echo "ci: a test summary is missing"; status=1; }; \
	exit $$status

# The same tests on Verilator, which also starts every run from a random state.
# The large-build throughput runs are left to the simulator: Verilator takes
# about ten minutes to build the large top.
test-verilator:
	@$(MAKE) --no-print-directory test SIM=verilator X=perf_large,perf_large_10ms

tools-check:
	@for tool in $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || \
	    { echo "$$tool is not on PATH; it is part of the machine image"; exit 1; }; \
	done

build-lists:
	@for top in $(BUILDS); do \
	  [ -f rtl/$$top.f ] || { echo "build list rtl/$$top.f is missing"; exit 1; }; \
	done

lint: build-lists
	@set -e; for top in $(BUILDS); do \
	  echo "lint $$top: Verilator"; $(call LINT_VERILATOR,$$top,rtl/$$top.f); \
	  echo "lint $$top: slang"; $(call LINT_SLANG,$$top,rtl/$$top.f); \
	done

elab: build-lists
	@set -e; for top in $(BUILDS); do \
	  echo "elab $$top"; $(call ELAB,$$top,rtl/$$top.f); \
	done

test:
	@SIM_BUILD='$(SIM_BUILD)' SIM_RUN='$(SIM_RUN)' TEST_TIMEOUT=$(TIMEOUT) \
	  dv/scripts/run_tests.sh -o $(TEST_OUT) -j $(J) $(if $(T),-t $(T)) $(if $(X),-x $(X))

# Post-correlation SNR loss against a double-precision correlation
snr:
	@$(MAKE) --no-print-directory test T=engine_snr

mutants:
	@SIM_BUILD='$(SIM_BUILD)' SIM_ELAB='$(SIM_ELAB)' SIM_RUN='$(SIM_RUN)' TEST_TIMEOUT=$(TIMEOUT) \
	  dv/mutants/run.sh -o $(BUILD)/mutants -j $(J)

clean:
	rm -rf $(BUILD)

include tools/synth.mk
