.. ============================================================================
.. cabac_verification.rst : model, decode check and tests of the coder
.. ============================================================================

==============================
Tambaqui CABAC Verification
==============================

1 Reference model
=================

The coder has one transaction-level reference model, the package
``tq_cabac_model_pkg`` in ``dv/cabac/model``. It is written in SystemVerilog
classes from the coder's interface specification and from the CABAC sections
of ITU-T H.264 (Section 9.3), without reading the RTL, and it builds in the
simulator and in Verilator 5.052. Its output is bit-exact to the bytes of
every NAL unit whose content the specification defines. The constant tables
(context initialization, ``rangeTabLPS``, ``transIdxLPS`` and
``transIdxMPS``) come from the generated file ``tq_cabac_tables.svh``, the
same data that the RTL tables are generated from.

Table 1 lists its classes.

Table 1. Classes of the model.

=================== ==========================================================
Class               Function
=================== ==========================================================
tqc_arith           binary arithmetic encoder of Section 9.3.4: context
                    initialization per slice, regular, bypass and terminate
                    bins, outstanding bits, flush with the stop bit
tqc_residual        ``residual_block_cabac()`` of the five block categories:
                    ``coded_block_flag``, significance map, levels and signs
tqc_record          fields of one record of the Tambaqui-MD record format
tqc_picture         MB syntax of the subset and the neighbor context of every
                    element, availability from picture edges and slice start,
                    the P_Skip decision, the I_16x16 coded block pattern rule,
                    the QP carry and its wrap
tqc_coder_model     record framing, binding (Tables 4 and 5 of the interface
                    specification), waits, discards and closed tags, markers,
                    APB aborts and cuts, NAL packing with header bits,
                    alignment, trailing bits, ``cabac_zero_word`` and
                    emulation prevention, error flags and ``LAST_*`` values
tqc_entry_t         one slice queue entry, with its ``SLICE_*`` and ``HDR``
                    register values
tqc_nal_t           one output NAL unit
tqc_h264_writer     SPS, PPS and slice header bits for a stream
tqc_decode_check    Annex B file, decode by ffmpeg, sample comparison
=================== ==========================================================

Bins travel as ``tqc_bin_t`` (value, mode and ctxIdx). Bypass bins carry
ctxIdx 0, and terminate bins carry 276. The unit testbenches of the sequencer
and the arithmetic coder take their expected values from ``tqc_residual``,
``tqc_picture`` and ``tqc_arith``.

2 Use of the model
==================

2.1 Inputs and outputs
----------------------

A testbench calls ``push()`` for every ``PUSH`` that the coder completes,
``apb_abort()`` for every ``ABORT`` that it takes, and ``record()`` with the
beats of each record or marker, in arrival order, with the TLAST of each
beat. ``push()`` returns 0 or the ``ERR`` bit that rejected the entry. The
model then holds the output NAL units in ``nals`` in output order, the sticky
flags in ``err`` (the testbench clears them as software does) and the values
of ``LAST_PIC``, ``LAST_BINS``, ``LAST_BYTES`` and ``PIC_COUNT``.

A record that waits for a queue entry holds every later beat inside the model
until a push to its stream or an APB abort of its picture. The model decides
``end_of_slice_flag`` of an MB from the header of the next in-order record of
its picture, as the coder does.

2.2 Cut pictures
----------------

The bytes of a cut picture after the start code of its last NAL unit are not
specified, and the coder may cut a picture before a slice whose end the
model has already seen. The model therefore ends a cut picture with one unit
that carries ``discard`` and ``eop`` and holds only the start code, and it
marks the complete units of that picture with ``may_drop``. The units of a
cut picture on the output must be a prefix of its complete units, each equal
byte for byte, followed by one unit with ``discard`` and ``eop`` that begins
with the start code. ``LAST_BINS`` and ``LAST_BYTES`` of a cut picture are
not specified, which ``last_exact`` shows.

2.3 Limits of the model
-----------------------

The model releases a taken entry at once, while the coder counts it in
``Q_LEVEL`` until the packer has read its header bits. A push that could
find the queue full only because of taken entries has no defined expected
outcome in the model, so a testbench must keep such pushes out of its
checked cases or read ``Q_LEVEL`` first. The model has no notion of cycles,
so backpressure, wait states, throughput and the cycle of an APB abort
against the record stream are the testbench's to order.

3 Decode check
==============

