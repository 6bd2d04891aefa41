# CODE COVERAGE
# The testbenches are built again with line and user coverage into $(COV_BUILD), every list
# of make test runs on them, and the data of rtl/ is merged and reported against the
# threshold. Each test writes its own data file, named after the test and seed.
COV_BUILD     ?= $(BUILD)/coverage
COV_FLAGS     := --coverage-line --coverage-user
COV_THRESHOLD ?= 90
COV_TBS       := tb_lane/Vtb_sdl_lane tb_mlane_rx/Vtb_sdl_mlane_rx tb_small/Vsdl_tb_top \
                 tb_large/Vsdl_tb_top tb_dll_small/Vtb_sdl_dll tb_dll_large/Vtb_sdl_dll \
                 tb_mac_small/Vtb_sdl_mac tb_mac_large/Vtb_sdl_mac

# suite, simulator, list, known failures
COV_SUITES := top_small:tb_small/Vsdl_tb_top:dv/tests/cases/small.list:dv/tests/cases/known_fail.list \
              top_large:tb_large/Vsdl_tb_top:dv/tests/cases/large.list:dv/tests/cases/known_fail_large.list \
              dll_small:tb_dll_small/Vtb_sdl_dll:dv/unit/dll/dll.list:dv/unit/dll/known_fail.list \
              dll_large:tb_dll_large/Vtb_sdl_dll:dv/unit/dll/dll.list:dv/unit/dll/known_fail.list \
              mac_small:tb_mac_small/Vtb_sdl_mac:dv/unit/mac/mac.list:dv/unit/mac/known_fail.list \
              mac_large:tb_mac_large/Vtb_sdl_mac:dv/unit/mac/mac.list:dv/unit/mac/known_fail.list

.PHONY: coverage coverage-tbs coverage-run coverage-report

coverage: coverage-tbs
	@$(MAKE) --no-print-directory coverage-run; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || exit 1; exit $$status

coverage-tbs:
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) TB_FLAGS="$(TB_FLAGS) $(COV_FLAGS)" \
	  $(addprefix $(COV_BUILD)/,$(COV_TBS))

# A list that fails still leaves its data for the report, and the run fails at the end.
coverage-run:
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/logs
	@mkdir -p $(COV_BUILD)/data/lane $(COV_BUILD)/logs
	@status=0; \
	$(COV_BUILD)/tb_lane/Vtb_sdl_lane +SEED=1 +verilator+coverage+file+$(COV_BUILD)/data/lane/lane_1.dat \
	  > $(COV_BUILD)/logs/lane.log 2>&1; \
	grep -q "^0 failed\|, 0 failed" $(COV_BUILD)/logs/lane.log || { echo "FAIL: sdl_lane unit test"; status=1; }; \
	$(COV_BUILD)/tb_mlane_rx/Vtb_sdl_mlane_rx +SEED=1 +verilator+coverage+file+$(COV_BUILD)/data/lane/mlane_rx_1.dat \
	  > $(COV_BUILD)/logs/mlane_rx.log 2>&1; \
	grep -q "^0 failed\|, 0 failed" $(COV_BUILD)/logs/mlane_rx.log || { echo "FAIL: sdl_mlane_rx unit test"; status=1; }; \
	for suite in $(COV_SUITES); do \
	  set -- $$(echo "$$suite" | tr : ' '); name=$$1; sim=$$2; list=$$3; known=$$4; \
	  echo "coverage run: $$name"; \
	  limit=300; [ $$name = top_large ] && limit=1200; \
	  COVERAGE_SIM=$(COV_BUILD)/$$sim COVERAGE_DIR=$(COV_BUILD)/data/$$name TEST_TIME_LIMIT=$$limit \
	    bash dv/run_tests.sh dv/coverage/run_sim.sh $$list $(COV_BUILD)/logs/$$name $$known \
	    > $(COV_BUILD)/logs/$$name.txt; \
	  rc=$$?; tail -1 $(COV_BUILD)/logs/$$name.txt; [ $$rc -eq 0 ] || { grep FAIL $(COV_BUILD)/logs/$$name.txt; status=1; }; \
	done; \
	exit $$status

coverage-report:
	@python3 dv/coverage/report.py --build $(COV_BUILD) --threshold $(COV_THRESHOLD) \
	  --exclusions dv/coverage/exclusions.tsv --suites $(COV_SUITES) \
	  --lane-data lane_1 mlane_rx_1
