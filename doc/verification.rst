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
bit. It also fails a test whose stimulus starts a picture with a tag other
than one ahead of its stream's latest (Interface, Section 1), so no test
relies on a tag skip. A cycle watchdog fails a test that stops making
progress. Clips come
from ffmpeg (testsrc2, mandelbrot and noise at 64x48, 96x32 and 80x64) at
run time.

The same testbench builds in the simulator and in Verilator. ``make test``
runs the whole list in the simulator and the list ``dv/tests/regress_vl.list``
in Verilator. ``make test`` last gave 173 passed, 0 failed for the engine and
the joined runs, with no known failure, in the CI entry point on a clean
clone. The cover points of the test plan (MB types, every I4, I16 and chroma
mode chosen, QP 0 and 51, width 4, width 256 with an MB of a second row,
slices starting mid-row, a stall on the last MB, a commit at picture start,
every error flag and an abort marker) are counted by ``dv/coverage/tq_cov.sv``
in ``make coverage`` (Section 9).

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
greater than any evaluated         the alternatives the model evaluated under
candidate's, ties to the lowest    the bank's policy, tie rule; every I4, I16
mode number                        and chroma mode of the record is a least
                                   cost of the model's evaluated list; a
                                   stopped I4 chain is never chosen),
                                   ``tq_cost_chk`` (block, I16 and MB
                                   decisions inside the engine)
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
                  commit rules, working-set fetch and wait states, and the
                  PERF counters across a carry of their halves, against reads
                  and clears in every cycle, and at saturation (preset by
                  the bench after a clear)
tb_pre            tq_pre pairing, drops and buffers against a bench model,
                  with a 256 x 2 picture among the random ones
tb_nbr            tq_nbr context against a behavioural picture model at widths
                  4, 5, 6 and 256
tb_model_selftest hand-computed values from the standard for the model itself,
                  and for the pruned policy: SPP costs and ranking, reference
                  checks, every candidate-list rule, SATD sums, both ends of
                  early termination and RD evaluation counts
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
switch              more than 200 stream and configuration switches under
                    backpressure, with their input bubbles (Section 6)
switch_last_mb      a commit and a stream switch on the last MB, 64 wide,
                    with the record, the pixel and both outputs stalled
switch_policy       the switch test with commits that toggle the policy
switch_pruned       switches after a flat last MB in the pruned policy, with
                    table writes during the first MB's fetch (Section 6)
rand_probe          random streams, sizes, policies, slices, QP 0 and 51,
                    group faults, aborts, ENABLE and resets (Section 4.1)
cand_framing_i      groups with wrong framing bound to MBs of I pictures
regs_edges          misaligned and partial writes on every register kind,
                    write-only reads, bank scalars and table RAM over a reset
malformed_open      a stray descriptor after the last MB of an open picture
malformed_restart   a (0,0) descriptor cutting a picture short while a
                    commit is pending
group_window        groups of another picture seven and eight tags behind
abort_burst         aborts piling markers up behind held outputs
abort_tail          the rest of an aborted picture with no MB behind it,
                    with and without a stale group in it
table_traffic       table RAM writes, reads and rejected writes back to back
                    while stage 1 fetches working sets, fetches cut short by
                    an abort, wait states of every transfer (Section 4.3)
stray_closed        a misplaced MB of a closed picture with no group ever
                    sent for it, then the next picture (Section 4.4)
cand_missing_rule   CAND_MISSING set only by an MB decided without a group,
                    never by a dropped MB (Section 4.4)
abort_bank_race     shadow writes racing the release of a bank held by
                    aborted MBs, one with its packets started (Section 4.4)
wide_256            256 x 2 pictures across the row end: I, P with
                    candidates at column 255, pruned, slices at (255,0) and
                    (0,1), a narrow stream between, the 4096x32 clips
abort_stray_race    a misplaced descriptor against an ABORT write from 3
                    cycles before to 4 after, naming either picture or a
                    closed one, with the offsets measured at the ports
port_cycles         every cycle and beat figure that the interface states at
                    the ports, each boundary reached from both sides and
                    measured at the ports (Section 4.5)
=================== ==========================================================

4.1 Random probe
----------------

``rand_probe`` draws every picture at random. It picks one of the streams
in use, a size, the picture type, the policy, the picture QP, the chroma
offsets and a bank variant. Each picture gets one slice pattern (none,
random, every MB, or every row) and one QP pattern (flat, a random spread,
or deltas of -26 and +25 side by side, so that QP 0 and 51 meet in one row).
Firmware loads and commits the bank of every picture as the other tests do.
Faults are optional. A group can be left out, spoiled in its framing or
preceded by a stale group of its stream, itself often spoiled. A picture can
be aborted at a random cycle after its start, now and then with a random tag
that may name no open picture. A picture can be sent with ENABLE cleared.
Resets fall at random cycles, after which the drivers are flushed and the
streams are enabled and loaded again. Table 3a gives the run options.

Table 3a. Options of ``rand_probe``.

=============== ======== =====================================================
Option          Default  Effect
=============== ======== =====================================================
+PICS           16       pictures
+STREAMS        3        streams in use, drawn from the eight
+W_MIN, +W_MAX  4, 8     width range in MBs
+H_MIN, +H_MAX  1, 3     height range in MBs
+WIDE_PCT       10       chance that a size is drawn over the whole range
                         rather than up to 8 wide and 3 high
+P_PCT          60       chance of a P picture
+PRUNED_PCT     30       chance of the pruned policy
+SLICE_MODE     drawn    0 none, 1 random, 2 every MB, 3 every row
+QP_MODE        drawn    0 flat, 1 spread, 2 QP 0 and 51 side by side
+IGNORED_PCT    10       chance that an I picture carries candidates
+FAULT_PCT      0        chance per MB of a group fault
+FRAMING_I      off      framing faults in I pictures too
+ABORT_PCT      0        chance per picture of an abort
+ABORT_MAX      6000     latest abort in cycles after the picture start
+DISABLE_PCT    0        chance per picture of ENABLE cleared for it
+RESETS         0        resets at random cycles
+RESET_MAX      30000    latest reset in cycles after the previous one
+READY_DRAWN    off      output TREADY chance and stalls drawn per picture
=============== ======== =====================================================

A left-out group is never the last of a picture, because the scoreboard
pairs each MB when its descriptor is taken and needs the group behind it.
Framing faults stay in P pictures unless ``+FRAMING_I`` is given. Seed 5 of
the regression list gives it.

4.2 Probe runs
--------------

The random tests were run on new seeds with the simulator's seed option and
with wider knobs, one or two runs at a time. Table 3b gives what was run.
The 66 runs of the table took 13,509 MBs and compared 13,080 records and
pixel packets with the model. Every run passed except ``rand_probe`` seed 17,
whose case is that of ``abort_tail`` below.

Table 3b. Probe runs.

========================================== ======== ===========================
Runs                                       Seeds    Options
========================================== ======== ===========================
rand_intra, rand_inter                     11-13    no backpressure, ready 10
                                                    and 90 percent, stalls up
                                                    to 3,000 cycles
streams, abort                             12       ready 20 and 90 percent
reset_mid, reset_mid_group, malformed,     11       as listed, cand_framing
missing_group, cand_framing,                        with candidate gaps of 30
tables_random, pruned_rand_inter,
pruned_rand_intra
rand_init, enable_toggle, abort_race,      21       as listed
abort_lag, abort_stall_one, abort_idle,
concurrency, commit_race, commit_last_mb,
abort_out, mvp_neighbors, zero_cand,
switch
malformed, abort, abort_race, regs,        1        after the scoreboard
concurrency, switch                                 changes below, malformed
                                                    also seed 2
rand_probe                                 1, 10-17 faults, aborts, drawn
                                                    backpressure, 2 to 4
                                                    resets, up to 8 streams
rand_probe                                 3, 20-22 64 pixels wide, slices on
                                                    every MB, QP 0 and 51
rand_probe                                 4, 30-31 up to 256 MBs wide
rand_probe                                 2, 40-42 eight streams, 24
                                                    pictures, stalls up to
                                                    3,000 cycles
rand_probe                                 50-51    pruned policy only
rand_probe                                 60, 73   20 to 40 MBs high, and one
                                                    picture 144 MBs high
