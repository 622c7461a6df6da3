# =============================================================================
# coverage.mk : line, branch and cover-point coverage
# =============================================================================
# Included from the top-level Makefile, which sets BUILD.

COV_OUT        ?= $(BUILD)/cov
COV_JOBS       ?= 2
COV_TARGET     ?= 90
COV_LISTS      := dv/tests/regress_vl.list dv/coverage/coverage.list
COV_EXCLUSIONS := dv/coverage/exclusions.vlt

# make test builds and runs the same instrumented testbench in this folder, so
# that make coverage reuses the build and the runs of dv/tests/regress_vl.list
# as long as no source has changed (dv/scripts/vl_build.sh, vl_runs.sh).
export VL_DIR := $(abspath $(COV_OUT))

.PHONY: coverage

# -----------------------------------------------------------------------------
# Build, runs and report
# -----------------------------------------------------------------------------
# A run passes on exit 0 with a closing "N passed, 0 failed" line and N above
# zero, as in the test target. Only passing runs add to the figures, and a
# failing test of the known-issue list is reported without failing the check.
coverage:
	@rm -f $(COV_OUT)/coverage.info $(COV_OUT)/results.txt && mkdir -p $(COV_OUT)/runs
	bash dv/scripts/make_clips.sh $(COV_OUT)/clips >/dev/null
	bash dv/scripts/vl_build.sh $(COV_OUT)/obj $(COV_JOBS) || { echo "FAIL: coverage build"; exit 1; }
	bash dv/scripts/vl_runs.sh $(COV_OUT)/obj $(COV_OUT)/runs $(COV_OUT)/clips $(COV_JOBS) \
	  $(COV_LISTS) | tee $(COV_OUT)/results.txt
	verilator_coverage --write-info $(COV_OUT)/coverage.info \
	  $$(awk '$$1 == "PASS" {print "$(COV_OUT)/runs/" $$2 ".dat"}' $(COV_OUT)/results.txt)
	@python3 dv/scripts/coverage.py $(COV_OUT) $(COV_EXCLUSIONS) $(COV_TARGET) \
	  dv/tests/known_fail.list >$(COV_OUT)/summary.txt; status=$$?; cat $(COV_OUT)/summary.txt; exit $$status
