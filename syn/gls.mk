# GATE-LEVEL SIMULATION
# The netlist of make synth-<build> with the platform's RVT cells (the only flavour the flow
# maps to) and our own macro models. gls-<build> runs one top-level test on two netlists
# back to back in Verilator, then the reset check from X in Icarus on the cells' Verilog
# models.
GLS_DIR = $(abspath $(BUILD))/gls
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_NETLIST = $(SYN_DIR)/$*/results/asap7/sdl_codec_$*/base/1_2_yosys.v
GLS_PACKAGES = $(addprefix rtl/,$(filter %_pkg.sv,$(shell cat $(RTL_F))))
GLS_TEST ?= traffic_short
GLS_SEED ?= 19
IVERILOG ?= iverilog
VVP ?= vvp

GLS_BUILD_SMALL_small = 1
GLS_BUILD_SMALL_large = 0
GLS_SHAPE_small = -Ptb_reset_x.NL=1 -Ptb_reset_x.NV=2 -Ptb_reset_x.DP=1
GLS_SHAPE_large = -Ptb_reset_x.NL=4 -Ptb_reset_x.NV=8 -Ptb_reset_x.DP=2

# Gate-wire elimination (-fno-gate) is turned off because it took 576 of the 813 s of
# Verilator's front end on the small build's netlist, and without it the front end took
# 167 s of CPU instead of 517 s. The model is compiled at -O0, because the test itself runs
# for seconds (GLS_CXX_OPT chooses another level). --stats writes the time of each
# Verilator stage to the build folder. Every generated file is compiled on its own
# (--output-groups 0), because with one job Verilator joins them all into one unit, which
# took gcc past 2 GB on the large build while Verilator itself held 5.3 GB.
GLS_CXX_OPT ?= -O0
GLS_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --timescale 1ps/1fs --no-sched-zero-delay --x-initial unique --x-assign unique \
              -O2 -fno-gate --stats --output-groups 0 -CFLAGS $(GLS_CXX_OPT) \
              -CFLAGS -fno-var-tracking-assignments

.PHONY: gls $(addprefix gls-,$(SYN_BUILDS)) $(addprefix gls-test-,$(SYN_BUILDS)) \
        $(addprefix gls-x-,$(SYN_BUILDS)) $(addprefix gls-netlist-,$(SYN_BUILDS))

gls: $(addprefix gls-,$(SYN_BUILDS))

$(addprefix gls-,$(SYN_BUILDS)): gls-%: gls-test-% gls-x-%

# A netlist older than any RTL file would test other logic than the sources.
$(addprefix gls-netlist-,$(SYN_BUILDS)): gls-netlist-%:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@test -f $(GLS_NETLIST) -a -s $(SYN_DIR)/$*/wc_libs.txt \
	  || (echo "gls-$*: no netlist, run make synth-$* first"; exit 1)
	@test -z "$$(find rtl -newer $(GLS_NETLIST) -type f)" \
	  || (echo "gls-$*: rtl/ is newer than the netlist, run make synth-$* again"; exit 1)
	@python3 syn/sim/macro_models_gen.py | diff -q - syn/sim/macro_models.sv \
	  || (echo "syn/sim/macro_models.sv does not match its generator"; exit 1)
	@test -n "$(wildcard $(GLS_CELL_DIR)/*RVT*.v)" || (echo "gls-$*: no cell models in $(GLS_CELL_DIR)"; exit 1)
	@for cell in $(GLS_CELLS); do test -f $$cell || { echo "gls-$*: no $$cell"; exit 1; }; done
	@test "$$(grep -o '_ASAP7_75t_[A-Z]*' $(GLS_NETLIST) | sort -u)" = _ASAP7_75t_R \
	  || (echo "gls-$*: the netlist uses cells other than RVT"; exit 1)