The decoder of the installed ffmpeg is the independent implementation. The
bench ``tb_cabac_model_decode`` runs the Tambaqui-MD model (flat scaling
lists, its standard firmware tables, Cb and Cr QP offsets 0, full policy) on
the clips of ``make clips`` and feeds its records to the coder model, with no
RTL. It writes an SPS and a PPS per stream (High profile, frame MBs only,
``pic_order_cnt_type`` 2, one reference frame, CABAC, deblocking control
present, flat scaling) and a slice header per slice (deblocking disabled,
random ``cabac_init_idc`` and SliceQPY, IDR for the first picture of a
stream), decodes each stream's Annex B file with ffmpeg and compares every
decoded sample with the reconstruction of the Tambaqui-MD model. A missing
ffmpeg, an ffmpeg error message, a missing picture or one differing sample is
a failure.

The eight streams carry testsrc2, mandelbrot and noise clips at 64x48, 96x32
and 80x64, interleaved by picture, in I and P pictures at QP 22, 30 and 38.
P pictures take four inter candidates, one of each partition shape, from an
integer motion search in the stream's previous reconstruction. Every picture
has at least two slices, and slices start at random MBs. 30% of the slices
take a random SliceQPY, so that ``mb_qp_delta`` wraps, and half the pictures
vary the MB QP by up to 6. Entries are pushed at random points, so that
records also wait for them.

After the clean pictures the bench runs three faults from the design review,
each followed by clean pictures that must decode:

* a wrong first MB in the entry of the second slice of a picture, which must
  cut the picture with ``ORDER``, ``PIC_CUT`` and ``ENTRY_DISCARD``,
* a slice-start record with no entry, ended by an APB abort, after which a
  push with its tag is rejected with ``PUSH_DISCARD``, the following marker
  changes nothing, and other streams go on,
* a picture that stops halfway, cut with ``ORDER`` and ``PIC_CUT`` by the
  next picture,
* a record whose TLAST comes on beat 20, which cuts its picture with
  ``FRAMING``, ``PIC_CUT`` and ``ENTRY_DISCARD`` (the second slice's entry
  is already queued),
* an abort marker after the third MB, which cuts the picture with
  ``PIC_CUT`` and ``ENTRY_DISCARD``.

For each cut picture the bench checks that its units are complete units
followed by one unit with ``discard`` and ``eop``.

Before the pictures, 50 random rounds on a model of their own check the push
rules: a field out of range rejected with ``BAD_PARAM``, a fifth entry with
``QUEUE_FULL``, a marker that discards the entries of a picture not yet
started (``ENTRY_DISCARD``, no output) and a later push with that tag
rejected with ``PUSH_DISCARD``.

The bench also checks every unit for start codes, emulation prevention and
the bin-count limit of each picture, the number of units and pictures, and
the flags. The clips never reach the bin-count limit, so the decode check
does not cover ``cabac_zero_word``.

Table 2 gives the runs of the bench. It ends with ``N passed, M failed``.

Table 2. Decode bench runs.

======= ============================== =================================
Seed    Options                        Result
======= ============================== =================================
1       (default, 15% slice starts)    1639 passed, 0 failed
2       ``+SLICES=40``                 2021 passed, 0 failed
2       Verilator, default options     1522 passed, 0 failed
======= ============================== =================================

The two simulator runs are the entries of ``dv/cabac/unit/units.list``,
which ``make cabac-test`` runs with the coder's other unit benches. The
bench reads the clips from ``+CLIPDIR`` (``build/clips`` by default, which
``make clips`` fills) and writes its files below ``+RUNDIR``.

4 Top-level testbench
=====================

The testbench ``tb_cabac`` (``dv/cabac/tb``) drives the coder RTL through its
ports and checks every output against ``tqc_coder_model``. It is written in
SystemVerilog classes, runs in the simulator and builds in Verilator 5.052.
The coder's bound checkers (``dv/cabac/sva``) are compiled in, so a failed
assertion fails the test. Table 3 lists its parts.

Table 3. Parts of the testbench.

================ ===========================================================
Part             Function
================ ===========================================================
APB master       one access at a time; checks two wait states on every
                 access but ``PUSH``, at most 20 on a ``PUSH``, two on a push
                 rejected by a field or a full queue, and PSLVERR
record driver    beats with TLAST from a queue, random TVALID gaps, hold at a
                 beat boundary, flush at reset
