.. ============================================================================
.. cabac_microarchitecture.rst : units and internal interfaces of the coder
.. ============================================================================

================================
Tambaqui CABAC Microarchitecture
================================

1 Design
========

The coder has six units on one clock. Records enter ``tq_cabac_in``, which
writes them into a four-slot record buffer and forms per-block summaries.
``tq_cabac_se`` takes the oldest complete MB, asks ``tq_cabac_nbr`` for its
neighbor context, and walks its syntax elements, one bin a cycle, into
``tq_cabac_ae``. The arithmetic coder sends bytes to ``tq_cabac_nal``, which
packs NAL units onto the output. ``tq_cabac_regs`` holds the registers and
the slice queues. Shared widths and encodings are in
``rtl/include/tq_cabac_defs.vh`` and the standard's constant tables in
``rtl/include/tq_cabac_tables.vh``. The RAM and reset wrappers
(``tq_ram_sp``, ``tq_rst_sync``) are those of Tambaqui-MD.

Table 1 lists the units. Module names carry the prefix ``tq_cabac_`` and
every signal leaving a unit carries the unit's prefix (``in_``, ``nbr_``,
``se_``, ``ae_``, ``nal_``, ``regs_``).

Table 1. Units.

============== ================= =============================================
Unit           Module            Function
============== ================= =============================================
Register file  tq_cabac_regs     APB4 slave, staging registers, slice queues
                                 (header bits in a 256 x 128 RAM, parameters
                                 in flops), binding, flags, counters
Record input   tq_cabac_in       input register, framing and order checks,
                                 picture and slice tracking, record buffer
                                 (256 x 128 RAM), summaries, lookahead, cuts
Neighbors      tq_cabac_nbr      top store (256 x 64 RAM), left context,
                                 availability, skip decision, ctxIdxInc
                                 inputs of edge neighbors
Sequencer      tq_cabac_se       syntax elements, binarization, context
                                 selection, bin tokens
Arithmetic     tq_cabac_ae       context states, initialization, range and
coder                            low update, carry resolution, flush
NAL packer     tq_cabac_nal      start code, header bits, alignment, bytes,
                                 zero words, emulation prevention, output
Top            tq_cabac          ports, reset synchronizer, wiring
============== ================= =============================================

Submodules of a unit carry the unit's name as their prefix (for example
``tq_cabac_ae_init``).

2 Record input to sequencer and neighbors
=========================================

``tq_cabac_in`` presents the MB of the oldest occupied slot (the head slot)
on the ``in_mb_*`` outputs of Table 2, all from flops, while ``in_mb_valid``
is high. ``in_mb_valid`` rises once the slot is complete and its
``in_mb_eos`` is known, or once the slot is marked cut. ``in_mb_cut`` can
rise later while the slot is presented, and then stays high until the slot
is released. The sequencer releases the head slot with a one-cycle
``se_mb_done``, after its last read of the slot has returned and it holds
every field it still needs. The next slot is presented no earlier than the
cycle after ``se_mb_done``.

Table 2. Head-slot outputs of ``tq_cabac_in``.

==================== ====== ====================================================
Signal               Width  Meaning
==================== ====== ====================================================
in_mb_valid          1      the head slot is ready
in_mb_slot           2      its slot number, for ``se_rd_slot``
in_mb_cut            1      its picture is cut; it is not coded
in_mb_stream         3      stream
in_mb_tag            4      picture tag
in_mb_x, in_mb_y     8, 8   position
in_mb_type           3      record ``mb_type``
in_mb_qp             6      record ``qp``
in_mb_cbp            6      coded block pattern, luma set to 15 for I_16x16 when
                            any luma bit is set
