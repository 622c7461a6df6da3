.. ============================================================================
.. interface.rst : ports, packets and registers of the engine
.. ============================================================================

==========================
Tambaqui-MD Interface
==========================

1 Design
========

Tambaqui-MD chooses the coding mode of each 16x16 macroblock (MB) of 4:2:0
8-bit video and reconstructs it. Source MBs arrive on a 64-bit AXI4-Stream
input and motion-compensated candidate groups on a 128-bit one. For every MB
the engine sends one record on a 128-bit output and one packet of
reconstructed pixels on another. APB4 configures it. Everything runs on one
clock, and one active-low asynchronous reset clears the engine.

Pictures are 4 to 256 MBs wide (64 to 4096 pixels) and 1 to 144 MBs high.
Eight streams share the engine at picture granularity. A picture of one
stream must enter completely, in raster order, before a picture of any stream
starts. Every MB carries a 4-bit picture tag, assigned upstream per stream,
that names its picture on both inputs and both outputs. After a stream's
first picture since reset, each of its pictures takes the tag one ahead of
the latest tag that the stream started (modulo 16).

2 Ports
=======

Table 1 lists the ports of ``tq_top``. All inputs are sampled on the rising
edge of ``clk``.

Table 1. Ports.

=================== ===== ====== ===================================================
Port                Dir   Width  Function
=================== ===== ====== ===================================================
clk                 in    1      core clock, 533 MHz in the reference flow
rst_n               in    1      active-low asynchronous reset
instance_id         in    3      strapped ID copied into every output header
irq                 out   1      level interrupt, OR of enabled error flags
psel                in    1      APB4 select
penable             in    1      APB4 enable
pwrite              in    1      APB4 write
paddr               in    17     APB4 byte address
pwdata              in    32     APB4 write data
pstrb               in    4      APB4 write strobes
pprot               in    3      APB4 protection, ignored
prdata              out   32     APB4 read data
pready              out   1      APB4 ready
pslverr             out   1      APB4 error
s_src_tvalid        in    1      source stream valid
s_src_tready        out   1      source stream ready
s_src_tdata         in    64     source stream data
s_src_tlast         in    1      last beat of a source packet
s_cand_tvalid       in    1      candidate stream valid
s_cand_tready       out   1      candidate stream ready
s_cand_tdata        in    128    candidate stream data
s_cand_tlast        in    1      last beat of a candidate group
m_rec_tvalid        out   1      record stream valid
m_rec_tready        in    1      record stream ready
m_rec_tdata         out   128    record stream data
m_rec_tlast         out   1      last beat of a record
m_pix_tvalid        out   1      pixel stream valid
m_pix_tready        in    1      pixel stream ready
m_pix_tdata         out   128    pixel stream data
m_pix_tlast         out   1      last beat of a pixel packet
=================== ===== ====== ===================================================

The streams follow AXI4-Stream. A beat transfers when TVALID and TREADY are
both high. The engine never lowers a TVALID it has raised before the beat
transfers, and never changes TDATA or TLAST while TVALID is high and TREADY
low. Each input enters through a two-beat buffer. Both input TREADYs come
from flops and never depend on TDATA, and a buffer whose beats are taken
keeps its TREADY high, so a packet can transfer at one beat a cycle. The
candidate input takes up to four beats ahead of its pairing decision.

The source input takes the first beat of a packet only into an empty buffer
and only while the engine is ready for a descriptor, and the engine takes
that descriptor in the next cycle. The transfer of a descriptor at the port
is therefore its acceptance in the sense of Sections 4, 9 and 10. The engine
takes one source packet and its candidate group at a time, so at least two
idle cycles separate two source packets.

3 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the engine leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. While the synchronized reset is asserted:

* ``s_src_tready``, ``s_cand_tready``, ``m_rec_tvalid``, ``m_pix_tvalid`` and
  ``irq`` are low,
* ``pready`` is low, so no APB transfer completes,
* every control register, queue and flag returns to its reset value, and all
  eight streams lose their committed banks (``ACTIVE_VALID`` = 0) and their
  generation counts return to 0.

Table RAM contents survive a reset but are not defined after power-up.
Firmware must rewrite both banks of a stream before committing after a reset.
A packet that was partly transferred when reset was asserted is lost. The
sources must restart at a packet boundary, and the first beat presented after
reset is taken as a descriptor (source) or a group header (candidates). An
APB access or a stream beat presented in the first cycle after reset is
released is accepted normally.