record monitor   gives every beat the coder takes to the scoreboard in the
                 cycle it transfers; checks ``s_rec_tready`` low in reset
NAL monitor      random TREADY and stalls; checks that a waiting beat never
                 changes or drops, TKEEP 4'b1111 on every beat but the last,
                 a contiguous TKEEP on the last, stream and tag constant in a
                 unit, ``eop`` and ``discard`` on the last beat only,
                 ``discard`` only with ``eop``, and ``m_nal_tvalid`` low in
                 reset; assembles NAL units
firmware         pushes entries through the staging registers, writing only
                 the words that changed, and only while ``Q_LEVEL`` shows
                 room; aborts pictures; reads ``LAST_*`` between two reads of
                 ``PIC_COUNT`` at every picture end; reads and clears ``ERR``
scoreboard       feeds the model the beats, pushes and aborts in the order
                 the coder took them, and compares every unit (Section 2.2),
                 ``LAST_*`` of every picture, and ``ERR``, ``Q_LEVEL``,
                 ``STATUS``, ``PIC_COUNT`` and ``irq`` whenever the coder is
                 idle
decode feeds     one Annex B file per stream, with the testbench's SPS and
                 PPS and the units of every picture that was not cut
cycle watchdog   ends the test at ``+MAX_CYCLES`` (4,000,000 by default); every
                 wait for the input or for an idle coder has its own limit
================ ===========================================================

The model expects the pushes, aborts and beats in the order in which the
coder takes them. A push is given to the model in the cycle it completes and
a beat in the cycle it transfers. Where the two meet in one cycle, Table 11
of the interface specification gives the same outcome for either order. An
APB abort is given to the model when its write completes, and the tests
issue it only while the record input is idle or stalled. The model's
``push()`` returns 0 both for an accepted push and for ``QUEUE_FULL`` (bit 0),
so the scoreboard tells the two apart by the model's flags.

Clips come from the Tambaqui-MD model as in Section 3, with a motion search
of the testbench's own. Synthetic records are legal but not what an encoder
would choose. Their intra modes are drawn from the modes whose samples are
available, and the MPM flags and rem modes follow from the neighbors' modes,
so that a decoder accepts them. Fields that the coder ignores carry random
values, and so do levels that the coded block pattern does not cover. Their
streams are decoded by ffmpeg with ``-err_detect explode``. A decode error,
an ffmpeg message or a missing picture fails the test, but the decoded
samples of synthetic records are not compared, because nothing reconstructs
them. Clip streams are decoded and compared sample by sample with the
Tambaqui-MD reconstruction.

Every test ends with ``N passed, M failed`` and fails on a mismatch, a
watchdog or an assertion. A run listed with ``+TARGETS`` also prints
``target: N passed, M failed`` for its per-MB cycle targets, which are then
not counted in the main line. The test runner reports that line as a second
result, named after the run with ``_target`` before the seed, and fails both
results when the line is missing or cannot be parsed.

5 Tests
=======

Table 4 gives the top-level tests of ``dv/cabac/tests/regress.list``. ``make
cabac-test`` runs them with the unit list, three at a time, and builds the
testbench in Verilator to run the tests of ``regress_vl.list``. ``make test``
runs the same after the engine's tests, and ``make cabac-test-one TEST=name``
runs every seed of one test. The ``rand_init`` runs start every flop and
memory of the coder from a random two-state image.

Table 4. Test plan.

============== ============================================ ====================
Test           What it checks                               Rule
============== ============================================ ====================
clips          eight clip streams interleaved by picture,   Sections 4, 5, 6
               I and P at QP 22, 30 and 38, several slices
               and random SliceQPY, MB QP spread; units
               against the model, decoded samples against
               the Tambaqui-MD reconstruction
rand_records   QP 0 and 51 in one row, levels near 32767,   Sections 4.3, 6.1
               large MVDs, one-MB slices, the 64-pixel
               width, skips at edges and in both predictor
               cases, long bypass runs, a picture with
               ``cabac_zero_word``; decoded without error
rand_i16_cbp   I_16x16 MBs whose record CBP has one to      Section 4.3
               three luma bits set; decoded without error
abort_stall    marker and APB abort in mid-slice with the   Sections 6.2, 7
               output stalled, late records and marker of
               an aborted picture, marker before the start
abort_wait     slice start with no entry, ``WAIT`` in       Sections 5.2, 7.2
               ``STATUS``, APB abort, push of the aborted
               tag, other streams decode