in_mb_chroma_mode    2      intra chroma mode
in_mb_i16_mode       2      I_16x16 prediction mode
in_mb_mpm            16     MPM flags of blocks 0 to 15
in_mb_rem            48     rem modes, 3 bits each
in_mb_mv             112    beat 3, bits 111:0
in_mb_mvd            120    beat 4, bits 119:0
in_mb_slice_first    1      the MB starts a slice (it has an entry)
in_mb_pic_first      1      the MB is the picture's first
in_mb_pic_last       1      the MB is the picture's last
in_mb_eos            1      ``end_of_slice_flag`` of the MB
in_mb_entry          5      entry of its slice, {stream, queue slot}
in_mb_hdr_bits       11     header bits of its slice
in_mb_slice_type     1      0 I, 1 P
in_mb_slice_qp       6      SliceQPY
in_mb_init_idc       2      ``cabac_init_idc``
in_mb_width          9      picture width in MBs
in_mb_height         8      picture height in MBs
in_mb_first_x/_y     8, 8   first MB of its slice
in_mb_sig            432    significance mask of block b in bits 16b+15:16b,
                            bit k for zigzag position k
in_mb_lastpos        108    last nonzero position of block b in bits 4b+3:4b
in_mb_cbf            27     ``coded_block_flag`` of block b as coded: nonzero
                            and covered by the coded block pattern and the MB
                            type
==================== ====== ====================================================

Blocks are numbered as in ``tq_cabac_defs.vh``: 0 luma DC, 1 to 16 luma
``luma4x4BlkIdx`` 0 to 15, 17 Cb DC, 18 Cr DC, 19 to 22 Cb AC, 23 to 26 Cr
AC. For AC blocks bit 0 of the mask is zero.

A cut slot that starts a slice still carries ``in_mb_slice_first`` and its
entry, so that the entry is released. When a picture is cut and none of its
MBs is in the buffer, ``tq_cabac_in`` takes a free slot for a cut slot that
carries only stream and tag, so that every cut reaches the sequencer.

The record buffer is one ``tq_ram_sp`` of 256 x 128, word ``64 x slot +
beat``. The sequencer reads it through ``se_rd_valid``, ``se_rd_slot`` and
``se_rd_beat``, and the word is on ``in_rd_data`` in the next cycle. A read
takes the RAM in the cycle it is asked for, and ingest waits that cycle.

3 Binding, closing and aborts
=============================

``tq_cabac_in`` asks for a slice entry by holding ``in_bind_valid`` with the
stream, tag, position and ``in_bind_first`` (first slice of a picture) until
``regs_bind_done``. The answer is one of ``TQC_BIND_*`` on
``regs_bind_result``, with the entry and its parameters (``regs_bind_entry``,
``regs_bind_hdr_bits``, ``regs_bind_slice_type``, ``regs_bind_qp``,
``regs_bind_init_idc``, ``regs_bind_width``, ``regs_bind_height``,
``regs_bind_last``) valid with ``regs_bind_done``. An answer of OK moves the
entry from queued to taken. While the queue is empty the register file holds
the request, shows ``WAIT`` and answers when a push arrives or with ABORTED
when an APB abort names the picture.

``in_close_valid`` with stream and tag closes a picture (interface Section
5.3). The register file discards that tag's entries at the head of the queue
and records the closed tag. ``regs_abort_valid`` with stream and tag carries
an APB abort to ``tq_cabac_in``, one cycle after the write completes, in the
same cycle as the register file's own discard. ``in_err`` carries one-cycle
pulses for the flags that the record input raises (``PIC_DROPPED``,
``PIC_CUT``, ``FRAMING``, ``ORDER``, ``RECORD``, ``LAST_MISMATCH``), bit
positions as in ``ERR``. ``in_open_valid``, ``in_open_stream`` and
``in_open_tag`` give the open picture for ``STATUS``, and ``in_busy`` that a
picture is in the buffer or being coded.

A taken entry is released by the packer with ``nal_rel_valid`` and
``nal_rel_entry``, once it has read the header bits or has met the entry in a
cut.

4 Sequencer and neighbors
=========================