4 Source stream
===============

A source packet is one MB: a descriptor beat followed by 48 pixel beats, with
TLAST on the last pixel beat. Table 2 gives the descriptor. Reserved bits
must be zero and are ignored.

Table 2. Source descriptor (beat 0).

======== ============ =======================================================
Bits     Field        Meaning
======== ============ =======================================================
2:0      stream       stream 0 to 7
7:4      pic_tag      picture tag
15:8     mb_x         MB column
23:16    mb_y         MB row
24       slice_start  1 when this MB is the first of a slice
38:32    qp_delta     signed QP delta, -26 to +25
======== ============ =======================================================

Beats 1 to 32 hold luma rows 0 to 15, two beats a row, left half first.
Beats 33 to 40 hold Cb rows 0 to 7 and beats 41 to 48 Cr rows 0 to 7. Pixel
``x`` of a beat sits in bits ``8x+7:8x``.

The MB at (0,0) starts a picture and always starts a slice, whatever its
``slice_start`` bit. The MB's QP is the bank's picture QP plus ``qp_delta``,
clipped to 0 to 51.

A descriptor is accepted only while a source buffer half and a
descriptor-queue entry are free, and it can also wait while abort markers are
queued for the output streams, so ``s_src_tready`` can stay low on a
descriptor beat. This holds for every
descriptor, including those of an aborted picture. Pixel beats are accepted
at one a cycle while a source buffer half is free. MBs of a stream that is
disabled or has no committed bank are accepted at one beat a cycle, dropped,
and counted in ``MB_DROPPED``.

A packet whose TLAST is not on beat 48 is malformed. The engine stops taking
pixels at the first TLAST, or after beat 48 it skips beats up to and
including the next TLAST. A descriptor other than (0,0) whose position is
not the next MB of its stream's current picture in raster order, or that
names another stream or picture while a picture is unfinished, is misplaced,
and its packet is malformed too. A (0,0) descriptor that arrives while
another picture is still entering is a restart. It sets ``SRC_MALFORMED``,
aborts that picture and starts its own (Section 10), and its MB is encoded.
An aborted picture is no longer entering, so a (0,0) descriptor after its
abort starts its picture without ``SRC_MALFORMED``.
A malformed packet sets ``SRC_MALFORMED`` and aborts the
current picture as an ABORT command would (Section 10). A descriptor outside
its bank's picture size is dropped and flagged the same way.

5 Candidate stream
==================

Every source MB, in I and P pictures alike, has exactly one candidate group
on the candidate stream, in the same MB order. A group starts with a header
beat (Table 3). Each candidate follows as a candidate header beat (Table 4)
and 24 prediction beats. TLAST closes the group, so an empty group is its
header beat alone.

Table 3. Group header.

======== ============ =======================================================
Bits     Field        Meaning
======== ============ =======================================================
2:0      stream       stream 0 to 7
7:4      pic_tag      picture tag
15:8     mb_x         MB column
23:16    mb_y         MB row
26:24    count        number of candidates, 0 to 4
======== ============ =======================================================

Table 4. Candidate header.

======================== ======== ===========================================
Bits                     Field    Meaning
======================== ======== ===========================================
1:0                      shape    0 16x16, 1 16x8, 2 8x16, 3 8x8
16+28p+13 : 16+28p       mvx[p]   signed quarter-pel MV of partition p
16+28p+27 : 16+28p+14    mvy[p]   signed quarter-pel MV of partition p
======================== ======== ===========================================

Partitions are numbered in raster order inside the MB. Unused partitions are
zero. All partitions refer to reference index 0. The prediction beats hold
luma rows 0 to 15 (one row a beat), then Cb rows in pairs (row 2i in bits
63:0, row 2i+1 in bits 127:64) for four beats, then Cr the same way.

Stage 1 pairs each group with its MB by stream, picture tag and position:

* A group naming the MB binds to it.
* A group of the same picture whose position is before the MB's is stale.
  It is consumed and discarded.
* A group of the same picture whose position is after the MB's stays on the
  input. The MB is decided intra-only and ``CAND_MISSING`` is set.
* A group of another picture is stale when its tag is the latest picture tag
  started by its stream, or up to seven behind it (modulo 16). It is consumed
  and discarded. Any other group stays on the input, and the MB is decided
  intra-only with ``CAND_MISSING``.

