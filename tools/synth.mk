# Synthesis of one unit or build with gatesyn at the slow corner
#
#   make synth UNIT=grd_engine SIZE=small
#
# The sources come from the build's file list (rtl/grd_gnss_SIZE.f), the unit's
# parameters from its line of syn/units.list, and the libraries and constraints
# from syn/config.mk as the stock OpenROAD flow resolves it, so synthesis and
# layout read the same setup. Results go to build/synth/UNIT/BUILD: netlist.v, results.txt,
# cells.txt, estimate.txt, synth.log, timing.txt (the 50 worst paths) and
# endpoints.txt (every failing endpoint), stages/ for the equivalence
# check, and the same two reports with the
# reset inputs cut (data_timing.txt, data_endpoints.txt, failing.txt). The run
# fails if gatesyn fails or a report is missing or cannot be read; negative
# slack is printed but does not fail the run.

SIZE ?= small
SYNTH_BUILD = $(SIZE)
SYNTH_UNIT = $(if $(UNIT),$(UNIT),grd_gnss_$(SYNTH_BUILD))
SYNTH_DIR = build/synth/$(SYNTH_UNIT)/$(SYNTH_BUILD)
SYNTH_CONFIG = $(CURDIR)/syn/config.mk

SYNTH_FLOW_VARS = SDC_FILE WC_LIB_FILES DONT_USE_CELLS TECH_LEF SC_LEF ADDITIONAL_LEFS PLATFORM_DIR \
	TIEHI_CELL_AND_PORT TIELO_CELL_AND_PORT

.PHONY: synth

synth:
	@case "$(SIZE)" in small|large) ;; \
	  *) echo "synth: SIZE must be small or large, not '$(SIZE)'"; exit 1;; esac
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/netlist.v $(SYNTH_DIR)/stages
	@$(MAKE) --no-print-directory -s -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
	  UNIT=$(SYNTH_UNIT) SIZE=$(SYNTH_BUILD) $(addprefix print-,$(SYNTH_FLOW_VARS)) \
	  > $(SYNTH_DIR)/flow_vars.txt
	@echo "synth $(SYNTH_UNIT) ($(SYNTH_BUILD) build): gatesyn, log in $(SYNTH_DIR)/synth.log"
	@gatesyn tools/synth.tcl $(SYNTH_DIR)/flow_vars.txt rtl/grd_gnss_$(SYNTH_BUILD).f \
	  $(SYNTH_UNIT) $(SYNTH_BUILD) $(SYNTH_DIR) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/synth.log; echo "synth $(SYNTH_UNIT): FAILED (gatesyn exit status)"; exit 1; }
	@tools/synth_summary.sh $(SYNTH_DIR) $(SYNTH_UNIT) $(SYNTH_BUILD)
