.. ============================================================================
.. cabac_interface.rst : ports, streams and registers of the CABAC coder
.. ============================================================================

==========================
Tambaqui CABAC Interface
==========================

1 Design
========

The CABAC coder (``tq_cabac``) turns the record stream of Tambaqui-MD into
H.264 slice NAL units in an Annex B byte stream. It codes the subset that
Tambaqui-MD produces: I and P slices, frame coding, 4:2:0 8-bit, 4x4
transform only, one reference picture and no I_PCM. Each slice becomes one
NAL unit holding a start code, the NAL header and slice header bits that
firmware queued for the slice, ``cabac_alignment_one_bit`` fill,
``slice_data()``, the trailing bits and, after the last slice of a picture,
any ``cabac_zero_word`` that the bin-count limit of the standard (ITU-T
H.264, Section 7.4.2.10) requires. SPS and PPS are written by firmware
outside the coder.

Everything a decoder reconstructs from the output equals the reconstruction
of Tambaqui-MD when the slice header disables deblocking, the PPS has
``chroma_qp_index_offset`` and ``second_chroma_qp_index_offset`` equal to the
Cb and Cr QP offsets of Tambaqui-MD, flat scaling lists are in force on both
sides, and ``num_ref_idx_l0_active_minus1`` is 0.

Eight streams share the coder at picture granularity, as in Tambaqui-MD. A
picture enters completely, in raster order, before a picture of any stream
starts. The coder runs on one clock with one active-low asynchronous reset.

2 Ports
=======

Table 1 lists the ports of ``tq_cabac``. All inputs are sampled on the
rising edge of ``clk``.

Table 1. Ports.

=================== ===== ====== ===================================================
Port                Dir   Width  Function
=================== ===== ====== ===================================================
clk                 in    1      core clock, 533 MHz in the reference flow
rst_n               in    1      active-low asynchronous reset
irq                 out   1      level interrupt, OR of enabled error flags
psel                in    1      APB4 select
penable             in    1      APB4 enable
pwrite              in    1      APB4 write
paddr               in    9      APB4 byte address
pwdata              in    32     APB4 write data
pstrb               in    4      APB4 write strobes
pprot               in    3      APB4 protection, ignored
prdata              out   32     APB4 read data
pready              out   1      APB4 ready
pslverr             out   1      APB4 error
s_rec_tvalid        in    1      record stream valid
s_rec_tready        out   1      record stream ready
s_rec_tdata         in    128    record stream data
s_rec_tlast         in    1      last beat of a record or marker
m_nal_tvalid        out   1      byte stream valid
m_nal_tready        in    1      byte stream ready
m_nal_tdata         out   32     NAL bytes, first byte in bits 7:0
m_nal_tkeep         out   4      byte enables, below 4'b1111 only on a last beat
m_nal_tlast         out   1      last beat of a NAL unit
m_nal_tuser         out   9      Table 2
=================== ===== ====== ===================================================

Both streams follow AXI4-Stream. A beat transfers when TVALID and TREADY are
both high. The coder never lowers ``m_nal_tvalid`` before its beat transfers
and never changes the beat while it waits. ``s_rec_tready`` and every output
come from flops, and the record input takes one beat a cycle while the coder
has room.

Table 2 gives ``m_nal_tuser``. Stream and tag are valid on every beat. The
two marks are set only on the last beat of a NAL unit.

Table 2. Output TUSER.

====== ============ ============================================================
Bits   Field        Meaning
====== ============ ============================================================
2:0    stream       stream of the picture
6:3    pic_tag      picture tag
7      eop          last NAL unit of the picture
8      discard      the picture was cut, and every NAL unit of it must be
                    dropped (set only together with eop)
====== ============ ============================================================

``m_nal_tkeep`` is 4'b1111 on every beat but the last of a NAL unit, where
it is 4'b0001, 4'b0011, 4'b0111 or 4'b1111.

