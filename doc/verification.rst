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
``dv/coverage/tq_cov.sv`` in ``make coverage`` (section 6).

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
tb_cost_seq       the tq_cost sequencer with the real TQR, predictor and pool
                  against a reference built from the model's functions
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

5 Formal proofs
===============

SymbiYosys proves the properties of ``dv/sva/tq_formal_chk.sv`` on five
control units. Each unit sits in a harness of ``dv/formal`` that drives its
inputs freely within the contract of its neighbours. The harnesses read the
shipped file list ``rtl/tq_top.f`` with the RAM wrapper swapped for a model
whose read data is a free input, so no property depends on table or buffer
contents. The same checkers are bound into the top-level testbench, so every
property also runs as a concurrent assertion in the simulator and in
Verilator.

Table 4 lists the proofs. Every property is proved without a depth bound.
``make formal`` runs the proofs and the reachability checks two at a time,
and it fails on any result other than a pass, an undecided proof included.

Table 4. Formal proofs.

============ ================================================== ============= =======
Proof        Properties                                         Engine        Time
============ ================================================== ============= =======
tq_regs_dq   descriptor queue: valid entries, ready and lowest  abc pdr       8 s 
             free index match a reference model, fields intact
             while an entry lives, bank references
tq_regs      generation steps only at a picture start that      abc pdr       42 s  
             takes a pending commit, the commit is taken, no
             bank write reaches the active bank, a bank under
             commit or one in use (and the queue properties
             above, inside the register file)
tq_pool      no buffer offered to a second owner, both luma     abc pdr       3 s   
             ports offer distinct buffers, a freed buffer is
             offered again
tq_pre       stage-1 slots: none started twice, stage 2 takes   abc pdr       44 s 
             them in fill order with their own queue entries,
             an abandoned slot drops the entry it started with
tq_out       one MB at a time, retired once, after both packets k-induction,  58 s 
             or neither, buffers freed at retire, beat counts,  Yices, k = 3
             TLAST and headers, one marker beat on each output
             per accepted abort in order, and retire within
             171 cycles of the handoff while neither TREADY is
             low for more than two cycles in a row
============ ================================================== ============= =======

The formatter's proof closes by induction because its checker also asserts
invariants that tie the reference models to the formatter's state: the marker
queue pointers and live entries, the beats of each output issued against
those taken and held in the read stage and the skid buffer, the contents of a
held header beat, and the handoff age against the latest time of the next
beat, three cycles a beat. They are proved with the properties, never
assumed, and the simulator checks them as well.

Table 5 gives what each harness assumes of the neighbouring units. Each
assumption is asserted in simulation by the checker named.

Table 5. Harness assumptions.

============ ===================================================== ==================
Harness      Assumption                                            Asserted by
============ ===================================================== ==================
tq_regs_dq   allocation only while ready, drop and retire only of  ``tq_regs_chk``
             valid entries, never one entry twice in a cycle
tq_regs      APB4 requests held until PREADY, an access phase      ``tq_formal_chk``,
             only after a setup phase or at the end of reset, the  ``tq_regs_chk``
             queue contract above with entries known from the
             answer that carries their index
tq_pool      owners take only offered buffers and free only        ``tq_pool_chk``
             buffers they hold, each buffer by one owner
tq_pre       stage 2 releases only the MB it holds and drops only  ``tq_pre_chk``,
             with a release, the register file acknowledges only   ``tq_cost_chk``,
             a pending abort request                               ``tq_formal_chk``
tq_out       aborts are one-cycle pulses that find room in the     ``tq_regs_chk``,
             marker queue, the instance ID is constant             ``tq_out_chk``,
                                                                   ``tq_formal_chk``
============ ===================================================== ==================

Each harness also has a cover task that reaches its queue full, back-to-back
hand-offs, releases and markers (depths 12 to 70 cycles), which shows that
the assumptions leave the cases of interest open. The times in Table 4 are
those of the last ``make formal`` run, which took 2 minutes in all with two
jobs, on a machine loaded by other work.

6 Coverage
==========

``make coverage`` builds the top-level testbench in Verilator with line and
branch coverage and the cover points of ``dv/coverage/tq_cov.sv``. It runs
the list ``dv/tests/regress_vl.list`` and the runs added in
``dv/coverage/coverage.list``, merges the data of the passing runs with
verilator_coverage into an lcov file, and counts the points of ``rtl/core``.
It fails when a run fails, when lines or branches are below 90%, when a cover
point is missed, when the report is missing or holds a line it cannot read,
and when an exclusion has no reason or its range has moved.

Table 6 gives the figures of the last run.

Table 6. Coverage of ``rtl/core``.

================ ======== ========================= ==================
Figure           Target   Measured                  Run
================ ======== ========================= ==================
Lines            90%      99.2% (3,142 of 3,166)    ``make coverage``
Branches         90%      98.2% (1,494 of 1,522)    ``make coverage``
Test-plan points all 41   41 of 41                  ``make coverage``
================ ======== ========================= ==================

The run took 12 minutes of wall time and 11 minutes of processor time with
two jobs, on a machine loaded by other work. Among the points that these runs
miss are the stage-3 drop of an aborted MB in the formatter (reached by the
formatter's cover task), the drop of an aborted MB in the stage-2 control,
the saturation arms of the cost and rate adders, and the neighbour manager's
forwarding of a write-back into the top-row registers. The simulator's
regression is not measured, because the simulator counts no line or branch
coverage.

Table 7 lists the exclusions (``dv/coverage/exclusions.vlt``).

Table 7. Coverage exclusions.

========================== =============================================
Points                     Reason
========================== =============================================
``csa_rows`` in            constant function, evaluated only at
``tq_tqr_fwd``,            elaboration for the depth of a carry-save
``tq_tqr_inv``,            tree
``tq_tqr_dc``,
``tq_cost_ssd``
``mode_tap`` in            constant function, evaluated only at
``tq_ipred_i4``            elaboration for the tap table
``default`` arm of the     the register file enables a bank write only
bank write in              for the nine scalar indices, each with its
``tq_regs_bank``           own arm
========================== =============================================
