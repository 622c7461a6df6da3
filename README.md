# Tambaqui-MD

Tambaqui-MD is an H.264 macroblock mode-decision and reconstruction engine
for 4:2:0 8-bit video up to 4096x2304, in Verilog-2005. For every 16x16
macroblock it evaluates the intra 4x4, intra 16x16 and chroma modes and the
inter candidates of a motion estimator with full rate-distortion cost,
chooses the cheapest, and sends a record for the entropy coder and the
reconstructed pixels for the frame store. Eight streams share one instance,
each with two configuration banks that firmware swaps at picture boundaries
without draining the pipeline. The companion CABAC coder, `tq_cabac`, turns
the engine's record stream into H.264 slice NAL units (see CABAC coder
below).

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
  independent backpressure. Every input enters through a register or a
  two-beat buffer, and every output is driven from a flop.
- Three macroblocks in flight (ingest, decision, output) on one clock.
- Full policy: every available intra 4x4 mode (serial chain with a 16-cycle
  loop), every intra 16x16 and chroma mode (two-pass DC paths), and up to
  four inter candidates (16x16, 16x8, 8x16, 8x8) with median MV prediction.
- Pruned policy, chosen per bank: similar-predicted-pixel ranking in stage 1,
  MAD, MADH, MADV, neighbor-mode and close-and-adjacent exits on
  reconstructed samples, the 16x16 SATD with its second Hadamard, and early
  termination of the I4 chain. Every threshold is a bank register.
- Cost J = SSD + lambda x rate, with the rate taken from firmware tables
  (coefficient bits, mode bits); no quantizer or entropy table in the RTL.
- Eight streams, two banks each, commit at the stream's next picture start,
  generation tags on every record, rejected writes to active or referenced
  banks, picture abort under traffic.
- Candidate groups paired with their macroblock by stream, picture tag and
  position; missing, stale and malformed groups handled without losing
  alignment.

Release 1.0 (VERSION 0x00010000) covers all of these, in single-stream and
eight-stream operation. The interface, algorithm and microarchitecture are
specified in `doc/` (`interface.rst`, `algorithm.rst`,
`microarchitecture.rst`, `verification.rst`, `design_review.rst`).
Everything that names the team's simulator, synthesis, layout and
equivalence tools is in `tools/` (see `tools/README.rst`).

## CABAC coder

`tq_cabac` is the companion entropy coder. It takes the record stream of
Tambaqui-MD (or of any source that sends records in its format) and writes
H.264 slice NAL units as an Annex B byte stream, for I and P slices of the
subset the engine produces. It is a block of its own, with its top level,
file list (`rtl/tq_cabac.f`), registers (`sw/include/tq_cabac_regs.h`),
specification (`doc/cabac_*.rst`) and testbench (`dv/cabac`). It shares
only the RAM and reset wrappers with the engine.

```
                   APB4
                    |
         +----------v--------+   slice queues (header bits in RAM),
         |   tq_cabac_regs   |   binding, aborts, flags, counters
         +--+-------------^--+
   bind,    |             | header read, release
   abort    |             +------------------------------------+
 record  +--v--------+     +-------------+   +-------------+   +------+------+
 128b -->|tq_cabac_in|---->| tq_cabac_se |-->| tq_cabac_ae |-->|tq_cabac_nal |--> NAL 32b
         +--+--------+     +------^------+   +-------------+   +-------------+
   top read |  record buffer      | ctxIdxInc inputs, skip
         +--v-----------+         |
         | tq_cabac_nbr |---------+   top-row store, left context
         +--------------+
```

- Record input with framing and raster-order checks, picture and slice
  tracking, a four-slot record buffer in one macro, per-block summaries
  formed as the levels stream in, and the lookahead for `end_of_slice_flag`.
- Eight per-stream slice queues of four entries, each with up to 1,024
  header bits and its slice parameters, bound to pictures by tag, with the
  discard rules, an APB abort that ends a wait, and status of the stream and
  tag waited for.
