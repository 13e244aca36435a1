# Gridley-GNSS: lint, tests, synthesis lint and mutants

include tools/flow.mk

BUILD ?= build
BUILDS ?= grd_gnss_small grd_gnss_large
T ?=
J ?= 4
TIMEOUT ?= 900

TEST_OUT = $(BUILD)/test/$(SIM)

.PHONY: all ci lint test snr elab mutants tools-check build-lists clean

all: ci

# Every step runs even after an earlier one fails, and the run fails if any did
ci:
	@status=0; \
	for step in lint test elab mutants; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	if [ -f $(TEST_OUT)/summary.txt ]; then cat $(TEST_OUT)/summary.txt; fi; \
	exit $$status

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
	  dv/scripts/run_tests.sh -o $(TEST_OUT) -j $(J) $(if $(T),-t $(T))

# Post-correlation SNR loss against a double-precision correlation
snr:
	@$(MAKE) --no-print-directory test T=engine_snr

mutants:
	@SIM_BUILD='$(SIM_BUILD)' SIM_ELAB='$(SIM_ELAB)' SIM_RUN='$(SIM_RUN)' TEST_TIMEOUT=$(TIMEOUT) \
	  dv/mutants/run.sh -o $(BUILD)/mutants -j $(J)

clean:
	rm -rf $(BUILD)

include tools/synth.mk
