include tools/tools.mk

SHELL := bash
.DEFAULT_GOAL := help

BUILD_DIR  := build
RTL_LIST   := rtl/rb_rtl.f
MACRO_LIST := rtl/rb_macros.f
BUILDS     := $(sort $(basename $(notdir $(wildcard rtl/builds/*.f))))

MACRO_MODELS := $(filter %.sv,$(shell cat $(MACRO_LIST)))
MACROS       := $(basename $(notdir $(MACRO_MODELS)))

VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format

# DESIGN TOPS
# Lint and elab check TOP in every build. While TOP is empty, every module of
# the RTL list is checked as a top of its own.
TOP := rb_home_slice
RTL_SOURCES := $(filter rtl/%.sv,$(shell cat $(RTL_LIST)))
RTL_MODULES := $(filter-out %_pkg,$(basename $(notdir $(RTL_SOURCES))))
CHECK_TOPS  := $(or $(TOP),$(RTL_MODULES))
CHECK_RUNS  := $(foreach build,$(BUILDS),$(foreach top,$(CHECK_TOPS),$(build)/$(top)))

# Modules that elab keeps as boxes besides the macros (the clock gate cell)
ELAB_BLACKBOXES :=

# TESTS
# Unit test NAME compiles dv/NAME/tb.f with top module tb_rb_NAME.
UNIT_TESTS := ram mem_side req_side filter regs regulator tracker snoop_engine atomic_alu atomic io_port bi_engine
TOP_TESTS  := random_main random_init first_access reset_traffic writeback_read read_error \
  write_error credit_overflow wrong_slice link_credit_error line_reuse miss_stream stale_hit \
  same_bank random_main@agents8 random_main@agents16 random_main@agents64 \
  random_main@trackers32 random_main@trackers64 random_main@ways8 random_main@ways16 \
  partitions remap ecc_inject reserved_overflow counters random_shared hot_line upgrade_race writeback_snoop filter_hit atomics \
  bad_atomic io_coherent full_sets hot_set partition_order atomic_hot stray_answers bad_credit_return reset_snoop atomic_counter \
  full_sets@trackers32 full_sets@ways8 full_sets@ways16 hot_set@ways8 hot_set@ways16 \
  upgrade_lost_copy atomic_self_snoop read_once_store same_set_commit drain_link drain_writeback way_wait_wake \
  drain_free_way atomic_owner atomic_writeback atomic_read_error \
  partition_conflict evict_stream@ways8 victim_request victim_writeback full_filter@trackers32_ways8 \
  io_partial_owned io_full_held io_id_order io_id_overtake io_stream io_refusals io_credit_wait io_reset \
  partition_caps random_main@trackers32_ways8 \
  full_sets+3 full_sets+5 full_sets@ways8+7 \
  random_stash random_stash@agents8 random_stash@trackers32_ways8 random_stash@ways8 \
  io_write_stream req_link_overrun done_burst done_wait done_wait_atomic done_wait_io io_read_dropped_owner upgrade_sole_sharer \
  done_wait_writeback \
  stash_decline_upgrade stash_decline_dirty_owner stash_open_offers stash_two_slices stash_forward_txn stash_write_stale_target \
  stash_from_owner stash_cross_partition stash_self_target stash_read_error stash_write_slow_holder \
  stash_unique_held_owner stash_write_held_owner stash_dropped_owner stash_shared_owner_slow stash_full_set \
  stash_handoff_free_way@ways8 stash_double_compack \
  stash_bad_target stash_io_partial_dirty stash_reset stash_counters io_stash_stream \
  snoop_storm snoop_storm@ways8 \
  scrub_single_bit scrub_double_bit scrub_adjacent_read scrub_way_wait filter_hit_scrub scrub_pass_time@ways16 \
  scrub_interval_change scrub_disable scrub_reset \
  regulate regulate_change regulate_writeback regulate_zero regulate_same_line \
  regulate_io_credit regulate_atomic regulate_reset \
  req_link_no_credit req_link_no_credit@trackers32_ways8 mem_error_same_cycle mem_error_same_cycle@trackers32_ways8 \
  completions_partition \
  $(addprefix layout@,$(BUILDS))

# The longest entries of TOP_TESTS. A parallel make starts their runs of make
# test and make coverage ahead of the others, so that it does not end on one.
LONG_TOP_TESTS := $(filter $(TOP_TESTS),regulate_atomic regulate_change regulate_io_credit \
  regulate scrub_reset scrub_double_bit scrub_single_bit filter_hit_scrub io_coherent \
  partition_conflict filter_hit random_stash)

TEST_BUILD   ?= default
SEED         ?= 1
TEST_TIMEOUT ?= 900
KNOWN_FAILURES := dv/known_failures.txt

# Modules that start from random state in unit test NAME, rb_NAME unless
# RANDOM_START_NAME says otherwise
RANDOM_START_ram := rb_ram_1p rb_ram_1r1w
RANDOM_START_mem_side := rb_mem_port rb_data_buffer rb_mesh_in rb_egress
RANDOM_START_req_side := rb_ingress rb_ingress_charges rb_req_buffer rb_req_lists rb_arbiter rb_filter_scrub \
  rb_ram_fifo
RANDOM_START_filter := rb_filter rb_filter_commit rb_filter_wq rb_filter_bank
RANDOM_START_tracker := rb_tracker rb_tracker_pool rb_trk_park rb_trk_io rb_io_mask
RANDOM_START_snoop_engine := rb_snoop_engine rb_ram_fifo
RANDOM_START_atomic := rb_atomic rb_atomic_alu rb_fifo
random_start = $(if $(filter undefined,$(origin RANDOM_START_$(1))),rb_$(1),$(RANDOM_START_$(1)))

DESIGN_ARGS = -f rtl/builds/$(TEST_BUILD).f -f $(MACRO_LIST)

# The C++ harness runs one top-level test per call, named by +test=NAME.
HARNESS_TOP     := rb_home_slice
HARNESS_DIR     := $(BUILD_DIR)/harness
HARNESS_SOURCES := $(wildcard dv/top/*.cpp)

.PHONY: help lint elab test coverage formal model mutants format-check clean harness

help:
	@echo "make lint | test | coverage | elab | formal | model | mutants | format-check | synth | pnr | pnr-equiv | gl-test | gl-reset | clean"

# LINT
VERILATOR_RUNS := $(addprefix lint-verilator/,$(CHECK_RUNS))
SLANG_RUNS     := $(addprefix lint-slang/,$(CHECK_RUNS))
.PHONY: $(VERILATOR_RUNS) $(SLANG_RUNS)

lint: $(VERILATOR_RUNS) $(SLANG_RUNS)
	@echo "PASS lint: $(words $(CHECK_RUNS)) runs each of Verilator and slang"

$(VERILATOR_RUNS): lint-verilator/%:
	@$(call tool_check,$(VERILATOR),lint)
	$(VERILATOR) --lint-only -Wall --quiet rtl/lint/verilator.vlt \
	  -f rtl/builds/$(*D).f -f $(MACRO_LIST) --top-module $(*F)

# Casts that are needed at one parameter value are useless at another, so
# slang's useless-cast warning is off.
$(SLANG_RUNS): lint-slang/%:
	@$(call tool_check,$(SLANG),lint)
	$(SLANG) --quiet -Wextra -Wno-useless-cast -Werror \
	  -f rtl/builds/$(*D).f -f $(MACRO_LIST) --top $(*F)

format-check:
	@$(call tool_check,$(VERIBLE),format check)
	@status=0; for file in $(RTL_SOURCES) $(MACRO_MODELS); do \
	  $(VERIBLE) --verify $$file > /dev/null 2>&1 || { echo "FAIL format: $$file"; status=1; }; \
	done; exit $$status

# ELAB
ELAB_RUNS := $(addprefix elab/,$(CHECK_RUNS))
.PHONY: $(ELAB_RUNS)

elab: $(ELAB_RUNS)
	@echo "PASS elab: $(words $(CHECK_RUNS)) runs"

$(ELAB_RUNS): elab/%:
	@$(CHECK_SYNTH)
	$(call elab_run,-f rtl/builds/$(*D).f,$(*F),$(MACRO_MODELS),$(MACROS) $(ELAB_BLACKBOXES))

# TEST
# Each run records PASS or FAIL in its folder and never stops make, so that
# the summary sees every test. A test that cannot build or run is a FAIL.
UNIT_RUNS := $(addprefix test-unit/,$(UNIT_TESTS))
TOP_RUNS  := $(addprefix test-top/,$(filter-out layout@%,$(TOP_TESTS)))
LAYOUT_RUNS := $(addprefix test-top/,$(filter layout@%,$(TOP_TESTS)))
.PHONY: $(UNIT_RUNS) $(TOP_RUNS) $(LAYOUT_RUNS)

test: $(addprefix test-top/,$(LONG_TOP_TESTS)) $(UNIT_RUNS) $(TOP_RUNS) $(LAYOUT_RUNS)
	@passed=0; failed=0; unexpected=0; \
	for name in $(UNIT_TESTS:%=unit/%) $(TOP_TESTS:%=top/%); do \
	  test=$${name#*/}; \
	  result=$$(cat $(BUILD_DIR)/test/$$name/result 2>/dev/null || echo FAIL); \
	  reason=$$(awk -v t="$$test" '$$1 == t { $$1 = ""; sub(/^ +/, ""); print; exit }' \
	    $(KNOWN_FAILURES) 2>/dev/null); \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    if [ -n "$$reason" ]; then echo "NOTE $$test passes but is listed as a known failure"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$reason" ]; then echo "KNOWN FAIL $$test: $$reason"; \
	    else unexpected=$$((unexpected + 1)); fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$((failed - unexpected)) known failures, $$unexpected unexpected failures"; \
	[ $$unexpected -eq 0 ]

# The simulator ignores a random-start module that does not exist, so each one
# must have its own file in rtl/. A run stopped by the wall-clock limit
# records TIMEOUT, which the fault campaign does not count as a kill.
$(UNIT_RUNS): test-unit/%:
	@mkdir -p $(BUILD_DIR)/test/unit; exec 9>$(BUILD_DIR)/test/unit/$*.lock; flock 9; \
	dir=$(BUILD_DIR)/test/unit/$*; rm -rf $$dir; mkdir -p $$dir; \
	if { $(CHECK_SIM) && ( for module in $(call random_start,$*); do \
	       [ -f rtl/$$module.sv ] || { echo "FAIL: no rtl/$$module.sv for a random start"; exit 1; }; \
	     done ) && timeout $(TEST_TIMEOUT) \
	    $(call sim_run,$(DESIGN_ARGS) -f dv/$*/tb.f,tb_rb_$*,$(SEED),$(call random_start,$*)); \
	   } > $$dir/sim.log 2>&1; then status=0; else status=$$?; fi; \
	if [ $$status -eq 0 ] && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	  echo PASS > $$dir/result; echo "PASS $*"; \
	elif [ $$status -eq 124 ]; then \
	  echo TIMEOUT > $$dir/result; echo "FAIL $*: stopped after $(TEST_TIMEOUT) s (log in $$dir/sim.log)"; \
	else \
	  echo FAIL > $$dir/result; echo "FAIL $* (log in $$dir/sim.log)"; \
	fi

# Compiles one unit test without running it, for the fault campaign.
UNIT_COMPILES := $(addprefix compile-unit/,$(UNIT_TESTS))
.PHONY: $(UNIT_COMPILES)
$(UNIT_COMPILES): compile-unit/%:
	@$(CHECK_SIM)
	$(call sim_compile,$(DESIGN_ARGS) -f dv/$*/tb.f,tb_rb_$*)

# TOP-LEVEL TESTS
# Entry NAME runs on the default build and NAME@BUILD on another; each build
# gets its own harness, with the build's defines passed to the C++ too. A
# suffix +N runs the entry on seed N instead of SEED, to keep a seed that once
# found a fault.
harness_defines = $(shell sed -n 's/^+define+/-D/p' rtl/builds/$(1).f)
TOP_BUILDS := $(sort default $(foreach t,$(filter-out layout@%,$(TOP_TESTS)),$(if $(findstring @,$(t)),$(firstword $(subst +, ,$(lastword $(subst @, ,$(t))))))))
HARNESS_BUILT := $(addprefix $(HARNESS_DIR)/,$(addsuffix /built,$(TOP_BUILDS)))

# A lock beside each build folder keeps runs from two shells apart.
$(HARNESS_DIR)/%/built: $(HARNESS_SOURCES) $(wildcard dv/top/*.h) $(RTL_SOURCES)
	@mkdir -p $(@D); exec 9>$(@D).lock; flock 9; rm -f $@; \
	if { $(CHECK_SIM) && $(call sim_verilate,-f rtl/builds/$*.f -f $(MACRO_LIST) \
	    -CFLAGS "$(call harness_defines,$*)" $(HARNESS_SOURCES),$(HARNESS_TOP),$(@D)); } \
	    > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "FAIL harness build for $* (log in $(@D)/build.log)"; \
	fi

harness: $(HARNESS_BUILT)

# The flit layout of the C++ models is checked against the package on every
# build, as test layout@BUILD.
LAYOUT_SOURCES := dv/top/layout/rb_layout_probe.sv dv/top/layout/layout_check.cpp dv/top/flits.cpp

$(BUILD_DIR)/layout/%/built: $(LAYOUT_SOURCES) rtl/rb_pkg.sv
	@mkdir -p $(@D); rm -f $@
	@if { $(CHECK_SIM) && $(call sim_verilate,-f rtl/builds/$*.f \
	    -CFLAGS "$(call harness_defines,$*)" $(LAYOUT_SOURCES),rb_layout_probe,$(@D)); } \
	    > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "FAIL layout probe build for $* (log in $(@D)/build.log)"; \
	fi

$(LAYOUT_RUNS): test-top/layout@%: $(BUILD_DIR)/layout/%/built
	@dir=$(BUILD_DIR)/test/top/layout@$*; rm -rf $$dir; mkdir -p $$dir; \
	if [ -f $(BUILD_DIR)/layout/$*/built ] && $(BUILD_DIR)/layout/$*/Vrb_layout_probe > $$dir/sim.log 2>&1 \
	   && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	  echo PASS > $$dir/result; echo "PASS layout@$*"; \
	else \
	  echo FAIL > $$dir/result; echo "FAIL layout@$* (log in $$dir/sim.log)"; \
	fi

# Extra arguments per build: the other builds run short random traffic.
TOP_ARGS_default :=
TOP_ARGS_other   := +cycles=4000

$(TOP_RUNS): test-top/%: harness
	@mkdir -p $(BUILD_DIR)/test/top; exec 9>$(BUILD_DIR)/test/top/$*.lock; flock 9; \
	name=$*; seed=$(SEED); case $$name in *+*) seed=$${name##*+}; name=$${name%+*};; esac; \
	test=$${name%@*}; build=default; \
	case $$name in *@*) build=$${name#*@};; esac; \
	args="$(TOP_ARGS_default)"; [ $$build = default ] || args="$(TOP_ARGS_other)"; \
	dir=$(BUILD_DIR)/test/top/$*; rm -rf $$dir; mkdir -p $$dir; \
	if [ -f $(HARNESS_DIR)/$$build/built ] && timeout $(TEST_TIMEOUT) \
	    $(HARNESS_DIR)/$$build/V$(HARNESS_TOP) +test=$$test +seed=$$seed $$args > $$dir/sim.log 2>&1 \
	   && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	  echo PASS > $$dir/result; echo "PASS $*"; \
	else \
	  echo FAIL > $$dir/result; echo "FAIL $* (log in $$dir/sim.log)"; \
	fi

# COVERAGE BEGIN
# COVERAGE
# Verilator builds the C++ harness and the unit testbenches with line, branch
# and user coverage, and runs the tests of TOP_TESTS and UNIT_TESTS on them.
# Each run leaves its own data file. A known failure counts its coverage and
# does not fail the target; a missing data file, a build that fails or any
# other failed run does.
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR        := $(BUILD_DIR)/coverage
COV_REPORT     := python3 dv/coverage/report.py
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_MIN_LINES    := 90
COV_MIN_BRANCHES := 90
COVER_LIST     := dv/cover/rb_cover.f
COVER_SOURCES  := $(if $(wildcard $(COVER_LIST)),$(filter %.sv,$(shell cat $(COVER_LIST))))
COV_SOURCES    := $(RTL_SOURCES) $(MACRO_MODELS) $(COVER_SOURCES)

# The unit testbenches are compiled without optimisation, since most of them
# run for seconds. The harnesses are compiled at -O1, which took about ten
# minutes of CPU time per harness against seven at -O0 and ran the long
# top-level tests four to five times as fast. At -O2 a harness took the
# better part of an hour. Start-up code (OPT_SLOW) stays at -O0 everywhere.
COV_FLAGS     := --assert --coverage-line --coverage-user -Wno-fatal
# The bind modules import the package, so they follow the design's file list.
COV_BINDS     := $(if $(COVER_SOURCES),-f $(COVER_LIST))
COV_MAKEFLAGS := $(addprefix -MAKEFLAGS ,OPT_FAST=-O0 OPT_GLOBAL=-O0 OPT_SLOW=-O0)
COV_HARNESS_MAKEFLAGS := $(addprefix -MAKEFLAGS ,OPT_FAST=-O1 OPT_GLOBAL=-O0 OPT_SLOW=-O0)
# The register test steps two WAIT counters through 2^32, which ran 814 s at
# -O0 and 96 s at -O2, so its small testbench is optimised.
COV_MAKEFLAGS_regs := $(addprefix -MAKEFLAGS ,OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0)
# The request-side test ran 175 s at -O0 and 32 s at -O1, for 52 s more of
# build. The snoop engine's testbench stays at -O0, because its build at -O1
# had not finished after 12 minutes, against 154 s at -O0.
COV_MAKEFLAGS_req_side := $(addprefix -MAKEFLAGS ,OPT_FAST=-O1 OPT_GLOBAL=-O0 OPT_SLOW=-O0)

# Build of a top-level test entry NAME@BUILD+SEED
test_build = $(or $(word 2,$(subst @, ,$(firstword $(subst +, ,$(1))))),default)

# The entries of TOP_TESTS on these builds are repeated. The small filter of
# ways8 fills its sets and the whole filter under a miss stream.
COV_BUILDS       := default ways8

# Unit tests left out. Verilator took about 17 minutes to translate the
# tracker testbench alone, longer than CI allows, and its C++ build came on
# top of that.
COV_UNIT_SKIPPED := tracker
COV_UNIT_TESTS   := $(filter-out $(COV_UNIT_SKIPPED),$(UNIT_TESTS))
COV_TOP_TESTS    := $(foreach test,$(filter-out layout@%,$(TOP_TESTS)),$(if $(filter $(call test_build,$(test)),$(COV_BUILDS)),$(test)))
COV_UNIT_RUNS    := $(addprefix coverage-unit/,$(COV_UNIT_TESTS))
COV_TOP_RUNS     := $(addprefix coverage-top/,$(COV_TOP_TESTS))
COV_HARNESSES    := $(addprefix $(COV_DIR)/harness/,$(addsuffix /built,$(COV_BUILDS)))

.PHONY: coverage coverage-harness $(COV_UNIT_RUNS) $(COV_TOP_RUNS)

coverage-harness: $(COV_HARNESSES)

# Verilator takes an empty -CFLAGS argument as missing, so the default build
# passes none.
$(COV_DIR)/harness/%/built: $(HARNESS_SOURCES) $(wildcard dv/top/*.h) $(COV_SOURCES)
	@mkdir -p $(@D); rm -f $@; \
	start=$$(date +%s); \
	if { $(call tool_check,$(VERILATOR),coverage) && \
	     $(VERILATOR) --cc --exe --build -j $(NPROC) $(COV_FLAGS) $(COV_HARNESS_MAKEFLAGS) \
	       $(if $(call harness_defines,$*),-CFLAGS "$(call harness_defines,$*)") \
	       --Mdir $(@D) --top-module $(HARNESS_TOP) \
	       -f rtl/builds/$*.f -f $(MACRO_LIST) $(COV_BINDS) $(HARNESS_SOURCES); } > $(@D)/build.log 2>&1; then \
	  touch $@; echo "built coverage harness $* in $$(( $$(date +%s) - start )) s"; \
	else \
	  echo "FAIL coverage harness build for $* (log in $(@D)/build.log)"; \
	fi

$(COV_DIR)/unit/%/built: dv/%/tb.f $(wildcard dv/*/*.sv) $(COV_SOURCES)
	@mkdir -p $(@D); rm -f $@; \
	if { $(call tool_check,$(VERILATOR),coverage) && \
	     $(VERILATOR) --binary --timing -j $(NPROC) $(COV_FLAGS) $(or $(COV_MAKEFLAGS_$*),$(COV_MAKEFLAGS)) \
	       --timescale 1ns/1ps --Mdir $(@D) --top-module tb_rb_$* \
	       $(DESIGN_ARGS) $(COV_BINDS) -f dv/$*/tb.f; } > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "FAIL coverage build of unit test $* (log in $(@D)/build.log)"; \
	fi

# $(1) run folder, $(2) name, $(3) command. Writes PASS or FAIL to the result
# file; the data file is checked by the coverage target.
define coverage_run
dir=$(1); rm -f $$dir/result $$dir/coverage.dat $$dir/sim.log; mkdir -p $$dir; \
if timeout $(TEST_TIMEOUT) $(3) +verilator+coverage+file+$$dir/coverage.dat > $$dir/sim.log 2>&1 \
   && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
  echo PASS > $$dir/result; echo "PASS coverage run $(2)"; \
else \
  echo FAIL > $$dir/result; echo "FAIL coverage run $(2) (log in $$dir/sim.log)"; \
fi
endef

# The unit tests start from zeros here. Random values would reach the
# testbench too, whose checks then see them before reset.
$(COV_UNIT_RUNS): coverage-unit/%: $(COV_DIR)/unit/%/built
	@$(call coverage_run,$(COV_DIR)/unit/$*,$*,$(COV_DIR)/unit/$*/Vtb_rb_$* +verilator+seed+$(SEED))

.SECONDEXPANSION:
$(COV_TOP_RUNS): coverage-top/%: $(COV_DIR)/harness/$$(call test_build,$$*)/built
	@name=$*; seed=$(SEED); case $$name in *+*) seed=$${name##*+}; name=$${name%+*};; esac; \
	build=$(call test_build,$*); args="$(TOP_ARGS_default)"; [ $$build = default ] || args="$(TOP_ARGS_other)"; \
	$(call coverage_run,$(COV_DIR)/top/$*,$*,$(COV_DIR)/harness/$$build/V$(HARNESS_TOP) +test=$${name%@*} +seed=$$seed $$args)

# The harness builds, which every top-level run waits for, and the longest
# runs come first.
coverage: $(COV_HARNESSES) $(addprefix coverage-top/,$(filter $(COV_TOP_TESTS),$(LONG_TOP_TESTS))) \
  $(COV_UNIT_RUNS) $(COV_TOP_RUNS)
	@$(call tool_check,$(VERILATOR_COVERAGE),coverage)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/merged.info $(COV_DIR)/report.txt; \
	status=0; files=; \
	for name in $(COV_UNIT_TESTS:%=unit/%) $(COV_TOP_TESTS:%=top/%); do \
	  test=$${name#*/}; dir=$(COV_DIR)/$$name; \
	  reason=$$(awk -v t="$$test" '$$1 == t { $$1 = ""; sub(/^ +/, ""); print; exit }' $(KNOWN_FAILURES) 2>/dev/null); \
	  if [ ! -s $$dir/coverage.dat ]; then \
	    echo "FAIL $$test left no coverage data"; status=1; \
	  else \
	    files="$$files $$dir/coverage.dat"; \
	  fi; \
	  if [ "$$(cat $$dir/result 2>/dev/null)" != PASS ]; then \
	    if [ -n "$$reason" ]; then echo "KNOWN FAIL $$test: $$reason"; \
	    else echo "FAIL $$test (log in $$dir/sim.log)"; status=1; fi; \
	  fi; \
	done; \
	[ -n "$$files" ] && $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$files \
	  && $(VERILATOR_COVERAGE) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat || status=1; \
	$(COV_REPORT) $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) --source rtl/ \
	  --cover-source rtl/ $(if $(COVER_SOURCES),--cover-source dv/cover/) \
	  --min-lines $(COV_MIN_LINES) --min-branches $(COV_MIN_BRANCHES) \
	  --misses $(COV_DIR)/misses.txt | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	exit $$status
# COVERAGE END

# FORMAL
# Every dv/formal/DIR/NAME.sby is a proof named NAME. Each run prints its PASS
# or FAIL line with the run time and keeps it in build/formal/NAME.result, and
# the summary fails on any proof without a PASS.
FORMAL_JOBS    := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_PROOFS  := $(basename $(notdir $(FORMAL_JOBS)))
FORMAL_RUNS    := $(addprefix formal/,$(FORMAL_PROOFS))
FORMAL_TIMEOUT ?= 600
.PHONY: $(FORMAL_RUNS)

formal: $(FORMAL_RUNS)
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "FAIL formal: no dv/formal/*/*.sby"; exit 1; }
	@passed=0; failed=0; \
	for name in $(FORMAL_PROOFS); do \
	  if grep -q '^PASS' $(BUILD_DIR)/formal/$$name.result 2>/dev/null; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed proofs passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(FORMAL_RUNS): formal/%:
	@mkdir -p $(BUILD_DIR)/formal; \
	dv/formal/run.sh $(filter %/$*.sby,$(FORMAL_JOBS)) $(FORMAL_TIMEOUT) \
	  | tee $(BUILD_DIR)/formal/$*.result

# MODELS AND MUTANTS
model:
	dv/murphi/run_model.sh protocol
	dv/murphi/run_model.sh pipeline
	dv/murphi/run_model.sh stash

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD_DIR) obj_dir

# SYNTHESIS BEGIN
# SYNTHESIS
# Each unit is built at BUILD into build/syn/BUILD/UNIT with the SRAM macros
# as library cells. The estimate, which counts the buffering that layout
# adds, is the figure that must meet the clock. The slack of the bare netlist
# is printed beside it for information.
UNIT          ?= rb_home_slice
BUILD         ?= default
SYNTH_SDC     := syn/constraints.sdc
SYNTH_ROOT     = $(BUILD_DIR)/syn/$(BUILD)
SYNTH_UNITS   := $(filter-out $(MACROS),$(RTL_MODULES))
SYNTH_RESET   := rst_ni
SYNTH_STAGES  := a1 f1 f2 f3 f4 f5
SYNTH_TIMEOUT ?= 10800
SYNTH_KEEP_STAGES ?=
SYNTH_RUNS    := $(addprefix synth-unit/,$(SYNTH_UNITS))

.PHONY: synth synth-units $(SYNTH_RUNS)

# $(1) unit. summary.txt appears only when synthesis and every report passed.
define synth_one
dir=$(SYNTH_ROOT)/$(1); rm -rf $$dir; mkdir -p $$dir; \
if [ ! -f rtl/builds/$(BUILD).f ]; then \
  echo "FAIL synthesis of $(1): there is no rtl/builds/$(BUILD).f"; false; \
elif [ -z "$(filter $(1),$(SYNTH_UNITS))" ]; then \
  echo "FAIL synthesis of $(1): not a unit of $(RTL_LIST)"; false; \
else \
  $(CHECK_SYNTH) || exit 1; \
  start=$$(date +%s); \
  timeout -k 60 $(SYNTH_TIMEOUT) $(call synth_unit,rtl/builds/$(BUILD).f,$(1),$(SYNTH_SDC),$$dir,$(SYNTH_RESET),$(SYNTH_STAGES),$(if $(SYNTH_KEEP_STAGES),$$dir/stages)); \
  status=$$?; \
  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
    echo "FAIL synthesis of $(1): stopped after $(SYNTH_TIMEOUT) s (log in $$dir/synth.log)"; false; \
  elif [ $$status -ne 0 ]; then \
    echo "FAIL synthesis of $(1): exit status $$status (log in $$dir/synth.log)"; false; \
  else \
    $(call synth_summary,$$dir,$(1),$(BUILD)) && \
    echo "seconds $$(( $$(date +%s) - start ))" >> $$dir/summary.txt; \
  fi; \
fi
endef

# $(1) units. Prints cells, area and slack of each, then the worst paths of
# every unit with negative slack. Fails if a summary is missing or incomplete,
# or if an estimate misses the clock.
define synth_table
status=0; \
printf '%-18s %8s %10s %10s %9s %10s %12s %8s %8s\n' unit cells area_um2 slack_est headroom wns tns warnings seconds; \
for unit in $(1); do \
  file=$(SYNTH_ROOT)/$$unit/summary.txt; \
  awk -v unit=$$unit ' \
    { value[$$1] = $$2 } \
    END { \
      count = split("cells area slack_estimate headroom wns tns warnings seconds", keys, " "); \
      for (i = 1; i <= count; i++) if (!(keys[i] in value)) exit 1; \
      printf "%-18s %8s %10s %10s %9s %10s %12s %8s %8s\n", unit, value["cells"], value["area"], \
        value["slack_estimate"], value["headroom"], value["wns"], value["tns"], value["warnings"], \
        value["seconds"] \
    }' $$file 2>/dev/null || { echo "FAIL $$unit: no complete summary in $$file"; status=1; }; \
  estimate=$$(awk '$$1 == "slack_estimate" { print $$2 }' $$file 2>/dev/null); \
  if [ -n "$$estimate" ] && [ "$$estimate" != - ] && awk -v e="$$estimate" 'BEGIN { exit !(e + 0 < 0) }'; then \
    echo "FAIL $$unit: the estimate misses the clock by $${estimate#-} ps"; status=1; \
  fi; \
done; \
for unit in $(1); do \
  file=$(SYNTH_ROOT)/$$unit/summary.txt; \
  [ -f $$file ] && awk -v unit=$$unit ' \
    ($$1 == "path_estimate" || $$1 == "path_netlist") && $$2 + 0 < 0 && !seen[$$1]++ { \
      printf "%s worst path, %s: slack %s ps, depth %s, %s -> %s\n", unit, substr($$1, 6), $$2, $$3, $$4, $$5 } \
    $$1 == "stage" && $$3 + 0 < 0 { \
      printf "%s worst path into %s: slack %s ps, depth %s, %s -> %s\n", unit, $$2, $$3, $$4, $$5, $$6 }' $$file; \
done; \
exit $$status
endef

synth:
	@$(call synth_one,$(UNIT))
	@$(call synth_table,$(UNIT))

# One failed unit does not stop the others; the table then fails.
$(SYNTH_RUNS): synth-unit/%:
	@echo "synthesis of $*"; $(call synth_one,$*) || true

synth-units: $(SYNTH_RUNS)
	@$(call synth_table,$(SYNTH_UNITS))
# SYNTHESIS END

# LAYOUT
# Each unit of LAYOUT_UNITS is synthesized at LAYOUT_BUILD, then placed and
# routed by the stock flow with syn/config.mk into build/pnr/BUILD/UNIT.
# The slice is far past 40,000 cells even at the reduced build, so the units
# below it are laid out one by one.
LAYOUT_BUILD   ?= trackers32_ways8
LAYOUT_UNITS   ?= rb_ingress rb_req_buffer rb_arbiter rb_filter rb_tracker rb_snoop_engine \
  rb_data_buffer rb_atomic rb_mem_port rb_mesh_in rb_egress rb_io_port rb_regs rb_filter_scrub \
  rb_regulator
LAYOUT_CONFIG  := syn/config.mk
LAYOUT_CHECK   := python3 syn/pnr_check.py
LAYOUT_TIMEOUT ?= 5400
LAYOUT_ROOT     = $(BUILD_DIR)/pnr/$(LAYOUT_BUILD)
layout_results  = $(LAYOUT_ROOT)/$(1)/results/asap7/riverbank/base
LAYOUT_RUNS    := $(addprefix pnr-unit/,$(LAYOUT_UNITS))

.PHONY: pnr $(LAYOUT_RUNS)

# Every unit runs even when another fails (-k). The check then reads every
# final report, and pnr fails if a run or the check failed.
pnr:
	@$(MAKE) --no-print-directory -k $(LAYOUT_RUNS); status=$$?; \
	$(LAYOUT_CHECK) $(addprefix $(LAYOUT_ROOT)/,$(LAYOUT_UNITS)) || status=1; \
	exit $$status

$(LAYOUT_RUNS): pnr-unit/%:
	@$(CHECK_ROUTER)
	@echo "layout of $* at $(LAYOUT_BUILD)"; \
	dir=$(LAYOUT_ROOT)/$*; results=$(call layout_results,$*); rm -rf $$dir; \
	if ! $(MAKE) --no-print-directory synth UNIT=$* BUILD=$(LAYOUT_BUILD) SYNTH_KEEP_STAGES=1 > /dev/null; then \
	  echo "FAIL synthesis of $* (log in $(BUILD_DIR)/syn/$(LAYOUT_BUILD)/$*/synth.log)"; false; \
	else \
	  mkdir -p $$results && \
	  cp $(BUILD_DIR)/syn/$(LAYOUT_BUILD)/$*/$*.v $$results/1_2_yosys.v && \
	  cp $(SYNTH_SDC) $$results/1_2_yosys.sdc && \
	  { timeout -k 60 $(LAYOUT_TIMEOUT) $(call layout_run,$(LAYOUT_CONFIG),$$dir,$$results,$*,$(BUILD_DIR)/syn/$(LAYOUT_BUILD)/$*/$*.v,$(NPROC),finish) \
	    > $$dir/flow.log 2>&1 || { echo "FAIL layout of $* (log in $$dir/flow.log)"; false; }; }; \
	fi

# GATE-LEVEL SIMULATION
# The synthesized slice of LAYOUT_BUILD runs one top-level test in the C++
# harness with the kit's cell models and the macro models, with the same
# checks as on the RTL. gl-reset starts the netlist from X and checks that
# every control output is known once reset is released.
GL_NETLIST = $(BUILD_DIR)/syn/$(LAYOUT_BUILD)/$(HARNESS_TOP)/$(HARNESS_TOP).v
GL_CELLS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GL_DIR     = $(BUILD_DIR)/gl/$(LAYOUT_BUILD)
GL_PKG_ARGS = $(shell grep '^+define+' rtl/builds/$(LAYOUT_BUILD).f) +incdir+rtl/include rtl/rb_pkg.sv
GL_TEST   ?= random_main
GL_ARGS   ?= $(TOP_ARGS_other)

.PHONY: gl-test gl-reset

# The netlist follows the RTL, so a changed unit is never simulated from an
# older synthesis.
$(GL_NETLIST): $(RTL_SOURCES) rtl/builds/$(LAYOUT_BUILD).f
	$(MAKE) --no-print-directory synth UNIT=$(HARNESS_TOP) BUILD=$(LAYOUT_BUILD)

$(GL_DIR)/harness/built: $(GL_NETLIST) $(HARNESS_SOURCES) $(wildcard dv/top/*.h) $(MACRO_MODELS)
	@$(CHECK_SIM)
	@[ -n "$(GL_CELLS)" ] || { echo "FAIL: no ASAP7 cell models under $(FLOW_HOME)"; false; }
	@mkdir -p $(@D); rm -f $@; \
	if $(call sim_verilate,$(GL_NETLIST) $(GL_CELLS) $(MACRO_MODELS) -Wno-fatal \
	    -CFLAGS "$(call harness_defines,$(LAYOUT_BUILD))" $(HARNESS_SOURCES),$(HARNESS_TOP),$(@D)) \
	    > $(@D)/build.log 2>&1; then \
	  touch $@; \
	else \
	  echo "FAIL gate-level harness build (log in $(@D)/build.log)"; false; \
	fi

gl-test: $(GL_DIR)/harness/built
	@dir=$(GL_DIR)/test/$(GL_TEST); rm -rf $$dir; mkdir -p $$dir; \
	if timeout $(TEST_TIMEOUT) $(GL_DIR)/harness/V$(HARNESS_TOP) +test=$(GL_TEST) +seed=$(SEED) $(GL_ARGS) \
	    > $$dir/sim.log 2>&1 && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	  echo "PASS gate-level $(GL_TEST) at $(LAYOUT_BUILD)"; \
	else \
	  echo "FAIL gate-level $(GL_TEST) at $(LAYOUT_BUILD) (log in $$dir/sim.log)"; false; \
	fi

gl-reset: $(GL_NETLIST)
	@$(CHECK_SIM)
	@[ -n "$(GL_CELLS)" ] || { echo "FAIL: no ASAP7 cell models under $(FLOW_HOME)"; false; }
	@dir=$(GL_DIR)/reset; rm -rf $$dir; mkdir -p $$dir; \
	if timeout $(TEST_TIMEOUT) $(call sim_run,$(GL_NETLIST) $(GL_CELLS) $(MACRO_MODELS) \
	    $(GL_PKG_ARGS) dv/gl/tb_gl_reset.sv,tb_gl_reset,$(SEED),) > $$dir/sim.log 2>&1 \
	   && grep -q '^PASS' $$dir/sim.log && ! grep -q '^FAIL' $$dir/sim.log; then \
	  echo "PASS gate-level reset from X at $(LAYOUT_BUILD)"; \
	else \
	  echo "FAIL gate-level reset from X at $(LAYOUT_BUILD) (log in $$dir/sim.log)"; false; \
	fi

# EQUIVALENCE
# Each routed netlist of make pnr is proved equal to the RTL of its unit at
# LAYOUT_BUILD, guided by the inner stages of its synthesis. Only a proof
# passes; no answer within the budget is a failure.
LAYOUT_EQUIV_RUNS := $(addprefix pnr-equiv/,$(LAYOUT_UNITS))
.PHONY: pnr-equiv $(LAYOUT_EQUIV_RUNS)

# Every unit is tried even when another fails (-k), and the summary fails
# unless each one left a PASS.
pnr-equiv:
	@$(MAKE) --no-print-directory -k $(LAYOUT_EQUIV_RUNS); \
	status=0; for unit in $(LAYOUT_UNITS); do \
	  result=$$(cat $(LAYOUT_ROOT)/$$unit/equiv/result 2>/dev/null || echo FAIL); \
	  echo "$$result equivalence of $$unit at $(LAYOUT_BUILD)"; [ $$result = PASS ] || status=1; \
	done; exit $$status

$(LAYOUT_EQUIV_RUNS): pnr-equiv/%:
	@$(CHECK_EQUIV)
	@$(CHECK_SYNTH)
	@dir=$(LAYOUT_ROOT)/$*/equiv; netlist=$(call layout_results,$*)/6_final.v; \
	stages=$(BUILD_DIR)/syn/$(LAYOUT_BUILD)/$*/stages; rm -rf $$dir; mkdir -p $$dir/out; \
	echo FAIL > $$dir/result; \
	if [ ! -f $$netlist ] || [ ! -d $$stages ]; then \
	  echo "FAIL equivalence of $*: no routed netlist $$netlist or no synthesis stages $$stages"; false; \
	elif ! $(call equiv_reference,-f rtl/builds/$(LAYOUT_BUILD).f,$*,$$dir/out/ref.v) > $$dir/reference.log 2>&1; then \
	  echo "FAIL equivalence of $*: no reference (log in $$dir/reference.log)"; false; \
	else \
	  cp $$netlist $$dir/out/net.v; cp -r $$stages $$dir/out/st; \
	  ( $(call equiv_run,$$dir,$*,clk_i,st,) ); status=$$?; \
	  if [ $$status -eq 0 ]; then echo PASS > $$dir/result; echo "PASS equivalence of $*"; \
	  else echo "FAIL equivalence of $*: exit status $$status (log in $$dir/equiv.log)"; false; fi; \
	fi
