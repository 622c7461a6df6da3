# =============================================================================
# flow.mk : synthesis and mutant targets
# =============================================================================

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_BUILD     ?= $(BUILD)/syn
MUT_BUILD     ?= $(BUILD)/mut
SYN_THREADS   ?= $(JOBS)
SYN_EFFORT    ?= medium
SYN_UNIT      ?= tq_tqr

# -----------------------------------------------------------------------------
# Libraries: ASAP7 RVT cells at the slow corner, then the RAM macros
# -----------------------------------------------------------------------------
SYN_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS := \
  fakeram7_2048x39 \
  fakeram_256x128 \
  fakeram_256x64 \
  fakeram7_256x32 \
  fakeram7_128x64
SYN_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(SYN_CELL_LIBS)) \
            $(foreach m,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)

SYN_ENV = SYN_FLIST=$(RTL_F) SYN_SDC=syn/tq_top.sdc SYN_LIBS="$(SYN_LIBS)" \
          SYN_DEFINES=TQ_RAM_MACROS SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT)

# -----------------------------------------------------------------------------
# Synthesis of the whole design, or of one unit as its own top
# -----------------------------------------------------------------------------
.PHONY: synth synth-unit mutants

# The whole design keeps its modules, for the summary by unit
synth:
	@mkdir -p $(SYN_BUILD)/tq_top
	$(SYN_ENV) SYN_TOP=tq_top SYN_OUT=$(SYN_BUILD)/tq_top SYN_HIER=1 \
	  gatesyn tools/synth.tcl >$(SYN_BUILD)/tq_top/synth.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/tq_top/synth.log; exit 1; }
	python3 tools/synth_report.py $(SYN_BUILD)/tq_top $(SYN_LIBS) >$(SYN_BUILD)/summary.txt; \
	  status=$$?; cat $(SYN_BUILD)/summary.txt; exit $$status

synth-unit:
	@mkdir -p $(SYN_BUILD)/$(SYN_UNIT)
	$(SYN_ENV) SYN_TOP=$(SYN_UNIT) SYN_OUT=$(SYN_BUILD)/$(SYN_UNIT) \
	  gatesyn tools/synth.tcl >$(SYN_BUILD)/$(SYN_UNIT)/synth.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/$(SYN_UNIT)/synth.log; exit 1; }
	python3 tools/synth_report.py $(SYN_BUILD)/$(SYN_UNIT) $(SYN_LIBS) \
	  >$(SYN_BUILD)/summary_$(SYN_UNIT).txt; \
	  status=$$?; cat $(SYN_BUILD)/summary_$(SYN_UNIT).txt; exit $$status

# -----------------------------------------------------------------------------
# Mutants: each row of dv/mutants/mutants.tsv on its own copy of rtl/
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= all
MUTANT_JOBS  ?= $(JOBS)

# A row is built with the simulator's compile-only run first, so that a row
# that does not compile is reported as such and never counted as a kill.
mutants: export SIM_BUILD_OPT = --lint-only
mutants: export MUTANT_UNITS := $(MUTANT_UNITS)
mutants: clips
	python3 dv/scripts/mutants.py run $(MUT_BUILD) $(BUILD)/clips $(MUTANT_JOBS)

# -----------------------------------------------------------------------------
# CABAC coder: the whole block with its units kept, for the table by unit
# -----------------------------------------------------------------------------
.PHONY: cabac-synth
cabac-synth:
	@mkdir -p $(SYN_BUILD)/tq_cabac
	$(SYN_ENV) SYN_FLIST=rtl/tq_cabac.f SYN_SDC=syn/tq_cabac.sdc SYN_TOP=tq_cabac \
	  SYN_OUT=$(SYN_BUILD)/tq_cabac SYN_HIER=1 \
	  gatesyn tools/synth.tcl >$(SYN_BUILD)/tq_cabac/synth.log 2>&1 || \
	  { tail -n 20 $(SYN_BUILD)/tq_cabac/synth.log; exit 1; }
	python3 tools/synth_report.py $(SYN_BUILD)/tq_cabac $(SYN_LIBS) >$(SYN_BUILD)/summary_cabac.txt; \
	  status=$$?; cat $(SYN_BUILD)/summary_cabac.txt; exit $$status
