SYN_DIR   = $(abspath $(BUILD))/syn
SYN_CORES ?= 2
SYN_BUILDS := large small
OPENROAD  ?= openroad

.PHONY: synth $(addprefix synth-,$(SYN_BUILDS)) synth-units $(addprefix synth-units-,$(SYN_BUILDS)) \
        synth-sdc-check $(addprefix synth-sdc-check-,$(SYN_BUILDS)) synth-ram-check pnr

synth: $(addprefix synth-,$(SYN_BUILDS))
	@echo "build   std cells   std cell area um2   macros   macro area um2   worst setup slack ps"
	@for b in $(SYN_BUILDS); do \
	  awk -v b=$$b '/^std_cells /{c=$$2} /^std_cell_area /{a=$$2} /^macros /{m=$$2} \
	    /^macro_area /{ma=$$2} /^slack /{s=s " " $$2 "=" $$3} \
	    END{printf "%-7s %9s   %17s   %6s   %14s  %s\n", b, c, a, m, ma, s}' \
	    $(SYN_DIR)/$$b/summary.txt; \
	done

# Yosys's abc hangs under a long TMPDIR, and the flow must not see this make's variables.
$(addprefix synth-,$(SYN_BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@mkdir -p $(SYN_DIR)/$*
	cd $(SYN_DIR)/$* && MAKEFLAGS= TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$* \
	  NUM_CORES=$(SYN_CORES) synth > $(SYN_DIR)/$*/flow.log 2>&1 \
	  || (tail -30 $(SYN_DIR)/$*/flow.log; exit 1)
	cd $(SYN_DIR)/$* && MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$* \
	  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_DIR)/$*/wc_libs.txt
	SDL_BUILD=$* SDL_RESULTS=$(SYN_DIR)/$*/results/asap7/sdl_codec_$*/base \
	  SDL_LIBS="$$(cat $(SYN_DIR)/$*/wc_libs.txt)" SDL_OUT=$(SYN_DIR)/$* \
	  $(OPENROAD) -exit -no_init -no_splash syn/timing.tcl > $(SYN_DIR)/$*/timing.log 2>&1 \
	  || (tail -30 $(SYN_DIR)/$*/timing.log; exit 1)
	@for key in std_cells std_cell_area macros macro_area unexpected_crossings "slack clk" \
	  "watched column_recall" "watched TX_head_pointer" "watched RX_head_pointer"; do \
	  grep -q "^$$key " $(SYN_DIR)/$*/summary.txt \
	    || (echo "synth-$*: summary has no '$$key' line"; exit 1) || exit 1; \
	done
	@test "$$(grep -c '^slack rx_clk_' $(SYN_DIR)/$*/summary.txt)" -ge 1 \
	  || (echo "synth-$*: no receive clock slack"; exit 1)
	@cat $(SYN_DIR)/$*/summary.txt

# UNIT BREAKDOWN
# The flow's synthesis again, with the units and their children kept as modules. It runs in
# its own work folder and does not touch the figures of synth.
synth-units: synth-units-large

$(addprefix synth-units-,$(SYN_BUILDS)): synth-units-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@mkdir -p $(SYN_DIR)/$*-units
	cd $(SYN_DIR)/$*-units && MAKEFLAGS= TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$*-units \
	  NUM_CORES=$(SYN_CORES) do-yosys-canonicalize > $(SYN_DIR)/$*-units/flow.log 2>&1 \
	  || (tail -30 $(SYN_DIR)/$*-units/flow.log; exit 1)
	rm -f $(SYN_DIR)/$*-units/units.json
	cd $(SYN_DIR)/$*-units && MAKEFLAGS= TMPDIR=/tmp SDL_UNITS_JSON=$(SYN_DIR)/$*-units/units.json \
	  $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$*-units \
	  NUM_CORES=$(SYN_CORES) RUN_YOSYS_ARGS="-c $(CURDIR)/syn/units.tcl" run-yosys \
	  >> $(SYN_DIR)/$*-units/flow.log 2>&1 || (tail -30 $(SYN_DIR)/$*-units/flow.log; exit 1)
	cd $(SYN_DIR)/$*-units && MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$*-units \
	  print-LIB_FILES | sed -n 's/^LIB_FILES: //p' > $(SYN_DIR)/$*-units/libs.txt
	python3 syn/units.py $(SYN_DIR)/$*-units/units.json $(SYN_DIR)/$*-units/units.txt \
	  $$(cat $(SYN_DIR)/$*-units/libs.txt)

# CONSTRAINTS ON EACH UNIT
# The one SDC is loaded on every block of the layout plan and on the build top, each linked
# from the netlist of synth-units. Each must have every port delayed, every endpoint
# constrained and a setup path in every clock.
SDC_CHECK_BLOCKS = sdl_lane sdl_mlane sdl_rtx sdl_rrx sdl_vcb sdl_mac sdl_mgmt

synth-sdc-check: $(addprefix synth-sdc-check-,$(SYN_BUILDS))

$(addprefix synth-sdc-check-,$(SYN_BUILDS)): synth-sdc-check-%:
	@test -f $(SYN_DIR)/$*-units/results/asap7/sdl_codec_$*/base/1_2_yosys.v \
	  || (echo "synth-sdc-check-$*: run make synth-units-$* first"; exit 1)
	@mkdir -p $(SYN_DIR)/$*-sdc
	cd $(SYN_DIR)/$*-units && MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=$* WORK_HOME=$(SYN_DIR)/$*-units \
	  print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS print-WC_LIB_FILES \
	  > $(SYN_DIR)/$*-sdc/platform.txt
	@for block in sdl_codec_$* $(SDC_CHECK_BLOCKS); do \
	  SDL_NETLIST=$(SYN_DIR)/$*-units/results/asap7/sdl_codec_$*/base/1_2_yosys.v \
	  SDL_UNIT=$$block SDL_OUT=$(SYN_DIR)/$*-sdc/$$block.txt SDL_SDC=syn/constraint.sdc \
	  SDL_TECH_LEF="$$(sed -n 's/^TECH_LEF: //p' $(SYN_DIR)/$*-sdc/platform.txt)" \
	  SDL_LEFS="$$(sed -n 's/^SC_LEF: //p; s/^ADDITIONAL_LEFS: //p' $(SYN_DIR)/$*-sdc/platform.txt)" \
	  SDL_LIBS="$$(sed -n 's/^WC_LIB_FILES: //p' $(SYN_DIR)/$*-sdc/platform.txt)" \
	  $(OPENROAD) -exit -no_init -no_splash syn/sdc_check.tcl > $(SYN_DIR)/$*-sdc/$$block.log 2>&1 \
	  || { grep -h "error\|ERROR" $(SYN_DIR)/$*-sdc/$$block.log; \
	       echo "synth-sdc-check-$*: $$block failed"; exit 1; }; \
	  test -f $(SYN_DIR)/$*-sdc/$$block.txt || { echo "synth-sdc-check-$*: no report of $$block"; exit 1; }; \
	done
	@echo "block              receive clocks   sync cells   ports   worst setup slack ps"
	@for block in sdl_codec_$* $(SDC_CHECK_BLOCKS); do \
	  awk -v b=$$block '/^receive_clocks /{r=$$2} /^sync_cells /{c=$$2} /^ports /{p=$$2} \
	    /^slack /{s=s " " $$2 "=" $$3} END{printf "%-18s %14s %12s %7s  %s\n", b, r, c, p, s}' \
	    $(SYN_DIR)/$*-sdc/$$block.txt; \
	done

# UNIT PORT BUDGETS
# Every unit instance of the large build is timed alone from the netlist of synth-units-large
# (syn/unit_paths.tcl), and syn/unit_budgets.py writes the budget table of syn/constraint.sdc
# from those reports and the connections of sdl_codec. It prints every connection with its
# measured arrival and required time and the budget it gets.
BUDGET_DIR = $(SYN_DIR)/large-budgets
BUDGET_NETLIST = $(SYN_DIR)/large-units/results/asap7/sdl_codec_large/base/1_2_yosys.v
STA ?= sta
BUDGET_SDC ?= syn/constraint.sdc

.PHONY: synth-unit-budgets synth-unit-budgets-check

synth-unit-budgets:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@test -f $(BUDGET_NETLIST) || (echo "synth-unit-budgets: run make synth-units-large first"; exit 1)
	@mkdir -p $(BUDGET_DIR)
	rm -f $(BUDGET_DIR)/*.paths $(BUDGET_DIR)/summary.txt
	cd $(SYN_DIR)/large-units && MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BUILD=large WORK_HOME=$(SYN_DIR)/large-units \
	  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(BUDGET_DIR)/libs.txt
	grep -o '^module \\sdl_\(lane\|mlane\|rtx\|rrx\|mac\|vcb\|mgmt\)\$$[^ ]*' $(BUDGET_NETLIST) \
	  | sed 's/^module \\//' > $(BUDGET_DIR)/modules.txt
	@index=0; while IFS= read -r module; do \
	  index=$$((index + 1)); \
	  SDL_NETLIST=$(BUDGET_NETLIST) SDL_MODULE="$$module" SDL_OUT=$(BUDGET_DIR)/$$index.paths \
	  SDL_LIBS="$$(cat $(BUDGET_DIR)/libs.txt)" \
	  $(STA) -no_splash -exit syn/unit_paths.tcl > $(BUDGET_DIR)/$$index.log 2>&1 \
	  && test -f $(BUDGET_DIR)/$$index.paths \
	  || { grep -h "Error" $(BUDGET_DIR)/$$index.log; echo "synth-unit-budgets: $$module failed"; exit 1; }; \
	done < $(BUDGET_DIR)/modules.txt
	python3 syn/unit_budgets.py --codec rtl/sdl_codec.sv --sdc $(BUDGET_SDC) \
	  --summary $(BUDGET_DIR)/summary.txt $(BUDGET_DIR)/*.paths
	@cat $(BUDGET_DIR)/summary.txt

# The table of syn/constraint.sdc is written again into a copy and must come out the same.
synth-unit-budgets-check:
	@mkdir -p $(BUDGET_DIR)
	cp syn/constraint.sdc $(BUDGET_DIR)/constraint.sdc
	$(MAKE) --no-print-directory synth-unit-budgets BUDGET_SDC=$(BUDGET_DIR)/constraint.sdc
	@diff syn/constraint.sdc $(BUDGET_DIR)/constraint.sdc \
	  || (echo "synth-unit-budgets-check: the budget table is not that of the present netlist"; exit 1)
	@echo "synth-unit-budgets-check: the budget table is current"

# LAYOUT
# The stock flow takes PNR_BLOCK alone from the same configuration and SDC, through routing
# and extraction. syn/pnr_report.tcl times the routed block at both corners, and the target
# fails on an unrouted net, a router DRC violation or a negative setup or hold slack at
# either corner. pnr-all takes every block of the layout plan and prints one table.
PNR_BLOCK ?= sdl_lane
PNR_BLOCKS = sdl_lane sdl_mlane sdl_rtx sdl_rrx sdl_vcb sdl_mac sdl_mgmt
PNR_DIR = $(SYN_DIR)/pnr-$(PNR_BLOCK)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_BLOCK)/base
PNR_COMMIT = $(shell git log -1 --format=%h -- rtl)$(if $(shell git status --porcelain -- rtl),-modified)

.PHONY: pnr-report pnr-all $(addprefix pnr-block-,$(PNR_BLOCKS))

pnr:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@mkdir -p $(PNR_DIR)
	echo $(PNR_COMMIT) > $(PNR_DIR)/rtl_commit.txt
	cd $(PNR_DIR) && MAKEFLAGS= TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BLOCK=$(PNR_BLOCK) WORK_HOME=$(PNR_DIR) \
	  NUM_CORES=$(SYN_CORES) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || (tail -30 $(PNR_DIR)/flow.log; exit 1)
	$(MAKE) --no-print-directory pnr-report PNR_BLOCK=$(PNR_BLOCK)
	@SDL_SUMMARIES=$(PNR_DIR)/summary.txt $(OPENROAD) -exit -no_init -no_splash syn/pnr_report.tcl

# The summary is written again from a finished flow, with the commit recorded at its start.
pnr-report:
	@test -f $(PNR_RESULTS)/6_final.odb || (echo "pnr-report: $(PNR_BLOCK) has no final database"; exit 1)
	@test -s $(PNR_DIR)/rtl_commit.txt || (echo "pnr-report: $(PNR_BLOCK) has no recorded commit"; exit 1)
	cd $(PNR_DIR) && MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SDL_BLOCK=$(PNR_BLOCK) WORK_HOME=$(PNR_DIR) \
	  print-WC_LIB_FILES print-BC_LIB_FILES > $(PNR_DIR)/libs.txt
	rm -f $(PNR_DIR)/summary.txt
	SDL_RESULTS=$(PNR_RESULTS) SDL_OUT=$(PNR_DIR)/summary.txt \
	  SDL_COMMIT=$$(cat $(PNR_DIR)/rtl_commit.txt) \
	  SDL_ROUTE_LOG=$(PNR_DIR)/logs/asap7/$(PNR_BLOCK)/base/5_2_route.log \
	  SDL_WC_LIBS="$$(sed -n 's/^WC_LIB_FILES: //p' $(PNR_DIR)/libs.txt)" \
	  SDL_BC_LIBS="$$(sed -n 's/^BC_LIB_FILES: //p' $(PNR_DIR)/libs.txt)" \
	  $(OPENROAD) -exit -no_init -no_splash syn/pnr_report.tcl > $(PNR_DIR)/report.log 2>&1 \
	  || (tail -30 $(PNR_DIR)/report.log; exit 1)

# Every block is tried, a failing one does not stop the others, and the table then fails
# on any block that did not finish or pass. make -j2 pnr-all runs two at a time.
pnr-all:
	-$(MAKE) --no-print-directory -k $(addprefix pnr-block-,$(PNR_BLOCKS))
	@SDL_SUMMARIES="$(foreach b,$(PNR_BLOCKS),$(SYN_DIR)/pnr-$(b)/summary.txt)" \
	  $(OPENROAD) -exit -no_init -no_splash syn/pnr_report.tcl

$(addprefix pnr-block-,$(PNR_BLOCKS)): pnr-block-%:
	@rm -f $(SYN_DIR)/pnr-$*/summary.txt
	$(MAKE) --no-print-directory pnr PNR_BLOCK=$*

# MAPPED WRAPPER CHECK
# The RAM wrappers as synthesis maps them, on simulation models of the macros, against a
# reference array.
RAM_CHECK_DIR = $(abspath $(BUILD))/ram_check

synth-ram-check:
	@mkdir -p $(RAM_CHECK_DIR)
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -DSYNTHESIS \
	  --x-initial unique --x-assign unique -j $(JOBS) -Mdir $(RAM_CHECK_DIR) \
	  rtl/sdl_ram_1rw.sv rtl/sdl_ram_1r1w.sv syn/sim/macro_models.sv syn/sim/tb_ram_wrappers.sv \
	  --top-module tb_ram_wrappers > $(RAM_CHECK_DIR)/build.log 2>&1 \
	  || (tail -20 $(RAM_CHECK_DIR)/build.log; exit 1)
	@python3 syn/sim/macro_models_gen.py | diff -q - syn/sim/macro_models.sv \
	  || (echo "syn/sim/macro_models.sv does not match its generator"; exit 1)
	$(RAM_CHECK_DIR)/Vtb_ram_wrappers +verilator+rand+reset+2 | tee $(RAM_CHECK_DIR)/run.log
	@grep -q "^PASS ram_wrappers" $(RAM_CHECK_DIR)/run.log
include syn/gls.mk
