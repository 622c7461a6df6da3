# Tambaqui-MD

Tambaqui-MD is an H.264 macroblock mode-decision and reconstruction engine
for 4:2:0 8-bit video up to 4096x2304, in Verilog-2005. For every 16x16
macroblock it evaluates the intra 4x4, intra 16x16 and chroma modes and the
inter candidates of a motion estimator with full rate-distortion cost,
chooses the cheapest, and sends a record for the entropy coder and the
reconstructed pixels for the frame store. Eight streams share one instance,
each with two configuration banks that firmware swaps at picture boundaries
without draining the pipeline.

```
                 APB4                          instance_id
                  |                                 |
          +-------v--------+                        |
          |    tq_regs     |  banks, commit, queue, working set
          +--+---------+---+                        |
             |         |                            |
 source  +---v----+ +--v------+   stage 2           |
 64b --->|        | |         |  +----------+  +----v----+
         | tq_pre |-| tq_nbr  |->| tq_ipred |->| tq_cost |--+  I16, I4 chain,
 cand.   |        | |         |  +----------+  | tq_tqr  |  |  MB decision
 128b -->|        | +---------+       |        +----^----+  |
         +---+----+                   |             |       |
             |                        +------>+-----+----+  |
             +------------------------------->| tq_inter |  |  chroma, inter
                                              | tq_tqr   |  |  candidates
                                              +----+-----+  |
                                                   |        |
                                              +----v--------v-+
                                              |    tq_pool    |  levels and
                                              +-------+-------+  reconstruction
                                                      |
                                              +-------v-------+---> record 128b
                                              |    tq_out     |
                                              +---------------+---> pixels 128b
          stage 1                 stage 2                        stage 3
```

## Features

- Five ports: APB4 configuration, a 64-bit AXI4-Stream source input, a
  128-bit candidate input, and 128-bit record and pixel outputs with
  independent backpressure.
- Three macroblocks in flight (ingest, decision, output) on one clock.
- Full-policy search over every available intra 4x4 mode (serial chain with a
  16-cycle loop), every intra 16x16 and chroma mode (two-pass DC paths), and up
  to four inter candidates (16x16, 16x8, 8x16, 8x8) with median MV prediction.
- Cost J = SSD + lambda x rate, with the rate taken from firmware tables
  (coefficient bits, mode bits); no quantizer or entropy table in the RTL.
- Eight streams, two banks each, commit at the stream's next picture start,
  generation tags on every record, rejected writes to active or referenced
  banks.
- Candidate groups paired with their macroblock by stream, picture tag and
  position; missing, stale and malformed groups handled without losing
  alignment.

The interface, algorithm and microarchitecture are specified in `doc/`.
Everything that names the team's simulator and synthesis tools is in
`tools/` (see `tools/README.rst`).

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/tq_top.f` |
| `make test` | unit and top-level tests in the simulator, plus the Verilator build and a subset of runs; the test command of CI |
| `make elab` | the whole design through synthesis's structural check (no latch, loop, undriven or multiply driven net) |
| `make perf` | the cycle-count test alone |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` for the units in `MUTANT_UNITS`, each on its own copy of the RTL |
| `make synth` | the whole design through synthesis for ASAP7 at 533 MHz, with the RAM macros |
| `make coverage` | line and branch coverage of `rtl/core` from the Verilator runs |
| `make formal` | the SymbiYosys proofs of `dv/formal` |

The tests generate their clips with ffmpeg (testsrc2, mandelbrot, noise) at
run time. `.ci/run` installs ffmpeg and runs lint, test, elab and the mutants
of the predictor, neighbor manager and TQR units.

## Measured results