- Every syntax element of the subset in the standard's order, one bin a
  cycle, with the standard's context selection from the neighbor store:
  P_Skip from the record's MV and MVD, I_16x16 luma CBP widened to 15, QP
  delta wrapped and the inferred QP carried.
- Arithmetic coder with context states in flops, initialization at eight
  contexts a cycle from the standard's tables (typed once into
  `rtl/cabac/tables/tq_cabac_tables.txt` and generated into
  `rtl/include/tq_cabac_tables.vh` by `gen_tables.py`), same-context
  back-to-back bins, carry resolution with a pending byte and a counted run.
- NAL packer with start codes, header bits, alignment, trailing bits,
  `cabac_zero_word` for the bin-count limit, emulation prevention, and a
  discard mark on the last NAL unit of a cut picture.

The coder's interface, algorithm, microarchitecture, verification and design
review are in `doc/cabac_interface.rst`, `doc/cabac_algorithm.rst`,
`doc/cabac_microarchitecture.rst`, `doc/cabac_verification.rst` and
`doc/cabac_design_review.rst`.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped file lists, `rtl/tq_top.f` and `rtl/tq_cabac.f` |
| `make test` | unit and top-level tests of both blocks and the joined test in the simulator, plus their Verilator builds and a subset of runs; the test command of CI |
| `make test-one TEST=name` | every seed of one top-level test of the engine (or `join`) |
| `make cabac-test`, `make cabac-test-one TEST=name` | the coder's unit and top-level tests, or every seed of one |
| `make elab` | both blocks through synthesis's structural check (no latch, loop, undriven or multiply driven net, no array read past its end) |
| `make perf` | the engine's cycles per MB in both policies |
| `make cabac-perf` | the coder's bins, bytes and cycles per MB on the clips, against its cycle targets |
| `make ratio` | pruned-policy against full-policy total cost, on the tuning clips and on held-out clips |
| `make ratio-model` | the same totals from the model alone, for choosing thresholds |
| `make switch` | the switch test, over 200 switches, and its bubbles per switch |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (engine and coder), each deliberate test bug on its own copy of the RTL, with the proofs of `dv/mutants/proofs.tsv` for rows that pass their tests |
| `make formal` | the SymbiYosys proofs of `dv/formal` and `dv/cabac/formal` |
| `make coverage` | line and branch coverage of `rtl/core` and `rtl/cabac` from the Verilator runs, and the test plan's cover points |
| `make synth`, `make cabac-synth` | one block through synthesis for ASAP7 at 533 MHz, with the RAM macros and a table per unit |
| `make pnr` | unit-by-unit layout of the engine with the stock OpenROAD flow (`pnr/config.mk`, `pnr/tq_unit.sdc`), checked by `pnr/report.py` |
| `make pnr-drc UNIT=name` | KLayout's DRC with the stock flow's ASAP7 deck on the final GDS of one laid-out unit |
| `make eq-all` | equivalence of each routed unit netlist with its RTL |
| `make gls` | the synthesized netlist of the engine: `clip_i` seed 1, and a start from X through reset |

The tests generate their clips with ffmpeg (testsrc2, mandelbrot, noise) at
run time, and the coder's tests decode its output with the same ffmpeg.
`.ci/run` installs ffmpeg and runs lint, test, elab, mutants, formal and
coverage. Synthesis, layout, equivalence and the gate-level runs are run
outside CI.

## Measured results

### Tambaqui-MD