queue_mismatch wrong first MB in slice 1 of two, three      Tables 4, 5,
               clean pictures after, push after an abort,   Section 5.3
               a new picture before the end of the last,
               head entry of another tag
queue_full     four entries and a rejected fifth,           Sections 5.1, 5.2
               ``BAD_PARAM`` for every field limit, a wait
               ended by a push
framing        early and late TLAST, kinds 2 and 3, marker  Section 4.2
               without TLAST, resynchronization
order          MB left out or repeated, picture start not   Tables 4, 5
               at (0,0), record of the closed picture,
               every field check, slice after the last
               slice, ``LAST_MISMATCH``
hdr_max        headers of 1,024, 1,023, 1,000 and 9 bits,   Sections 5.1, 6.1
               read back from the unescaped output
regs           ``ID``, ``VERSION``, reset values,           Sections 8, 9
               ``BAD_ADDRESS`` cases, stored bits, strobes,
               W1C, ``IRQ_EN`` and ``irq``
reset_mid      reset with records flowing and a unit half   Section 3
               sent, an access and a record beat in the
               first cycle after reset, pictures after it
rand_init      random initial state, reset values, pictures Section 3
wide_256       pictures 256 MBs wide and two rows high, I   Sections 4.2, 4.3,
               and P, from the 4096x32 clips and synthetic  8.1
               records, slices starting at (255,0) and
               (0,1) with skipped MBs there, narrow
               pictures of other streams in between, and
               decoded samples of the clips against the
               Tambaqui-MD reconstruction
perf           Table 12 on the clips (Section 6)            Section 11
============== ============================================ ====================

The ``irq`` checks allow four cycles between a change of ``ERR`` or
``IRQ_EN`` and the pin. The bytes of a cut unit after its start code, and
``LAST_BINS`` and ``LAST_BYTES`` of a cut picture, are not checked, as the
specification leaves them open. Every picture is checked for its
``LAST_PIC``, and only when ``PIC_COUNT`` read the same before and after.

6 Performance
=============

The ``perf`` test sends the clips at QP 22, 30 and 38, eight I pictures and
then eight P pictures per QP, two slices each, with no gap on the record
input and no backpressure, once every entry of the sixteen pictures is
queued.
Bins are counted at the token handshake between sequencer and arithmetic
coder (``se_tok_valid``, ``ae_se_ready``), the only internal signals the
testbench reads. An MB ends at its ``end_of_slice_flag`` bin. An MB is timed
from the end of the MB before it in its slice, or from its first bin when it
starts the slice, and the target is the larger of its bins and 112, plus 16.
A slice start is timed from the later of the last bin of the slice before
and the last beat of the slice's first record to the first bin, against the
header's 32-bit words plus 64. Bytes per MB count every output byte.

Table 5 gives the figures of ``make cabac-perf`` (seed 1), with the worst MB
in cycles above its target and the worst slice start in cycles.

Table 5. Cycles per MB.

====== ==== ======= ======== ========= ============ ========= ========== ============
Type   QP   MBs     Bins/MB  Bytes/MB  Cycles/MB    MBs over  Worst MB   Worst slice
                                                              over       start
====== ==== ======= ======== ========= ============ ========= ========== ============
I      22   120     1277.9   121.3     1282.0       0         -11        48
P      22   120     709.0    65.7      738.0        2         40         48
I      30   120     715.5    77.6      719.6        0         -11        48
P      30   120     386.7    41.4      414.1        2         40         48
I      38   120     421.5    48.6      425.6        0         -11        48
P      38   120     233.6    28.1      258.7        2         40         48
====== ==== ======= ======== ========= ============ ========= ========== ============

Every slice start meets its target, the worst by 17 cycles, and every I
picture meets the per-MB target. In each P group two MBs miss it by up to 40
cycles. Each is an MB with many bins that follows skipped MBs. The skipped
MBs are coded within a few cycles of their records, so the coder then waits
about 51 cycles for the next record, which it takes only after its beat 55.
That MB therefore takes its bins plus 56 cycles. The run reports these
misses as ``target: 714 passed, 6 failed``, and only that result
(``cabac_perf_target``) is listed in ``dv/tests/known_fail.list``. The test's
own result counts every unit, decode, slice-start and watchdog check, and it
passes.

7 Engine and coder joined
=========================