rand_probe                                 70-72,   random initial state,
                                           74-77    input gaps of 60 and 70
                                                    percent, ENABLE cleared,
                                                    aborts within 200 cycles
========================================== ======== ===========================

The probe found four faults of the engine, each kept as a test. All four
are fixed in the RTL, and the interface chapter now states the rules that
they broke (Sections 5 and 10):

* ``cand_framing_i``. A group with wrong framing bound to an MB of an I
  picture gave the record flag IGNORED instead of NOCAND and never set
  CAND_FRAMING, for every framing kind of ``cand_framing``, a header alone
  with a count of 1 to 7 included. Stage 1 skipped I-picture groups to their
  TLAST without counting their beats. It now walks them like P groups.
* ``malformed_open``. A stray descriptor of a picture that had entered
  completely but was still open set SRC_MALFORMED and was dropped, but the
  picture was not aborted. Its remaining MBs were sent and no marker
  followed. The stray MB waited for a candidate group before it raised its
  abort, and none came until the picture had closed. A misplaced descriptor
  now raises its abort in the cycle it is accepted.
* ``malformed_restart``. When a (0,0) descriptor of the same stream cut a
  picture short and took a pending commit, the abort markers of the cut
  picture carried the new generation instead of the one in force before that
  start, because the abort was accepted a cycle after the start. With a (0,0)
  descriptor of another stream the markers were right. The abort is now
  accepted in the cycle of the start.
* ``abort_tail``. When the rest of an aborted picture held a stale group of
  an older picture of the stream, the stale group stayed at the head of the
  candidate input, and the groups of the aborted picture behind it, until a
  later MB arrived. Pairing discarded such a group only for a waiting MB.
  Where the stale group was short enough to sit wholly in the input buffers,
  the test saw a group of the aborted picture held. Between MBs, stage 1 now
  also discards a group one to six tags behind the latest picture of its
  stream, and the test fails on any group still held.

The probe also found two faults of the testbench, which are fixed. The
scoreboard did not abort the open picture of a stray descriptor. It also
held a bank in use until the markers of an aborted picture had passed, while
the engine frees it when it drops the MBs. Such a write was then left
unchecked while only aborted MBs held the bank, until the bank reference
probe of Section 4.4 gave the cycle of every release.

4.3 Table RAM traffic
---------------------

``table_traffic`` runs pictures of streams 0 to 3 in rounds of random order
while firmware keeps the table RAM port busy. Most pictures after a stream's
first take a commit, and the new image gives every entry of one or more
tables its own random value, so that a word taken from the wrong lane, row or
quad changes the records. The tables drawn are the multipliers, the scaling
lists, the dequantizer bases, the chroma QP map, lambda and the token, level
and last-position bits, and the free words between the tables get random
contents too. A picture QP of 26 with MB deltas dealt from a shuffled deck of
0 to 51 reaches every luma QP, odd and even, and picture QPs of 0 and 51 make
the deltas clip. Random chroma offsets select every map word of both
components, with the Cb and Cr words in the same word, in the same quad and in
different quads. Banks change between the full and the pruned policy and
between I and P pictures, and the scoreboard compares every record and pixel
packet with the model.

Firmware writes only the shadow words that differ from the bank, in random
order and in bursts of 1 to 24 transfers, each setup phase in the cycle after
the previous transfer completes. Mixed into these bursts, and sent in short
bursts at random times, are table reads of all 16 banks, writes to active
banks and to shadows that an MB in flight still uses, and writes to the banks
of streams 4 to 7, which never run. Every read must return the last accepted
write of its word. Every rejected write is followed by a read of its word, and
ERR and the stream's S_ERR must show ``WRITE_REJECT``. Every transfer must
complete with the wait states of the interface's Concurrent requests section.
The probe ``tq_tb_fetch_mon``, bound into ``tq_top``, follows each slot's
working-set fetch from ``pre_s1_start`` to ``regs_ws_done``, so that each
transfer is counted as meeting a fetch or not, and at least 100 table writes
and 100 table reads must meet one. At the end every word and scalar of every
bank is read back.

The test then cuts fetches short (six cases, ``+CUTS`` sets the number).
Picture A runs until its last MB holds stage 2. Picture B sends only its MB
(0,0), which is dropped in stage 1, in even cases by an ABORT write within
about 25 cycles of its descriptor and in odd cases by the (0,0) descriptor of
picture C that follows it at once. C's first MB then takes the freed slot
about 51 cycles after B's descriptor, while table writes run back to back.
C must be decided with its own working set, and B must end with an abort
marker on both outputs.

Two reset cases follow (``+RESETS`` sets the number). In each, a first reset
falls in the access phase of a table write a few cycles after an MB's
working-set fetch starts, and a second reset ends with a table read, a table
write and a read of that word whose setup phase is the first cycle after it.
The reads must return the words written before, because table RAM keeps its
contents through a reset, and every bank scalar must read zero. The word
written across the first reset is written again, since that access only has
to complete. Firmware then restores the scalars of both banks of each running
stream and commits, and one picture of every running stream must match the
model.

Table 3c gives the figures of the runs on the RTL before the four-lane table
RAM, as ``make test-one TEST=table_traffic`` printed them.

Table 3c. Table RAM traffic.

=================================== ============ ======== ======== ========
Figure                              Requirement  Seed 1   Seed 2   Seed 3
=================================== ============ ======== ======== ========
Records and pixel packets compared  every MB     452      405      343
Table writes during a fetch         at least 100 12,873   11,881   12,040
Table reads during a fetch          at least 100 2,819    2,720    2,014
Table reads checked                 every one    13,593   13,908   12,063
Writes rejected                     as the bank  1,486    1,651    1,068
                                    rules give
Rejected during a fetch                          776      792      550
Transfers with other wait states    0            0        0        0
Fetch alone, mean cycles                         241.7    242.6    247.5
Fetch alone, worst cycles                        271      273      272
Fetch beside another, worst cycles               479      479      479
First resets during a fetch         at least one 2 of 2   2 of 2   2 of 2
=================================== ============ ======== ======== ========

Every run passed. The fetch is timed from its ``pre_s1_start`` to its
``regs_ws_done``, and a fetch that starts while the other slot's fetch runs
waits for it, which the worst figure beside another fetch includes. In the
cuts, the first MB of C started stage 1 in B's slot about 270 cycles after
B's descriptor, once B's fetch had ended, so on this RTL the cut never met a
running fetch in the same slot.

Table 3d gives the same figures on the RTL with the four-lane table RAM and
the quad-wide fetch, from ``make test-one TEST=table_traffic``.

Table 3d. Table RAM traffic, four-lane table RAM.

=================================== ============ ======== ======== ========
Figure                              Requirement  Seed 1   Seed 2   Seed 3
=================================== ============ ======== ======== ========
Records and pixel packets compared  every MB     452      405      343
Table writes during a fetch         at least 100 3,701    3,489    3,574
Table reads during a fetch          at least 100 815      829      553
Table reads checked                 every one    13,771   13,918   12,072
Writes rejected                     as the bank  1,558    1,654    1,063
                                    rules give
Rejected during a fetch                          241      221      153
Transfers with other wait states    0            0        0        0
Fetch alone, mean cycles                         69.0     69.5     70.8
Fetch alone, worst cycles                        79       80       79
Fetch beside another, worst cycles               99       99       99
First resets during a fetch         at least one 2 of 2   2 of 2   2 of 2
=================================== ============ ======== ======== ========

Every run passed, and every fetch ended well inside the 131 cycles of the
shortest stage-2 MB. A fetch that starts beside another waits for it, which
the worst figure includes. In the cuts by an ABORT write, C's first MB
started stage 1 in B's slot 78 to 80 cycles after B's start, the length of
B's fetch, and in the cuts by C's descriptor C took the other slot. No cut
therefore started a slot whose fetch was still running, and the cancel of a
running fetch is not reached at the top level, although B's group is its
header alone and C's descriptor could follow B's packet after 51 cycles.

4.4 Dropped MBs and bank releases
---------------------------------

