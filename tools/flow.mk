# Tool commands for the Makefile: simulation, lint and the synthesis lint
#
# Simulation commands are templates that dv/scripts/run_tests.sh fills in:
# @FILELIST@, @TOP@ and @SEED@ from the test line, @DIR@ the test's own build
# folder. SIM_BUILD runs once per test and may be empty.

SIM ?= poppy
, = ,

# The simulator compiles and runs in one call, and its cache spares a recompile
# when only the seed changes.
POPPY_RUN = poppy sim --threads 1 --build-threads 1 --timescale 1ns/1ps --cache @DIR@/cache \
	-f @FILELIST@ --top @TOP@ --seed @SEED@ +seed=@SEED@

# Verilator builds once per test and skips an unchanged rebuild itself. The
# C++ is compiled at -O1, which builds a top-level testbench about five times
# faster than the default and runs it about as fast.
# The warning waivers are those that testbenches need:
#   WIDTHTRUNC, WIDTHEXPAND: $urandom and loop counters assigned to narrower fields
#   ZERODLY: clock half-periods held in variables, which change between phases
VERILATOR_TB_WAIVERS = -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-ZERODLY
VERILATOR_OPTIONS = --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
	-CFLAGS -O1 $(VERILATOR_TB_WAIVERS) -f @FILELIST@ --top-module @TOP@ --Mdir @DIR@/obj -o sim
VERILATOR_BUILD = verilator --binary -j 2 $(VERILATOR_OPTIONS)
# With SLIM=1 a build keeps only its binary, because the objects of every
# build of the suite take several gigabytes
VERILATOR_SLIM = $(if $(SLIM), && find @DIR@/obj -type f ! -name sim -delete)
VERILATOR_RUN = @DIR@/obj/sim +verilator+seed+@SEED@ +verilator+rand+reset+2 +seed=@SEED@

# Coverage builds (COVERAGE=1) add line and branch points and the cover points
# bound in from dv/coverage. Verilator registers every point of the design in
# one function, which took the compiler about ten minutes for a top-level
# testbench, so functions are split at 1,000 statements. Tests share builds,
# so a run finds its own test folder from its log, which the runner opens as
# the run's standard output, and writes its coverage file beside the log.
VERILATOR_COV_WHOLE = verilator --cc --exe --build -j 2 --prefix Vsim $(VERILATOR_OPTIONS) \
	--coverage-line --coverage-user --output-split-cfuncs 1000 \
	dv/coverage/coverage.vlt dv/coverage/grd_cover.sv dv/scripts/verilator_main.cpp

# The coverage builds verilate grd_gnss_small as a hierarchical block, whose
# C++ is then the same in every testbench of the small top, and compile through
# ccache where it is installed. The runner builds the first of these
# testbenches before the others start (SIM_BUILD_SHARED), and the others take
# the block's object from the cache. A testbench that reaches into the block
# by a hierarchical name cannot be built so and is built whole. Each part is
# compiled as one file, as a whole build is, because Verilator splits
# hierarchical builds into a file per module, which took about three times as
# long to compile. The simulation loop is our own
# (dv/scripts/verilator_main.cpp), because a hierarchical block deletes its
# model before --binary's loop writes the coverage file.
VERILATOR_UNSHARED = Built whole without the hierarchical block
VERILATOR_CCACHE = $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD))/ccache \
	CCACHE_NOHASHDIR=1 CCACHE_SLOPPINESS=pch_defines$(,)time_macros)
VERILATOR_COV_BUILD = { $(VERILATOR_CCACHE) $(VERILATOR_COV_WHOLE) --hierarchical dv/scripts/shared_block.vlt \
	  -MAKEFLAGS VM_PARALLEL_BUILDS=0 || \
	{ echo "$(VERILATOR_UNSHARED)"; rm -rf @DIR@/obj; \
	  $(VERILATOR_CCACHE) $(VERILATOR_COV_WHOLE); }; }
VERILATOR_COV_RUN = $(VERILATOR_RUN) \
	+verilator+coverage+file+$$(dirname $$(readlink /proc/$$$$/fd/1))/seed_@SEED@.dat

# Elaboration alone, for mutant rows that may not build
POPPY_ELAB = poppy sim --lint-only --timescale 1ns/1ps -f @FILELIST@ --top @TOP@

ifeq ($(SIM),poppy)
SIM_BUILD =
SIM_ELAB = $(POPPY_ELAB)
SIM_RUN = $(POPPY_RUN)
else ifeq ($(SIM),verilator)
SIM_BUILD = $(if $(COVERAGE),$(VERILATOR_COV_BUILD),$(VERILATOR_BUILD))$(VERILATOR_SLIM)
SIM_BUILD_SHARED = $(if $(COVERAGE),rtl/grd_gnss_small.f)
SIM_BUILD_UNSHARED = $(if $(COVERAGE),$(VERILATOR_UNSHARED))
SIM_ELAB = $(VERILATOR_BUILD)
SIM_RUN = $(if $(COVERAGE),$(VERILATOR_COV_RUN),$(VERILATOR_RUN))
else
$(error SIM must be poppy or verilator, not '$(SIM)')
endif

# Lint of a shipped build: $(call LINT_*,TOP,FILELIST)
LINT_VERILATOR = verilator --lint-only -Wall rtl/lint/verilator.vlt \
	-f $(2) -f rtl/sim_macros.f --top-module $(1)
LINT_SLANG = slang -q -Wextra -Werror -f rtl/lint/slang.f -f $(2) -f rtl/sim_macros.f --top $(1)

# Synthesis lint: latches, combinational loops and undriven or multiply driven
# nets are errors. The macro models are read as trusted black boxes.
ELAB_MACROS = $(addprefix --ours ,$(shell cat rtl/sim_macros.f))
ELAB = gatesyn lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) -f $(2)

# Tools that the flow expects on PATH
FLOW_TOOLS = poppy gatesyn verilator slang verible-verilog-format yosys sby
