# CODE COVERAGE
# make test builds every testbench with coverage and leaves one data file per test, so this
# target runs make test and reports on its data. A failing list still leaves its data for
# the report, and the target fails at the end.
COV_THRESHOLD ?= 90

# suite, list, known failures
COV_SUITES := top_small:dv/tests/cases/small.list:dv/tests/cases/known_fail.list \
              top_large:dv/tests/cases/large.list:dv/tests/cases/known_fail_large.list \
              dll_small:dv/unit/dll/dll.list:dv/unit/dll/known_fail.list \
              dll_large:dv/unit/dll/dll.list:dv/unit/dll/known_fail.list \
              mac_small:dv/unit/mac/mac.list:dv/unit/mac/known_fail.list \
              mac_large:dv/unit/mac/mac.list:dv/unit/mac/known_fail.list

.PHONY: coverage coverage-report

coverage:
	@$(MAKE) --no-print-directory -k test; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || exit 1; \
	  [ $$status -eq 0 ] || echo "make test failed, see the lists above"; exit $$status

coverage-report:
	@python3 dv/coverage/report.py --build $(COV_DIR) --threshold $(COV_THRESHOLD) \
	  --exclusions dv/coverage/exclusions.tsv --plan dv/coverage/cover_points.txt \
	  --known-unhit dv/coverage/known_unhit.txt \
	  --suites $(COV_SUITES) --lane-data lane_1 mlane_rx_1