Table 1 gives the engine's figures. Each names the make target that measured
it. Cycle figures are the steady interval between records with no
backpressure and no input gaps. The clock, cells and cycle figures were
measured on the current RTL. The cost ratios were measured on an earlier
commit of this release (84b8076), and every later change is bit-exact
against the model in every test. The switch bubbles are those of release
1.0. The switch tests assert their bubble limit and pass in `make test` on
the current RTL.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Cycles per MB, full policy, I pictures (clip) | 1,050 | 504 | `make perf` (`perf` seed 1) |
| Cycles per MB, full policy, P pictures, four random candidates | 1,050 | 493 | `make perf` (`perf` seed 2) |
| Cycles per MB, full policy, P pictures, four motion-estimator candidates | 1,050 | 510 and 511 | `make test` (`perf_p` seeds 1 and 2) |
| Worst stage-2 MB, full policy | 1,088 (1080p60 budget) | 526 | `make perf` (PERF_MAX) |
| Cycles per MB, pruned policy, I and P pictures | 600 | 456 (I), 457 (P, four candidates), worst MB 473 and 474 | `make perf` (`perf_pruned` seeds 1 and 2) |
| Pruned-policy total cost against full policy, 6 tuning clips, I and P, QP 22, 30, 38 | at most 1.03 | 1.0290, with 39.7 against 139.9 RD evaluations per MB | `make ratio` |
| The same on 6 held-out clips (other sizes and frame offsets) | at most 1.03 | 1.0318 (missed), with 40.9 against 139.1 RD evaluations per MB | `make ratio` |
| Input bubbles per stream or configuration switch, full policy | at most 40, over 200 switches | worst 2, mean 2.0, over 222 and 223 switches (release 1.0) | `make switch` |
| Input bubbles per switch, policy toggled, pruned policy, last MB with an output stalled at 64 pixels | at most 40 | worst 2 in each (release 1.0) | `make test-one TEST=switch_policy`, `switch_pruned`, `switch_last_mb` |
| Clock, ASAP7 RVT slow corner, 1.876 ns, whole design | met | met with 29 ps by synthesis's layout estimate (worst path before repair -321 ps, Known issues); every unit meets it after layout (Table 3) | `make synth` |
| Cells and area, whole design | none | 676,076 cells (180,272 flops), 119,424 um2 with 24 one-port macros | `make synth` |
| Formal proofs | proved | 5 proofs unbounded, 5 cover tasks reached | `make formal` |
| Line and branch coverage of `rtl/core` | 90% | 99.0% lines (4,200 of 4,241), 96.7% branches (2,194 of 2,269), 41 of 41 test-plan cover points | `make coverage` |
| Deliberate test bugs of the engine | every row killed or proved equivalent, at most 2 waived | 38 rows: 33 killed, 2 proved equivalent (m02, m23), 2 waived (m14, m46), 1 survives (m22, Known issues) | `make mutants` |

Table 2 gives cells, flops and area per unit from the whole-design synthesis
(`make synth`). Logic is optimized across module borders before it is
grouped, so cells near a border can land on either side. The flop counts
are exact.

| Unit | Cells | Flops | Area (um2) |
|---|---|---|---|
| tq_pool | 166,406 | 76,816 | 32,149 |
| tq_cost (its tq_tqr: 117,743 cells, 21,076 flops) | 174,166 | 32,823 | 22,714 |
| tq_inter (its tq_tqr the same) | 147,524 | 25,221 | 18,733 |
| tq_regs (working set 49,033 cells, 21,470 flops; table RAM 13,458 um2) | 63,527 | 25,730 | 24,559 |
| tq_out | 57,617 | 1,777 | 5,443 |
| tq_pre | 27,036 | 10,045 | 5,839 |
| tq_ipred | 21,731 | 3,522 | 2,658 |
| tq_nbr | 13,712 | 3,941 | 6,968 |
| input buffers, reset synchronizer and top-level glue | 4,357 | 397 | 361 |

Every path between two units closes in one period. Each unit port has a
share of the period, by default 35% for the driving unit and 65% for the
receiving one, and the paths that cross a unit have shares that add up to
the period (microarchitecture, Section 5.1). A unit input wired straight to
an engine input has the engine's own budget instead, 40% of the period at
most and 5% at least, as in `syn/tq_top.sdc`. `pnr/tq_unit.sdc` sets these
budgets for the unit being laid out. The engine has about 680,000 cells, so
`make pnr` lays it out unit by unit from one configuration
(`pnr/config.mk`) and that constraint file, at 1.876 ns with 40 ps of clock
uncertainty, at the WC and BC corners. Table 3 gives every unit, laid out on
the current RTL under these budgets (tq_pool, whose RTL and budgets did not
change, from an earlier run).

