# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

# Simulator: compile and run in one step
SIM          ?= poppy sim
SIM_ARGS     ?= --timescale 1ns/1ps
SIM_TOP_OPT  ?= --top
SIM_SEED_OPT ?= --seed
# random initial state of every flop and memory in the design
SIM_RANDINIT ?= --two-state=random:@SEED@ --two-state-module tq_top
CABAC_SIM_RANDINIT ?= --two-state=random:@SEED@ --two-state-module tq_cabac

# Synthesis structural check: no latch, loop, undriven or multiply driven net,
# and no array read that can pass its end
ELAB_CMD       ?= bash tools/elab.sh --top tq_top --rules chip --no-latches -f rtl/tq_top.f
CABAC_ELAB_CMD ?= bash tools/elab.sh --top tq_cabac --rules chip --no-latches -f rtl/tq_cabac.f

export SIM SIM_ARGS SIM_TOP_OPT SIM_SEED_OPT SIM_RANDINIT CABAC_SIM_RANDINIT
