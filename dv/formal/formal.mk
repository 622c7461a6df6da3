# =============================================================================
# formal.mk : proofs of the control units
# =============================================================================
# Included from the top-level Makefile, which sets BUILD and JOBS.

FORMAL_DIR   := dv/formal
FORMAL_OUT   ?= $(BUILD)/formal
FORMAL_LIMIT ?= 1500

# file:task, slowest first so that they start early
FORMAL_TASKS := tq_out:prove tq_out:progress tq_out:markers tq_pre:cover tq_pre:prove \
                tq_regs:prove tq_regs_dq:prove tq_pool:prove tq_out:cover tq_regs:cover \
                tq_regs_dq:cover tq_pool:cover

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_OUT)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(JOBS) -I{} sh -c '\
	  file=$${1%%:*}; task=$${1#*:}; dir=$(abspath $(FORMAL_OUT))/$${file}_$$task; \
	  start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) sby -f $$file.sby -d $$dir $$task) \
	    > $(abspath $(FORMAL_OUT))/$${file}_$$task.log 2>&1; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ -f $$dir/PASS ]; then echo "PASS $$1 ($${secs} s)"; \
	  else echo "FAIL $$1 ($${secs} s) log: $(FORMAL_OUT)/$${file}_$$task.log"; fi' _ {} \
	  | tee $(FORMAL_OUT)/results.txt
	@! grep -q '^FAIL' $(FORMAL_OUT)/results.txt