Groups do not wait for an MB to leave when they can bind to none. While no MB
is waiting for its group, the group at the head of the input is consumed and
discarded at once when it names the latest picture started by its stream and
that picture has been aborted, or when its tag is one to six behind the latest
picture tag started by its stream (modulo 16). The record of the aborted
picture ends at the stream's next picture start, after which the
one-to-six-behind rule applies. Such
a group stays stale through the next picture start of its stream, so every
MB that is not dropped gets the same outcome as when the next MB discards the
group. Every other group waits for the next MB, a group seven behind
included.

A bound group whose count disagrees with its TLAST, or whose length is wrong,
is skipped to its TLAST. Its MB is decided intra-only and ``CAND_FRAMING`` is
set. A header with count 0 but without TLAST is a framing error too, and so
is a count above 4. The framing is checked in I and P pictures alike. The
candidates of a well-framed group in an I picture are consumed and ignored,
and ``CAND_IGNORED`` is set. A group of an I picture with wrong framing gives
NOCAND and ``CAND_FRAMING`` like one of a P picture, and sets neither IGNORED
nor ``CAND_IGNORED``. An empty group in an I picture sets nothing. The
group of an MB that is dropped is consumed and discarded as soon as it
reaches the head of the input, except for a misplaced MB (Section 4). A
misplaced MB takes no group and waits for none. It is dropped once its
packet has ended, even if no group ever arrives, and a group sent for it
meets the rules above like any group that no MB names. The record flags of
Table 6 show each case,
and ``cand_count`` is the number of candidates bound in a P picture (0 with
NOCAND and in I pictures).

6 Record stream
===============

Every MB produces one record of 56 beats with TLAST on beat 55. Beat 0 is the
header of Table 5. Fields that do not apply to the MB type are zero. Bits
71:69 and 127:104 of the record header, bits 127:120 of beats 2 and 4, bits
127:112 of beat 3 and bits 127:36 of pixel beat 0 (Section 7) are zero.

Table 5. Record header (beat 0).

======== ============ =======================================================
Bits     Field        Meaning
======== ============ =======================================================
1:0      kind         0 MB record, 1 abort marker
4:2      stream       stream
8:5      pic_tag      picture tag
16:9     mb_x         MB column
24:17    mb_y         MB row
27:25    instance_id  strapped instance ID
35:28    generation   configuration generation of the MB's bank
38:36    mb_type      Table 7
44:39    qp           luma QP of the MB after clipping
45       slice_start  1 when the MB starts a slice
46       pic_type     0 I picture, 1 P picture
52:47    cbp          bits 3:0 luma 8x8 blocks, bits 5:4 chroma (0, 1, 2)
54:53    chroma_mode  intra chroma prediction mode
56:55    i16_mode     intra 16x16 prediction mode
63:57    flags        Table 6
65:64    cand_index   index of the chosen inter candidate
68:66    cand_count   number of candidates evaluated
103:72   cost         J of the chosen alternative, saturated to 32 bits
======== ============ =======================================================

Table 6. Record flags.

==== ============== =========================================================
Bit  Name           Meaning
==== ============== =========================================================
0    NOCAND         intra-only: no group bound, or the bound group had wrong
                    framing
1    IGNORED        candidates of an I picture were ignored
==== ============== =========================================================

Table 7. MB types, in tie order (the lowest wins a tie).

====== ============ =========================================================
Value  Name         Meaning
====== ============ =========================================================
0      P_16x16      inter, one partition
1      P_16x8       inter, two partitions
2      P_8x16       inter, two partitions
3      P_8x8        inter, four partitions
4      I_NxN        intra 4x4
5      I_16x16      intra 16x16
====== ============ =========================================================

The remaining beats follow Table 8. Levels are 16-bit signed values, eight a
beat, the first in bits 15:0. Blocks of a 4x4 are listed in zigzag scan
order. Luma blocks are in the standard's luma4x4BlkIdx order, chroma blocks
in raster order inside each component.

Table 8. Record body.

=========== =================================================================
Beat        Content
=========== =================================================================
1           bits 63:0 I4 modes of blocks 0 to 15 (4 bits each, blkIdx order);
            bits 79:64 MPM flags (1 when the block's mode is its most probable
            mode); bits 127:80 rem modes, 3 bits each (0 when MPM)
2           bits 79:0 total_coeff of luma blocks 0 to 15 (5 bits each, blkIdx
            order); bits 119:80 total_coeff of Cb blocks 0 to 3 then Cr 0 to 3