The sequencer raises ``se_mb_start`` for one cycle when it starts coding the
head slot (never for a cut slot). ``tq_cabac_nbr`` reads the head-slot
outputs in that cycle and raises ``nbr_ctx_valid`` for one cycle at most four
cycles later. The outputs of Table 3 are valid from then until the next
``se_mb_start``. The neighbor unit then updates its left context and writes
the MB's top entry. It reads the top entry of an MB into a per-slot register
when ``in_top_rd_valid`` names the slot (``in_top_rd_slot``) and column
(``in_top_rd_column``), which ``tq_cabac_in`` raises for one cycle when it
takes beat 0 of a record. Besides the outputs of Table 3, the neighbor unit
reads ``in_mb_slot``, ``in_mb_x``, ``in_mb_y``, ``in_mb_type``, ``in_mb_cbp``,
``in_mb_chroma_mode``, ``in_mb_mv``, ``in_mb_mvd``, ``in_mb_cbf``,
``in_mb_slice_first``, ``in_mb_slice_type``, ``in_mb_first_x`` and
``in_mb_first_y``. Availability needs no picture width, because the raster
order of two MBs follows from their rows and columns.

Table 3. Neighbor outputs.

================== ====== ======================================================
Signal             Width  Meaning
================== ====== ======================================================
nbr_skip           1      the MB is coded as P_Skip
nbr_skip_ctx       2      ctxIdxInc of ``mb_skip_flag``
nbr_mbtype_ctx     2      ctxIdxInc of bin 0 of ``mb_type`` in an I slice
nbr_chroma_ctx     2      ctxIdxInc of bin 0 of ``intra_chroma_pred_mode``
nbr_cbp_a          2      condTermFlagA of luma ``coded_block_pattern`` bins of
                          8x8 blocks 0 and 2
nbr_cbp_b          2      condTermFlagB of the bins of 8x8 blocks 0 and 1
nbr_cbpc_a         2      condTermFlagA of chroma bins 0 and 1
nbr_cbpc_b         2      condTermFlagB of chroma bins 0 and 1
nbr_cbf_a          11     condTermFlagA of ``coded_block_flag`` of the left-edge
                          blocks (``TQC_NCBF_*``), unavailable and intra rules
                          applied for the current MB
nbr_cbf_b          11     the same for the top-edge blocks
nbr_mvd_a          24     absMvdComp of the left neighbor's right column, rows
                          0 to 7 and 8 to 15, x and y, 6 bits saturated
nbr_mvd_b          24     absMvdComp of the top neighbor's bottom row, columns
                          0 to 7 and 8 to 15
nbr_qpd_prev       1      the previous MB of the slice exists, is not P_Skip,
                          and is I_16x16 or has a nonzero coded block pattern
================== ====== ======================================================

The sequencer keeps the previous MB's ``mb_qp_delta`` and the QP carried, so
bin 0 of ``mb_qp_delta`` has ctxIdxInc 1 when ``nbr_qpd_prev`` is set and the
previous delta was nonzero.

5 Tokens
========

The sequencer sends tokens to the arithmetic coder, and the arithmetic coder
sends tokens to the packer, each on a valid and ready handshake
(``se_tok_valid`` and ``ae_se_ready``, ``ae_tok_valid`` and ``nal_ae_ready``)
with a kind and a payload of ``TQC_TOK_W`` bits whose fields are in
``tq_cabac_defs.vh``.

Table 4. Tokens.

======== ============== ======================================================
Kind     Path           Payload and meaning
======== ============== ======================================================
BIN      se to ae       bin, mode (regular, bypass, terminate), ctxIdx of the
                        standard, and a mark on the terminate bin 1 that ends a
                        picture
SLICE    se to ae to    stream, tag, entry, header bits, slice type,
         nal            ``cabac_init_idc``, SliceQPY, width, height, first
                        slice of the picture; sent before the slice's first bin
CUT      se to ae to    stream, tag, close (end the picture with discard),
         nal            release (free the entry), entry
DATA     ae to nal      one to four bytes, first in bits 10:3
END      ae to nal      the slice's data is complete (flush done, stop bit and
                        alignment included); bins of the slice, and whether the
                        slice ends the picture
======== ============== ======================================================