The test ``tb_join`` (``dv/cabac/join``) joins the Tambaqui-MD RTL and the
coder RTL as in the chip pipe, with the record output of ``tq_top`` on the
record input of ``tq_cabac``. It reuses the Tambaqui-MD testbench (firmware,
source and candidate drivers, motion estimator, frame store and scoreboard
against its model) and takes the pixel output with random backpressure. A
second APB master pushes each slice's header, written by ``tqc_h264_writer``,
while the stream's queue has room, ahead of the slice's records. The NAL
output has random backpressure and stalls. Three streams carry testsrc2 and
noise clips and a mandelbrot frame that pans by two pixels a picture, so that
skipped MBs also meet a nonzero MV predictor. They are interleaved by picture,
four pictures each in I and P at QP 22, 30 and 38, with at least two slices a
picture and Cb and Cr QP offsets that differ per stream.

Every NAL unit must equal the coder model's unit for the same records and
pushes, byte for byte. Each stream's Annex B file is decoded by ffmpeg and
every sample must equal the reconstruction of the Tambaqui-MD model, which
the scoreboard checks against the pixel output of ``tq_top``. A missing
ffmpeg fails the test. At the end ``ERR``, ``STATUS``, ``Q_LEVEL``,
``PIC_COUNT`` and the ``LAST_*`` registers are read back, and ``irq`` must
stay low with every flag enabled. The number of MB records on the link for
each picture must equal its MBs, no abort marker may appear on either output,
and the pixel output and the decoder must give every picture sent, so a
picture cut by either block fails the run. The runs are listed in
``dv/cabac/tests/join.list`` and run by ``make test`` or
``make test-one TEST=join``.

The ``join_wide`` runs take the widest picture, 256 x 2 MBs from the 4096x32
clips, beside a narrow stream. ``+CLIPS`` names one clip a stream and the
picture size is read from the clip name. Each stream sends an I and then a P
picture, and ``+ROW_SLICES`` starts a slice on the last MB of row 0 and
another at (0,1) of every picture. Seed 1 takes both outputs without
backpressure, and seed 2 stalls the NAL and pixel outputs. Each seed simulates
in about two minutes.

Table 6 gives the runs, from ``make test-one TEST=join`` and
``make test-one TEST=join_wide``.

Table 6. Joined test runs.

========== ===== ============================================= ======================
Test       Seed  Options                                       Result
========== ===== ============================================= ======================
join       1     (default)                                     44263 passed, 0 failed
join       2     ``+SLICES=35 +NAL_READY=40 +NAL_STALL=5``     45561 passed, 0 failed
                 ``+PIX_READY=50``
join_wide  1     testsrc2 4096x32 and 64x48,                   56367 passed, 0 failed
                 no output backpressure
join_wide  2     mandelbrot 4096x32 and noise 64x48,           81359 passed, 0 failed
                 ``+NAL_READY=40 +NAL_STALL=5 +PIX_READY=50``
========== ===== ============================================= ======================

8 Formal proofs and coverage
============================

8.1 Proofs
----------

Three small environments in ``dv/cabac/formal`` check the units where
simulation misses ordering and ownership most easily. Each binds a reference
model into the unit and drives the unit's inputs under the contracts of its
neighbors. The RAMs are replaced by the free-running model of
``dv/formal/tq_ram_sp.v``. ``make formal`` runs the bounded task and the cover
task of each environment. The same properties are concurrent assertions in the
units' bound checkers, so every coder test in the simulator and in Verilator
checks them too. So are the neighbor contracts that the proofs assume, except
the spacing of APB transfers and of the packer's header reads.

The properties are the following:

- Slice queues (``tq_cabac_regs_queue``): every entry is free, queued or taken
  as a model of pushes, binds, discards and releases says, the queue list
  holds the queued entries oldest first, ``Q_LEVEL`` equals the entries held,
  a push lands only in a free entry and is lost only when rejected for the
  closed tag, a bind takes the oldest queued entry of its stream when it
  carries the request's tag and first MB, and a release frees only a taken
  entry. A request seen with a queued entry and no close or abort of its
  stream in that cycle is answered in the next cycle.
- Record buffer slots (``tq_cabac_in``): at most four slots are held, a slot
  is allocated only when free, no beat is written into a held or presented
  slot, and the head slot is the oldest allocated one with its own stream,
  tag and position, so no slot is lost or presented twice.