``stray_closed`` sends a picture and lets it leave both outputs, then sends a
misplaced MB of that picture and no group for it. In five of its six rounds
the candidate driver holds the next picture's groups back until that
picture's first descriptor has been taken. The stray MB must therefore be
dropped without a group, or the source input stops and the cycle watchdog
fails the test. The strays repeat the last MB, go back in the picture, lie
outside the picture size, belong to the other stream, or come two at a time.
In one round the next picture's groups wait on the candidate input instead,
and the stray must not take the group at the head. Each round checks that
every MB of the next picture is compared, that the next picture starts
within 400 cycles of the stray's last beat, and that ERR shows
SRC_MALFORMED but neither CAND_MISSING nor MB_DROPPED, and no abort marker
may appear. On the RTL before the misplaced MB was dropped at once, the
first round stops on the watchdog.

``cand_missing_rule`` checks the rule of the interface's Errors section. Its
rounds are an MB whose group is left out, a misplaced MB of the picture that
is entering, an MB of another stream while a picture is entering, an MB of
another stream while a picture that has entered is still open, MBs of a
stream without a bank, MBs of a disabled stream, MBs of an aborted picture,
a stray of a closed picture, and the first case again. In every round with
a dropped MB, the group at the head of the candidate input is one that
stays there, so that pairing the dropped MB would flag it. After each round
ERR must show CAND_MISSING only in the first and last rounds, and
SRC_MALFORMED and MB_DROPPED exactly where the round makes them, before
the flags are cleared.

The scoreboard judges every bank write by the bank references inside the
engine, which the probe ``tq_tb_bank_mon``, bound into ``tq_top``, follows.
It watches the descriptor answers (``regs_rsp_valid``, ``regs_rsp_drop``,
``regs_rsp_qid``), the queue releases (``pre_dq_drop``, ``pre_dq_qid``,
``out_dq_retire``, ``out_dq_qid``), the descriptors presented
(``pre_desc_valid`` with stream, tag and position) and the APB access phase,
all signals of the microarchitecture's descriptor resolution table and the
ports. The scoreboard gives each descriptor taken at the source port the
bank that its stream's active bank makes it reference, and the probe ties
each queue entry to that bank. A write is decided in the first cycle of its
access phase (interface, Rejected writes), and a release pulse marks the
cycle in which its MB is sent or dropped, so the MB no longer holds the bank
in that cycle. A write must be rejected when its bank is active, a commit of
the stream is pending, or a queue entry holds the bank in that first access
cycle, and accepted otherwise, with no cycle of tolerance. Only a write
within six cycles of a commit written or taken is left unjudged when the
mirror predicts acceptance, because the mirror sees a commit at the port.
The same check also fails when the engine frees a bank while an MB that is
not aborted and uses it has not left both outputs. SHADOW_WRITABLE is
compared with the probe once the references have been still for four
cycles. The probe thus closes the gap that left a bank held only by aborted
MBs unchecked.

``abort_bank_race`` runs 24 rounds of picture A on one bank followed by
picture B, which takes a commit of the other bank, so that A's bank becomes
the shadow while A's last MBs are in the engine. Once B has started, one
output, the other, both or none is held, A is aborted, and firmware writes
words of A's bank back to back with the values the bank holds, with 0 to 2
idle cycles between transfers, until two writes are accepted. The outputs
run again after 0 to 300 cycles. The test fails unless at least a quarter of
the rounds abort A while a packet has started and end with a retire, and
unless some round rejects a write in the cycle before the last release and
some round accepts one in the release cycle itself. A write accepted one
cycle too early or rejected one cycle too late therefore fails the
scoreboard's check.

4.5 Cycles at the ports
-----------------------

``port_cycles`` holds the engine to the cycles that the interface chapter
states at its ports, and reads them only there. Watchers sample the five ports
at every rising edge and log each source packet, group, record, pixel packet
and APB transfer with the edges of its first TVALID, its first beat and its
TLAST. Throughout the test, every source descriptor must follow the previous
TLAST by at least three edges (two idle cycles), and neither input TREADY may
change between clock edges, because both come from flops. The test then runs
the cases below in order, with no gaps on the inputs and both outputs ready
unless a case holds one.

1. MBs are sent one at a time to an idle engine. Each must transfer its 48
   pixel beats on the 48 edges after its descriptor. After each MB, PERF_MBS
   must count it, PERF_BUSY must grow by exactly PERF_LAST, PERF_MAX must be
   the largest PERF_LAST, and PERF_LAST must be shorter than the span from
   the descriptor to the first TVALID of the record. PERF_BUSY must not move
   in 300 idle cycles.
2. irq must be low at the first edge after an IRQ_EN write completes and high
   at the second, and the reverse after the ERR clear, because the register
   file acts one cycle after the completing edge.
3. The groups of a P picture are sent before any of its MBs. The candidate
   input may take at most four beats of them.
4. Four MBs of a disabled stream and four of a stream without a bank are sent
   back to back. Each must transfer at one beat a cycle and be dropped.
5. A held (0,0) descriptor is raced against an APB write, and the outcome of
   each offset follows the Concurrent requests section: S_COMMIT completing
   from two edges before the transfer to one after (S_STATUS and the
   generation of the first record), S_CTRL one edge before and at it
   (records, MB_DROPPED and ENABLED), an ABORT write naming the new picture
   from one edge before to one after (ABORT_IGNORED, records and markers), an
   ABORT write naming an older open picture at the transfer and one edge
   after, with a commit taken by the start (generation of both markers), and
   a write to the bank that the start turns into the shadow, whose access
   phase begins two edges before, at and one edge after the transfer
   (PSLVERR and WRITE_REJECT).
6. The pixel output is opened one cycle at a time until the TLAST beat of a
   picture's last MB waits, and one more ready cycle then sets the edge of
   that TLAST. An ABORT write completing one edge before or at it must give
   both markers, and one completing an edge later ABORT_IGNORED. A misplaced
   descriptor of the same picture two edges or one edge before it must give
   both markers, and one at that edge none, with SRC_MALFORMED every time.
7. The round of ``abort_stray_race`` that names the stray's own picture runs
   at offsets -1 and 0, and SRC_MALFORMED is judged at -1 as well. A stray
   taken one edge after the ABORT write completes must be discarded without
   SRC_MALFORMED. ``abort_stray_race`` leaves that offset free.
8. Picture A holds its last MB in stage 3 behind the stalled pixel output and
   MB (0,0) of picture B waits in stage 2. MB (1,0) of B then arrives 21
   beats long while an ABORT write names A, two and three edges after the
   short packet's TLAST, and, with the group held back, three and four edges
   after the group's beat. The marker that leads must be that of the abort
   accepted first, three edges after the TLAST or four after the group,
   whichever is later, with the write winning a meet. Two ABORT writes back
   to back then name two open pictures in either order, and the markers must
   follow the writes.
9. After a reset, a descriptor, a group header and an ID read are presented
   in the first cycle. The read must complete with two wait states, and the
   beats must be taken as a descriptor and a group header. The interface does
   not fix the edge at which TREADY first rises after reset, so the wait is
   printed beside that of an idle engine.

Each race is aimed by holding the descriptor, the group or the TLAST beat and
starting an APB transfer at a clock edge, and the edges are then read from
the logs. Every outcome is judged by the offset measured, not the one aimed.
A round that misses its offset is aimed again by the slip, up to three times,
and the test fails unless every offset is reached. Each check was shown to
fail in a copy of the testbench whose expectation was moved by one edge or
one beat. The TREADY check, the PERF_LAST bound and the order of the two
back-to-back markers were reversed instead, because they have no figure to
move by one.

For items 5 and 6, the scoreboard takes an ABORT write that
completes at the edge of a picture start of its stream before that start, so
that the write cannot name the new picture. It also finds a picture open for
an abort until the cycle in which its last MB leaves, one edge after the
later TLAST. Before, the mirror closed the picture at the TLAST edge, in no
fixed order with an APB transfer of the same edge, and it would have aborted
a new picture named by a write completing with its start. No other test
reached either case.

Table 3e gives the figures that ``make test-one TEST=port_cycles`` printed on
the RTL of commit 686a2e5. The PERF_LAST figures are those of the first MB of
the picture and of the three after it.

Table 3e. Cycles at the ports.

========================================== ================= ======== ========
Figure                                     Interface         Seed 1   Seed 2
========================================== ================= ======== ========
Fewest edges from a TLAST to a descriptor  at least 3        3        3
Source packets held to one beat a cycle    all               13 of 13 13 of 13
Candidate beats taken with no MB           at most 4         4        4
Descriptor wait of an idle engine, edges                     0        0
Descriptor wait after reset, edges                           1        1
PERF_LAST of the idle MBs, cycles                            403, 438 403, 438
Race offsets reached                       all               26 of 26 26 of 26
Records and pixel packets compared         every MB          156      156
========================================== ================= ======== ========