Every bin belongs to a slice whose SLICE went ahead of it, so after a reset
the first token with a bin always follows a SLICE, because a slot is coded
only in an open picture and a picture opens with its first slice. The
sequencer sends a CUT for every cut slot that is the first of its picture
to reach it (close set) or that starts a slice (release set), and no bin of a
cut slot. The arithmetic coder drops its state on CUT and passes it on.

The arithmetic coder initializes its context states on SLICE, at least eight
a cycle, and forwards SLICE at once so that the packer sends the start code
and header meanwhile. It sends one byte a cycle in DATA tokens, and up to
four when a held run of 0xFF bytes is released, by a carry or by a byte other
than 0xFF.

6 Header reads
==============

The packer reads an entry's header bits from the queue RAM with
``nal_hdr_rd_valid`` and ``nal_hdr_rd_addr`` (``8 x entry + line``). The
128-bit line is on ``regs_hdr_rdata`` in the next cycle, bit 127 of line 0
being header bit 0. The read always goes first on the RAM.

``nal_pic_valid`` pulses when the last beat of a picture transfers, with
``nal_pic_stream``, ``nal_pic_tag``, ``nal_pic_discard``, ``nal_pic_bins``,
``nal_pic_bytes`` and ``nal_pic_zero_words`` for ``LAST_PIC`` and its
neighbors. ``nal_busy`` is high while a NAL unit is open or a token waits in
the packer.

7 Register file
===============

``tq_cabac_regs`` samples each APB request into flops in its setup cycle and
again in its first access cycle, decodes it in the next cycle and raises
PREADY in the third access cycle. Register writes take effect in the cycle
after the transfer completes, and an ``ERR`` bit that is set in that cycle
stays set. ``irq`` and ``STATUS`` are registered copies of the flags and the
unit inputs, one cycle behind them.

A ``PUSH`` checks the slice parameters and its queue level when it is
decoded. A push rejected there completes like any register access. Otherwise
``tq_cabac_regs_queue`` copies the staging words to the free entry, one
128-bit line a cycle, line ``l`` holding ``HDR4l`` to ``HDR4l+3`` with
``HDR4l`` in bits 127:96. A header read of the packer takes the RAM first and
holds the copy for that cycle. PREADY follows the last line, so a push takes
10 wait states plus one for each header read during the copy. The packer
never reads in two consecutive cycles, so a push finishes within 18 wait
states. The closed-tag check and the append take place in the PREADY cycle,
and binding sees the new entry from the next cycle.

Each of the 32 entries has a state (free, queued, taken) in flops beside its
slice parameters. Each stream keeps an ordered list of up to four queued entry
numbers with a count. A push takes the lowest free entry of its stream, so an
entry freed behind a taken one is used again at once. Binding takes the head
of the list (queued to taken), a discard removes matching entries from the
head (queued to free), and a release of the packer frees a taken entry.
``Q_LEVEL`` counts the entries that are not free. A push is placed behind the
entries held before the pops of its cycle shift the list, so that its place
does not wait for the pop count. The entries that an APB abort matches are
found in the cycle before the abort is taken, a push of that cycle included.

A bind request is evaluated in one cycle from the head entry of its stream and
answered from flops in the next, and a request is not evaluated in the cycle
of its own answer. A request waits a cycle when its stream is being discarded
in that cycle. An APB abort answers ``ABORTED`` to a request for its picture
that is evaluated in the cycle its write completes or in the cycle it is
taken, so an entry of an aborted picture is never taken. A close of the record
input and an APB abort can meet on one stream. Entries carrying either tag
are then discarded, and the abort's tag becomes the closed tag. A closed tag
is cleared when a picture of another tag takes its first entry on the stream.

8 NAL packer
============

``tq_cabac_nal`` is a four-stage pipeline behind a spill buffer. A two-entry
token FIFO, whose ready comes from a flop, feeds the generator, which forms
one group of up to four raw bytes a cycle and classes each byte as zero or
0x03 and below. The escape stage finds the points where emulation prevention
bytes go in from the byte classes, registers them with the group and counts
the picture's bytes a cycle later. The bytes, up to seven a group, are placed
on their way into a 16-byte buffer, which collects the bytes of one NAL unit.
Groups are written in place at a one-hot write pointer and beats are read at a
word pointer, and both pointers return to zero after the last beat of a NAL
unit. All stages move together while the buffer holds nine bytes or fewer and
no NAL end waits in it, so a group of seven always fits and the decision comes
from a flop. A full beat leaves only while a fifth byte waits, so the last
beat of a NAL unit always carries at least one byte and is the only one with a
partial ``m_nal_tkeep``, and its unused bytes are zero. DATA tokens of four
bytes pass at one a cycle, and stalls come only from inserted bytes.

