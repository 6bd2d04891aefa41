# FORMAL
# SymbiYosys proofs in dv/formal, and cover runs that show each harness reaching the case
# it is written for. Yosys does not accept the implication assertions at the end of the
# RTL modules, so the proofs define SDL_FORMAL, which leaves out those blocks and nothing
# else. The RAM wrappers keep their behavioral models, because SYNTHESIS is not set.
FORMAL_PROOFS := deskew eb eb_two_clocks mac retry rrx \
  deskew_cover eb_cover eb_two_clocks_cover mac_cover retry_cover rrx_cover
FORMAL_DIR := $(BUILD)/formal
FORMAL_SIM_SEEDS := 1 2 3
SBY ?= sby

.PHONY: formal formal-guards formal-proofs formal-sim

formal: formal-guards formal-proofs formal-sim

# Every block that SDL_FORMAL leaves out must hold assertions and their own helpers only.
formal-guards:
	@python3 dv/formal/check_guards.py rtl/*.sv

formal-proofs: formal-guards
	@mkdir -p $(FORMAL_DIR)
	@failed=""; \
	for p in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  SDL_FORMAL_RTL=$(abspath rtl) $(SBY) -f -d $(FORMAL_DIR)/$$p dv/formal/$$p.sby \
	    > $(FORMAL_DIR)/$$p.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$p/status 2>/dev/null); \
	  echo "formal $$p: $${status:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  if [ "$$status" != PASS ]; then failed="$$failed $$p"; tail -20 $(FORMAL_DIR)/$$p.log; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed or undecided:$$failed"; exit 1; fi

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
	  grep "checked\|resent\|^PASS\|^FAIL\|Error" $(BUILD)/tb_formal/run_$$s.log; \
	  grep -q "^PASS sdl_fv_sim" $(BUILD)/tb_formal/run_$$s.log || exit 1; \
	done
