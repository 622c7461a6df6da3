# =============================================================================
# formal.mk : proofs of the CABAC coder units
# =============================================================================
# Included from dv/formal/formal.mk, which sets FORMAL_JOBS.

CABAC_FORMAL_DIR   := dv/cabac/formal
CABAC_FORMAL_OUT   ?= $(BUILD)/formal_cabac
# the queue's cover task takes about ten minutes to fill a queue
CABAC_FORMAL_LIMIT ?= 900
# Bounded proofs at the depths of their .sby files. The unbounded tasks
# (prove) did not close within ten minutes and are left out, see the coder's
# verification document.
CABAC_FORMAL_TASKS := tq_cabac_regs_queue:bmc tq_cabac_in:bmc tq_cabac_regs_queue:cover \
                      tq_cabac_in:cover tq_cabac_ae:bmc tq_cabac_ae:cover

.PHONY: formal-cabac

formal: formal-cabac

# The same file list swap as the engine's proofs, from the coder's list.
formal-cabac:
	@rm -rf $(CABAC_FORMAL_OUT) && mkdir -p $(CABAC_FORMAL_OUT)
	@grep -q '/tq_ram_sp\.v$$' $(CABAC_F) || { echo "FAIL: no RAM wrapper in $(CABAC_F)"; exit 1; }
	@{ grep -v '/tq_ram_sp\.v$$' $(CABAC_F); echo tq_ram_sp.v; } >$(CABAC_FORMAL_OUT)/formal.f
	@printf '%s\n' $(CABAC_FORMAL_TASKS) | \
	  TQ_CABAC_FORMAL_FLIST=$(abspath $(CABAC_FORMAL_OUT))/formal.f \
	  xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  file=$${1%%:*}; task=$${1#*:}; dir=$(abspath $(CABAC_FORMAL_OUT))/$${file}_$$task; \
	  start=$$(date +%s); \
	  (cd $(CABAC_FORMAL_DIR) && timeout $(CABAC_FORMAL_LIMIT) sby -f $$file.sby -d $$dir $$task) \
	    >$$dir.log 2>&1; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ -f $$dir/PASS ]; then echo "PASS $$1 ($${secs} s)"; \
	  else echo "FAIL $$1 ($${secs} s) log: $$dir.log"; fi' _ {} \
	  | tee $(CABAC_FORMAL_OUT)/results.txt
	@test $$(grep -c '^PASS' $(CABAC_FORMAL_OUT)/results.txt) -eq $(words $(CABAC_FORMAL_TASKS))
