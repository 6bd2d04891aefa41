# Sadalsuud-LNK build, lint, test and implementation targets.

BUILD    ?= build
JOBS     ?= 2
VERILATOR ?= verilator
SLANG    ?= slang
YOSYS    ?= yosys
BUILDS   := large small

RTL_F    := rtl/sdl.f
VLT      := rtl/lint/verilator.vlt
TB_F     := dv/tb.f
LANE_TB_F := dv/unit/lane/lane_tb.f

# Gate-wire elimination (-fno-gate) is turned off because it took four fifths of the
# verilation time of the top-level testbench and gave no measurable simulation speed.
# Code that runs once (constructors, the coverage point table) compiles at -O0 and the rest
# at -O1. The coverage point table of the small top-level testbench, one function of 14,460
# calls, took over ten minutes of CPU to compile at -O1 and 20 s at -O0.
TB_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
            --timescale 1ps/1fs --no-sched-zero-delay \
            --x-initial unique --x-assign unique -O2 -fno-gate -j $(JOBS) \
            $(addprefix -MAKEFLAGS ,$(TB_CXX_OPT)) -CFLAGS -fno-var-tracking-assignments

.PHONY: all lint lint-table elab test test-lists tbs test-top test-large test-lane test-dll test-mac regress mutants mutants-ci \
        model clean

all: lint elab test

# LINT
lint: lint-table
	@for b in $(BUILDS); do \
	  echo "verilator -Wall: sdl_codec_$$b"; \
	  $(VERILATOR) --lint-only -Wall $(VLT) -F $(RTL_F) --top-module sdl_codec_$$b || exit 1; \
	  echo "slang: sdl_codec_$$b"; \
	  $(SLANG) -q -F $(RTL_F) --top sdl_codec_$$b || exit 1; \
	done

lint-table:
	@python3 rtl/sdl_ctrl_table_gen.py | diff -q - rtl/sdl_ctrl_table.svh \
	  || (echo "rtl/sdl_ctrl_table.svh does not match its generator"; exit 1)

# ELABORATION
# The RAM wrappers instantiate the platform's memory macros under SYNTHESIS, so their
# Liberty views are read first as black boxes.
FLOW_HOME ?= /opt/orfs/flow
MACRO_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram*.lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile*.lib)

elab:
	@test -n "$(MACRO_LIBS)" || (echo "no memory macro Liberty files under $(FLOW_HOME)"; exit 1)
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "yosys: sdl_codec_$$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$b.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
	    read_slang -F $(RTL_F) --top sdl_codec_$$b; \
	    hierarchy -check -top sdl_codec_$$b; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || exit 1; \
	done

# TESTS
# Every testbench is built once with line and user coverage, and each test leaves its own
# data file under $(COV_DIR)/data, so make coverage reports on the runs of make test.
COV_DIR   ?= $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user dv/coverage/testbench.vlt
TB_BUILD_FLAGS := $(TB_FLAGS) $(COV_FLAGS)

# TESTBENCH BUILD
# Verilator inlines every test task into the initial block that calls them, which becomes
# C++ coroutines of up to about 100,000 lines in the top-level and the data link
# testbenches. gcc took over seven minutes on the longest at -O1 and 43 s at -O0, and 14
# minutes on one of 59,000 lines, so every file with a coroutine over 10,000 lines is
# compiled at -O0, with the precompiled header of the -O0 run-once code, which saves the
# 2 s that each file would take to read the model headers. The test code mostly waits on
# the design. Every generated file is
# compiled on its own (--output-groups 0), so that a coroutine does not share a unit with
# design code, and the compile joins the job slots of the calling make.
TB_CC_FLAGS := $(subst --binary,--cc --exe --main,$(TB_BUILD_FLAGS)) --output-groups 0

# The Verilator run-time objects (verilated.o and the like) are compiled with the same
# flags in every testbench, so they go through ccache, when it is installed, and only the
# first testbench compiles them. The generated files do not, because hashing the
# precompiled header of a top-level testbench for every file costs more than it saves.
TB_CACHE := $(if $(shell command -v ccache),ccache)
TB_CACHE_DIR := $(abspath $(BUILD))/ccache

# folder, model name, Verilator arguments
define tb_build
	@mkdir -p $(1)
	$(VERILATOR) $(TB_CC_FLAGS) -Mdir $(1) -F $(RTL_F) $(3) -o $(2) > $(1)/build.log 2>&1 \
	  || (tail -40 $(1)/build.log; exit 1)
	@cd $(1) && tasks=$$(awk '/^VlCoroutine .*\{$$/ { start = FNR } \
	  /^}$$/ && start { if (FNR - start > 10000) long[FILENAME] = 1; start = 0 } \
	  END { for (file in long) print file }' $(2)___024root__*.cpp); \
	  { for file in $$tasks; do \
	    printf '%s: override private OPT_FAST := -O0\n%s: override private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)\n%s: $$(VK_PCH_H).slow.gch\n' \
	      $${file%.cpp}.o $${file%.cpp}.o $${file%.cpp}.o; \
	  done; \
	  echo '$$(VK_GLOBAL_OBJS): override OBJCACHE := $(TB_CACHE)'; } \
	  | CCACHE_DIR=$(TB_CACHE_DIR) $(MAKE) --no-print-directory -f $(2).mk -f - $(TB_CXX_OPT) $(2) >> build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