3           bits 111:0 MVs of partitions 0 to 3 (mvx 14 bits, mvy 14 bits)
4           bits 119:0 MVDs of partitions 0 to 3 (mvdx 15 bits, mvdy 15 bits)
5 to 6      luma DC levels in zigzag order (I_16x16 only)
7 to 38     luma blocks 0 to 15, two beats each
39          chroma DC: Cb c0 to c3 in bits 63:0, Cr c0 to c3 in bits 127:64
40 to 55    Cb blocks 0 to 3, then Cr blocks 0 to 3, two beats each
=========== =================================================================

For I_16x16 MBs the level at scan position 0 of each luma block is zero, and
the total_coeff of a luma block counts its AC levels only. Scan position 0 of
each chroma block is zero, and chroma total_coeff counts AC levels only. The
chroma DC values c0 to c3 are in raster order of the 2x2 block array.

7 Pixel stream
==============

Every MB also produces one pixel packet of 25 beats with TLAST on beat 24.
Beat 0 carries bits 35:0 of the record header (kind, stream, pic_tag, mb_x,
mb_y, instance_id, generation). Beats 1 to 16 hold luma rows 0 to 15, pixel
``x`` in bits ``8x+7:8x``. Beats 17 to 20 hold Cb rows in pairs and beats 21
to 24 Cr rows in pairs, as in the candidate stream.

The two outputs have independent backpressure. The records, and separately
the pixel packets, leave in the order in which the MBs entered.

8 Registers
===========

8.1 Map
-------

All registers are 32 bits wide. Table 9 lists the global registers, Table 10
the per-stream registers and Table 11 the per-bank scalar registers. Bank
``k`` is bank ``k mod 2`` of stream ``k / 2``. Addresses with ``paddr[1:0]``
nonzero are unmapped. Reads of unmapped addresses return zero with PSLVERR
and set ``BAD_ADDRESS``. Writes to read-only registers and unmapped
addresses are ignored with PSLVERR and set ``BAD_ADDRESS``. Write-only
registers read as zero without an error. PSTRB must be all ones on every
write. A write with any strobe low is ignored with PSLVERR and sets
``BAD_ADDRESS`` only. Bank scalars reset to zero and their fields are not
range-checked. Bits outside the fields of Table 11 are not stored and read
as zero. The performance counters saturate at 2^32 - 1.

Table 9. Global registers.

========= ============ ==== ==================================================
Offset    Name         Type Function
========= ============ ==== ==================================================
0x00000   ID           RO   0x54514D44
0x00004   VERSION      RO   0x00010000, release 1.0 (bits 31:16 major,
                            bits 15:0 minor)
0x00008   STATUS       RO   bits 7:0 picture open per stream; bit 8 engine
                            busy (any descriptor-queue entry in use)
0x0000C   ERR          W1C  sticky error flags, Table 13
0x00010   IRQ_EN       RW   enable per ERR bit
0x00014   ABORT        WO   bits 2:0 stream, bits 7:4 pic_tag; aborts a
                            picture (Section 10)
0x00020   PERF_MBS     RO   MBs decided since the last clear
0x00024   PERF_BUSY    RO   cycles stage 2 held an MB since the last clear
0x00028   PERF_LAST    RO   stage-2 cycles of the last MB
0x0002C   PERF_MAX     RO   largest stage-2 cycles of one MB since the clear
0x00030   PERF_CLEAR   WO   any write clears the four counters
========= ============ ==== ==================================================

Table 10. Stream registers, at 0x00100 + 0x20 x stream.

========= ============ ==== ==================================================
Offset    Name         Type Function
========= ============ ==== ==================================================
0x00      S_CTRL       RW   bit 0 ENABLE, sampled at the stream's picture
                            start
0x04      S_COMMIT     WO   writing bit 0 as 1 commits the shadow bank
0x08      S_STATUS     RO   bit 0 ACTIVE_BANK; bit 1 ACTIVE_VALID; bit 2
                            COMMIT_PENDING; bit 3 SHADOW_WRITABLE; bit 4
                            ENABLED (as sampled); bits 15:8 GENERATION; bit
                            16 PIC_OPEN; bits 23:20 PIC_TAG (latest started)
0x0C      S_ERR        W1C  bit 0 WRITE_REJECT, bit 1 MB_DROPPED, bit 2
                            COMMIT_IGNORED