# TOP-LEVEL TEST
# Verilator ran out of memory on the cells' Verilog models of the small build, so Yosys
# first replaces every standard cell by the function of its Liberty view and flattens the
# netlist. The macros stay black boxes and take our models.
$(addprefix gls-test-,$(SYN_BUILDS)): gls-test-%: gls-netlist-%
	@mkdir -p $(GLS_DIR)/$*-test
	$(YOSYS) -q -l $(GLS_DIR)/$*-test/cells.log -p " \
	  $(foreach lib,$(shell cat $(SYN_DIR)/$*/wc_libs.txt),read_liberty \
	    $(if $(findstring /fake,$(lib)),-lib,-ignore_miss_func) $(lib);) \
	  read_verilog $(GLS_NETLIST); hierarchy -check -top sdl_codec_$*; flatten; \
	  select -assert-none t:*_ASAP7_75t_*; opt_clean; write_verilog -noattr $(GLS_DIR)/$*-test/netlist.v" \
	  || (tail -20 $(GLS_DIR)/$*-test/cells.log; exit 1)
	$(VERILATOR) $(GLS_VFLAGS) -j $(JOBS) -Mdir $(GLS_DIR)/$*-test +incdir+rtl \
	  +define+SDL_GLS_TOP=sdl_codec_$* -GBUILD_SMALL=$(GLS_BUILD_SMALL_$*) \
	  $(GLS_PACKAGES) syn/sim/macro_models.sv $(GLS_DIR)/$*-test/netlist.v -F $(TB_F) \
	  --top-module sdl_tb_top -o Vsdl_tb_top > $(GLS_DIR)/$*-test/build.log 2>&1 \
	  || (tail -40 $(GLS_DIR)/$*-test/build.log; exit 1)
	$(GLS_DIR)/$*-test/Vsdl_tb_top +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) > $(GLS_DIR)/$*-test/run.log 2>&1; \
	  status=$$?; tail -12 $(GLS_DIR)/$*-test/run.log; \
	  test $$status -eq 0 || (echo "gls-test-$*: the model exited with status $$status"; exit 1)
	@grep -q "^PASS $(GLS_TEST) seed $(GLS_SEED)$$" $(GLS_DIR)/$*-test/run.log \
	  && ! grep -q "^FAIL" $(GLS_DIR)/$*-test/run.log \
	  || (echo "gls-test-$*: $(GLS_TEST) did not pass on the netlist"; exit 1)

# RESET FROM X
# The same check is run once more without reset, where it must find unknown outputs.
$(addprefix gls-x-,$(SYN_BUILDS)): gls-x-%: gls-netlist-%
	@mkdir -p $(GLS_DIR)/$*-x
	$(IVERILOG) -g2012 -DSDL_GLS_TOP=sdl_codec_$* $(GLS_SHAPE_$*) -s tb_reset_x \
	  -o $(GLS_DIR)/$*-x/tb.vvp syn/sim/tb_reset_x.sv syn/sim/macro_models.sv $(GLS_NETLIST) \
	  $(GLS_CELLS) > $(GLS_DIR)/$*-x/build.log 2>&1 || (tail -20 $(GLS_DIR)/$*-x/build.log; exit 1)
	@! grep "expects [0-9]* bits" $(GLS_DIR)/$*-x/build.log \
	  || (echo "gls-x-$*: the Icarus build reports the lines above"; exit 1)
	$(VVP) -n $(GLS_DIR)/$*-x/tb.vvp > $(GLS_DIR)/$*-x/run.log 2>&1; \
	  status=$$?; tail -8 $(GLS_DIR)/$*-x/run.log; \
	  test $$status -eq 0 || (echo "gls-x-$*: vvp exited with status $$status"; exit 1)
	@grep -q "^PASS reset_x$$" $(GLS_DIR)/$*-x/run.log \
	  || (echo "gls-x-$*: control outputs not known after reset"; exit 1)
	$(VVP) -n $(GLS_DIR)/$*-x/tb.vvp +NO_RESET > $(GLS_DIR)/$*-x/no_reset.log 2>&1; \
	  tail -2 $(GLS_DIR)/$*-x/no_reset.log
	@grep -q "^FAIL reset_x ([1-9]" $(GLS_DIR)/$*-x/no_reset.log \
	  || (echo "gls-x-$*: the check found no unknown output without reset"; exit 1)