A beat goes to the output register, or to a skid register behind it when the
output stalls, and the buffer loads no beat while the skid register is full.
``m_nal_tready`` therefore reaches only these two registers.

Table 5 lists the generator states.

Table 5. Packer generator states.

========= =====================================================================
State     Work
========= =====================================================================
G_IDLE    takes a token: DATA bytes, the start code of a SLICE (and the read of
          header line 0), a CUT, or an END
G_HWAIT   one cycle for the first header line
G_HDR     one header word a cycle, the last word filled with
          ``cabac_alignment_one_bit``; the entry is released with that word
G_ZWAIT   waits until the group register is empty, so every byte before the
          zero words is being counted
G_ZCALC   3 x bins minus 32 x bytes + 288 x MBs
G_ZDIFF   loads the difference and whether it is positive
G_ZLOOP   one ``cabac_zero_word`` a cycle while the difference is positive,
          subtracting 96 for each, then the end of the NAL unit with ``eop``
G_DRAIN   holds the counts until the picture's last group is in the buffer
========= =====================================================================

The first word of each header line is taken straight from
``regs_hdr_rdata``, the line is kept in a register, and the next line is
requested at the same time. Reads therefore come at least four cycles apart within a header, and
at least two cycles apart at its start. The picture's MB count is the width
times the height of its first SLICE token. Its bin count adds the bins of
each END. A closing CUT ends an open NAL unit with an empty group marked
``eop`` and ``discard``, or sends a lone start code with those marks when no
NAL unit is open. The generator leaves G_DRAIN when the picture's last group
enters the buffer, and the counts are staged in the next cycle. They are
copied to the report in the cycle after the picture's last beat is loaded and
reported one cycle after that beat transfers. A picture's last beat stays in
the buffer while the report of the previous picture is pending, so that two
reports never overlap.

Three times the bins is counted beside the bins from a product formed as each
END token enters the FIFO, and the MB terms are taken from it ahead, so the
byte count enters one subtract and one compare. The difference of the
bin-count limit is kept in two parts, a high part in units of 2048 and a
12-bit low part, so that each zero word subtracts from 12 bits. The high part
steps down at most once every 20 words and takes a value decremented in two
halves behind it. The byte count likewise carries from its low 8 bits into a
high part that is incremented ahead of need.

Tokens of the arithmetic coder enter through ``tq_cabac_nal_spill``, which
holds two head registers and a 256 x 52 ``tq_ram_sp``. Its ready is a flop
that is low only while the RAM is full. A token goes straight to the head
registers while the RAM is empty and no RAM read is returning, and into the
RAM otherwise, so the order is kept. A RAM write takes the port first, a read
goes in a cycle without a write, and a read is asked only when its word will
find a free head register. An empty buffer passes one token a cycle with one
cycle of latency. The buffer lets the coder run on while the generator sends
the zero words of a picture, one a cycle, which would otherwise stall the
first MB of the next picture for about as many cycles as there are words.

9 Record input
==============

``tq_cabac_in`` takes the record stream through a two-beat buffer whose
``s_rec_tready`` is a flop, high while fewer than two beats are held, so
the port takes one beat a cycle while ingest keeps up. A record streams into
a free slot as it arrives and is decided once its beat 55 has come with
TLAST, as the interface specifies. Beat 0 is kept in a register and is not
written to the RAM. Beats 1 to 55 go to word ``64 x slot + beat`` in every
cycle without a sequencer read. The MPM flags, rem modes, MVs and MVDs of
beats 1, 3 and 4 are copied to slot registers, and each level beat updates
the block summaries of its slot. The summary of a beat takes the OR of each
16-bit level, gated by the coded block pattern, with scan position 0 masked
for I_16x16 luma and chroma AC blocks, and the top set bit of the eight. The
OR of each level and the beat's slot, number, type and pattern are registered
first, and the summary is written a cycle after the beat, still at least two
cycles before the record's slot is allocated.