endef

RUN_TESTS := bash dv/run_tests.sh

# LIST SUITES
# coverage folder and time limit, simulator, list, log folder, known failures
SUITE_top_large := COVERAGE_DIR=$(COV_DIR)/data/top_large TEST_TIME_LIMIT=1200 $(BUILD)/tb_large/Vsdl_tb_top \
  dv/tests/cases/large.list $(BUILD)/tb_large dv/tests/cases/known_fail_large.list
SUITE_top_small := COVERAGE_DIR=$(COV_DIR)/data/top_small $(BUILD)/tb_small/Vsdl_tb_top \
  dv/tests/cases/small.list $(BUILD)/tb_small dv/tests/cases/known_fail.list
SUITE_dll_small := COVERAGE_DIR=$(COV_DIR)/data/dll_small $(BUILD)/tb_dll_small/Vtb_sdl_dll \
  dv/unit/dll/dll.list $(BUILD)/tb_dll_small dv/unit/dll/known_fail.list
SUITE_dll_large := COVERAGE_DIR=$(COV_DIR)/data/dll_large $(BUILD)/tb_dll_large/Vtb_sdl_dll \
  dv/unit/dll/dll.list $(BUILD)/tb_dll_large dv/unit/dll/known_fail.list
SUITE_mac_small := COVERAGE_DIR=$(COV_DIR)/data/mac_small $(BUILD)/tb_mac_small/Vtb_sdl_mac \
  dv/unit/mac/mac.list $(BUILD)/tb_mac_small dv/unit/mac/known_fail.list
SUITE_mac_large := COVERAGE_DIR=$(COV_DIR)/data/mac_large $(BUILD)/tb_mac_large/Vtb_sdl_mac \
  dv/unit/mac/mac.list $(BUILD)/tb_mac_large dv/unit/mac/known_fail.list

# Every list of make test runs from one pool of jobs, so that no list waits for the
# longest test of the list before it. The lane testbenches run on their own, ahead of it.
test: test-lane test-lists

test-lists: $(BUILD)/tb_large/Vsdl_tb_top $(BUILD)/tb_small/Vsdl_tb_top \
            $(BUILD)/tb_dll_small/Vtb_sdl_dll $(BUILD)/tb_dll_large/Vtb_sdl_dll \
            $(BUILD)/tb_mac_small/Vtb_sdl_mac $(BUILD)/tb_mac_large/Vtb_sdl_mac
	TEST_FIRST="$(LONG_TESTS)" $(RUN_TESTS) $(SUITE_top_large) -- $(SUITE_top_small) -- \
	  $(SUITE_dll_small) -- $(SUITE_dll_large) -- $(SUITE_mac_small) -- $(SUITE_mac_large)

# the longest tests, started first in this order
LONG_TESTS := qos_share_random qos_share qos_share_100m retry_target lane_ppm

# the testbench binaries, which build side by side with make -j tbs, longest first
tbs: $(BUILD)/tb_large/Vsdl_tb_top $(BUILD)/tb_small/Vsdl_tb_top $(BUILD)/tb_lane/Vtb_sdl_lane $(BUILD)/tb_mlane_rx/Vtb_sdl_mlane_rx \
     $(BUILD)/tb_dll_small/Vtb_sdl_dll $(BUILD)/tb_dll_large/Vtb_sdl_dll \
     $(BUILD)/tb_mac_small/Vtb_sdl_mac $(BUILD)/tb_mac_large/Vtb_sdl_mac

