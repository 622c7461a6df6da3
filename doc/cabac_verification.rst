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

The two simulator runs are the entries of ``dv/cabac/unit/units.list``, run
one by one in the simulator, because no make target runs that list yet. The
bench reads the clips from ``+CLIPDIR`` (``build/clips`` by default, which
``make clips`` fills) and writes its files below ``+RUNDIR``.
