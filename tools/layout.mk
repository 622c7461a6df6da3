# =============================================================================
# layout.mk : layout, equivalence and gate-level targets
# =============================================================================

PNR_BUILD  ?= $(BUILD)/pnr
PNR_UNITS  ?= tq_tqr tq_cost tq_ipred tq_nbr tq_out tq_pre tq_regs
UNIT       ?= tq_tqr
PNR_CORES  ?= 3
PNR_EXE    ?= $(shell command -v laypnr)
PNR_CONFIG := $(abspath pnr/config.mk)
UNIT_DIR    = $(PNR_BUILD)/$(UNIT)
UNIT_NET    = $(UNIT_DIR)/results/asap7/$(UNIT)/base/6_final.v
EQ_DIR      = $(UNIT_DIR)/eq
EQ_WALL    ?= 3000

empty :=
space := $(empty) $(empty)
comma := ,

# -----------------------------------------------------------------------------
# Layout: each unit synthesized alone, then the stock flow on its netlist
# -----------------------------------------------------------------------------
.PHONY: pnr pnr-unit pnr-synth pnr-flow pnr-report eq eq-all gls gls-clip gls-reset

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	for unit in $(PNR_UNITS); do \
	  python3 pnr/report.py $(PNR_BUILD)/$$unit/reports/asap7/$$unit/base \
	    $(PNR_BUILD)/$$unit/logs/asap7/$$unit/base || status=1; \
	done; \
	exit $$status

pnr-unit:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-report

pnr-synth:
	@rm -rf $(UNIT_DIR)/syn
	@mkdir -p $(UNIT_DIR)/syn/$(UNIT)
	$(SYN_ENV) SYN_THREADS=$(PNR_CORES) SYN_SDC=pnr/tq_unit.sdc SYN_TOP=$(UNIT) \
	  SYN_OUT=$(UNIT_DIR)/syn/$(UNIT) SYN_STAGES=$(UNIT_DIR)/syn/stages \
	  gatesyn tools/synth.tcl >$(UNIT_DIR)/syn/$(UNIT)/synth.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/syn/$(UNIT)/synth.log; exit 1; }
	-python3 tools/synth_report.py $(UNIT_DIR)/syn/$(UNIT) $(SYN_LIBS) >$(UNIT_DIR)/syn/summary.txt

# The stock flow copies the netlist in place of its own synthesis.
pnr-flow:
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@test -f $(UNIT_DIR)/syn/$(UNIT)/$(UNIT).v || { echo "pnr: no netlist of $(UNIT), run make pnr-synth"; exit 1; }
	@rm -rf $(UNIT_DIR)/results $(UNIT_DIR)/logs $(UNIT_DIR)/reports $(UNIT_DIR)/objects
	cd $(UNIT_DIR) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(UNIT) WORK_HOME=. \
	  SYNTH_NETLIST_FILES=$(abspath $(UNIT_DIR)/syn/$(UNIT)/$(UNIT).v) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) >flow.log 2>&1 || \
	  { tail -n 30 flow.log; exit 1; }

pnr-report:
	python3 pnr/report.py $(UNIT_DIR)/reports/asap7/$(UNIT)/base $(UNIT_DIR)/logs/asap7/$(UNIT)/base

# -----------------------------------------------------------------------------
# Equivalence of a routed netlist with its RTL
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below the folder it runs in.
eq:
	@test -f $(UNIT_NET) || { echo "eq: no routed netlist $(UNIT_NET), run make pnr-unit UNIT=$(UNIT)"; exit 1; }
	@test -d $(UNIT_DIR)/syn/stages || { echo "eq: no synthesis stages for $(UNIT)"; exit 1; }
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	cp $(UNIT_NET) $(EQ_DIR)/in/net.v
	cp -r $(UNIT_DIR)/syn/stages $(EQ_DIR)/in/stages
	gatesyn ref --top $(UNIT) $(addprefix --lib ,$(SYN_LIBS)) -D TQ_RAM_MACROS \
	  --language 1364-2005 -f $(RTL_F) -o $(EQ_DIR)/in/ref.v \
	  --findings $(EQ_DIR)/in/ref.found >$(EQ_DIR)/ref.log 2>&1 || \
	  { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(SYN_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	} >$(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml >eq.log 2>&1; \
	  status=$$?; tail -n 5 eq.log; \
	  echo "eq: $(UNIT) routed netlist against RTL, eqcheck exit $$status"; \
	  exit $$status

eq-all:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory eq UNIT=$$unit || status=1; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate-level runs of the whole-design netlist of make synth
# -----------------------------------------------------------------------------
GLS_BUILD ?= $(BUILD)/gls
GLS_NET   ?= $(SYN_BUILD)/tq_top/tq_top.v
GLS_CELLS ?= $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GLS_TEST  ?= clip_i
GLS_SEED  ?= 1
GLS_ARGS   = $(shell awk '$$1 == "$(GLS_TEST)" && $$2 == "$(GLS_SEED)" { $$1 = ""; $$2 = ""; print }' \
               dv/tests/regress.list)
GLS_SIM    = $(SIM) $(SIM_ARGS) -nospecify $(GLS_NET) $(GLS_CELLS)

# passes on exit 0 and a summary line with no failure
define gls_verdict
status=$$?; line=$$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' $(1) | tail -n 1); \
echo "$(2): $${line:-no summary line} (exit $$status)"; \
[ $$status -eq 0 ] && echo "$$line" | grep -qE '(^|: )[1-9][0-9]* passed, 0 failed'
endef

gls: gls-reset gls-clip

gls-reset:
	@test -f $(GLS_NET) || { echo "gls: no netlist $(GLS_NET), run make synth"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(GLS_SIM) -f dv/gls/gls_reset.f $(SIM_TOP_OPT) tb_gls_reset $(SIM_SEED_OPT) 1 \
	  >$(GLS_BUILD)/reset.log 2>&1; \
	  $(call gls_verdict,$(GLS_BUILD)/reset.log,gls-reset)

gls-clip: clips
	@test -f $(GLS_NET) || { echo "gls: no netlist $(GLS_NET), run make synth"; exit 1; }
	@test -n "$(GLS_ARGS)" || { echo "gls: $(GLS_TEST) seed $(GLS_SEED) not in dv/tests/regress.list"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(GLS_SIM) -f dv/gls/gls_clip.f $(SIM_TOP_OPT) tb $(SIM_SEED_OPT) $(GLS_SEED) \
	  +TEST=$(GLS_TEST) +CLIPDIR=$(abspath $(BUILD)/clips) $(GLS_ARGS) \
	  >$(GLS_BUILD)/$(GLS_TEST)_s$(GLS_SEED).log 2>&1; \
	  $(call gls_verdict,$(GLS_BUILD)/$(GLS_TEST)_s$(GLS_SEED).log,gls-clip)