Table 1 gives the figures measured on the design as it stands. Each names
the make target that measured it. The cycle figures are the steady-state
interval between records with no backpressure and no input gaps.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Cycles per MB, full policy, I pictures (clip) | 1,050 | 504 | `make perf` (`perf` seed 1) |
| Cycles per MB, full policy, P pictures, four random candidates on every MB | 1,050 | 493 | `make perf` (`perf` seed 2) |
| Cycles per MB, full policy, P pictures, four motion-estimator candidates on every MB | 1,050 | 510 and 511 | `make test` (`perf_p` seeds 1 and 2) |
| Worst stage-2 MB, full policy | 1,088 (1080p60 budget) | 526 | `make perf` (PERF_MAX) |
| Input bubbles per switch, worst, full policy | 40 | 2 and 2 (222 and 223 switches) | `make switch` |
| Input bubbles per switch, worst, policy toggled by commits | 40 | 17 and 61 (212 and 226 switches) | `make test-one TEST=switch_policy` |
| Input bubbles per switch, worst, pruned policy after a flat last MB | 40 | 129 and 130 (63 switches each) | `make test-one TEST=switch_pruned` |
| Clock, ASAP7 RVT slow corner, 1.876 ns | met | +6 ps by synthesis's layout estimate; -346 ps ideal-clock slack before repair, on APB input-port paths | `make synth` |
| Cells and area | none | 601,827 cells (159,793 registers), 108,054 um2 with 12 one-port macros | `make synth` |
| Line and branch coverage of `rtl/core` | 90% | 99.7% lines, 98.4% branches, on the RTL of an earlier state | `make coverage` |

Formal proofs (`make formal`) hold without a depth bound for the descriptor
queue, the pool's buffer ownership, the stage-1 slot ring and the commit and
generation rule. The output formatter's proofs were last completed on an
earlier version of that unit; on the current one they ran out of time, and a
bounded run reached depth 22 without a failure.

The mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs applied only
to copies of the RTL) was drawn once over all units. Its first run, on the RTL
of the draw, killed 20 of 30, left 6 alive (one proved equivalent) and could
not run 4. On the current RTL, `make mutants` kills all 9 rows of the
predictor, neighbor manager and TQR units, which CI runs. The rows of the
other units point at lines that moved in a later restructuring and are not
yet rerun.

## Known issues

| Issue | Reason |
|---|---|
| Pruned policy not built | PIC_CTRL policy 1 runs the full policy. The 600-cycle target and the 3% cost-ratio target are not measured. The SPP cost table, the MAD, MADH and MADV exits, the 16x16 SATD selection and early termination are not in the RTL or the model. |
| Switch bubbles over the limit in the pruned policy | A flat last MB whose I4 chain stops after block 0 holds stage 2 for 131 cycles, while the next picture's first MB needs 212 cycles from its stage-1 start to fill its slot, and 256 when firmware writes table RAM during the fetch. `switch_pruned` measured up to 130 bubbles per switch against the limit of 40. |
| Switch test with the policy toggled | Seed 2 measured 61 bubbles in one switch, over the limit of 40, because the new MB's slot showed full 254 cycles after its stage-1 start, 61 cycles after the release of the last old MB. |
| Aborts late in `switch_policy` | In seed 1 two abort writes wait on APB behind a shadow write and complete after the pruned-policy picture has left the engine, so the test sees them not taken. The delay (about 3,000 and 5,000 cycles) was printed from a scratch copy of the test. The testbench, not the engine, is at fault. |
| Layout, equivalence and gate-level runs not done | `make pnr`, the equivalence check of a routed netlist and the run of the netlist from X have not been run. The clock figure above is a synthesis estimate only. |
| Coverage, formal and most mutants not in CI | They run as make targets. The coverage and formal figures come from earlier states of the RTL (see above), and the output formatter's unbounded proofs time out on the current RTL. Only the mutants of three units run in CI. |
| Mutant survivors | m13, m14, m15 (abort paths of the output formatter) survived their named test; m22 and m23 (register file) are equivalent by reading, not proved. Rows whose lines moved in the later restructuring must be checked before the next run. |
| A misplaced MB sets CAND_MISSING | A malformed MB of another stream that is dropped can also set CAND_MISSING; the specification leaves this open. |
| Input descriptor path | The path from the source input port through the bank select and the QP add into the descriptor queue stays a port-to-flop path, with about 35 ps of margin in the synthesis estimate. |
| Area | The pool holds about 77 kbit of flops and the working set about 14,600 flops, as the microarchitecture specifies. |
