# =============================================================================
# Makefile : lint, test and elaboration of Tambaqui-MD
# =============================================================================

include tools/tools.mk

BUILD     ?= build
RTL_F     := rtl/tq_top.f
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

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
clips:
	bash dv/scripts/make_clips.sh $(BUILD)/clips

test: clips
	bash dv/scripts/run_tests.sh $(BUILD)/test $(BUILD)/clips $(JOBS)

# every seed of one top-level test, e.g. make test-one TEST=clip_i
test-one: clips
	bash dv/scripts/run_tests.sh $(BUILD)/one $(BUILD)/clips $(JOBS) $(TEST)

perf: clips
	bash dv/scripts/run_tests.sh $(BUILD)/perf $(BUILD)/clips 1 perf

# -----------------------------------------------------------------------------
# Elaboration through synthesis
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD)

clean:
	rm -rf $(BUILD)

# Synthesis and mutant runs
include tools/flow.mk
include tools/layout.mk

# Coverage and formal proofs
include dv/coverage/coverage.mk
include dv/formal/formal.mk
