# Layout of one unit with the stock OpenROAD flow run by laypnr, its checks and
# the equivalence of the routed netlist with eqcheck
#
#   make pnr UNIT=grd_engine SIZE=small    one unit
#   make pnr                               every unit of PNR_UNITS, in turn
#
# The unit is synthesized with gatesyn first (make synth), and the flow starts
# from that netlist. Results go to build/pnr/UNIT_SIZE: flow.log, the flow's
# logs/, reports/ and results/ folders, check.txt (the report checker) and
# eq/ (the equivalence job and its report). The run fails on a flow error, on a
# report that the checker refuses, or on any equivalence result but a pass.

PNR_CORES ?= 3
PNR_UNIT = $(if $(UNIT),$(UNIT),grd_gnss_$(SIZE))
PNR_NAME = $(PNR_UNIT)_$(SIZE)
PNR_DIR = $(CURDIR)/build/pnr/$(PNR_NAME)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(PNR_NAME)/base
PNR_NETLIST = $(CURDIR)/build/synth/$(PNR_UNIT)/$(SIZE)/netlist.v

# The tops, at about 520,000 and 1.1 million cells, are laid out unit by unit:
# every unit at its small-build size, and at its large-build size those of
# PNR_LARGE. grd_chan (255,000 cells), grd_loop (169,000), grd_acq and
# grd_engine are left out there for their run time, and grd_host because its
# 4,968 pins do not fit the die that the utilization gives.
PNR_LARGE ?= grd_meas_merge grd_code_ram grd_frontend
PNR_UNITS ?= $(shell awk '!/^ *(\#|$$)/ && $$1 !~ /^grd_gnss_/ && $$2 == "small" { print $$1 ":" $$2 }' syn/units.list) \
	$(addsuffix :large,$(PNR_LARGE))

# The flow is given the netlist as its synthesis result, and -o keeps make from
# running synthesis again over it. The hook pnr_align.tcl, in every step that
# times the design, gives each corner a mode of its own and the virtual clock
# of the core ports the latency of that corner's core clock tree.
PNR_ALIGN_STEPS = FLOORPLAN GLOBAL_PLACE RESIZE REPAIR_TIMING_POST_PLACE DETAIL_PLACE CTS \
	GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
PNR_FLOW = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(PNR_UNIT) SIZE=$(SIZE) \
	NETLIST=$(PNR_NETLIST) WORK_HOME=$(PNR_DIR) FLOW_VARIANT=base \
	OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
	POST_FINAL_REPORT_TCL=$(CURDIR)/syn/signoff.tcl \
	$(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(CURDIR)/tools/pnr_align.tcl) \
	-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-unit pnr-layout pnr-check pnr-eq

pnr:
ifeq ($(UNIT),)
	@failed=0; for entry in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$${entry%%:*} SIZE=$${entry##*:} || \
	    failed=$$((failed + 1)); \
	done; \
	for entry in $(PNR_UNITS); do \
	  cat build/pnr/$${entry%%:*}_$${entry##*:}/summary.txt 2> /dev/null || \
	    echo "pnr $${entry%%:*} ($${entry##*:}): no result"; \
	done; \
	echo "pnr: $$(( $(words $(PNR_UNITS)) - failed )) of $(words $(PNR_UNITS)) layouts pass"; \
	test $$failed -eq 0
else
	@$(MAKE) --no-print-directory pnr-unit
endif

pnr-unit:
	@rm -f $(PNR_DIR)/summary.txt
	@$(MAKE) --no-print-directory synth UNIT=$(PNR_UNIT) SIZE=$(SIZE)
	@$(MAKE) --no-print-directory pnr-layout
	@status=0; $(MAKE) --no-print-directory pnr-check || status=1; \
	  $(MAKE) --no-print-directory pnr-eq || status=1; \
	  cat $(PNR_DIR)/check.txt $(PNR_DIR)/eq/result.txt > $(PNR_DIR)/summary.txt 2> /dev/null; \
	  exit $$status

pnr-layout:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/results $(PNR_DIR)/objects $(PNR_DIR)/eq
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(PNR_UNIT) ($(SIZE)): laypnr with the stock flow on $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr $(PNR_UNIT): FAILED (flow)"; exit 1; }; \
	  echo "pnr $(PNR_UNIT): layout took $$(( $$(date +%s) - start )) s"

pnr-check:
	@tools/pnr_check.py --unit $(PNR_UNIT) --size $(SIZE) --netlist $(PNR_NETLIST) \
	  --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --results $(PNR_RESULTS) > $(PNR_DIR)/check.txt; \
	  status=$$?; cat $(PNR_DIR)/check.txt; exit $$status

pnr-eq:
	@tools/pnr_eq.sh $(PNR_UNIT) $(SIZE) $(PNR_DIR)

# Gate-level simulation of the synthesized small top with Poppy
#
#   make gate-xstart    reset from unknown values, control outputs known after it
#   make gate-e2e       the top_e2e test on the netlist (GATE_SEED, default 1)
#
# The netlist is that of make synth UNIT=grd_gnss_small SIZE=small, which must
# have run. The platform's cell models are read as libraries, with their timing
# checks off, so the flops start unknown and every value is zero-delay.
GATE_DIR = build/gate
GATE_NETLIST = build/synth/grd_gnss_small/small/netlist.v
GATE_CELLS = $(addprefix -v ,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v)
GATE_SEED ?= 1
GATE_RUN = poppy sim --threads 2 --build-threads 2 --timescale 1ns/1ps -nospecify \
	--cache $(GATE_DIR)/$(1)/cache -f $(2) $(GATE_NETLIST) $(GATE_CELLS) --top $(3) \
	--seed $(GATE_SEED) +seed=$(GATE_SEED)

.PHONY: gate-xstart gate-e2e

gate-xstart gate-e2e:
	@test -s $(GATE_NETLIST) || { echo "$@: no netlist, run make synth UNIT=grd_gnss_small SIZE=small"; exit 1; }
	@mkdir -p $(GATE_DIR)/$@
	@echo "$@: Poppy on $(GATE_NETLIST), log in $(GATE_DIR)/$@/seed_$(GATE_SEED).log"
	@start=$$(date +%s); status=0; \
	  $(call GATE_RUN,$@,$(GATE_LIST_$@),$(GATE_TOP_$@)) > $(GATE_DIR)/$@/seed_$(GATE_SEED).log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); log=$(GATE_DIR)/$@/seed_$(GATE_SEED).log; \
	  if [ $$status -eq 0 ] && { grep -q 'TEST FAILED' $$log || ! grep -q 'TEST PASSED' $$log; }; then status=1; fi; \
	  if [ $$status -eq 0 ]; then echo "$@: PASS in $$seconds s"; \
	  else tail -n 20 $$log; echo "$@: FAIL (exit $$status) after $$seconds s"; fi; \
	  exit $$status

GATE_LIST_gate-xstart = dv/gate/tb_gate_xstart.f
GATE_TOP_gate-xstart = tb_gate_xstart
GATE_LIST_gate-e2e = dv/gate/tb_top_e2e.f
GATE_TOP_gate-e2e = tb_top_e2e