========= ============ ==== ==================================================

Table 11. Bank scalar registers, at 0x01000 + 0x40 x bank.

====== ============ =========================================================
Offset Name         Fields
====== ============ =========================================================
0x00   PIC_SIZE     bits 8:0 width in MBs (4 to 256); bits 23:16 height in
                    MBs (1 to 144)
0x04   PIC_CTRL     bit 0 pic_type (0 I, 1 P); bit 1 policy (0 full, 1
                    pruned); bits 13:8 picture QP; bits 20:16 Cb QP offset
                    (signed, -12 to 12); bits 28:24 Cr QP offset (signed)
0x08   ROUND        bits 7:0 intra rounding R; bits 15:8 inter rounding R
0x0C   MODEBITS0    bits 7:0 I4 MPM; 15:8 I4 rem; 23:16 mb I_NxN; 31:24 mb
                    I_16x16 (quarter bits)
0x10   MODEBITS1    chroma mode DC, H, V, plane in bytes 0 to 3
0x14   MODEBITS2    mb P_16x16, P_16x8, P_8x16, P_8x8 in bytes 0 to 3
0x18   THR0         bits 15:0 T_MAD; bits 31:16 T_MADH (unsigned, pruned
                    policy only)
0x1C   THR1         bits 15:0 T_MADV; bits 31:16 T_CLOSE (unsigned)
0x20   THR2         bit 0 early termination enable; bit 1 neighbor-mode exit
                    enable
====== ============ =========================================================

The table RAM of bank ``k`` occupies 512 words at 0x10000 + 0x800 x k. Its
layout is in Table 12.

8.2 Table RAM layout
--------------------

Table 12 fixes every table. Word offsets are inside the bank's 512 words.
Where a word holds several entries, entry ``i`` of a group sits in the word
``base + i / n`` at bit ``(i mod n) x width``, with ``n`` entries a word.

Table 12. Table RAM layout.

========== ====== ====== ========= =========================================
Word       Words  Width  Per word  Table and index
========== ====== ====== ========= =========================================
0x000      288    16     2         forward multiplier MF, index
                                   (list x 6 + QP mod 6) x 16 + position
0x120      24     8      4         scaling list weight, index list x 16 +
                                   position
0x138      6      8      4         dequantizer base v, word 0x138 + QP mod
                                   6, byte = position class
0x140      13     8      4         chroma QP map, index qPI 0 to 51
0x150      26     16     2         lambda, index QP 0 to 51
0x170      85     8      4         token bits, index (cat x 4 + ctx) x 17 +
                                   total_coeff
0x1C8      20     8      4         level bits, index cat x 16 + magnitude
0x1DC      20     8      4         last-position bits, index cat x 16 +
                                   last scan position
========== ====== ====== ========= =========================================

Positions are raster positions ``4 y + x`` of a 4x4 block. Lists 0 to 2 are
intra Y, Cb and Cr, lists 3 to 5 inter Y, Cb and Cr. Position class 0 is
``x`` and ``y`` both even, class 1 both odd, class 2 the rest. Rate entries
are in quarter bits. The algorithm chapter gives how each table is used.
Words outside these ranges are free for firmware and never read by the
engine.

9 Configuration banks and generations
=====================================

9.1 Commit
----------

Each stream has two banks. One is active, and the other is the shadow that
firmware writes. After reset no bank is committed, ``ACTIVE_VALID`` is 0,
``ACTIVE_BANK`` reads 1 and the shadow is bank 0 of the stream.

Firmware writes the shadow and then writes ``S_COMMIT``. The commit stays
pending until the stream's next picture start, which is the acceptance of its
descriptor at (0,0). There the shadow becomes the active bank,
``ACTIVE_VALID`` becomes 1, the old active bank becomes the shadow and the
stream's ``GENERATION`` increments (modulo 256). The same picture start
samples ``ENABLE``. Every MB of the picture uses the active bank and the
enable as sampled at its start.

Each MB carries its bank and generation. A commit changes nothing for MBs
already accepted, so the pipeline never drains.

9.2 Rejected writes
-------------------

A write to a bank's scalar registers or table RAM is rejected with PSLVERR,
and ``WRITE_REJECT`` of the stream is set, when the bank is active with
``ACTIVE_VALID`` 1, when a commit of the stream is pending, or when an MB in
flight still uses the bank. ``SHADOW_WRITABLE`` is 1 exactly when a write to
the shadow would be accepted. Reads are never rejected.