Table 6 lists the states of the record steps.

Table 6. Record steps.

========== ====================================================================
State      Work
========== ====================================================================
ST_HEAD    applies a pending APB cut, takes markers and bad beats 0, and starts
           a record once its slot is free; sets ``end_of_slice_flag`` of the
           previous MB and raises ``in_top_rd_valid``
ST_TAKE    beats 1 to 55 into the slot, framing checked on every beat
ST_DECIDE  the order checks of the interface (Section 4.2), one cut a cycle
ST_BIND    holds ``in_bind_valid`` until ``regs_bind_done``
ST_COMMIT  allocates the slot, complete, live or cut
ST_RESYNC  drops beats up to TLAST
========== ====================================================================

A record takes HEAD, 55 TAKE cycles, DECIDE and COMMIT when no slice starts,
58 cycles in all, plus one cycle for each sequencer read that meets a beat.
A slice start adds the bind wait and one cycle. Slots are allocated in ring
order and released from the head. The head-slot outputs are loaded every
cycle from the slot after the release, so the next slot is presented in the
cycle after ``se_mb_done`` when it is ready.

A record of another picture than the open one streams into the second free
slot and leaves the first one for the open picture's cut, because that
picture is cut before the record is taken and its cut must reach the
sequencer first. When the open picture still has MBs in the buffer, their
slots are marked and the reserved slot is filled with a second cut slot of
the same picture, which the sequencer ignores. An APB abort sets the stream's
abort record and closed tag at once. Its cut of the open picture waits for the
next HEAD, DECIDE or BIND cycle, so that a slot holding a record in flight is
never taken by a cut slot. In the cycle of the abort every step waits except
the bind answer. A closed tag set by the record steps is written a cycle
late, under the writes of that cycle, and the closed check looks through it
until then.

A cut marks every occupied slot of the open picture that is not released in
the same cycle, so that a slot leaving the buffer never takes the mark with
it. ``in_mb_cut`` is loaded from the new mark, but the sequencer may already
have decided to release the presented slot and then never sees it. When no
slot other than the presented one is marked and no slot of the picture is
about to be allocated, a cut-only slot is therefore taken as soon as a slot
is free, and the record steps wait for it.

10 Neighbor context
===================

``tq_cabac_nbr`` keeps one 45-bit entry per MB column in the top store (a
``tq_ram_sp`` of 256 words, mapped to the 256 x 64 macro) and the same entry
for the previous MB in flops. Table 7 gives the entry.

Table 7. Neighbor entry.

====== ========= ===============================================================
Bits   Field     Meaning
====== ========= ===============================================================
1:0    kind      0 P_Skip, 1 inter, 2 I_NxN, 3 I_16x16
2      cmode     intra with ``intra_chroma_pred_mode`` not zero
8:3    cbp       coded block pattern as coded (zero for P_Skip)
19:9   cbf       ``coded_block_flag`` of the edge blocks, ``TQC_NCBF_*`` order
43:20  amvd      absMvdComp of the edge halves, zero for intra and P_Skip
44     zmv       the edge 4x4 block used by the skip predictor is inter with MV
                 (0, 0)
====== ========= ===============================================================

The top entry holds the bottom row of the MB (bottom-left block for ``zmv``)
and the left context its right column (top-right block for ``zmv``). In the
cycle of ``se_mb_start`` the unit takes the slot's top entry, the left
context, both availabilities and the MB's own fields into stage 1. Stage 2
decides the skip, registers every output of Table 3 with ``nbr_ctx_valid``
two cycles after the start, and loads the left context and the write of the
top entry, which the RAM takes in the next cycle. The read of an ingest
waits one cycle when it meets that write. The MB above a record is at least
four MBs older, so its slot was released and its entry written before the
record can take a slot and read the column.