- Arithmetic coder (``tq_cabac_ae``): SLICE, CUT and each terminating bin of
  value 1 come out as SLICE, CUT and END, one for one, in order and with
  their payloads (the picture-end mark for END), and DATA leaves only inside
  a slice. The context store, its initialization wait and the range and low
  updates are free values in this proof.

The queue environment drives two of the eight streams with two-bit tags, and
the slot environment drives records of two streams and tags 0 to 3 in pictures
of up to two by two MBs.

Table 7 gives the results of ``make formal-cabac`` (part of ``make formal``)
with three jobs.

Table 7. Proof runs.

========================== ======= ============== ====== ========
Task                       Kind    Depth (cycles) Result Time (s)
========================== ======= ============== ====== ========
tq_cabac_regs_queue:bmc    bounded 40             PASS   248
tq_cabac_in:bmc            bounded 72             PASS   336
tq_cabac_ae:bmc            bounded 14             PASS   88
tq_cabac_regs_queue:cover  cover   50             PASS   591
tq_cabac_in:cover          cover   75             PASS   129
tq_cabac_ae:cover          cover   20             PASS   113
========================== ======= ============== ====== ========

The depths are shallow against the units' traffic. Forty cycles hold about
three pushes, so the bounded queue proof never reaches a full queue, which
its cover task first reaches at 48 cycles. Seventy-two cycles hold one record
and the slots it takes, so the slot ordering is proved only for the first
allocations. The coder's depth of 14 cycles holds one slice with its END and
a CUT, because the solver slowed sharply past that depth. The unbounded tasks
(``prove``, abc pdr) of all three environments did not close within five to
eight minutes and are not run by ``make formal``.

8.2 Coverage
------------

``make coverage-cabac`` (part of ``make coverage``) builds the coder's
testbench a second time in Verilator with line and branch coverage, runs the
tests of ``dv/cabac/tests/regress_vl.list`` and
``dv/coverage/cabac_coverage.list``, and counts ``rtl/cabac`` against the
target of 90%. Waivers go in ``dv/coverage/cabac_exclusions.vlt``, each with
its reason, and there are none. The test plan names no cover points of the
coder.

Table 8 gives the figures of the two runs of the Verilator list (``regs``
seed 1 and ``rand_records`` seed 1).

Table 8. Coverage of the coder.

========= ============== =======
Measure   Covered        Share
========= ============== =======
Lines     2,220 of 2,407 92.2%
Branches  832 of 892     93.3%
========= ============== =======

9 Mutants
=========

Rows m48 to m77 of the mutant table (``dv/mutants/mutants.tsv``) are 30
deliberate test bugs in the coder, 15 control and 15 data, drawn by
``dv/scripts/mutants.py draw`` once the coder's RTL had gone ten minutes
without a change. Each unit's files were drawn on their own so that every
unit has rows (control and data): record input 3 and 2, neighbors 2 and 2,
sequencer 3 and 4, arithmetic coder 3 and 3, packer 2 and 2, register file 2
and 2. The top file ``tq_cabac.v`` holds only wiring and was not drawn. A row
names the unit testbench that lists its file, or else a top-level test of
``dv/cabac/tests/regress.list`` (``cabac:NAME``).