Every run passed. Two rules of the Abort section are not checked, because
the ports do not show the cycle they depend on: a short packet's abort comes
a cycle later when stage 1 releases or drops a stage-2 MB in that cycle, and
an internal abort that meets an ABORT write keeps the generation of the cycle
in which it was raised.

5 Pruned policy
===============

5.1 Tests
---------

The model carries the pruned policy of the algorithm chapter (Section 9)
next to the full policy and takes the policy and thresholds from each bank.
For every MB it lists the alternatives the policy evaluated, the rule each
I4 block took, the SATD of each I16 mode, the block after which early
termination stopped the chain and the number of RD evaluations (I4 modes,
I16 modes with RD, chroma modes and inter candidates). The scoreboard
prints per-policy totals of the record cost field and of the RD evaluations
at the end of every test, together with the number of blocks per rule and
the blocks where the list left out the mode that full RD would have chosen
in an I_NxN MB.

A test named with the ``pruned_`` prefix after a full-policy test runs that
test with every bank in the pruned policy. The run options ``+POLICY``,
``+THR=recommended`` (the thresholds of the algorithm chapter's Table 6),
``+T_MAD``, ``+T_MADH``, ``+T_MADV``, ``+T_CLOSE``, ``+EARLY_TERM`` and
``+NEIGHBOR_EXIT`` override the banks a test builds. Random banks of
variants 2 and 3 draw random thresholds.

Table 4 lists the pruned-policy tests.

Table 4. Pruned-policy tests.

=================== ==========================================================
Test                Checks
=================== ==========================================================
pruned_exits        one picture pair per exit (MAD, MADH, MADV, neighbor,
                    close-adjacent, fallback) with only that exit enabled;
                    each must be taken and must leave out the full-RD mode
                    of some block of an I_NxN MB
pruned_early        flat pictures that stop after block 16 and after block 1
                    (fewer stage-2 cycles in PERF_MAX than with the enable
                    clear), equal I4 and I16 costs that must not stop, and
                    textured P pictures
pruned_edges        slices starting at the top neighbor, on every MB and in
                    row 0 and column 0, so that every MB without D is checked
pruned_mixed        full and pruned banks alternating in one stream, each
                    committed while the previous picture is in the engine
pruned_slices       the edges test in the pruned policy
pruned_plane        the plane_extreme test in the pruned policy
pruned_qp           the qp_extremes test in the pruned policy
pruned_clip_i       clips as I pictures in the pruned policy
pruned_clip_p       clips as I then P pictures in the pruned policy
pruned_rand_intra   random intra pictures in the pruned policy
pruned_rand_inter   random P pictures in the pruned policy
perf_pruned         cycles per MB with the recommended thresholds
=================== ==========================================================

An MPM that needs the top-left samples cannot occur in block 0 of an MB
without D, because such an MB arises only where the slice starts at B. Its
left block then has no top samples and its top block no left samples, so the
MPM is 0, 1, 2, 3 or 7. The DC replacement of rule 7 is therefore checked by
the model self-test alone, and ``pruned_edges`` checks that it never occurs.

5.2 Measurements
----------------

``make perf`` runs ``perf_pruned`` on the 80x64 mandelbrot clip as I
pictures and as P pictures with four candidates. It prints the steady
record interval and PERF_MAX, and both must be at most 600 cycles.

``make ratio`` runs each clip (testsrc2 64x48 and 96x32, mandelbrot 96x32
and 80x64, noise 80x64 and 64x48) once per policy, as listed in
``dv/tests/ratio.list``. At QP 22, 30 and 38 the clip is coded as an I
picture followed by P pictures with four candidates searched in its own
reconstruction, with the thresholds of Table 6 of the algorithm chapter.
Every record is compared with the model in the same run, and the scoreboard
prints the total of the record cost field. ``make ratio`` also runs a second
set of clips, listed in ``dv/tests/ratio_holdout.list``, which were not used
to choose the thresholds: testsrc2 64x48 from frame 40 and 112x32,
mandelbrot 96x32 from frame 120 and 64x64, and noise 96x48 and 48x48, at the
same QPs. ``dv/scripts/cost_ratio.sh`` sums the totals per policy and per
set, prints the two sets side by side with the mean RD evaluations per MB,
and fails unless every run passed, every run printed its total and the
pruned total of each set is at most 1.03 times its full total. The
thresholds are never changed to bring the second set within the limit.

Table 4a gives the figures of ``make ratio`` on the RTL of commit 84b8076,
with two jobs.

Table 4a. Pruned-policy cost against the full policy.

========================== ============ ============ ============
Figure                     Limit        Tuning clips Held-out
========================== ============ ============ ============
MBs per policy                          636          585
Full-policy record cost                 78,115,696   71,304,906
Pruned-policy record cost               80,381,588   73,575,031
RD evaluations per MB,                  139.9        139.1
full policy
RD evaluations per MB,                  39.7         40.9
pruned policy
Pruned against full        1.03         1.0290       1.0318
========================== ============ ============ ============

Every run passed and matched the model. The tuning clips give the figure of
the earlier runs, and the held-out clips miss the limit by 0.18%, so the
recommended thresholds hold the requirement only on the clips they were
chosen on. This stands as a known issue.

``make ratio-model`` computes the same totals from the model alone. It
builds the banks, pictures and four-candidate motion search of the ratio
test, and the motion search reads the model's own reconstruction. Because
every record of the ratio test is held to the model bit for bit, both
targets give the same totals whenever the engine runs pass. The model run
takes seconds rather than minutes, which makes it the tool for choosing
thresholds (``RATIO_ARGS`` passes the ``+T_*`` options on top of Table 6 of
the algorithm chapter). The target of record remains ``make ratio``.

6 Stream and configuration switches
===================================

6.1 Measurement
---------------

Switch bubbles are counted as the microarchitecture defines them (Switch
bubbles section). The probe ``tq_switch_mon`` is bound into ``tq_top`` and
only observes. At every ``cost_mb_start`` it records the cycle, the MB's
stream, tag and position from the working set, the cycle of the last
``cost_s2_release`` before it and the number of releases so far. At the
source port it sees the picture starts and the last cycle in which TVALID
was low. The bubbles of a start are the cycles strictly between that
release and the start. The candidate input is not watched. Its driver has
no gaps in these tests, so its TVALID is low only once every group sent has
been taken, which never holds stage 1 back. In ``switch_last_mb`` seed 2,
where only two pictures are queued, the candidate input had taken every
group of the second picture before its first MB reached stage 2.

A picture start is a switch when its stream differs from that of the
previous picture or when it takes a commit. The test checks the generation
of every picture start against its plan, so a start counted as a commit has
taken exactly one. A start is left out of the figures, and printed, when the
previous picture was aborted, because the discarded rest of that picture
holds the source input, or when source TVALID was low in any cycle from the
stage-2 start of the MB before it. The test fails when 200 or fewer
switches are measured or when one takes more than 40 bubbles.
Picture starts that are no switch and MB starts inside pictures are printed
for comparison.

The measurement cannot pass by default. The probe sets a flag that every
switch test reads, so a test fails when the probe is not bound, and every
test fails when it measures no switch. Between two MB starts that are not
next to an aborted picture, stage 2 must release exactly once, so a release
that sticks high or repeats cannot shorten a gap. Starts next to an aborted
picture are left out of that check, because an MB dropped by an abort also
releases stage 2 (microarchitecture, Switch bubbles section), and two
releases between starts were seen there. In runs of ``switch`` cut to 12 pictures, a copy of the probe whose
release input was tied high and a file list without the probe both made the
test fail.

6.2 Stimulus
------------

The ``switch`` test plans 260 pictures of 4x1 to 6x3 MBs, half of them 64
pixels wide, over all eight streams. The streams run in rounds of random
order, and about one picture in seven is followed by another of its stream.
After a stream's first picture, half of its pictures take a commit that
changes one to three of the picture QP, the chroma QP offsets, the scaling
lists with their multipliers, lambda, the coefficient-bit tables, the
rounding and the mode bits, and often the picture size and type. Firmware
writes only the shadow words that differ from the bank's image while the
stream's pictures run, and commits once the stream's previous picture has
started. About one picture in twenty is aborted after one MB or more and
before its last two MBs are taken. The ABORT write goes ahead of any shadow
write that waits for the bus, as firmware would issue it, so it completes
within a few cycles while the picture is still open. For every picture,
each output draws a TREADY chance between 20 and 100 percent (from 5
percent with ``+READY_MIN=5`` in seed 2) and stalls of up to 400 cycles.
The source and candidate inputs have no gaps, and at most three pictures
wait at the source ahead of the one entering. Scoreboarding and the
one-generation-per-picture check stay on.

The test also fails unless its stimulus reached the cases that the
requirements name for it:

* every planned abort was taken,
* counted from the words firmware writes, at least one commit changed each
  of the picture QP, the scaling lists, lambda and the coefficient-bit
  tables, and with ``+SWITCH_POLICY`` the policy,
* shadow words were written, and commits made, while their stream had a
  picture open,
* both outputs were held by backpressure,
* a switch into every one of the eight streams was measured.

The policy bit is left unchanged by default. The plusarg ``+SWITCH_POLICY``
makes commits toggle it. The regression runs the test with it under the
name ``switch_policy``.

``switch_last_mb`` runs three rounds at 64 pixels wide. In each, picture A
of one stream and picture B of another are queued back to back. Once the
last MB of A is taken, one output (record, then pixel, then both) is held
for 1,500 cycles and the commit of B's stream is written, in the last round
with a commit of A's stream too. Once B has started, the output is held for
3,000 cycles more. The test checks that B started before the last MB of A
left, that the last MB of A carries A's generation on both outputs, that
every MB of B carries the next generation of its stream, that A's stream
takes its own commit with its next picture, and the bubbles of each switch.

``switch_pruned`` builds the case in which a short stage 2 exposes the
stage-1 fill of the next picture. It plans 64 I pictures of 4x1 to 6x2 MBs
over the eight streams in rounds of random order, with no stream twice in a
row, and every picture after a stream's first takes a commit. Every bank is
in the pruned policy with the thresholds of the algorithm chapter's Table 6
and 255 quarter bits in the I4 MPM, I4 rem and mb I_NxN fields of MODEBITS0.
The last MB of each picture, and one MB inside every other picture, is flat
at 128 and starts a slice, so DC 128 predicts it exactly and its I4 chain
stops after block 0. The other MBs are uniform noise. The coefficient-bit
tables of each bank move by up to 12 from the defaults, except the I16
entries for no coefficient. Once the first MB of a picture is taken,
firmware writes the differing words of the next picture's bank (other
stream, about 125 table words) and commits it, so the writes meet that MB's
working-set fetch. The inputs have no gaps and the outputs are always ready
(50 percent in seed 2). The test checks the generations and the stage-2
order as ``switch`` does, that every flat MB stopped after block 0, that
table writes met the fill of every first MB followed by a commit, and that
at least three quarters of the switches were measured. It fails when a
switch takes more than 40 bubbles. It also prints the stage-2 time of the
last old MB, the fill time of the first new MB from its descriptor and from
its stage-1 start, with and without table writes, and the bubbles at MB
starts inside pictures after a flat and after a noisy MB. The slot-full mark
of the probe is the first cycle after the release in which the slot shows
full, so a fill time is printed only for switches where stage 2 waited for
the slot.