3 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the coder leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. While the synchronized reset is asserted,
``s_rec_tready``, ``m_nal_tvalid``, ``pready`` and ``irq`` are low, and every
register, queue, flag and counter returns to its reset value. Queued slice
entries, open pictures and the output in progress are lost, and a NAL unit
that was partly sent is not completed. The record source must restart at a
record boundary. The first beat presented after reset is taken as the first
beat of a record or marker, and an APB access or a record beat presented in
the first cycle after reset is released is accepted normally.

4 Record input
==============

4.1 Format
----------

The records and abort markers follow the record stream of the Tambaqui-MD
interface specification (Section 6, Tables 5 to 8). The coder uses the
fields below and ignores ``instance_id``, ``generation``, ``flags``,
``cand_index``, ``cand_count``, ``cost``, the I4 modes of beat 1 (it codes
the MPM flags and rem modes) and ``total_coeff``.

Table 3. Record fields used.

====================== ============================================================
Field                  Use
====================== ============================================================
kind                   0 MB record of 56 beats, 1 abort marker of one beat
stream, pic_tag        the picture the record belongs to
mb_x, mb_y             raster position, checked against the expected next MB
mb_type                ``mb_type`` and, for P_8x8, four ``sub_mb_type`` of 0
qp                     ``mb_qp_delta`` (Section 4.3)
slice_start            the MB starts a slice, and takes a queue entry
pic_type               must equal the slice type of the queue entry
cbp                    ``coded_block_pattern`` (Section 4.3)
chroma_mode            ``intra_chroma_pred_mode`` of intra MBs
i16_mode               the prediction mode part of an I_16x16 ``mb_type``
MPM flags, rem modes   ``prev_intra4x4_pred_mode_flag``, ``rem_intra4x4_pred_mode``
MVs (beat 3)           the P_Skip decision of P_16x16 MBs
MVDs (beat 4)          ``mvd_l0`` of partitions 0 to 3 as they are
levels (beats 5 to 55) residual blocks
====================== ============================================================

4.2 Framing and order
---------------------

A record must carry TLAST on beat 55 and no earlier beat, and a marker is a
single beat with TLAST. A record whose TLAST comes early or late, or a beat 0
of kind 2 or 3, is a framing error. The coder cuts the open picture (Section
7), sets ``FRAMING``, and drops beats up to and including the next TLAST.

The first record of a picture must be MB (0,0) with ``slice_start`` set.
Records then follow in raster order. The coder checks every well-framed
record against the expected next position of the open picture. Table 4
gives the outcome of each record that does not fit.

Table 4. Records out of place.

================================================ ==============================
Record                                           Outcome
================================================ ==============================
another stream or tag while a picture is open    the open picture is cut,
                                                 ``ORDER``; the record is then
                                                 taken as a picture start
same picture, not the expected next MB           the picture is cut, ``ORDER``,
                                                 the record is dropped
picture start that is not (0,0) with             the picture is dropped,
``slice_start``                                  ``PIC_DROPPED``; its records
                                                 are dropped
record of the stream's last closed picture       dropped, ``ORDER``
(same stream and tag) with no picture open
record of a picture aborted through APB          dropped, no flag
(Section 7.2)
``mb_type`` 6 or 7, an inter MB in an I slice,   the picture is cut, ``RECORD``,
``pic_type`` unlike the slice type, ``qp`` above the record is dropped
51, or a chroma ``cbp`` of 3
================================================ ==============================

The coder takes a record once its beat 55 has arrived with TLAST, so a record
with a framing error is never checked or bound. The rows of Table 4 are
applied in this order. A record of a picture aborted through APB is dropped
first. A record of another picture then cuts the open picture and is taken as
a picture start, which is checked against the closed tag and then for (0,0)
with ``slice_start``. A record of the open picture is checked against the
expected next MB. A record that starts a picture or a slice is then bound
(Table 5), and the field checks of the last row come after binding, so a
first record that fails them starts its picture and cuts it at once. A
position outside the picture is never the expected next MB, so it is cut with
``ORDER``.

