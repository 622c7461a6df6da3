# =============================================================================
# formal.mk : proofs of the control units
# =============================================================================
# Included from the top-level Makefile, which sets BUILD and RTL_F.

FORMAL_DIR   := dv/formal
FORMAL_OUT   ?= $(BUILD)/formal
FORMAL_JOBS  ?= 2
FORMAL_LIMIT ?= 600

# file:task, slowest first so that they start early
FORMAL_TASKS := tq_out:prove tq_pre:cover tq_regs:prove tq_pre:prove tq_regs:cover \
                tq_out:cover tq_regs_dq:prove tq_pool:prove tq_regs_dq:cover tq_pool:cover

.PHONY: formal

# The proofs read the shipped file list with the RAM wrapper swapped for the
# free-running model of this folder. Every sby run copies rtl/ into its own
# folder, so the list holds paths relative to that copy.
formal:
	@rm -rf $(FORMAL_OUT) && mkdir -p $(FORMAL_OUT)
	@grep -q '/tq_ram_sp\.v$$' $(RTL_F) || { echo "FAIL: no RAM wrapper in $(RTL_F)"; exit 1; }
	@{ grep -v '/tq_ram_sp\.v$$' $(RTL_F); echo tq_ram_sp.v; } >$(FORMAL_OUT)/formal.f
	@printf '%s\n' $(FORMAL_TASKS) | TQ_FORMAL_FLIST=$(abspath $(FORMAL_OUT))/formal.f \
	  xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  file=$${1%%:*}; task=$${1#*:}; dir=$(abspath $(FORMAL_OUT))/$${file}_$$task; \
	  start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) sby -f $$file.sby -d $$dir $$task) \
	    >$$dir.log 2>&1; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ -f $$dir/PASS ]; then echo "PASS $$1 ($${secs} s)"; \
	  else echo "FAIL $$1 ($${secs} s) log: $$dir.log"; fi' _ {} \
	  | tee $(FORMAL_OUT)/results.txt
	@test $$(grep -c '^PASS' $(FORMAL_OUT)/results.txt) -eq $(words $(FORMAL_TASKS))

# CABAC coder proofs
include dv/cabac/formal/formal.mk