6.3 Results
-----------

Table 5 gives the figures that ``make switch`` printed for seeds 1 and 2
of the regression list, under the full policy.

Table 5. Switch bubbles.

================================= ============= ======== ========
Figure                            Limit         Seed 1   Seed 2
================================= ============= ======== ========
Switches measured                 more than 200 222      223
Bubbles per switch, mean                        2.0      2.0
Bubbles per switch, worst         40            2        2
Starts after an aborted picture                 12       10
Starts with the source idle                     1        5
Starts without a switch, worst                  2        2
MB starts inside pictures, worst                2        2
Aborts taken                      all planned   13 of 13 10 of 10
ABORT write, cycles after its MB                9        9
================================= ============= ======== ========

Every stage-2 restart took 2 bubbles, at a switch as inside a picture. The
starts with the source idle are those where firmware had not yet finished a
commit when the source ran out of pictures. The first MB of a new picture
began stage 1 at least 404 cycles before the release of the last MB of the
previous one, so stage 1 never held stage 2 back in these runs.
``switch_last_mb`` measured 2 bubbles in each of its three switches in both
seeds.

Table 5a gives the same figures with the policy toggled by commits, as
``make test-one TEST=switch_policy`` printed them for seeds 1 and 2.

Table 5a. Switch bubbles with the policy toggled.

================================= ============= ======== ========
Figure                            Limit         Seed 1   Seed 2
================================= ============= ======== ========
Switches measured                 more than 200 211      225
Bubbles per switch, mean                        2.0      2.0
Bubbles per switch, worst         40            2        2
Starts after an aborted picture                 20       15
Starts with the source idle                     2        3
Starts without a switch, worst                  2        2
MB starts inside pictures, worst                2        2
Aborts taken                      all planned   20 of 20 15 of 15
ABORT write, cycles after its MB                10       9
================================= ============= ======== ========

Both seeds pass, and stage 2 never waited for a new MB's slot after a
release. The shortest lead of the new picture's first MB in stage 1 fell
from 404 cycles in the full policy to 147 and 182, which the quad-wide
working-set fetch still covers.

Every planned abort was taken, and every ABORT write completed within 10
cycles of its MB being taken. The test used to issue each abort behind
whatever shadow write was waiting for the bus. In seed 1 two aborts then
completed 4,950 and 3,059 cycles after their MB was taken, by which time
their pruned-policy picture had left the engine. The interface ignores an
abort of a picture that is no longer open, so the engine was right and the
test, which expects every planned abort to be taken, failed. The aborts now
go ahead of the queued writes (Section 6.2). With the fetch that read one
word a cycle, the same fix left seed 1 failing on a switch of 65 bubbles.

Table 5b gives the figures of ``switch_pruned`` as ``make test-one
TEST=switch_pruned`` printed them.

Table 5b. Switch bubbles after a flat last MB, pruned policy.

========================================= ===== ======== ========
Figure                                    Limit Seed 1   Seed 2
========================================= ===== ======== ========
Switches measured                               63       63
Bubbles per switch, mean                        2.0      2.0
Bubbles per switch, worst                 40    2        2
Stage 2 of the last old MB, mean                131.0    131.0
Switches where stage 2 waited for a slot        0        0
Table writes during first-MB fills              1,132    1,135
MB starts after a flat MB, worst                2        2
MB starts after a noisy MB, worst               2        2
========================================= ===== ======== ========

The first MB of a new picture starts stage 1 three cycles after its
descriptor is accepted, two cycles after the last MB of the old picture
starts stage 2, because the descriptor waits for the slot that the MB before
that one frees. The flat last MB releases stage 2 after 131 cycles, 129
cycles after the new MB's stage-1 start. The working-set fetch reads a quad a
cycle and ends 61 cycles after its start with the table RAM free, and the
table writes that firmware makes during the fill add one cycle each, so the
new MB's slot is full before the release in every switch. Each switch then
takes the 2 bubbles of any stage-2 restart, as does every MB start inside a
picture. Every record and pixel packet matched the model, and all 96 flat
MBs stopped after block 0 in each seed. With only the mb I_NxN field at 255,
an earlier version of the stimulus stopped 11 of 96, because the I16 rate of
a flat MB counts the tokens of 17 empty blocks.

Before the table RAM was split into four lanes, the fetch read one word a
cycle and took 212 cycles from the stage-1 start, 256 with table writes.
``switch_pruned`` then measured a mean of 122.5 bubbles per switch and a
worst of 130, and ``switch_policy`` seed 2 a worst of 61.

7 Mutants
=========

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate test bugs.
Each row names one RTL line by its file, line number and old text, and gives
the new text that replaces it. A row is applied only to a copy of ``rtl/``
under ``build/mut``, never to the design, and is run against the test that the
row names. A test that fails kills the row, whether by a scoreboard mismatch,
an assertion or the testbench's cycle watchdog. A row that does not compile,
or whose run crashes or reaches the wall-clock limit, is not killed.

7.1 Running
-----------