4.3 Field rules
---------------

For I_16x16 MBs the luma coded block pattern is 0 or 15. The coder sets all
four luma bits when any of them is set in the record, and uses that value to
gate the AC blocks, in ``mb_type`` and in its neighbor context. Levels of a
block that the coded block pattern does not cover are ignored, as are the
levels at scan position 0 of I_16x16 luma blocks and of chroma blocks.

``mb_qp_delta`` is the record's ``qp`` minus the QP of the previous MB in
decoding order, SliceQPY for the first MB of a slice, wrapped into -26 to
+25. It is coded only where the syntax has it (I_16x16, or a nonzero coded
block pattern). An MB without it keeps the previous QP, which is then carried
to the next MB in place of its record's ``qp``.

A P_16x16 MB with a zero coded block pattern is coded as P_Skip when its MV
equals the skip predictor of the standard (Section 8.4.1.1). The predictor is
(0, 0) when neighbor A or B is unavailable, or either is inter with MV
(0, 0). Otherwise it is the median predictor, and the record's MVD is the
difference of the MV from it. The MB is therefore skipped when its MV is
(0, 0) in the first case and when its MVD is (0, 0) in the second. MVDs are
coded as the record gives them.

A neighbor is available when it lies inside the picture and its MB address
is not below the first MB address of the current slice.

5 Slices and queues
===================

5.1 Queue entries
-----------------

Firmware describes each slice in a queue entry: the NAL header byte and the
slice header up to its last syntax element as a bit string of 9 to 1,024
bits, and the slice parameters of Table 9. It writes the staging registers
(``SLICE_A`` to ``SLICE_C`` and ``HDR0`` to ``HDR31``) and then ``PUSH``
with the stream. The push copies the staging registers to the tail of that
stream's queue. Each of the eight queues holds four entries. Staging
registers keep their values after a push, so a slice that differs from the
last only in a few fields needs only those writes.

A push is rejected, and sets one flag, in this order of checks: a parameter
out of range (``BAD_PARAM``), a full queue (``QUEUE_FULL``), or a tag equal to
the stream's closed tag (``PUSH_DISCARD``, Section 5.3). A rejected push
leaves the queue unchanged and completes without PSLVERR. The parameters and
the queue level are checked in the second wait state, and a push rejected by
them completes with two wait states. The closed tag is checked in the cycle
in which the push completes. An entry counts in ``Q_LEVEL`` from its push until
the coder has read its header bits or dropped it.

5.2 Binding
-----------

A record with ``slice_start`` takes the head entry of its stream's queue,
which must carry the record's picture tag and its MB position as the first
MB. Table 5 gives the outcomes. The first entry of a picture also gives the
picture's width and height. The sizes in its later entries must be the same
and are not checked.

Table 5. Binding a slice-start record.

========================== ================================= ============================
Head entry                 First slice of a picture          Later slice
========================== ================================= ============================
matches                    picture starts, entry taken       slice starts, entry taken
none (queue empty)         the record input waits            the record input waits
another tag                picture dropped, ``PIC_DROPPED``, picture cut, ``ORDER``,
                           no entry taken                    no entry taken
same tag, other first MB   picture dropped with its entries, picture cut with its
                           ``PIC_DROPPED``                   entries, ``ORDER``
========================== ================================= ============================

While the coder waits, ``STATUS`` shows ``WAIT`` with the stream and tag of
the record. The wait ends with a push to that stream, or with an APB abort of
that picture (Section 7.2), after which the record is dropped. There is no
time-out.