A write to ``S_COMMIT`` while a commit of the stream is already pending is
ignored and sets ``COMMIT_IGNORED``, without PSLVERR. Writing ``S_COMMIT``
with bit 0 clear does nothing. A bank write is accepted or rejected in the
first cycle of its access phase. The register file acts on every write one
cycle after the clock edge that completes its transfer, and Table 14 orders
the writes against a picture start of their stream.

9.3 Streams without a bank
--------------------------

MBs of a stream with ``ACTIVE_VALID`` 0, or whose sampled ``ENABLE`` is 0,
are consumed at one beat a cycle, dropped and flagged with ``MB_DROPPED``.
Their candidate groups are consumed and discarded. They produce no output. A
pending commit is taken at every picture start, including one whose MBs are
dropped because ``ENABLE`` is 0.

10 Abort
========

Writing ``ABORT`` names a stream and a picture tag. A picture is open from the
acceptance of its (0,0) descriptor until its last MB has left both outputs, or
until it is aborted, whether or not any MB of it is in the stages. The last MB
has left one cycle after the clock edge that transfers the later of the TLAST
beats of its record and its pixel packet, and the picture closes then. A
picture whose MBs are dropped because its stream is disabled or has no
committed bank is never open, so ``STATUS`` and ``PIC_OPEN`` never show it. An
abort that names no open picture is ignored and sets ``ABORT_IGNORED``.

An accepted abort drops the picture's MBs in stage 1 and stops the stage-2 MB
at its next job boundary. A stage-3 MB none of whose packets has started is
dropped. An MB with either packet started completes both. Both outputs then
carry one abort marker, a single beat with TLAST whose header (Table 5, bits
35:0) has ``kind`` 1, the stream, the picture tag, the instance ID, zero
position and the generation in force when the abort was accepted. Bits 127:36
of a marker are zero. Source MBs and candidate groups of the aborted picture
that still arrive are accepted and discarded, and count as neither dropped nor
malformed. A descriptor other than (0,0) is discarded so when it is accepted
at a later clock edge than the one that completes the ABORT write. One
accepted at that edge or earlier is taken as usual, and sets ``SRC_MALFORMED``
if it is misplaced. The markers of several aborts leave in the order in which
the aborts are accepted.

A packet has started once its first beat has raised TVALID. The abort is
accepted one cycle after the clock edge that completes the ``ABORT`` write,
because the register file acts on every write one cycle after its transfer. A
packet whose TVALID is high within the two cycles that follow the completing
edge, or earlier, has started. The marker leaves on both outputs after the MB
in stage 3 has finished or been dropped, and before any later MB, so it
follows every sent MB of its picture and precedes every MB accepted after the
abort. It can pass an MB of another picture that is still waiting in stage 2.
In stage 2 the aborted MB starts no new I16 mode, I4 block or inter candidate,
lets the jobs in flight finish, and leaves without a neighbor write-back or a
handoff. An ABORT write that completes no later than the cycle in which a
(0,0) descriptor of its stream is accepted is taken before that picture start:
it cannot name the new picture, and its marker carries the generation from
before the start. An abort accepted in the cycle the picture's last MB leaves
gives the complete picture and a marker, so an ABORT write that completes no
later than the edge that transfers the later of that MB's two TLAST beats
gives a marker, and one that completes later is ignored. An aborted MB is not
counted in the PERF registers.

A malformed source packet (Section 4) raises the same abort internally for the
picture that is entering, or for the packet's own picture when it is still
open, and never sets ``ABORT_IGNORED``. A packet of the wrong length raises it
when its MB leaves stage 1, after the MB's candidate group has been taken. The
abort is accepted three cycles after the clock edge that transfers the
packet's last beat, or four cycles after the edge that transfers the last beat
of the MB's candidate group (or of the header that shows it has none, Section
5), whichever is later. It is a cycle later when stage 1 releases or drops a
stage-2 MB in that cycle, and it waits while another internal abort waits. A
misplaced descriptor raises it two cycles after the descriptor is accepted,
and the abort is accepted then unless an ABORT write is accepted in the same
cycle. A picture that has entered completely is therefore aborted by a stray
MB of its own only if the picture is still open two cycles after the stray
descriptor is accepted. A picture is entering from the acceptance of its (0,0)
descriptor until the descriptor of its last MB is accepted or the picture is
aborted. While a picture is entering, a misplaced descriptor aborts that
picture, whichever stream and picture it names, and its own picture is not
aborted even when it is still open in stages 2 and 3. When no picture is
entering, it aborts its own picture if that picture is open. A misplaced
descriptor of a stream that is disabled or has no committed bank is both
dropped and misplaced: it sets ``MB_DROPPED`` and ``SRC_MALFORMED`` and raises
the abort as above. A (0,0) descriptor that arrives while another picture is
still entering aborts that picture and then starts its own. Its abort is
accepted in the cycle of that picture start, so the markers of the cut picture
carry the generation from before the start, whether or not the start takes a
commit. An internal abort that meets an ABORT write accepted in the same cycle
is accepted one cycle later, and keeps the generation of the cycle in which it
was raised.

