# FORMAL
# SymbiYosys proofs in dv/formal, and cover runs that show each harness reaching the case
# it is written for. Yosys does not accept the implication assertions at the end of the
# RTL modules, so the proofs define SDL_FORMAL, which leaves out those blocks and nothing
# else. The RAM wrappers keep their behavioral models, because SYNTHESIS is not set.
# make formal-deep runs the retry proof past the second resent payload word, the
# unbounded retry proof at 2-bit numbers and the extended receive proof, which take
# minutes, so they stay outside CI.
# Proofs run FORMAL_JOBS at a time, the longest first.
FORMAL_PROOFS := retry_wrap rrx_wrap rrx_wrap_cover rrx retry deskew eb eb_two_clocks mac \
  deskew_cover eb_cover eb_two_clocks_cover mac_cover retry_cover retry_wrap_cover rrx_cover
FORMAL_DEEP_PROOFS := retry_wrap_prove retry_deep rrx_ext rrx_ext_cover retry_deep_cover
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_SIM_SEEDS := 1 2 3
SBY ?= sby

.PHONY: formal formal-guards formal-proofs formal-deep formal-sim formal-deep-sim

formal: formal-guards formal-proofs formal-sim

# Every block that SDL_FORMAL leaves out must hold assertions and their own helpers only.
formal-guards:
	@python3 dv/formal/check_guards.py rtl/*.sv

# RUN PROOFS
# One proof, named by $$0 of the shell that xargs starts. The status file holds PASS only
# when the proof or cover check passed.
formal_one = start=$$(date +%s); \
	SDL_FORMAL_RTL=$(abspath rtl) $(SBY) -f -d $(FORMAL_DIR)/$$0 dv/formal/$$0.sby \
	  > $(FORMAL_DIR)/$$0.log 2>&1; \
	status=ERROR; [ -f $(FORMAL_DIR)/$$0/status ] && read status rest < $(FORMAL_DIR)/$$0/status; \
	echo "formal $$0: $$status in $$(( $$(date +%s) - start )) s"; \
	if [ "$$status" != PASS ]; then tail -20 $(FORMAL_DIR)/$$0.log; exit 1; fi

formal_run = mkdir -p $(FORMAL_DIR); \
	printf '%s\n' $(1) | xargs -P $(FORMAL_JOBS) -n 1 sh -c '$(formal_one)' \
	  || { echo "formal: a proof failed or was undecided, see the lines above"; exit 1; }

formal-proofs: formal-guards
	@$(call formal_run,$(FORMAL_PROOFS))

formal-deep: formal-guards formal-deep-sim
	@$(call formal_run,$(FORMAL_DEEP_PROOFS))

# The simulation twins of rrx_ext, on the receive harness with control words, broadcasts and
# link_up.
$(BUILD)/tb_formal_deep/Vsdl_fv_rrx_sim: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/formal/sdl_fv_rrx*.sv)
	@mkdir -p $(BUILD)/tb_formal_deep
	$(VERILATOR) $(TB_FLAGS) -Mdir $(BUILD)/tb_formal_deep -F $(RTL_F) dv/formal/sdl_fv_rrx.sv \
	  dv/formal/sdl_fv_rrx_sim.sv --top-module sdl_fv_rrx_sim -o Vsdl_fv_rrx_sim \
	  > $(BUILD)/tb_formal_deep/build.log 2>&1 || (tail -40 $(BUILD)/tb_formal_deep/build.log; exit 1)

formal-deep-sim: $(BUILD)/tb_formal_deep/Vsdl_fv_rrx_sim
	@for s in $(FORMAL_SIM_SEEDS); do \
	  $(BUILD)/tb_formal_deep/Vsdl_fv_rrx_sim +SEED=$$s > $(BUILD)/tb_formal_deep/run_$$s.log 2>&1; \
	  grep "^receive\|^PASS\|^FAIL\|Error" $(BUILD)/tb_formal_deep/run_$$s.log; \
	  grep -q "^PASS sdl_fv_rrx_sim" $(BUILD)/tb_formal_deep/run_$$s.log || exit 1; \
	done

# The harnesses again in Verilator with random stimulus, which runs the simulation twins of
# the proof properties and the RTL assertions.
$(BUILD)/tb_formal/Vsdl_fv_sim: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/formal/*.sv dv/formal/*.f)
	@mkdir -p $(BUILD)/tb_formal
	$(VERILATOR) $(TB_FLAGS) -Mdir $(BUILD)/tb_formal -F $(RTL_F) -F dv/formal/formal_sim.f \
	  --top-module sdl_fv_sim -o Vsdl_fv_sim > $(BUILD)/tb_formal/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb_formal/build.log; exit 1)

formal-sim: $(BUILD)/tb_formal/Vsdl_fv_sim
	@for s in $(FORMAL_SIM_SEEDS); do \
	  $(BUILD)/tb_formal/Vsdl_fv_sim +SEED=$$s > $(BUILD)/tb_formal/run_$$s.log 2>&1; \
	  grep "checked\|resent\|delivered\|^PASS\|^FAIL\|Error" $(BUILD)/tb_formal/run_$$s.log; \
	  grep -q "^PASS sdl_fv_sim" $(BUILD)/tb_formal/run_$$s.log || exit 1; \
	done