A slice ends at the MB before the next ``slice_start`` record of its picture,
or at the picture's last MB. A slice whose entry is marked ``LAST_SLICE`` and
is followed by another slice start cuts the picture with ``ORDER`` before that
slice start binds, so the slice start takes no entry. A picture whose last MB
ends a slice not marked ``LAST_SLICE`` completes normally and sets
``LAST_MISMATCH``.

5.3 Discards
------------

A picture is closed when its last MB record has entered, when it is cut,
when it is dropped, or when a marker or APB abort names it before it starts.
At that moment the entries of its stream's queue that carry its tag are
discarded from the head (``ENTRY_DISCARD`` if any), and the tag becomes the
stream's closed tag. A push with the closed tag is rejected with
``PUSH_DISCARD`` until the stream starts a picture with another tag.

6 Output stream
===============

6.1 NAL units
-------------

Each slice is one NAL unit. Its first beat holds the start code 00 00 00 01
with ``m_nal_tkeep`` 4'b1111. The bytes that follow are the queued header
bits, most significant bit of ``HDR0`` first, then ``cabac_alignment_one_bit``
fill to the next byte boundary, then the slice data. The slice data ends with
the arithmetic coder's flush at ``end_of_slice_flag``, whose last written bit
is the ``rbsp_stop_one_bit``, followed by zero bits to the byte boundary.
After the last slice of a picture the coder appends ``cabac_zero_word``
(0x0000) while 3 x bins > 32 x bytes + 288 x MBs, where bins counts every bin
of the picture's slices, bytes counts every byte of the picture's NAL units
after their start codes (emulation prevention bytes and this NAL unit's
appended words included), and MBs is the width times the height of the
picture. Each word adds three bytes to the count.

Emulation prevention applies to every byte after the start code: a 0x03 is
inserted after two zero bytes whenever the next byte is 0x03 or less, and a
final 0x03 is appended when the NAL unit ends in a zero byte.

The NAL units of a picture leave in slice order, and pictures leave in the
order in which they started. The last beat of the last NAL unit of every
picture that the coder starts carries ``eop``.

6.2 Cut pictures
----------------

When a picture is cut (Section 7), the sequencer sends no further bin of it.
Bins and bytes already inside the coder are sent, and the NAL unit then ends
with ``eop`` and ``discard`` on its last beat. Its bytes after the start code
are not specified. When a cut finds no NAL unit of the picture open, the coder
sends one beat holding a start code, with TLAST, ``eop`` and ``discard``. A
picture that is dropped before it starts produces no output.

7 Abort
=======

7.1 Markers
-----------

An abort marker names a stream and picture tag (record header bits 4:2 and
8:5). If that picture is open, it is cut (Section 6.2) and closed (Section
5.3). If the stream has not started it, the marker closes it, which discards
its entries. A marker for a picture whose last record has already entered
changes nothing, and the picture completes. A marker sets no flag of its own,
but its cut and close set ``PIC_CUT`` and ``ENTRY_DISCARD`` as usual.

7.2 APB abort
-------------

Writing ``ABORT`` names a stream and tag. The abort has the effect of a
marker, ends a wait for that picture (Section 5.2), drops the picture's
records that arrive later, and is kept per stream so that the marker that
follows changes nothing. It is forgotten when that marker arrives or when the
stream starts a picture with another tag. An APB abort is taken one cycle
after the clock edge that completes the write.

7.3 Cuts
--------

A picture is cut by a marker, an APB abort, a framing error, a record out of
place (Table 4) or a slice mismatch (Table 5). Every cut sets ``PIC_CUT``
besides the flag of its cause, where it has one.

8 Registers
===========

8.1 Map
-------

All registers are 32 bits wide. Table 6 lists them. Addresses with
``paddr[1:0]`` nonzero and addresses not in the table are unmapped. A read of
an unmapped address returns zero with PSLVERR and sets ``BAD_ADDRESS``. A
write to a read-only register or an unmapped address, or a write with any
strobe low, is ignored with PSLVERR and sets ``BAD_ADDRESS``. Write-only
registers read as zero without an error. Every register but ``ID`` and
``VERSION`` resets to zero, the staging registers included.