| Unit | Cells after layout | Area (um2) | Macros | Router DRC violations | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Routed netlist against RTL |
|---|---|---|---|---|---|---|---|---|---|
| tq_pool | 332,121 | 46,174 | 0 | 0 | +28.5 | +37.9 | +192.6 | +5.9 | equivalent |
| tq_cost | 223,665 | 26,761 | 0 | 0 | +117.2 | +32.1 | +178.7 | +9.1 | equivalent |
| tq_inter | 175,078 | 21,142 | 0 | 0 | +152.0 | +29.4 | +254.2 | +4.2 | equivalent |
| tq_tqr | 138,190 | 17,222 | 0 | 0 | +395.9 | +29.0 | +507.9 | +3.6 | equivalent |
| tq_regs | 126,055 | 29,930 | 4 table RAMs | 0 | +61.0 | +31.3 | +205.4 | +9.8 | equivalent |
| tq_pre | 50,154 | 7,904 | 4 candidate slots | 0 | +51.8 | +41.1 | +151.5 | +6.5 | equivalent |
| tq_ipred | 25,829 | 3,048 | 0 | 0 | +343.9 | +37.9 | +533.3 | +6.7 | equivalent |
| tq_nbr | 21,000 | 7,753 | 4 line buffers | 0 | +71.5 | +41.4 | +217.3 | +6.8 | equivalent |
| tq_out | 10,762 | 1,286 | 0 | 0 | +80.2 | +58.3 | +214.2 | +6.3 | equivalent |
Each row was measured by `make pnr-unit UNIT=name` and `make eq UNIT=name`.
The synthesized netlist of `make synth` passes `make gls`: `clip_i` seed 1
with 8,009 checks, and the start from X through reset with 432.

### CABAC coder

Table 4 gives the coder's figures.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Bins inside a slice | one a cycle, no bubble between elements or blocks | one a cycle; no bubble inside an MB, about 5 cycles between MBs | `make cabac-perf` |
| Cycles per MB, I pictures, QP 22, 30, 38 (clips) | at most the larger of bins and 112, plus 16 | met by every MB; 1,282.0, 719.6 and 425.6 cycles for 1,277.9, 715.5 and 421.5 bins per MB | `make cabac-perf` |
| Cycles per MB, P pictures, QP 22, 30, 38 (clips) | the same | 738.0, 414.1 and 258.7 cycles for 709.0, 386.7 and 233.6 bins per MB; 2 of 120 MBs in each group over, by up to 40 cycles (Known issues) | `make cabac-perf` |
| Slice start, to the first bin | at most the header words plus 64 | met, worst 48 cycles | `make cabac-perf` |
| Clips through the coder RTL, eight streams, I and P, QP 22, 30, 38, several slices | byte-exact against the model; ffmpeg decodes every pixel equal to Tambaqui-MD's reconstruction | met | `make cabac-test` (`clips`) |
| Tambaqui-MD RTL feeding the coder RTL, output backpressure, three streams | the same | met on both seeds (44,263 and 45,561 checks) | `make test-one TEST=join` |
| Pictures 256 MBs wide and two rows high (4096x32 clips and synthetic records), slices at (255,0) and (0,1), five streams | byte-exact against the model; ffmpeg decodes every clip picture equal to Tambaqui-MD's reconstruction | met on both seeds (60,030 and 55,510 checks) | `make cabac-test` (`wide_256`) |
| Tambaqui-MD RTL feeding the coder RTL at 256 x 2 MBs, with a narrow stream | the same, 512 records a picture, no marker | met on both seeds (56,367 and 81,359 checks) | `make test-one TEST=join_wide` |
| Clock, ASAP7 RVT slow corner, 1.876 ns | met | met with 51 ps by synthesis's layout estimate (worst path before repair -208 ps) | `make cabac-synth` |
| Cells and area | none | 55,567 cells (15,471 flops), 12,237 um2 with 8 one-port macros | `make cabac-synth` |
| Formal proofs | proved | 3 bounded proofs (depths 40, 72 and 14 cycles), 3 cover tasks reached | `make formal` |
| Line and branch coverage of `rtl/cabac` | 90% | 92.5% lines (2,366 of 2,558), 92.8% branches (884 of 953) | `make coverage` |
| Deliberate test bugs of the coder | every row killed or proved equivalent, at most 2 waived | 30 rows: 20 killed, 10 proved equivalent (m60 and m72 by eqy; m48, m51, m53, m55, m56, m59, m61 and m71 by the sequential miter, Known issues), none waived | `make mutants` |