$(BUILD)/tb_small/Vsdl_tb_top: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/tb/*.sv dv/tests/*.svh dv/tb.f dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_small,Vsdl_tb_top,-F $(TB_F) -GBUILD_SMALL=1 --top-module sdl_tb_top)

test-top: $(BUILD)/tb_small/Vsdl_tb_top
	TEST_FIRST="$(LONG_TESTS)" $(RUN_TESTS) $(SUITE_top_small)

$(BUILD)/tb_large/Vsdl_tb_top: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/tb/*.sv dv/tests/*.svh dv/tb.f dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_large,Vsdl_tb_top,-F $(TB_F) -GBUILD_SMALL=0 --top-module sdl_tb_top)

test-large: $(BUILD)/tb_large/Vsdl_tb_top
	TEST_FIRST="$(LONG_TESTS)" $(RUN_TESTS) $(SUITE_top_large)

$(BUILD)/tb_lane/Vtb_sdl_lane: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/unit/lane/* dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_lane,Vtb_sdl_lane,-F $(LANE_TB_F) --top-module tb_sdl_lane)

$(BUILD)/tb_mlane_rx/Vtb_sdl_mlane_rx: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/unit/lane/* dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_mlane_rx,Vtb_sdl_mlane_rx,-F dv/unit/lane/mlane_rx_tb.f --top-module tb_sdl_mlane_rx)

# The lane testbenches run every case in one simulation and count the failures.
test-lane: $(BUILD)/tb_lane/Vtb_sdl_lane $(BUILD)/tb_mlane_rx/Vtb_sdl_mlane_rx
	@mkdir -p $(COV_DIR)/data/lane
	@rm -f $(COV_DIR)/data/lane/lane_1.dat $(COV_DIR)/data/lane/mlane_rx_1.dat
	$(BUILD)/tb_lane/Vtb_sdl_lane +SEED=1 +verilator+coverage+file+$(COV_DIR)/data/lane/lane_1.dat \
	  | tee $(BUILD)/tb_lane/run.log
	@grep -q "^0 failed\|, 0 failed" $(BUILD)/tb_lane/run.log
	$(BUILD)/tb_mlane_rx/Vtb_sdl_mlane_rx +SEED=1 +verilator+coverage+file+$(COV_DIR)/data/lane/mlane_rx_1.dat \
	  | tee $(BUILD)/tb_mlane_rx/run.log
	@grep -q "^0 failed\|, 0 failed" $(BUILD)/tb_mlane_rx/run.log

DLL_TB_F := dv/unit/dll/dll_tb.f

$(BUILD)/tb_dll_%/Vtb_sdl_dll: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/unit/dll/* dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_dll_$*,Vtb_sdl_dll,-F $(DLL_TB_F) -GLARGE=$(if $(filter large,$*),1,0) --top-module tb_sdl_dll)

test-dll: $(BUILD)/tb_dll_small/Vtb_sdl_dll $(BUILD)/tb_dll_large/Vtb_sdl_dll
	$(RUN_TESTS) $(SUITE_dll_small) -- $(SUITE_dll_large)

MAC_TB_F := dv/unit/mac/mac_tb.f

$(BUILD)/tb_mac_%/Vtb_sdl_mac: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/unit/mac/* dv/coverage/testbench.vlt)
	$(call tb_build,$(BUILD)/tb_mac_$*,Vtb_sdl_mac,-F $(MAC_TB_F) -GLARGE=$(if $(filter large,$*),1,0) --top-module tb_sdl_mac)

test-mac: $(BUILD)/tb_mac_small/Vtb_sdl_mac $(BUILD)/tb_mac_large/Vtb_sdl_mac
	$(RUN_TESTS) $(SUITE_mac_small) -- $(SUITE_mac_large)

# REGRESSION (outside CI)
# Every seed of the random tests that make test runs with fewer seeds, on the testbenches
# of make test.
regress: $(BUILD)/tb_small/Vsdl_tb_top $(BUILD)/tb_large/Vsdl_tb_top
	COVERAGE_DIR=$(COV_DIR)/regress/top_small $(RUN_TESTS) $(BUILD)/tb_small/Vsdl_tb_top \
	  dv/tests/cases/regress_small.list $(BUILD)/regress_small dv/tests/cases/known_fail.list
	COVERAGE_DIR=$(COV_DIR)/regress/top_large TEST_TIME_LIMIT=1200 $(RUN_TESTS) $(BUILD)/tb_large/Vsdl_tb_top \
	  dv/tests/cases/regress_large.list $(BUILD)/regress_large dv/tests/cases/known_fail_large.list

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of rtl/. CI runs
# the share of the units whose own tests pass.
MUTANT_CI_UNITS := lane mlane rtx rrx vcb mac mgmt

# Each copy is verilated with the flags of make tbs and starts from the objects of its CI
# testbench, so only the generated files that its fault changes are compiled, at -O0.
# The base run of each row's test uses the CI binary. MUTANT_FLAGS are for a copy that
# the runner builds on its own, when it is called without TB_BUILD.
MUTANT_FLAGS := $(TB_FLAGS) -CFLAGS -O0
MUTANT_ENV := MUTANT_DIR=$(BUILD)/mutants VERILATOR=$(VERILATOR) TB_FLAGS="$(MUTANT_FLAGS)" \
  TB_BUILD=$(BUILD) TB_CC_FLAGS="$(TB_CC_FLAGS)"

mutants: tbs
	$(MUTANT_ENV) bash dv/mutants/run.sh all

mutants-ci: tbs
	$(MUTANT_ENV) bash dv/mutants/run.sh $(MUTANT_CI_UNITS)

# RETRY PROTOCOL MODELS (outside CI)
MODELS := sdl_retry_msg sdl_retry_pipe
model:
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  echo "rumur: $$m"; \
	  rumur model/$$m.m -o $(BUILD)/model/$$m.c || exit 1; \
	  cc -O2 -mcx16 $(BUILD)/model/$$m.c -o $(BUILD)/model/$$m -lpthread || exit 1; \
	  $(BUILD)/model/$$m | tee $(BUILD)/model/$$m.log | tail -20; \
	  grep -q "No error found" $(BUILD)/model/$$m.log || exit 1; \
	done

# SYNTHESIS AND TIMING (outside CI)
-include syn/synth.mk

# FORMAL PROOFS
include dv/formal/formal.mk

# CODE COVERAGE
include dv/coverage/coverage.mk

clean:
	rm -rf $(BUILD)