``make mutants`` runs every row. ``MUTANT_UNITS`` can restrict the run to a
comma-separated list of units (``all`` by default), and ``MUTANT_JOBS`` sets
how many rows run at once. A unit listed in ``dv/mutants/waiting.tsv`` is left
out of ``all`` with the reason printed, until the change in which its own
tests first pass removes it from that list. No unit is listed, so the run
takes every row of the engine and the coder. The run copies ``rtl/`` and
``dv/`` once, checks that each row's test passes on that unchanged copy, and
takes every row through these steps in its own copy. The rows with an
equivalence proof in ``dv/mutants/proofs.tsv`` start first, because a proof
can run for minutes, and the runs on the unchanged copy go alongside
the rows. A row counts only once its test has passed on the unchanged copy.

1. The old text must be exactly the code on the named line, without
   indentation or trailing comment. Otherwise the row's line is gone, and the
   row fails the run until the table is updated. The result names any other
   lines of the file that now hold the old text.
2. The new text replaces that line, and the row's test is compiled without
   running it. A compile error makes the row no-build.
3. The test runs. A test named ``top:NAME:SEED`` runs the line of NAME with
   that seed in ``dv/tests/regress.list``, and ``unit:FILELIST:SEED`` the run
   of that unit testbench with that seed in ``dv/unit/units.list`` or
   ``dv/cabac/unit/units.list``. A CABAC coder row can also name
   ``cabac:NAME``, which runs NAME of ``dv/cabac/tests/regress.list`` on the
   coder's testbench. Without the seed every line of the test runs. Each
   engine row names the shortest run that killed it in the run with every
   seed, and a row that survived names the shortest run of its test.
4. A row that survives is looked up in ``dv/mutants/proofs.tsv``. There it is
   proved equal to the design, by eqy for the named module with the named
   black boxes and unmatched signals or by the sequential miter of Section
   7.7, or waived for the reason given. The proof reads the files of
   ``rtl/tq_cabac.f`` for a row in ``rtl/cabac/`` and those of
   ``rtl/tq_top.f`` otherwise. A proof whose black boxes include the module
   of the row's file is refused, because it would hide the fault from both
   copies.

Table 6 gives the results that a row can end with. The run passes when every
row is killed or equivalent, waived, or a listed known survivor, with no
more than two waived in each block (the engine and the coder).
``build/mut/results.tsv`` holds the result of every row.

Table 6. Mutant results.

================ ===============================================================
Result           Meaning
================ ===============================================================
killed           the test failed
survived         the test passed, and no proof or waiver settles the row
survived (known) the test passed, and the row is listed as a known survivor
equivalent       the test passed, and a proof showed the copy equal to the design
waived           the test passed, and the row stands unkilled for its reason
no-build         the copy did not compile
line gone        the old text is not on the named line
timeout          the wall-clock limit ended the run or the proof
undecided        the prover stopped without an answer
error            the run crashed or gave no result, or the proof could not be
                 built
================ ===============================================================

7.2 Drawing rows
----------------

``dv/scripts/mutants.py draw COUNT KIND FILE...`` adds COUNT rows of one kind
(control or data) on lines of the given files that no row holds yet. shuf
orders the candidate lines from a fixed byte stream, seeded by the next row
number and the kind, so that the same table and RTL always give the same
draw. Each drawn line then takes one fault, chosen by shuf among the
operators of Table 7 that fit it. A line is control when it sits in a reset
branch, or when the signal it assigns or the condition it tests is named for
state, a handshake, a counter, a pointer or an enable. Every other line is
data. The row's test is first set to the unit testbench that reads the file,
or else to ``top:rand_inter`` (``cabac:rand_records`` for a coder file), and
is then changed to the cheapest test that kills the row.

Table 7. Fault operators.

================ ==============================================================
Operator         Fault
================ ==============================================================
eq_to_ne         ``==`` becomes ``!=``
ne_to_eq         ``!=`` becomes ``==``
land_to_lor      ``&&`` becomes ``||``
lor_to_land      ``||`` becomes ``&&``
and_to_or        ``&`` becomes ``|``
or_to_and        ``|`` becomes ``&``
add_to_sub       ``+`` becomes ``-``
sub_to_add       ``-`` becomes ``+``
lt_to_le         ``<`` becomes ``<=`` inside parentheses
le_to_lt         ``<=`` becomes ``<`` inside parentheses
gt_to_ge         ``>`` becomes ``>=`` inside parentheses
ge_to_gt         ``>=`` becomes ``>`` inside parentheses
index_shift      a constant bit or element index moves by one
const_plus_one   a decimal constant grows by one, or shrinks at its maximum
cond_invert      the condition of an ``if`` is negated
reset_value      a reset value flips (1-bit) or becomes 1 (wider)
================ ==============================================================

7.3 Table upkeep
----------------

A row leaves the table only when it does not build or its line is gone, and
later draws only add rows. When the RTL of a unit changes, the run reports the
rows whose old text has left its line. A row whose old text now sits on
exactly one other line of the same file, with the logic around it unchanged,
is renumbered. A row whose text is gone leaves the table, and a draw over the
same unit's files with the same kind replaces it.

The first table was drawn on an earlier RTL. On the current RTL the old text
of 16 rows had moved within its file, each to one line (for m22, the reset
branch of two equal assignments, as its reset-value operator requires). These
rows were renumbered rather than redrawn, because their faults were unchanged
and a redraw would have dropped five rows that had survived. The text of m03,
m05, m19 and m21 no longer exists, so these rows left the table, and m31 to
m34 were drawn in their units (cost, inter and pre) as data rows.

The pruned policy moved the lines of seven rows again (m02, m10, m11, m12,
m20, m33 and m34), each to one line of its file with the same logic around it,
and these rows were renumbered. For m12 the only new line nearby is the port
assignment of the stage-1 availability, which does not read the flag that the
row changes. The early termination split the issue condition of the I4 chain
into a full-policy and a pruned term, so the text of m01 no longer exists. m01
left the table, and m41 was drawn over the cost unit's files as a control row.

The four-lane table RAM rewrote the working-set fetch, so the text of m22
(the reset value of the fetch index) and m24 (the position class of a level
scale) no longer exists. Both rows left the table, and m46 (control) and m47
(data) were drawn over ``tq_regs_ws.v`` in their place. m23 kept its line.

The re-timing for the whole-design clock removed the lines of six rows: m42,
m43 and m44 (the pointers of the input buffer, which now keeps its oldest beat
in an entry of its own), m30 (a chroma select of the DC path, now in
``tq_tqr_dc_inv.v``), m45 (the sign extension of the old dequantizer) and m08
(the store decode of the I4 predictor). They left the table, and m78 to m80
(input buffer, two control rows and one data row), m81 and m82 (tq_tqr, data)
and m83 (tq_ipred, control) were drawn in their place. m78 changes the reset
value of the buffer's head flag, which no run can observe at the ports because
the first descriptor after reset always meets a ready ingest side. The bound
checker of the buffer compares the flag with the packet heads seen at its port,
and that assertion kills the row. The rows whose text moved within its file
were renumbered.