Every output is masked by availability: A needs a column above 0 and (row,
column - 1) not before the slice's first MB in raster order, and B a row above
0 and (row - 1, column) likewise. An unavailable neighbor gives the
``coded_block_flag`` term of an intra MB as 1 and every other term as 0,
which also keeps the store's entries of older pictures and slices out of the
context.

11 Syntax sequencer
===================

The sequencer is a slot controller (``tq_cabac_se``) with two bin engines:
``tq_cabac_se_mb`` for the MB-level elements and ``end_of_slice_flag``, and
``tq_cabac_se_res`` for the residual blocks. The engine that holds the
current element writes one bin a cycle into a four-entry token queue, whose
head entry drives ``se_tok_*`` from flops. An engine fires only while the
last queue entry is free, so backpressure from the arithmetic coder stops
both engines without loss. SLICE and CUT tokens go through the same queue,
which keeps them in order with the bins. Bypass bins carry ctxIdx 0.

Table 8 gives the states of the slot controller.

Table 8. Slot controller states.

======== ======================================================================
State    Work
======== ======================================================================
S_IDLE   waits for ``in_mb_valid``; a cut slot queues its CUT (if any) and
         goes to S_DONE; a slot to code queues SLICE when it starts a slice,
         raises ``se_mb_start`` and starts the record reads
S_WAIT   waits for ``nbr_ctx_valid``, which starts the MB engine
S_CODE   bins of the MB until ``end_of_slice_flag`` is generated
S_ABORT  ``in_mb_cut`` rose in S_WAIT or S_CODE: both engines are cleared
         at once, and the CUT is queued once no read is in flight
S_DONE   ``se_mb_done`` is high; the next slot is examined one cycle later
======== ======================================================================

A CUT closes the picture when its slot is the first cut slot of that picture
to arrive, which the controller tracks by the stream and tag of the last cut
slot (any coded slot clears it), and always for a cut that stops an MB being
coded. It releases the entry when the slot starts a slice and no SLICE was
sent for it.

Between the ``end_of_slice_flag`` bin of one MB and the first bin of the
next, at most seven cycles pass when the next slot is presented the cycle
after ``se_mb_done`` and the neighbor unit answers within its four cycles.
Inside an MB, elements and blocks follow each other with no idle cycle.

The MB engine steps through the elements with a bin counter, a block counter
for the intra modes and a component counter for the MVDs. At ``se_mb_start``
it registers each MVD component's sign, zero flag and magnitude minus one,
and one cycle later its magnitude saturated to 6 bits, which gives the inner
absMvdComp terms. The component being coded is copied into its own registers
when the MB engine starts and at each step to the next component, and the
position of its top bit, which gives the Exp-Golomb suffix, is found a cycle
after the copy. The first bin's ctxIdxInc of every component is registered
while the MB waits. The mapped ``mb_qp_delta`` is registered at
``se_mb_start``.
The carried QP and the previous delta's nonzero flag are updated when the
``end_of_slice_flag`` bin is generated.

The residual engine has three parts that run decoupled:

- Reads walk the blocks whose ``in_mb_cbf`` is set, in coding order, from
  ``se_mb_start`` on. Each block's upper beat (positions 8 to 15) is read
  first and a beat whose half of the significance mask is empty is skipped,
  so an MB takes at most 52 reads. A read is asked only while fewer than
  four beats are outstanding or queued.
- Returned beats enter a four-entry beat queue. Each cycle the top remaining
  lane of the head beat is taken, so levels leave in reverse scan order, one
  a cycle. Two stages form the magnitude and sign, then the prefix length,
  the suffix flag, the Exp-Golomb value and its top bit, into an
  eight-entry level queue.
- The emitter codes ``coded_block_flag``, the map, then per level the
  prefix, suffix and sign. The next block's mask, last position, category
  and ``coded_block_flag`` context are loaded one block ahead, when the
  current block's ``coded_block_flag`` is coded, so a block change costs no
  cycle.

