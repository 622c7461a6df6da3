# =============================================================================
# coverage.mk : line, branch and cover-point coverage
# =============================================================================
# Included from the top-level Makefile, which sets BUILD.

COV_OUT        ?= $(BUILD)/cov
COV_JOBS       ?= 2
COV_TARGET     ?= 90
COV_LISTS      := dv/tests/regress_vl.list dv/coverage/coverage.list
COV_EXCLUSIONS := dv/coverage/exclusions.vlt
# The instrumented testbench is over 40 MB of C++, which the default -Os takes
# far longer to compile, so the fast code is built at -O1 and the code that runs
# once at -O0.
COV_FLAGS      := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

.PHONY: coverage

# -----------------------------------------------------------------------------
# Build, runs and report
# -----------------------------------------------------------------------------
# A run passes on exit 0 with a closing "N passed, 0 failed" line and N above
# zero, as in the test target. Only passing runs add to the figures, and a
# failing test of the known-issue list is reported without failing the check.
coverage:
	@rm -rf $(COV_OUT)/runs $(COV_OUT)/coverage.info && mkdir -p $(COV_OUT)/runs
	bash dv/scripts/make_clips.sh $(COV_OUT)/clips >/dev/null
	verilator $(COV_FLAGS) -j $(COV_JOBS) $(COV_EXCLUSIONS) -f dv/coverage/cov.f --top-module tb \
	  -Mdir $(COV_OUT)/obj -o tb >$(COV_OUT)/build.log 2>&1 || \
	  { tail -n 20 $(COV_OUT)/build.log; echo "FAIL: coverage build"; exit 1; }
	@grep -hv '^\s*#' $(COV_LISTS) | awk 'NF' | xargs -P $(COV_JOBS) -I{} sh -c '\
	  set -- $$1; test=$$1; seed=$$2; shift 2; name=$${test}_s$$seed; \
	  case "$$*" in *+RANDINIT*) set -- "$$@" +verilator+rand+reset+2;; esac; \
	  timeout 1200 $(COV_OUT)/obj/tb +verilator+seed+$$seed \
	    +verilator+coverage+file+$(COV_OUT)/runs/$$name.dat \
	    +TEST=$$test +CLIPDIR=$(abspath $(COV_OUT)/clips) "$$@" >$(COV_OUT)/runs/$$name.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -qE "^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed" \
	      $(COV_OUT)/runs/$$name.log; then echo "PASS $$name"; \
	  else echo "FAIL $$name exit $$rc log $(COV_OUT)/runs/$$name.log"; fi' _ {} \
	  | tee $(COV_OUT)/results.txt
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

.PHONY: coverage-cabac

coverage: coverage-cabac

# Runs are named as in the coder's test target, so that its known issues match.
# The coder's test plan names no cover points, so only lines and branches of
# rtl/cabac are counted.
coverage-cabac:
	@rm -rf $(CABAC_COV_OUT)/runs $(CABAC_COV_OUT)/coverage.info && mkdir -p $(CABAC_COV_OUT)/runs
	bash dv/scripts/make_clips.sh $(CABAC_COV_OUT)/clips >/dev/null
	verilator $(COV_FLAGS) -j $(COV_JOBS) $(CABAC_COV_EXCLUSIONS) -f dv/cabac/tb/tb_cabac.f \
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