Table 6. Registers.

========= ============ ==== ==================================================
Offset    Name         Type Function
========= ============ ==== ==================================================
0x000     ID           RO   0x54514341
0x004     VERSION      RO   0x00010000, release 1.0
0x008     STATUS       RO   Table 7
0x00C     ERR          W1C  sticky error flags, Table 10
0x010     IRQ_EN       RW   enable per ERR bit, bits 10:0
0x014     ABORT        WO   bits 2:0 stream, bits 7:4 pic_tag
0x018     Q_LEVEL      RO   entries held by stream ``s`` in bits 4s+2:4s
0x020     SLICE_A      RW   Table 8
0x024     SLICE_B      RW   Table 8
0x028     SLICE_C      RW   Table 8
0x02C     PUSH         WO   bits 2:0 stream; pushes the staging registers
0x030     LAST_PIC     RO   Table 9
0x034     LAST_BINS    RO   bins of the last picture that ended
0x038     LAST_BYTES   RO   bytes of the last picture that ended, as counted
                            for ``cabac_zero_word``
0x03C     PIC_COUNT    RO   pictures ended since reset, modulo 2^32
0x100     HDR0         RW   header bits 0 to 31, bit 0 in bit 31
...       ...          RW   ...
0x17C     HDR31        RW   header bits 992 to 1023
========= ============ ==== ==================================================

Table 7 gives ``STATUS``.

Table 7. STATUS.

====== ============ ============================================================
Bits   Field        Meaning
====== ============ ============================================================
0      WAIT         the record input waits for a queue entry
3:1    WAIT_STREAM  stream of the waiting record
7:4    WAIT_TAG     picture tag of the waiting record
8      OPEN         a picture is open at the record input
11:9   OPEN_STREAM  stream of the open picture
15:12  OPEN_TAG     tag of the open picture
16     BUSY         a picture has started and its last beat has not left
====== ============ ============================================================

``WAIT_STREAM`` and ``WAIT_TAG`` are defined only while ``WAIT`` is set, and
``OPEN_STREAM`` and ``OPEN_TAG`` only while ``OPEN`` is set. At other times
they may hold earlier values.

Table 8 gives the staging registers of a slice and the range of each field.
A field out of range rejects the push, and ``INIT_IDC`` 3 does so in I slices
too. Bits of ``SLICE_A`` to ``SLICE_C`` and ``IRQ_EN`` outside their fields
are not stored and read as zero.

Table 8. Slice staging registers.

========= ====== =============== ============================================
Register  Bits   Field           Range and meaning
========= ====== =============== ============================================
SLICE_A   10:0   HDR_BITS        9 to 1,024 header bits, NAL header included
SLICE_A   11     SLICE_TYPE      0 I slice, 1 P slice
SLICE_A   17:12  SLICE_QP        SliceQPY, 0 to 51
SLICE_A   19:18  INIT_IDC        ``cabac_init_idc``, 0 to 2 (not used in I)
SLICE_A   23:20  TAG             picture tag
SLICE_A   24     LAST_SLICE      the slice is the last of its picture
SLICE_B   7:0    FIRST_X         first MB column, below WIDTH
SLICE_B   15:8   FIRST_Y         first MB row, below HEIGHT
SLICE_C   8:0    WIDTH           picture width in MBs, 4 to 256
SLICE_C   23:16  HEIGHT          picture height in MBs, 1 to 144
========= ====== =============== ============================================

Table 9 gives ``LAST_PIC``, which is written when the last beat of a
picture's last NAL unit transfers, together with ``LAST_BINS``,
``LAST_BYTES`` and ``PIC_COUNT``.

Table 9. LAST_PIC.