A row whose line is gone may still have its logic in the design, on a line
that now does the same job, and a survivor that left that way was never
settled. Two such rows came back with their original faults, under their
own numbers. m22 set the reset value of the fetch index ``index_q`` of the
working-set fetch to 1. The four-lane fetch kept that register, and its reset
branch now holds ``index_q <= {INDEX_W{1'b0}}`` (line 364), so m22 returned
there with the reset value 1. m45 widened the sign extension of the level in
the old dequantizer, which the assignment truncated back, and eqy had proved
it equal. The dequantizer in two-bit digits now handles the sign in one row
of its carry-save tree, whose zero padding has the same replication count
``WIDTH - TQ_LS_BITS`` (line 144), so m45 returned there as
``WIDTH + TQ_LS_BITS``. On that line the widened padding pushes the sign row
out of the word, and ``tb_tqr`` kills it.

Table 8 gives every row that has left the table. No fault has been
rewritten under its own number, apart from m22 and m45 on their new lines.
The rows drawn later (m31 to m34, m41 to m47, m78 to m83) were drawn in place
of those that left, with the kinds and units given above. m03, m05, m19 and
m21 have no recorded result, because their text was gone before the first
run that names them. The text of m03 (``if (drop_now) begin``) now stands on
three lines of ``tq_cost_ctrl.v``, so it names no single line.

Table 8. Rows that left the table.

==== ============================================ ============ ===============
Row  Logic of the line                            Last result  Now
==== ============================================ ============ ===============
m01  last block of the I4 chain issue             killed       split in two
m03  drop of an MB in the cost unit               none         three lines
m05  last group of the inter fetch                none         gone
m08  store decode of the I4 predictor             killed       gone
m19  candidate group count bound                  none         gone
m21  group position order                         none         gone
m22  reset value of the fetch index               waived       back, line 364
m24  position class of a level scale              killed       gone
m25  APB ready gate at reset                      killed       gone
m26  candidate ready gate at reset                killed       gone
m27  source ready gate at reset                   killed       gone
m29  qdiv case of the old stage-7 range check     killed       gone
m30  chroma select of the DC path                 killed       gone
m42  write pointer of the input buffer            killed       gone
m43  write select of the input buffer             killed       gone
m44  read pointer of the input buffer             killed       gone
m45  sign of the level in the dequantizer         equivalent   back, line 144
==== ============================================ ============ ===============

7.4 Output formatter rows
-------------------------

m13 (marker queue write), m14 (marker hold point) and m15 (drop of an
unstarted stage-3 MB) had survived ``rand_inter``, which aborts nothing. The
test ``abort_out`` holds the pixel output until the second MB of a picture
waits for stage 3, releases it, and completes an ABORT write at one cycle
each from ten cycles before that MB's record starts to two cycles after. An
MB of the aborted picture whose earliest packet raises TVALID after the write
completes must not be sent. A TVALID first seen high one edge after the
completing edge was raised at that same edge, which the Abort section of the
interface specification does not order against the completion, so the test
counts it as started. ``abort_out`` kills m13 and m15.

m14 moves the hold point of the marker queue from eight markers to nine, so
behind held outputs a waiting descriptor is taken one marker earlier
(``abort_burst`` seed 1 starts nine of its twelve pictures a round instead
of eight, and queues up to nine markers). Marker order and contents do not
change, and a marker still goes ahead of every MB accepted after its abort.
The interface says only that a descriptor can wait while abort markers are
queued, and gives no count, so no test can check the hold point against it,
and the row is waived. The miter of Section 7.7 on tq_out differs only on
``out_mk_hold`` and finds the two equal with that port masked, which no
document allows. Only ``abort_burst`` reaches the hold point; ``rand_probe``
and ``abort_tail`` queue at most two markers.

7.5 Pruned-policy rows
----------------------

m35 to m40 were drawn over the three files that the pruned policy added, one
control row and one data row in each. Every row names the unit testbench of
its file, the cheapest test that runs the line, and every row was killed by
that testbench on its first run, so no test was added. Table 9 gives each
fault and the first check that failed. m41 (Section 7.3) is included as
well.

Table 9. Pruned-policy rows.

==== ============== ====== ============================== ==========================================
Row  File           Line   Fault                          First failing check
==== ============== ====== ============================== ==========================================
m35  tq_cost_prune  250    top mode of an inner block     I4 request outside the listed modes
                           valid only when the top MB is
                           I_NxN
m36  tq_cost_prune  160    MADV limit raised by 65,536,   commit reconstruction (seeds 1 to 3) and
                           so the MADV exit always passes listed modes (seed 4)
m37  tq_cost_satd   395    DC magnitude sums load when    satd_done later than 12 cycles after the
                           their valid is low             last block, and a result missing
m38  tq_cost_satd   326    second DC row butterfly adds   mode SATD against the reference
                           where it subtracts
m39  tq_pre_spp     229    first difference of each pair  SPP costs and order against the reference
                           is a sum when a > b
m40  tq_pre_spp     355    second mode encoded as the OR  M2 reads 15
                           of every mode number
m41  tq_cost_i4     210    a new I4 chain starts while    luma request before ipred_ready
                           one is running
==== ============== ====== ============================== ==========================================

The draw classes m39 as control because the signal that its line assigns is
named ``first_diff``, although the line computes the absolute difference of
two source samples. The kinds of the other rows are those of the draw and
were not checked by hand.

7.6 Last run
------------

``make mutants MUTANT_JOBS=6`` on an 8-core machine ran all 68 rows of the
table, the engine's 38 and the coder's 30, in 6 minutes 11 seconds. Of the
engine's rows it killed 33, proved 2 equivalent (m02 and m23 by eqy), left 2
waived (m14 and m46) and listed m22 as a known survivor (Section 7.7). The
coder's rows are in Section 9 of its verification document: 20 killed and
10 proved equivalent. No row failed to build or lost its line. Table 10
gives every engine row, with the tests of that run without their seeds,
which ``dv/mutants/mutants.tsv`` gives. A row without a seed ran every seed
of its test. eqy took about a minute for m02, with the adders and the
carry-save tree of tq_cost_i4 as black boxes (the line reaches none of
them), where it had taken over ten without them.

Table 10. Mutant results of the last run.

==== ===== ======= ================================ ==========
Row  Unit  Kind    Test                             Result
==== ===== ======= ================================ ==========
m02  cost  control top:abort_out                    equivalent
m04  inter control top:abort_lag                    killed
m06  inter data    top:abort_lag                    killed
m07  ipred control unit:dv/unit/ipred/tb_ipred.f    killed
m09  ipred data    unit:dv/unit/ipred/tb_ipred.f    killed
m10  nbr   control unit:dv/unit/nbr/tb_nbr.f        killed
m11  nbr   data    unit:dv/unit/nbr/tb_nbr.f        killed
m12  nbr   data    unit:dv/unit/nbr/tb_nbr.f        killed
m13  out   control top:abort_out                    killed
m14  out   control top:abort_out                    waived
m15  out   data    top:abort_out                    killed
m16  pool  control top:abort_lag                    killed
m17  pool  data    top:abort_lag                    killed
m18  pool  data    top:abort_lag                    killed
m20  pre   control top:abort_lag                    killed
m23  regs  data    unit:dv/unit/regs/tb_regs.f      equivalent
m28  tqr   control unit:dv/unit/tqr/tb_tqr.f        killed
m31  cost  data    unit:dv/unit/cost/tb_cost_rate.f killed
m32  inter data    top:mvp_neighbors                killed
m33  pre   data    top:malformed                    killed
m34  pre   data    unit:dv/unit/pre/tb_pre.f        killed
m35  cost  control unit:dv/unit/cost/tb_cost_seq.f  killed
m36  cost  data    unit:dv/unit/cost/tb_cost_seq.f  killed
m37  cost  control unit:dv/unit/satd/tb_satd.f      killed
m38  cost  data    unit:dv/unit/satd/tb_satd.f      killed
m39  pre   control unit:dv/unit/spp/tb_spp.f        killed
m40  pre   data    unit:dv/unit/spp/tb_spp.f        killed
m41  cost  control unit:dv/unit/cost/tb_cost_seq.f  killed
m46  regs  control unit:dv/unit/regs/tb_regs.f      waived
m47  regs  data    unit:dv/unit/regs/tb_regs.f      killed
m78  axis  control top:rand_inter                   killed
m79  axis  control top:rand_inter                   killed
m80  axis  data    top:rand_inter                   killed
m81  tqr   data    unit:dv/unit/tqr/tb_tqr.f        killed
m82  tqr   data    unit:dv/unit/tqr/tb_tqr.f        killed
m83  ipred control unit:dv/unit/ipred/tb_ipred.f    killed
m22  regs  control unit:dv/unit/regs/tb_regs.f      survived (known)
m45  tqr   data    unit:dv/unit/tqr/tb_tqr.f        killed
==== ===== ======= ================================ ==========

7.7 Sequential proofs
---------------------

Most rows that pass their tests change a reset value that is loaded before
it is read, or write a register a cycle late with the value it gets anyway.
eqy cannot prove these. It compares the next state of matched registers,
which differs under reset, and its sequential strategies start the state of
a partition free rather than from reset. mcy draws its own faults on the
netlist and cannot take the table's source-level rows. Method ``seq`` of
``dv/mutants/proofs.tsv`` therefore builds a miter of the two copies in
Yosys and proves it with ABC's ``dprove`` (register correspondence,
induction and PDR), with a limit of ten minutes.

Each copy of the named top module is flattened. A module named in the boxes
column is cut out of both copies: its outputs become inputs that both copies
share, and its inputs become outputs that are compared in every cycle,
including reset, so that a RAM that receives the same requests in both
copies returns the same words. Every register starts at zero in both copies,
reset is asserted in the first cycle and is free after it, constants ``x``
read as zero, and every output of the top is compared in every cycle outside
reset. A harness in ``dv/mutants/harness/`` may add input rules (``env_ok``,
after whose first low cycle nothing is compared) and output masks
(``mask_PORT``). Each rule cites the document section that states it, and
only m51 and m56 have one. Where the nomatch column names registers, every
other register of the mutated copy is read from its namesake in the design,
and the miter checks in every compared cycle that the next values of each
such pair agree. A wrong pairing makes a check fail, so it can cost a proof
but never give one. m55 needs this, because induction cannot merge registers
that depend on a value that may differ only in states where it is unread.

m22 and m46 are not proved in the run. Each changes the reset value of a
register of the working-set fetch that a launch loads before it is read.
Both were proved equal outside the run with the reduced miter, on an
earlier form of the script that optimized the netlist before the reduction:
m22 on tq_regs_ws with ``index_q`` unpaired (ABC 448 s, 17 minutes in all),
and both m22 and m46 on tq_regs with the RAM wrapper, the descriptor queue
and the picture state cut out and their register unpaired (ABC 54 s and 66
s, some 11 minutes each). m46 must be proved on tq_regs, because its
register drives ``fetch_bank``, a port of tq_regs_ws read by the bank
select of tq_regs_bank, whose scalars come back in the cycle after a
launch. These miters take 17 to 24 GB and ten minutes or more to build,
which a CI job on a shared machine of 23 GB cannot give. m46 therefore
stays waived, and m22, the third row of the engine that no test can kill,
is listed as a known survivor (method ``known``), which the run prints and
counts apart without failing.

The miter of an engine row reads the RTL with Yosys's Verilog-2005
frontend, which builds a part-select write of the working set as a short
shift, where read_slang builds a shifter over the whole range of its
amount. The miter of a coder row reads it with read_slang, which elaborates
the context tables of ``tq_cabac_ae_init`` in seconds where the Verilog-2005
frontend takes three minutes.

The proof holds only from the start it is given. Registers without reset
start at zero in both copies rather than at any equal value, and a fault
inside a cut-out module is not seen. Every proof was also run on a killed
row of its unit, or on a fault planted in a copy where no such row lies in
its scope, and reported a difference there.

8 Formal proofs
===============

SymbiYosys proves the properties of ``dv/sva/tq_formal_chk.sv`` on five
control units. Each unit sits in a harness of ``dv/formal`` that drives its
inputs freely within the contract of its neighbours. The harnesses read the
shipped file list ``rtl/tq_top.f`` with the RAM wrapper swapped for a model
whose read data is a free input, so no property depends on table or buffer
contents. The same checkers are bound into the top-level testbench, so every
property also runs as a concurrent assertion in the simulator and in
Verilator.

Table 11 lists the proofs. Every property is proved without a depth bound.
``make formal`` runs the proofs and the reachability checks two at a time,
and it fails on any result other than a pass, an undecided proof included.

Table 11. Formal proofs.

============ ================================================== ============= =======
Proof        Properties                                         Engine        Time
============ ================================================== ============= =======
tq_regs_dq   descriptor queue: valid entries, ready and lowest  abc pdr       7 s
             free index match a reference model, fields intact
             while an entry lives, bank references
tq_regs      generation steps only at a picture start that      abc pdr       18 s
             takes a pending commit, the commit is taken, no
             bank write reaches the active bank, a bank under
             commit or one in use (and the queue properties
             above, inside the register file)
tq_pool      no buffer offered to a second owner, both luma     abc pdr       2 s
             ports offer distinct buffers, a freed buffer is
             offered again
tq_pre       stage-1 slots: none started twice, stage 2 takes   abc pdr       24 s
             them in fill order with their own queue entries,
             an abandoned slot drops the entry it started with
tq_out       one MB at a time, retired once, after both packets k-induction,  35 s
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
assumed, and the simulator checks them as well. The bind of this checker names
the state of the two-beat output buffers (the order of their entries and the
TLAST of the second beat), so it must follow a change of those buffers.

Table 12 gives what each harness assumes of the neighbouring units. Each
assumption is asserted in simulation by the checker named.

Table 12. Harness assumptions.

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
tq_out       accepted aborts find room in the marker queue, the    ``tq_out_chk``,
             instance ID is constant                               ``tq_formal_chk``
============ ===================================================== ==================

The formatter's harness leaves the abort sequence otherwise free, so its proof
covers aborts in consecutive cycles and aborts that repeat a name. The
register file can accept an ABORT write and an internal abort in consecutive
cycles, in either order, as when an internal abort meets an ABORT write and is
held back a cycle (interface, Abort). ``tq_regs_chk`` asserts that two aborts
accepted back to back are one ABORT write and one internal request, that they
name different pictures, and that no third abort follows them.

Each harness also has a cover task that reaches its queue full, back-to-back
hand-offs and aborts, releases and markers (depths 12 to 70 cycles), which shows that
the assumptions leave the cases of interest open. The times in Table 11 are
those of the last ``make formal`` run, on the RTL that includes the pruned
policy, which took 76 seconds in all with two jobs on a machine loaded by
other work.

9 Coverage
==========

``make coverage`` builds the top-level testbench in Verilator with line and
branch coverage and the cover points of ``dv/coverage/tq_cov.sv``. It runs
the list ``dv/tests/regress_vl.list`` and the runs added in
``dv/coverage/coverage.list``, merges the data of the passing runs with
verilator_coverage into an lcov file, and counts the points of ``rtl/core``.
It fails when a run fails, when lines or branches are below 90%, when a cover
point is missed, when the report is missing or holds a line it cannot read,
and when an exclusion has no reason or its range has moved.

``make test`` runs the list ``dv/tests/regress_vl.list`` on the same
instrumented build, in the same folder (``build/cov``), so the build is made
once (``dv/scripts/vl_build.sh``). The build carries a stamp, a hash of the
Verilator version, its options and every file under ``rtl/``, ``dv/tb``,
``dv/model``, ``dv/sva`` and ``dv/coverage``, and it is rebuilt whenever the
stamp changes. ``dv/scripts/vl_runs.sh`` keeps with each passing run the
stamp and options it ran with, and ``make coverage`` takes such a run and its
data as they are instead of running it again. Every other run, and every run
after a change of any of those files, runs anew.

Table 13 gives the figures of the last run, in the CI entry point on a clean
clone, after ``make test`` had made the build and the runs of
``dv/tests/regress_vl.list``.

Table 13. Coverage of ``rtl/core``.

================ ======== ========================= ==================
Figure           Target   Measured                  Run
================ ======== ========================= ==================
Lines            90%      99.0% (4,200 of 4,241)    ``make coverage``
Branches         90%      96.7% (2,194 of 2,269)    ``make coverage``
Test-plan points all 41   41 of 41                  ``make coverage``
================ ======== ========================= ==================

Every run of the lists passed. The most missed lines are in
``tq_ipred_plane`` (13, the constant functions that form the signed digits
and the adder depth of the plane terms, which are evaluated only at
elaboration and have no exclusion), ``tq_regs_ws`` (9, of which 8 are the
constant function of the position class), ``tq_nbr`` (7, the forwarding of a
write-back into the top-row registers), ``tq_cost_ctrl`` (4, the stage-2 drop
of an aborted MB) and ``tq_out`` (4, the stage-3 drop of an aborted MB, which
the formatter's cover task reaches). The simulator's regression is not
measured, because the simulator counts no line or branch coverage.

Table 14 lists the exclusions (``dv/coverage/exclusions.vlt``).

Table 14. Coverage exclusions.

========================== =============================================
Points                     Reason
========================== =============================================
``csa_rows`` in            constant function, evaluated only at
``tq_csa_tree``            elaboration for the depth of a carry-save
                           tree
``mode_tap`` in            constant function, evaluated only at
``tq_ipred_i4``            elaboration for the tap table
``term_pixels`` in         constant function, evaluated only at
``tq_pre_spp``             elaboration for the pixel pairs of the SPP
                           terms
========================== =============================================
