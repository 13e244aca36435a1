# Gridley-GNSS: lint, tests, coverage, synthesis lint, formal proofs and mutants

include tools/flow.mk

BUILD ?= build
BUILDS ?= grd_gnss_small grd_gnss_large
T ?=
X ?=
J ?= 4
TIMEOUT ?= 1800

TEST_OUT = $(BUILD)/test/$(SIM)

.PHONY: all ci times lint test test-verilator coverage snr loop-accuracy false-lock nulling elab formal mutants tools-check build-lists clean

all: ci

# Every step runs even after an earlier one fails, and the run fails if any did.
# The Verilator runs are those of the coverage target. The two test steps share
# J job slots, beside lint and synthesis lint, and the formal proofs and the
# mutants follow them (dv/scripts/ci.sh). Each step's log and wall-clock time
# are printed when it ends, and the closing lines list the times again and add
# up the test runs of both simulators.
ci:
	@status=0; rm -f $(BUILD)/test/*/summary.txt; \
	MAKE='$(MAKE)' dv/scripts/ci.sh -o $(BUILD)/ci -j $(J) || status=1; \
	cat $(BUILD)/test/*/summary.txt 2> /dev/null | \
	  awk '{ p += $$1; f += $$3; n++ } END { if (n < 2) exit 1; print p " passed, " f " failed" }' || \
	  { echo "ci: a test summary is missing"; status=1; }; \
	exit $$status

# The same tests on Verilator, first seeds only, from a random start state.
# Tests of the large top are left to the simulator, because Verilator takes
# about ten minutes to build it. So are the strong-signal acquisition runs at
# the top and three other long top-level runs, whose logic the other tests
# reach too: each takes 10 to 17 minutes under Verilator with coverage.
VERILATOR_SKIP = perf_large perf_large_10ms perf_loop perf_loop_10ms top_commit_race_large \
	top_large_range top_acq_time_large top_acq_boc_rule_large top_acq_strong_bpsk_large top_acq_strong_boc_large top_meas_large \
	top_dump_burst_large top_meas_write_hold_large top_port_reset_large top_core_reset_large \
	top_e2e_reset_large top_meas_hold_period_large props_top_meas_large top_meas_drift_slow_large \
	top_track_bj_antiphase_large top_track_bj_antiphase_code_large \
	top_port_drift_fast_large top_port_drift_gap_large top_port_drift_burst_large top_port_lost_reset_large top_port_relost_large \
	top_port_reedge_restart_large top_port_reedge_one_edge_large top_port_full_reset_large \
	top_vector_filter top_vector_blended top_lock_reacq top_acq_strong_bpsk top_acq_strong_boc \
	$(shell awk '/^top_array[a-z0-9_]*_large /{ print $$1 }' dv/top/tests.list)

test-verilator:
	@$(MAKE) --no-print-directory test SIM=verilator FIRST_SEED=1 X=$$(echo $(VERILATOR_SKIP) | tr ' ' ,)

# The Verilator tests with line, branch and cover-point coverage, merged and
# checked against 90% and the cover points of dv/coverage. A top-level build
# with coverage compiles several times longer, so the time limit is doubled.
coverage:
	@mkdir -p $(BUILD)/coverage; touch $(BUILD)/coverage/start; status=0; \
	  $(MAKE) --no-print-directory test-verilator COVERAGE=1 TIMEOUT=$$(($(TIMEOUT) * 2)) || status=1; \
	  dv/scripts/coverage.py $(BUILD)/test/verilator $(BUILD)/coverage || status=1; \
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

# Jobs start in the order of the run and build times of a full run, longest
# first. The simulator's run times stand in for Verilator's until it has a table.
TIMES_FILE = dv/scripts/times/$(if $(filter verilator,$(SIM)),verilator,simulator).txt
TIMES = $(firstword $(wildcard $(TIMES_FILE) dv/scripts/times/simulator.txt))

