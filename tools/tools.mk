# ============================================================================
# tools.mk : tool commands and options of every make target
# ============================================================================

NPROC  ?= $(shell nproc 2>/dev/null || echo 2)
PYTHON ?= python3

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG              ?= slang

# $(call lint_verilator,BUILD)
lint_verilator = $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
                 rtl/lint/waivers.vlt -f rtl/stl_$(1).f

# $(call lint_slang,BUILD)
lint_slang     = $(SLANG) --quiet --top $(TOP) -Wextra -Werror --error-limit 0 \
                 -f rtl/lint/slang.f -f rtl/stl_$(1).f

# ----------------------------------------------------------------------------
# Simulation (Poppy with cocotb over VPI)
# ----------------------------------------------------------------------------
POPPY       ?= poppy
COCOTB_VPI  := $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus 2>/dev/null)
COCOTB_LIBS := $(shell $(PYTHON) -m cocotb_tools.config --lib-dir 2>/dev/null)
COCOTB_MAIN := $(shell $(PYTHON) -m cocotb_tools.config --share 2>/dev/null)/lib/verilator/verilator.cpp

# Placeholders {files} {top} {seed} {workdir} {params} {start} are filled per
# list line. A line runs from a random two-state start of the toplevel unless
# it asks for start=x, which keeps the four-state X start. Each run compiles
# and simulates on one thread, because the runner already starts one run a core.
SIM_RUN     = $(POPPY) sim -f {files} --top {top} --seed {seed} \
              --threads 1 --build-threads 1 \
              --timescale 1ns/1ps -vpi $(COCOTB_VPI) {start} {params}
SIM_PARAM   = -G{name}={value}
SIM_RANDOM  = --two-state=random:{seed} --two-state-module {top}

# Mutant runs end at the first failed assertion or $error
SIM_STOP    = --stop-after-errors 1

# ----------------------------------------------------------------------------
# Coverage (Verilator with cocotb over VPI)
# ----------------------------------------------------------------------------
# The code that runs once (constructors, VPI tables, initial values) is
# compiled at -O0, because at -O1 its largest file took five minutes alone.
# The evaluation code keeps -O1, as the tests run several times slower at -O0.
# Each compile starts a session of its own, because the kernel's autogroup
# scheduling shares the cores by session and would give the whole build the
# share of one simulation run.
COV_OPT     = -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
              -MAKEFLAGS OBJCACHE=setsid
COV_BUILD   = $(VERILATOR) --cc --exe --build -j $(NPROC) -Mdir {objdir} \
              --top-module {top} --vpi --public-flat-rw --prefix Vtop -o Vtop \
              -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
              --coverage-line --assert --timescale 1ns/1ps $(CURDIR)/dv/coverage.vlt \
              --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style $(COV_OPT) \
              -f {files} {params} $(COCOTB_MAIN)
COV_RUN     = {objdir}/Vtop +verilator+seed+{seed} {start}
COV_PARAM   = -G{name}={value}
COV_RANDOM  = +verilator+rand+reset+2

# $(call cov_merge,OUTPUT,INPUTS) and $(call cov_report,INPUT,ANNOTATE_DIR)
cov_merge   = $(VERILATOR_COVERAGE) --write $(1) $(2)
cov_report  = $(VERILATOR_COVERAGE) --annotate $(2) $(1)

# ----------------------------------------------------------------------------
# Elaboration checks (synthesis reader)
# ----------------------------------------------------------------------------
GATESYN     ?= gatesyn

# The RAM wrapper maps large arrays to the register-file macros only under
# STL_RAM_MACROS, which the elaboration checks and synthesis define. The lint
# step reads the macros' port declarations.
RAM_MACROS  = -D STL_RAM_MACROS
ELAB_MACROS = $(RAM_MACROS) --ours syn/fakeregfile_ports.v --empty-blackboxes

# $(call elab_check,BUILD)
elab_check  = $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
              --threads $(NPROC) $(ELAB_MACROS) -f rtl/stl_$(1).f

