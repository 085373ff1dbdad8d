# TOOL COMMANDS
SIM    ?= poppy
SYNTH  ?= gatesyn
ROUTER ?= laypnr
EQUIV  ?= eqcheck

NPROC ?= $(shell nproc)

# TOOL CHECK
# $(1) command, $(2) step. Expands to a shell command that fails when the
# command is missing.
tool_check = command -v $(firstword $(1)) >/dev/null 2>&1 || { echo "FAIL: $(2) needs $(firstword $(1)), which is not on PATH" >&2; false; }

CHECK_SIM    = $(call tool_check,$(SIM),simulation)
CHECK_SYNTH  = $(call tool_check,$(SYNTH),synthesis)
CHECK_ROUTER = $(call tool_check,$(ROUTER),layout)
CHECK_EQUIV  = $(call tool_check,$(EQUIV),equivalence)

# SIMULATION
# The simulator runs four-state with assertions on and exits non-zero on an
# $error, $fatal or failed assertion.
SIM_FLAGS = --timescale 1ns/1ps

# $(1) source and option-file arguments, $(2) top, $(3) seed, $(4) modules
# that start from random two-state values drawn from the seed
sim_run = $(SIM) sim $(SIM_FLAGS) $(1) --top $(2) --seed $(3) \
  $(if $(strip $(4)),--two-state=random:$(3) $(addprefix --two-state-module ,$(4)))

# $(1) arguments, $(2) top: compile and elaborate only
sim_compile = $(SIM) sim $(SIM_FLAGS) $(1) --top $(2) --lint-only

# C++ HARNESS
# $(1) sources, option files and C++ files, $(2) top, $(3) build folder
sim_verilate = $(SIM) verilate --cc --exe --build -j $(NPROC) --assert --timing \
  -CFLAGS -O2 --Mdir $(3) --top-module $(2) $(1)

# ELABORATION CHECK
# Chip rules refuse latches, combinational loops, and undriven or multiply
# driven nets. Macro models are read as trusted sources and kept as boxes.
ELAB_FLAGS = --rules chip --no-latches

# $(1) arguments, $(2) top, $(3) trusted model files, $(4) black-box modules
elab_run = $(SYNTH) lint --top $(2) $(ELAB_FLAGS) $(1) \
  $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4))

# SYNTHESIS
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macros' libraries go last because the first library sets the time unit.
# Registers keep their polarity so that equivalence can pair them.
# $(1) arguments, $(2) top, $(3) SDC file, $(4) netlist, $(5) stages folder
synth_run = $(SYNTH) --top $(2) \
  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
  --threads $(NPROC) --sdc $(3) --same-polarity --stages $(5) -o $(4) $(1)

# SYNTHESIS WITH REPORTS
# The script writes the netlist, its reports and synth.log into the output
# folder. The summary helper reads them and writes summary.txt, or fails.
SYNTH_SCRIPT  = tools/synth.tcl
SYNTH_SUMMARY = python3 tools/synth_summary.py

# $(1) file lists, $(2) top, $(3) SDC file, $(4) output folder, which must
# exist, $(5) reset port, $(6) prefixes of pipeline stage registers, $(7)
# folder for the inner stages that equivalence reads, or empty
synth_unit = $(SYNTH) $(SYNTH_SCRIPT) -top $(2) -sdc $(3) -out $(4) \
  $(addprefix -list ,$(1)) $(if $(strip $(7)),-stages_dir $(7)) \
  $(addprefix -lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
  $(addprefix -reset ,$(5)) $(addprefix -stage ,$(6)) \
  -threads $(NPROC) > $(4)/synth.log 2>&1

# $(1) output folder, $(2) unit, $(3) build
synth_summary = $(SYNTH_SUMMARY) $(1) $(2) $(3)

# EQUIVALENCE
# $(1) arguments, $(2) top, $(3) reference netlist to write
equiv_reference = $(SYNTH) ref --top $(2) \
  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) -o $(3) $(1)

# The checker refuses inputs in its working folder and paths through links, so
# it runs in $(1) with reference and netlist in $(1)/out. Only exit status 0
# is a proof; 2 (no answer) can hide a real difference.
# $(1) work folder, $(2) top, $(3) clock port, $(4) stages folder under
# $(1)/out or empty, $(5) wall-clock budget in seconds or empty
EQUIV_BUDGET ?= 3600
define equiv_run
cd $(1) && { \
  echo "input_paths:"; \
  echo "  - ['out/ref.v', 'out/ref.v.boxes']"; \
  echo "  - ['out/net.v', 'out/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['$(3)']"; \
  $(if $(strip $(4)),echo "hints: ['out/$(4)']";) \
  echo "budget_wall_s: $(or $(strip $(5)),$(EQUIV_BUDGET))"; \
} > job.yaml && $(EQUIV) --config job.yaml > equiv.log 2>&1
endef
empty :=
space := $(empty) $(empty)
comma := ,

# LAYOUT
# The stock flow runs with the router in place of its own tool. Its make
# redoes synthesis unless both files that synthesis would write are marked
# as up to date with -o, so the caller copies netlist and SDC there first.
ROUTER_EXE = $(shell command -v $(ROUTER))

# $(1) flow config, $(2) flow work folder, $(3) flow results folder, $(4) top,
# $(5) netlist, $(6) cores, $(7) flow target
layout_run = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) DESIGN_NAME=$(4) \
  SYNTH_NETLIST_FILES=$(abspath $(5)) OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(6) \
  -o $(abspath $(3))/1_2_yosys.v -o $(abspath $(3))/1_2_yosys.sdc $(7)

# TOOL PRESENCE
.PHONY: check-tools
check-tools:
	@$(CHECK_SIM)
	@$(CHECK_SYNTH)
	@$(CHECK_ROUTER)
	@$(CHECK_EQUIV)
	@echo "PASS check-tools"
