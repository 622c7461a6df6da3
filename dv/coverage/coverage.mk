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

# -----------------------------------------------------------------------------
# CABAC coder: its own instrumented build of the coder's testbench
# -----------------------------------------------------------------------------
CABAC_COV_OUT        ?= $(BUILD)/cov_cabac
CABAC_COV_LISTS      := dv/cabac/tests/regress_vl.list dv/coverage/cabac_coverage.list
CABAC_COV_EXCLUSIONS := dv/coverage/cabac_exclusions.vlt
# the flags of the engine's build in dv/scripts/vl_build.sh
CABAC_COV_FLAGS      := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                        --coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

.PHONY: coverage-cabac

coverage: coverage-cabac

# Runs are named as in the coder's test target, so that its known issues match.
# The coder's test plan names no cover points, so only lines and branches of
# rtl/cabac are counted.
coverage-cabac:
	@rm -rf $(CABAC_COV_OUT)/runs $(CABAC_COV_OUT)/coverage.info && mkdir -p $(CABAC_COV_OUT)/runs
	bash dv/scripts/make_clips.sh $(CABAC_COV_OUT)/clips >/dev/null
	verilator $(CABAC_COV_FLAGS) -j $(COV_JOBS) $(CABAC_COV_EXCLUSIONS) -f dv/cabac/tb/tb_cabac.f \
	  --top-module tb_cabac -Mdir $(CABAC_COV_OUT)/obj -o tb >$(CABAC_COV_OUT)/build.log 2>&1 || \
	  { tail -n 20 $(CABAC_COV_OUT)/build.log; echo "FAIL: coder coverage build"; exit 1; }
	@grep -hv '^\s*#' $(CABAC_COV_LISTS) | awk 'NF' | xargs -P $(COV_JOBS) -I{} sh -c '\
	  set -- $$1; test=$$1; seed=$$2; shift 2; name=cabac_$${test}_s$$seed; \
	  case "$$*" in *+RANDINIT*) set -- "$$@" +verilator+rand+reset+2;; esac; \
	  timeout 1200 $(CABAC_COV_OUT)/obj/tb +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CABAC_COV_OUT)/runs/$$name.dat \
	    +TEST=$$test +CLIPDIR=$(abspath $(CABAC_COV_OUT)/clips) "$$@" \
	    >$(CABAC_COV_OUT)/runs/$$name.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -qE "^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed" \
	      $(CABAC_COV_OUT)/runs/$$name.log; then echo "PASS $$name"; \
	  else echo "FAIL $$name exit $$rc log $(CABAC_COV_OUT)/runs/$$name.log"; fi' _ {} \
	  | tee $(CABAC_COV_OUT)/results.txt
	verilator_coverage --write-info $(CABAC_COV_OUT)/coverage.info \
	  $$(awk '$$1 == "PASS" {print "$(CABAC_COV_OUT)/runs/" $$2 ".dat"}' $(CABAC_COV_OUT)/results.txt)
	@python3 dv/scripts/coverage.py $(CABAC_COV_OUT) $(CABAC_COV_EXCLUSIONS) $(COV_TARGET) \
	  dv/tests/known_fail.list rtl/cabac/ >$(CABAC_COV_OUT)/summary.txt; \
	  status=$$?; cat $(CABAC_COV_OUT)/summary.txt; exit $$status