# The layout flow refuses arrays over 4,096 bits that are not macros, so the
# word stage of synthesis is run to find them. It also reports registers and
# ports that are read but never driven (WIR-001), which the lint rules above
# pass when a build leaves their drivers out.
# $(call elab_words,BUILD,LOG)
elab_words  = $(GATESYN) --top $(TOP) --stop-after wopt --threads $(NPROC) $(RAM_MACROS) \
              $(foreach lib,$(MACRO_LIBS),--lib $(lib)) -f rtl/stl_$(1).f \
              2>&1 | tee $(2) && ! grep -q '\[WIR-001\]' $(2)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
ASAP7       = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB   = $(ASAP7)/lib/NLDM
SLOW_LIBS   = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS  = $(ASAP7_LIB)/fakeregfile_128x64.lib \
              $(ASAP7_LIB)/fakeregfile_64x64.lib \
              $(ASAP7_LIB)/fakeregfile_32x46.lib
DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macro libraries are given last because the first library sets the time
# unit (picoseconds for the cells, nanoseconds for the macros).
# $(call synth_run,BUILD,OUT_DIR) writes OUT_DIR/$(TOP).v and the reports
synth_run   = $(GATESYN) tools/synth.tcl $(TOP) rtl/stl_$(1).f syn/stl_top.sdc $(2) \
              $(NPROC) "$(DONT_USE)" $(SLOW_LIBS) $(MACRO_LIBS)

# ----------------------------------------------------------------------------
# Place and route (OpenROAD-flow-scripts with the router in place of openroad)
# ----------------------------------------------------------------------------
LAYPNR      ?= $(shell command -v laypnr 2>/dev/null)

# $(call pnr_flow,NETLIST,WORKDIR,TARGET)
pnr_flow    = $(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(1) \
              WORK_HOME=$(2) FLOW_VARIANT=layout NUM_CORES=$(NPROC) $(3)

# ----------------------------------------------------------------------------
# Sign-off reports, gate-level simulation and equivalence
# ----------------------------------------------------------------------------
# $(call pnr_script,WORKDIR,SCRIPT) runs an OpenROAD script of syn/ in the
# flow's environment, after the layout is done
pnr_script  = $(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              OPENROAD_EXE=$(LAYPNR) WORK_HOME=$(1) FLOW_VARIANT=layout \
              NUM_CORES=$(NPROC) run RUN_SCRIPT=$(CURDIR)/$(2) RUN_LOG_NAME_STEM=$(basename $(notdir $(2)))

# The kit's RVT cell models and the macro model. The cells run without their
# specify blocks, so the netlist simulates with zero delay from X.
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                    $(ASAP7)/verilog/stdcell/empty.v
GATES_MODELS      = $(ASAP7_CELL_MODELS) dv/macros/fakeregfile_128x64.v
GATES_RUN         = $(POPPY) sim -f {files} --top {top} --seed {seed} --timescale 1ns/1ps \
                    -nospecify --public-depth 1 -vpi $(COCOTB_VPI)
REPLAY_RUN        = $(POPPY) sim -f {files} --top {top} --timescale 1ns/1ps -nospecify +trace={trace}
GATES_ACTIVITY    = --activity {file} --activity-scope {scope}

# $(call eq_reference,BUILD,OUT_FILE) writes the flat reference of a build
eq_reference = $(GATESYN) ref --top $(TOP) $(RAM_MACROS) --threads $(NPROC) \
               $(foreach lib,$(MACRO_LIBS),--lib $(lib)) -f rtl/stl_$(1).f \
               --findings $(2).findings -o $(2)

EQCHECK ?= eqcheck

# $(call eq_job,REFERENCE,NETLIST,STAGES_DIR) prints the job file. The paths
# are relative to the folder that eqcheck runs in, one level above them.
eq_job = printf '%s\n' \
         "input_paths:" \
         "  - ['$(1)', '$(1).boxes']" \
         "  - ['$(2)', '$(1).boxes']" \
         "verilog_design1_top: '$(TOP)'" \
         "verilog_design2_top: '$(TOP)'" \
         "liberty_files:" \
         $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),"  - '$(lib)'") \
         "mode: replace" \
         "golden_x: free" \
         "coarse_cells: true" \
         "clock: ['clk']" \
         "hints: ['$(3)']" \
         "budget_wall_s: 5400"

# $(call eq_run,DIR,JOB) runs the check in DIR, whose inputs lie in a folder below
eq_run = cd $(1) && $(EQCHECK) --config $(2)
