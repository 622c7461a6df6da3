# ======================================================================
# Makefile : lint, test and elaboration of Tambaqui-MD
# ======================================================================

include tools/tools.mk

BUILD     ?= build
RTL_F     := rtl/tq_top.f
CABAC_F   := rtl/tq_cabac.f
TB_F      := dv/tb/tb.f
VERILATOR ?= verilator
SLANG     ?= slang
JOBS      ?= $(shell nproc)

.PHONY: all lint test test-one elab perf clips clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint/tq_lint.vlt -f $(RTL_F) --top-module tq_top
	$(SLANG) -f $(RTL_F) --top tq_top -Wextra -Werror --quiet
	$(VERILATOR) --lint-only -Wall rtl/lint/tq_cabac_lint.vlt -f $(CABAC_F) --top-module tq_cabac
	$(SLANG) -f $(CABAC_F) --top tq_cabac -Wextra -Werror --quiet

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
clips:
	bash dv/scripts/make_clips.sh $(BUILD)/clips

test: clips
	bash dv/scripts/run_tests.sh $(BUILD)/test $(BUILD)/clips $(JOBS); status=$$?; \
	$(CABAC_TEST_ENV) bash dv/scripts/run_tests.sh $(BUILD)/cabac_test $(BUILD)/clips $(CABAC_JOBS) \
	  || status=1; exit $$status

# the coder's unit benches, top-level tests and Verilator build
CABAC_JOBS     ?= 3
CABAC_TEST_ENV  = UNITS_LIST=dv/cabac/unit/units.list REGRESS_LIST=dv/cabac/tests/regress.list \
                  TB_F=dv/cabac/tb/tb_cabac.f TB_TOP=tb_cabac JOIN_LIST=none \
                  VL_LIST=dv/cabac/tests/regress_vl.list NAME_PREFIX=cabac_ \
                  SIM_RANDINIT='$(CABAC_SIM_RANDINIT)'

.PHONY: cabac-test cabac-test-one cabac-perf
cabac-test: clips
	$(CABAC_TEST_ENV) bash dv/scripts/run_tests.sh $(BUILD)/cabac_test $(BUILD)/clips $(CABAC_JOBS)

# every seed of one coder test, e.g. make cabac-test-one TEST=abort_wait
cabac-test-one: clips
	$(CABAC_TEST_ENV) bash dv/scripts/run_tests.sh $(BUILD)/cabac_one $(BUILD)/clips $(CABAC_JOBS) $(TEST)

cabac-perf: clips
	$(CABAC_TEST_ENV) bash dv/scripts/run_tests.sh $(BUILD)/cabac_perf $(BUILD)/clips 1 perf; \
	status=$$?; grep -h -e '^perf ' -e '^target: ' $(BUILD)/cabac_perf/cabac_perf_s*.log; exit $$status

# every seed of one top-level test, e.g. make test-one TEST=clip_i
test-one: clips
	bash dv/scripts/run_tests.sh $(BUILD)/one $(BUILD)/clips $(JOBS) $(TEST)

perf: clips
	bash dv/scripts/run_tests.sh $(BUILD)/perf $(BUILD)/clips 1 perf
	bash dv/scripts/run_tests.sh $(BUILD)/perf_pruned $(BUILD)/clips 1 perf_pruned
	grep -h "cycles per MB" $(BUILD)/perf/perf_s*.log $(BUILD)/perf_pruned/perf_pruned_s*.log

# record cost of the pruned policy against the full policy over the clips
.PHONY: ratio
ratio: clips
	bash dv/scripts/cost_ratio.sh $(BUILD)/ratio $(BUILD)/clips $(JOBS)

# every seed of the switch test, then its bubble figures
.PHONY: switch
switch:
	bash dv/scripts/run_tests.sh $(BUILD)/switch $(BUILD)/clips 2 switch; \
	status=$$?; grep -h '^switch: ' $(BUILD)/switch/switch_s*.log; exit $$status

# the same totals from the model alone, e.g. make ratio-model RATIO_ARGS=+T_CLOSE=4
.PHONY: ratio-model
ratio-model: clips
	bash dv/scripts/cost_ratio_model.sh $(BUILD)/ratio_model $(BUILD)/clips $(JOBS) "$(RATIO_ARGS)"

# -----------------------------------------------------------------------------
# Elaboration through synthesis
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD)
	$(CABAC_ELAB_CMD)

clean:
	rm -rf $(BUILD)

# Synthesis and mutant runs
include tools/flow.mk
include tools/layout.mk

# -----------------------------------------------------------------------------
# KLayout DRC of one laid-out unit, e.g. make pnr-drc UNIT=tq_ipred
# -----------------------------------------------------------------------------
DRC_DECK    ?= $(FLOW_HOME)/platforms/asap7/drc/asap7.lydrc
DRC_CORES   ?= 3
UNIT_RPT     = $(UNIT_DIR)/reports/asap7/$(UNIT)/base
UNIT_GDS     = $(UNIT_DIR)/results/asap7/$(UNIT)/base/6_final.gds

.PHONY: pnr-drc
# The deck asks for 8 threads, so KLayout is held to DRC_CORES processors.
pnr-drc:
	@test -f $(UNIT_GDS) || { echo "pnr-drc: no GDS $(UNIT_GDS), run make pnr-unit UNIT=$(UNIT)"; exit 1; }
	@rm -f $(UNIT_RPT)/6_drc.lyrdb
	taskset -c 0-$$(($(DRC_CORES) - 1)) klayout -zz -rd in_gds=$(abspath $(UNIT_GDS)) \
	  -rd report_file=$(abspath $(UNIT_RPT))/6_drc.lyrdb -r $(DRC_DECK) \
	  >$(UNIT_DIR)/drc.log 2>&1 || { tail -n 20 $(UNIT_DIR)/drc.log; exit 1; }
	python3 pnr/report.py $(UNIT_RPT) $(UNIT_DIR)/logs/asap7/$(UNIT)/base --drc

# Coverage and formal proofs
include dv/coverage/coverage.mk
include dv/formal/formal.mk