Table 5 gives cells, flops and area per unit of the coder (`make
cabac-synth`).

| Unit | Cells | Flops | Area (um2) |
|---|---|---|---|
| tq_cabac_in (record buffer 1,420 um2) | 14,471 | 5,439 | 3,705 |
| tq_cabac_ae | 13,255 | 2,896 | 1,751 |
| tq_cabac_regs (queue RAM inside) | 12,394 | 3,618 | 3,311 |
| tq_cabac_se | 7,041 | 1,452 | 923 |
| tq_cabac_nal (with its token spill RAM) | 5,613 | 1,511 | 1,532 |
| tq_cabac_nbr (top-row store 704 um2) | 2,027 | 553 | 968 |

## Known issues

| Issue | Reason |
|---|---|
| Margin of the whole-design clock | `make synth` meets 1.876 ns with 29 ps in synthesis's layout estimate on the current RTL, but some paths still exceed the period before repair (worst -321 ps, the chroma prediction select of tq_ipred; total -33.7 ns). Synthesis relaxes the whole clock around such paths and then builds adders and selects more slowly elsewhere, so the estimate of nearly equal RTL states varied from -51 to +96 ps, and the worst paths before repair moved between the chroma select of tq_ipred, the inverse transform of tq_tqr and the inter cost into the MB decision. |
| Held-out cost ratio | The pruned policy gives 1.0318 of the full policy's cost on six held-out clips, over the 1.03 target (`make ratio`, which fails on it). The recommended thresholds were chosen on the six tuning clips (1.0290) and are not changed to fit the held-out set. With the neighbor-mode exit on, no setting came within 3% on the tuning clips. |
| Coder cycles after skipped MBs | In P pictures an MB with many bins that follows skipped MBs takes its bins plus 56 cycles, up to 40 cycles over the target, because the coder takes a record only after its beat 55 and the skipped MBs leave no record waiting (6 of 720 MBs in `make cabac-perf`; its cycle-target result, `cabac_perf_target`, is listed in `dv/tests/known_fail.list`). Coding an MB while its record streams in would remove it. The initialization hold and the zero-word spill buffer removed the other two causes. |
| Sequential mutant proofs | The requirements name eqy or mcy for proving a surviving mutant equivalent. eqy compares the next state of matched registers and cannot prove a reset value that is loaded before it is read, and mcy draws its own netlist faults and cannot take the table's rows, so eight coder rows are proved by a miter of the two copies in Yosys, closed by ABC (`dv/scripts/mutants.py`; verification chapter, Section 7.7). Its registers without reset start at zero in both copies rather than at any equal value, and a cut-out module is trusted to answer equal requests alike. The proofs of m51 and m56 rest on input rules stated in the coder's microarchitecture and on the read hold of the RAM wrapper. |
| Engine mutant m22 survives | m22 (the reset value of the fetch index of the working set, brought back to the table on its current line) passes its test and no test can kill it, because every launch clears the index before a fetch step reads it. Its reduced miter was proved equal outside CI (ABC 448 s, 17 minutes in all on tq_regs_ws), but needs more memory and time than a CI job has, and the engine's two waivers are taken by m14 and m46 (whose own proof needs the 17 GB miter of tq_regs), so `dv/mutants/proofs.tsv` lists m22 as a known survivor, which `make mutants` prints and counts apart without failing. |
| Coder proofs bounded | The unbounded proofs of the coder's slice queues, record buffer slots and arithmetic coder tokens did not close in five to eight minutes, so `make formal` runs them bounded at 40, 72 and 14 cycles, too short to reach a full queue or more than one record. |
| Review findings without a directed test | Rows 35 to 38 of the design review's Table 6 are closed in the interface chapter, Section 10, by stating what the design does. `abort_stray_race` covers row 35 and `port_cycles` row 36. No test aims at rows 37 and 38: a stray of another stream whose own picture is open while a picture is entering, and a stray of a disabled stream while a picture is entering. |
| Sign-off runs | KLayout's DRC did not finish on any unit, because the deck's latch-up rule ran for over 80 minutes on tq_ipred. LVS cannot run for ASAP7 with the installed tools, because neither the stock flow nor the kit has an LVS deck for KLayout, Magic or Netgen. The deck cannot see inside the RAM macros or the unit pins on datatype 251, and on test shapes it missed 10 nm gaps between 18 nm wires on M1 to M3. Gate-level runs are zero-delay. The coder has not been laid out. |
| CI time | `.ci/run` on a clean clone with an empty HOME, with the whole mutant table (engine and coder, 68 rows), took 25 minutes in its last run on an otherwise idle machine of eight cores, but 44 minutes in an earlier idle run of the same table and 50 minutes while other proof runs loaded the machine, over the half hour aimed at; the half hour is not held with margin. The engine's tests, the Verilator builds of both testbenches, the coder's bounded proofs, the mutant runs and the Verilator run of `wide_256` for coverage take most of it. |
| Port reference register | The port delays count from the first register that the timer lists. The units have no clock gate, so every register sits at a leaf of one balanced tree, but a register behind a gate would make every port of its unit late by the gate's delay. |
| Test weaknesses | The fetch cancel is reached only by `tb_regs`. `tb_pre` no longer checks the descriptor fields, which tq_regs now takes from the source buffer. The saturation of the stage-2 cycle counter is checked by an assertion but never reached. The rules for two aborts accepted back to back (one ABORT write and one internal abort, of two pictures, never a third) are checked in simulation only. No top-level run codes a picture 256 MBs wide and more than two rows high (the coder's record input bench runs one of 256 x 144), `wide_256` does not force the 8x16 shape at (255,1), where the directional rule takes D in place of C, and `tb_nbr` never forwards a top-right neighbor. The coder's synthetic records are decoded by ffmpeg without a pixel comparison, an APB abort is never issued in the same cycle as a record beat, the bytes of a cut NAL unit after its start code are not checked, the joined tests run clean traffic only (no reset, abort or error) and at most three of the eight streams, and no clip reaches the bin-count limit, which only synthetic records test. The scoreboard takes an ABORT write at its completing edge, a cycle ahead of the engine, and closes a picture on its last beat rather than a cycle later, so an abort in the exact cycle a picture closes could be misjudged; no run has hit this. No test reaches the saturation of the inter rate sum at 65,535, so the single clamp of tq_inter_fin rests on its width argument and two assertions. The copy of the I16 AC neighbor counts in tq_cost_i16 is taken a cycle after the pass-2 start on the rule that a slot's counts do not change in between, which no bound checker asserts. `tb_ipred` issues the I16 and chroma blocks of a mode in the order that the predictor relies on (asserted by `tq_ipred_chk` in every run), so it no longer sends them in random order. The interface does not give the edge at which each input's TREADY first rises after reset, so `port_cycles` prints that wait without judging it. |
| Waived deliberate test bugs | m14 (the marker count at which descriptors are held, which the interface does not fix; behind held outputs the mutant takes a descriptor one marker earlier) and m46 (a reset value that every launch overwrites before it is read, whose proof needs the miter of tq_regs, too large for CI). |
| Area | The pool holds about 77,000 flops and the working set about 21,000, as the microarchitecture specifies. |