test:
	@SIM_BUILD='$(SIM_BUILD)' SIM_BUILD_SHARED='$(SIM_BUILD_SHARED)' SIM_BUILD_UNSHARED='$(SIM_BUILD_UNSHARED)' SIM_RUN='$(SIM_RUN)' TEST_TIMEOUT=$(TIMEOUT) \
	  dv/scripts/run_tests.sh -o $(TEST_OUT) -j $(J) $(if $(T),-t $(T)) $(if $(X),-x $(X)) $(if $(FIRST_SEED),-f) \
	  $(if $(wildcard $(TIMES)),-c $(TIMES))

# The job order table of SIM from its test runs in $(BUILD), after a full make ci
times:
	@mkdir -p dv/scripts/times; dv/scripts/times.sh $(TEST_OUT) > $(TIMES_FILE)

# Post-correlation SNR loss against a double-precision correlation
snr:
	@$(MAKE) --no-print-directory test T=engine_snr

# Loop engine jitter and double-estimator bias on the correlation-level plant,
# against the same loops in double precision
# The targets fail on the run's own verdict, also while the test is listed as
# known to fail.
loop-accuracy:
	@$(MAKE) --no-print-directory test T=loop_accuracy; \
	  cat $(TEST_OUT)/loop_accuracy/seed_1.log; \
	  grep -q '^PASS|' $(TEST_OUT)/loop_accuracy/seed_1.result

# False-lock recovery of BOCs(1,1) under static multipath from a large initial
# code error, over seeded trials in double-estimator and bump-jumping mode, and
# the same double-estimator trials with four-point discriminators; every miss
# and every dump with a wrong ambiguity-valid flag is printed
false-lock:
	@$(MAKE) --no-print-directory test T=false_lock,false_lock_four_point; \
	  cat $(TEST_OUT)/false_lock/seed_1.log $(TEST_OUT)/false_lock_four_point/seed_1.log; \
	  grep -q '^PASS|' $(TEST_OUT)/false_lock/seed_1.result && \
	  grep -q '^PASS|' $(TEST_OUT)/false_lock_four_point/seed_1.result

# Nulling of beam 0 against a double-precision power-inversion beam of the same
# samples: SNR for one to three wideband jammers and CW jammers, the gain over
# the reference element, and the settling after a jammer switches on. Each run
# prints its figures with their limits. NULLING_MS=N measures N ms instead of 4.
NULLING_TESTS = top_array_null_wb1 top_array_null_wb1_large top_array_null_wb2_large top_array_null_wb3_large \
	top_array_null_cw30_large top_array_null_cw40_large top_array_null_gain_large top_array_null_switch_large

nulling:
	@$(MAKE) --no-print-directory test T=$$(echo $(NULLING_TESTS) | tr ' ' ,); status=0; \
	  for t in $(NULLING_TESTS); do \
	    echo "$$t:"; grep -h '^sat \|^TARGET\|power .* before' $(TEST_OUT)/$$t/seed_1.log; \
	    grep -q '^PASS|' $(TEST_OUT)/$$t/seed_1.result || status=1; \
	  done; exit $$status

# SymbiYosys proofs of the properties in dv/formal, one line per proof
formal:
	@dv/formal/run.sh -o $(BUILD)/formal -j $(J)

# MUTANTS=FILE runs the rows of another table, such as newly drawn rows or the
# old lines of fixed faults in dv/mutants/fixes.tsv
MUTANTS ?= dv/mutants/mutants.tsv

mutants:
	@SIM_BUILD='$(SIM_BUILD)' SIM_ELAB='$(SIM_ELAB)' SIM_RUN='$(SIM_RUN)' TEST_TIMEOUT=$(TIMEOUT) \
	  dv/mutants/run.sh -o $(BUILD)/$(basename $(notdir $(MUTANTS))) -t $(MUTANTS) -j $(J)

clean:
	rm -rf $(BUILD)

include tools/synth.mk
include tools/pnr.mk