Every coder unit's rows run in ``make mutants`` and so in CI, beside the
engine's. Each row names the one seed that kills it, or the first seed of
its test where a proof settles it. Table 9 gives the result of every row in
the last full run (Section 7.6 of the engine's verification document). Ten
rows pass their tests and are proved equal to the design: m60 and m72 by
eqy, and the other eight by the sequential miter of the engine's
verification document, Section 7.7. No coder row is waived.

Two bench changes came from the first run. The arithmetic coder's testbench
had no watchdog in its driver, so m58 and m73 left it waiting without end. It now
ends at its cycle watchdog wherever it waits. The record input's testbench
did not check the top entry reads, so m50, which names the wrong slot for
the read of a record that skips the reserved slot, survived. It now checks
that every coded slot had a read named with its slot and column since the
slot was last released.

Table 9. Mutant rows of the coder.

==== ========== ======= ========================================== ==========
Row  Unit       Kind    Test                                       Result
==== ========== ======= ========================================== ==========
m48  cabac_in   control unit:dv/cabac/unit/in/tb_cabac_in.f:1      equivalent
m49  cabac_in   control unit:dv/cabac/unit/in/tb_cabac_in.f:1      killed
m50  cabac_in   control unit:dv/cabac/unit/in/tb_cabac_in.f:1      killed
m51  cabac_nbr  control cabac:rand_records:1                       equivalent
m52  cabac_nbr  control cabac:rand_records:3                       killed
m53  cabac_se   control unit:dv/cabac/unit/se/tb_cabac_se_res.f:1  equivalent
m54  cabac_se   control unit:dv/cabac/unit/se/tb_cabac_se_res.f:1  killed
m55  cabac_se   control unit:dv/cabac/unit/se/tb_cabac_se_res.f:1  equivalent
m56  cabac_ae   control unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      equivalent
m57  cabac_ae   control unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      killed
m58  cabac_ae   control unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      killed
m59  cabac_nal  control cabac:rand_records:1                       equivalent
m60  cabac_nal  control cabac:rand_records:1                       equivalent
m61  cabac_regs control cabac:rand_records:1                       equivalent
m62  cabac_regs control cabac:regs:1                               killed
m63  cabac_in   data    unit:dv/cabac/unit/in/tb_cabac_in.f:1      killed
m64  cabac_in   data    unit:dv/cabac/unit/in/tb_cabac_in.f:1      killed
m65  cabac_nbr  data    cabac:rand_records:1                       killed
m66  cabac_nbr  data    cabac:rand_records:1                       killed
m67  cabac_se   data    unit:dv/cabac/unit/se/tb_cabac_se.f:1      killed
m68  cabac_se   data    unit:dv/cabac/unit/se/tb_cabac_se.f:1      killed
m69  cabac_se   data    unit:dv/cabac/unit/se/tb_cabac_se.f:1      killed
m70  cabac_se   data    unit:dv/cabac/unit/se/tb_cabac_se.f:1      killed
m71  cabac_ae   data    unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      equivalent
m72  cabac_ae   data    unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      equivalent
m73  cabac_ae   data    unit:dv/cabac/unit/ae/tb_cabac_ae.f:1      killed
m74  cabac_nal  data    cabac:rand_records:1                       killed
m75  cabac_nal  data    cabac:rand_records:1                       killed
m76  cabac_regs data    cabac:regs:1                               killed
m77  cabac_regs data    cabac:abort_wait:1                         killed
==== ========== ======= ========================================== ==========

Table 10 gives the proof of each row that passes its test. Seven of them
change a reset value that is loaded before any output can depend on it, or
write a top entry into its slot register a cycle late, long before the slot
is coded. eqy compares the next state of matched registers, which differs
under reset, so it cannot prove these, and m71, which it can prove, took 12
to 28 minutes in eqy against under two in the miter. The times are those of
ABC in the last full run (``make mutants MUTANT_JOBS=6`` on eight cores).

Table 10. Proofs of the coder's rows.

==== ================= ================================== ================== ======
Row  Top               Cut out                            Input rules        ABC
==== ================= ================================== ================== ======
m48  tq_cabac_in       tq_ram_sp, tq_cabac_in_slots,      none               223 s
                       tq_cabac_in_buf
m51  tq_cabac_nbr      tq_ram_sp                          slot taken before  74 s
                                                          its MB, start
                                                          spacing, RAM read
                                                          hold
m53  tq_cabac_se_res   none                               none               35 s
m55  tq_cabac_se_res   none (cur_lastidx_q unpaired)      none               32 s
m56  tq_cabac_ae       tq_cabac_ae_init, tq_cabac_ae_ctx, SLICE before the   136 s
                       tq_cabac_ae_out                    first bin
m59  tq_cabac_nal_out  none                               none               <1 s
m60  tq_cabac_nal_out  none                               none               eqy
m61  tq_cabac_regs     tq_cabac_regs_queue                none               2 s
m71  tq_cabac_ae_init  none                               none               3 s
m72  tq_cabac_ae_range none                               none               eqy
==== ================= ================================== ================== ======

The input rules of m51 and m56 are in ``dv/mutants/harness/``, each citing
the section that states it: the coder's microarchitecture, Sections 4, 5 and
9, and the engine's microarchitecture, Section 5, for the read hold of
``tq_ram_sp``. Each proof was also run on a row of its unit that a test
kills, or on a fault planted in a copy where no such row lies inside its
scope, and reported a difference there. m77 cannot serve for m61, because
its line lies inside the cut-out queue. Cutting out a module hides a fault
inside it from both copies, so ``make mutants`` refuses a proof that cuts out
the module of its row's file.