The emitter waits in the level prefix when the level queue is empty. With
the reads started at ``se_mb_start`` this did not happen at full speed in
the unit testbench (``tb_cabac_se_res``). A cut clears the read state, both
queues and the emitter, and the returning read of the cleared MB is dropped.

12 Arithmetic coder
===================

``tq_cabac_ae`` codes one bin a cycle in four stages behind a two-entry input
buffer, and writes its tokens into a four-entry output queue whose head
drives the ``ae_tok_*`` port. Table 9 lists the stages. Every stage
advances together while the queue had a free slot at the start of the cycle
and no run of bytes is being released, so a stall freezes the whole
pipeline and no token is lost.

Table 9. Stages of the arithmetic coder.

===== ====================== ==================================================
Stage Module                 Work
===== ====================== ==================================================
A     ``tq_cabac_ae_ctx``    reads the bin's context state, writes its next
                             state back in the same cycle, and looks up the
                             LPS range of all four quarters
B     ``tq_cabac_ae_range``  renormalized LPS ranges and shifts, range and
                             low update, bin count, flush
C     ``tq_cabac_ae_out``    packs the bits shifted out of low into bytes
D     ``tq_cabac_ae_out``    carry resolution, DATA, SLICE, CUT and END tokens
===== ====================== ==================================================

Context states are 7-bit flops for the 248 contexts that the subset codes:
ctxIdx 3 to 23, 40 to 53, 60 to 69 and 73 to 275. The others read as zero.
Because stage A writes the next state back as it passes the bin on, a bin on
the same context in the next cycle reads the updated state, and back-to-back
bins on one context need no forwarding. Stage B forms, for all four quarters
at once, the MPS range, the renormalized LPS range and shift, and low plus
``codIRange - rLPS`` shifted by that quarter's amount, and ``codIRange[7:6]``
selects among them last. Because ``codIRange`` is 256 or more, the MPS
renormalization is a compare of the low bytes, and the bin's kind is decoded
as it enters stage B. low is 10 bits wide. It adds ``codIRange - rLPS``
in one carry-save step, and the carry out of its top bit and the bits
shifted out go to stage C with the bin. The bin count steps in two 16-bit
halves, the upper one on a carry flagged a bin ahead.

On SLICE, ``tq_cabac_ae_init`` writes eight contexts a cycle from the
constant tables at the slice's SliceQPY, while SLICE moves on to the packer.
It skips groups 3 and 4 (ctxIdx 24 to 39), which have no flops, and writes
33 groups in 37 cycles. The table is read through one-hot group and column
flags, m x SliceQPY + 16 x n is reduced in carry-save adders and registered,
and the clipped state is registered before the write. ``ae_se_ready`` is
low from the cycle after a SLICE is taken until the cycle after the last
group is written, so the initialization counts in the slice start and not in
the slice's first MB. A token that follows the SLICE waits likewise. Stage B
resets range to 510 and low to zero, and drops the first bit of the slice
from the count of the item that carries it, as the standard's firstBitFlag
suppresses.

Stage D holds the newest byte that a carry can still reach and a 32-bit
count of the 0xFF bytes behind it. A carry adds one to the held byte and
turns the run into zero bytes. A byte other than 0xFF releases the held
byte and its run unchanged. A release sends the first byte and up to three
run bytes in one DATA token, and the rest four a cycle while the coder
waits.

The terminating bin of value 1 holds stage B for four cycles. It adds
``codIRange - 2`` to low and shifts out 7 bits, then sends the top two bits
of low and the stop bit, then pads to the byte boundary, and then sends END
with the bin count of the slice and the bin's picture-end mark. Stage D
releases the held byte and its run ahead of END. On CUT the bit packer and
the held byte are cleared and CUT is passed on. Any bytes of the slice not
yet released are dropped.

The latency from a bin to the DATA token that holds its last bits is four
cycles when no carry is pending. The bin-rate check of the unit testbench
(``tb_cabac_ae``, listed in ``dv/cabac/unit/units.list``) measured one bin
a cycle on 2,937 back-to-back regular bins, with the output never stalled.
