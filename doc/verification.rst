.. ============================================================================
.. verification.rst : testbench, tests and checks
.. ============================================================================

========================
Tambaqui-MD Verification
========================

1 Testbench
===========

The top-level testbench (``dv/tb``) is class-based, constrained-random
SystemVerilog with no methodology library. It drives ``tq_top`` through its
five ports and checks every record and pixel beat against one
transaction-level reference model (``dv/model``), written from the
specification without reading the RTL. Around the engine sit models of the
neighbouring blocks:

* an APB firmware model that loads banks from ``tq_bank_cfg`` (the standard's
  quantizer values with flat, default and random scaling lists, a lambda
  table and rate tables), commits them and reads status, flags and counters,
* source and candidate drivers with random TVALID gaps,
* record and pixel monitors with random and long TREADY stalls on each
  output separately,
* a motion-estimator model that searches the frame store for candidates of
  every partition shape, and a frame-store model fed only by the engine's
  pixel output.

The scoreboard mirrors the commit, enable and generation rules from the
events it sees at the ports, calls the model in MB arrival order with the
bank and generation the engine must use, and compares both outputs bit for
bit. A cycle watchdog fails a test that stops making progress. Clips come
from ffmpeg (testsrc2, mandelbrot and noise at 64x48, 96x32 and 80x64) at
run time.

The same testbench builds in the simulator and in Verilator. ``make test``
runs the whole list in the simulator and the list ``dv/tests/regress_vl.list``
in Verilator. ``make test`` last gave 96 passed, 0 failed. The cover points
of the test plan (MB types, every I4, I16 and chroma mode chosen, QP 0 and
51, widths 4 and 256, slices starting mid-row, a stall on the last MB, a
commit at picture start, every error flag and an abort marker) are counted by
``dv/coverage/tq_cov.sv`` in ``make coverage``; all 41 were hit in its last
run, on an earlier state of the RTL.

2 Invariants
============

Table 1 gives where each invariant of the requirements is checked.

Table 1. Invariants.

================================== ===========================================
Invariant                          Checked by
================================== ===========================================
Reconstruction matches the model   scoreboard, every pixel beat of every test
bit for bit
Prediction reads only              ``tq_ipred_chk`` (every requested mode has
reconstructed neighbors            its samples in available MBs or committed
                                   blocks; blocks in order), ``tq_cost_chk``
The chosen mode's cost is no       scoreboard (record cost equals the least of
greater than any evaluated         the model's alternatives, tie rule),
candidate's, ties to the lowest    ``tq_cost_chk`` (block, I16 and MB
mode number                        decisions inside the engine)
Every MB of a picture carries one  scoreboard
generation
================================== ===========================================

3 Unit testbenches
==================

Table 2 lists the unit testbenches (``dv/unit/units.list``).

Table 2. Unit testbenches.

================= ============================================================
Testbench          Checks
================= ============================================================
tb_tqr            tq_tqr against the model's transform, quantizer and DC
                  functions, slots interleaved, QP 0 and 51, resets
tb_ipred          tq_ipred against the model's prediction functions, every
                  availability, plane at extreme edges, resets
tb_cost_seq       the tq_cost sequencer with the real TQR, predictor, SATD unit
                  and pool against a reference built from the model's
                  functions, both policies; the SPP ranking, I4 lists, SATD
                  choice and early termination of the pruned policy are
                  computed in the bench
tb_cost_rate      tq_cost_rate and tq_cost_token against a rate function
                  written in the bench
tb_regs           tq_regs against an expectation model of the register map,
                  commit rules, working-set fetch and wait states
tb_pre            tq_pre pairing, drops and buffers against a bench model
tb_nbr            tq_nbr context against a behavioural picture model at widths
                  4, 5, 6 and 256
tb_model_selftest hand-computed values from the standard for the model itself
================= ============================================================

4 Top-level tests
=================

Table 3 lists the top-level tests (``dv/tests/regress.list``).

Table 3. Top-level tests.

=================== ==========================================================
Test                Checks
=================== ==========================================================
clip_i              clips as I pictures under random backpressure
clip_p              clips as I then P pictures with the motion estimator
rand_intra          random content, QP deltas and slices, one 4096-wide row
rand_inter          P pictures with 0 to 4 random candidates
rand_init           random MBs from a random initial state
edges               slices on every MB, mid-row and on the last MB
plane_extreme       plane predictions that clip
qp_extremes         QP 0 and 51 in one row
commit_last_mb      a commit on the last MB while both outputs stall, 64 wide
commit_race         commit and enable writes in the cycle of a picture start
commit_race_ptype   a commit racing the picture start that switches I and P
zero_cand           empty groups on every MB of P pictures
cand_ignored        candidates in I pictures
missing_group       a group lost at a picture end, stale and later groups
cand_framing        groups with wrong counts or length
mvp_neighbors       MV predictor cases at picture and slice edges
regs                register map, rejections, W1C, strobes, counters
concurrency         the same-cycle cases of the interface's Table 14
reset_mid           reset in mid-traffic, accesses right after reset
reset_mid_group     reset in the middle of a group and of a packet
streams             interleaved streams, disabled and bankless streams
enable_toggle       disable and re-enable inside a picture
abort               aborts under traffic and uneven backpressure
abort_race          an abort racing the next picture start, output stalled
abort_lag           an abort with the candidate stream two groups behind
abort_stall_one     one output stalled, the other not
abort_idle          an abort while the source pauses with no MB in the stages
malformed           every malformed source kind, then a clean picture
tables_random       random tables whose rate sums saturate
perf                cycles per MB, full policy, I and P pictures
perf_p              cycles per MB with four motion-estimator candidates
=================== ==========================================================