11 Errors
=========

Table 13 lists the sticky flags of ``ERR``. Each is set by the event named
and cleared by writing 1. ``irq`` is high while any flag enabled in
``IRQ_EN`` is set.

Table 13. Error flags.

==== ================= ======================================================
Bit  Name              Event
==== ================= ======================================================
0    CAND_IGNORED      candidates in an I picture were ignored
1    CAND_MISSING      an MB was decided intra-only with no group bound (a
                       bound group with wrong framing sets ``CAND_FRAMING``
                       only)
2    CAND_FRAMING      a bound group had wrong framing
3    SRC_MALFORMED     a source packet was malformed
4    MB_DROPPED        an MB of a disabled or uncommitted stream was dropped
5    ABORT_IGNORED     an abort named no open picture
6    WRITE_REJECT      a bank write was rejected (any stream)
7    BAD_ADDRESS       access to an unmapped address, a read-only register,
                       or a write with a strobe low
8    COMMIT_IGNORED    a commit arrived while one was pending (any stream)
==== ================= ======================================================

``CAND_MISSING`` is set only by an MB that is decided intra-only because no
group was bound to it, when the MB leaves stage 1 for stage 2. An MB that is
dropped in stage 1 never sets it, whatever the candidate input holds. Such
MBs are misplaced or malformed MBs, MBs outside their picture, MBs of an
aborted picture and MBs of a disabled or uncommitted stream. An MB of an
aborted picture has set it only when it left stage 1 before the abort was
accepted.

12 Concurrent requests
======================

Table 14 gives the outcome wherever two requests meet on one address or
resource in the same cycle, and where a write meets a picture start of its
stream in neighboring cycles.

Table 14. Outcomes of concurrent requests.

============================================ ================================
Case                                         Outcome
============================================ ================================
``S_COMMIT`` or ``S_CTRL`` write completes   the picture start sees the
in a cycle before the stream's (0,0)         commit or the new ENABLE
descriptor is accepted
``S_COMMIT`` write completes in the cycle    the picture start does not see
the stream's (0,0) descriptor is accepted    the commit; it takes effect at
                                             the next picture start
Bank write completes in the cycle a          the pending commit already
picture start takes its commit               rejects the write
Bank write while the bank is referenced by   rejected, whatever the MB's
an MB in flight                              stage
``S_CTRL`` write completes in the cycle the  the picture samples the old
stream's (0,0) descriptor is accepted        ENABLE
Bank write whose access phase begins in the  decided before the start, so
cycle the stream's (0,0) descriptor is       rejected while the commit is
accepted                                     pending; one whose access phase
                                             begins a cycle later is decided
                                             after the start
``ABORT`` write completes in the cycle the   taken before the start: an older
stream's (0,0) descriptor is accepted        open picture gets a marker with
                                             the generation from before the
                                             start; the tag of the new
                                             picture is ignored with
                                             ``ABORT_IGNORED`` and the picture
                                             is coded in full
APB access to the table RAM while stage 1    APB goes first; the fetch
fetches an MB's working set                  waits; PREADY rises as for an
                                             idle engine
ERR write-one-to-clear in the cycle a flag   the flag stays set
is set again
``PERF_CLEAR`` in the cycle an MB finishes   the counters read zero after
stage 2                                      the clear; that MB is lost
                                             from them
Two ABORT writes back to back                handled in order
============================================ ================================

Register accesses other than the table RAM complete with two wait states
(PREADY in the third cycle of the access phase). Table RAM writes complete
with two wait states and table RAM reads with three. An access whose access
phase overlapped a reset only has to complete.