====== ============ ============================================================
Bits   Field        Meaning
====== ============ ============================================================
2:0    STREAM       stream of the picture
6:3    TAG          picture tag
7      DISCARD      the picture was cut
31:16  ZERO_WORDS   ``cabac_zero_word`` appended, modulo 2^16
====== ============ ============================================================

8.2 Timing
----------

Every access completes with two wait states (PREADY in the third cycle of
the access phase), except a ``PUSH``, which completes once the entry has been
written, within 20 wait states. The push is visible to binding from the cycle
after it completes.

9 Errors
========

Table 10 lists the sticky flags of ``ERR``. Each is set by the event named
and cleared by writing 1. ``irq`` is high while any flag enabled in
``IRQ_EN`` is set, and follows a change of either register within four
cycles.

Table 10. Error flags.

==== ================= =========================================================
Bit  Name              Event
==== ================= =========================================================
0    QUEUE_FULL        a push found its queue full
1    PUSH_DISCARD      a push carried its stream's closed tag
2    BAD_PARAM         a push had a field out of range (Table 8)
3    PIC_DROPPED       a picture was dropped before it started (Tables 4, 5)
4    ENTRY_DISCARD     queued entries of a closed picture were discarded
5    PIC_CUT           a started picture was cut
6    FRAMING           a record or marker had wrong framing or a reserved kind
7    ORDER             a record out of place, or a slice mismatch of a started
                       picture
8    RECORD            a record with a field out of range (Table 4)
9    BAD_ADDRESS       an unmapped address, a read-only register, or a write
                       with a strobe low
10   LAST_MISMATCH     a picture ended in a slice not marked ``LAST_SLICE``
==== ================= =========================================================

10 Concurrent requests
======================

Table 11 gives the outcome wherever two requests meet on one entry or resource
in the same cycle. Those cycles are tied to the ports as follows, counted from
a clock edge in the same way as the APB abort, which is taken one cycle after
the edge that completes its write (Section 7.2). A slice-start record binds
three cycles after the edge that transfers its beat 55 and starts a cycle
later, and the last record of a picture closes the picture four cycles after
that edge, when nothing delays them. Both are later by the cycles the record waits for a free slot of the
record buffer, by a cycle for each sequencer read that meets a beat of the
record, and, for a bind, by the time the record waits for an entry (Section
5.2). A ``PUSH`` is visible to binding from the cycle after it completes.

Table 11. Outcomes of concurrent requests.

============================================ ====================================
Case                                         Outcome
============================================ ====================================
``PUSH`` completes in the cycle a slice      binding sees the queue before the
start record binds on the same stream        push; a waiting record binds in
                                             the next cycle
``PUSH`` with a tag that is closed in the    rejected with ``PUSH_DISCARD``
same cycle
APB abort taken in the cycle a record of     the abort goes first; the record
that picture binds or starts                 is dropped and no entry is taken
APB abort and a marker for one picture       the first taken cuts; the other
                                             changes nothing
APB abort taken in the cycle the record      entries of either tag are
input closes another picture of that stream  discarded from the head; the
                                             abort's tag becomes the closed tag
APB abort of a picture whose last record has the picture completes; its
entered                                      entries are discarded
ERR write-one-to-clear in the cycle a flag   the flag stays set
is set again
Header read of the packer and a push copy    the header read goes first; the
on the queue RAM                             push waits
Sequencer read and record ingest on the      the sequencer goes first; the
record buffer                                record input waits a cycle
============================================ ====================================

11 Performance
==============

Table 12 gives the throughput that the coder is built for. Cycle counts hold
with no gap on the record input and no backpressure on the output.

Table 12. Throughput.

================================================ ===============================
Case                                             Cycles
================================================ ===============================
Bins inside a slice                              one a cycle, no bubble between
                                                 syntax elements or blocks
One MB                                           at most the larger of its bins
                                                 and 112, plus 16
Slice start, to the first bin of its first MB    at most the header's 32-bit
                                                 words plus 64
================================================ ===============================
