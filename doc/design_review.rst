.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

=============
Design Review
=============

1 Method
========

The architecture plan was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. They worked concrete
cases through it and reported faults they could show, each with its failing
case. A second reading of the plan against the requirements added the cases
of Table 2. The plan was fixed before the RTL was written. The covering tests
are top-level tests of ``dv/tests/regress.list`` unless named otherwise.

2 Findings
==========

Table 1 lists the findings of the first review.

Table 1. First review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - An empty candidate group has no beat for TLAST, so an MB without candidates takes the next MB's group
     - high
     - Every group starts with a header beat with a count of 0 to 4; an empty group is the header alone
     - ``zero_cand``, ``rand_inter``
   * - 2
     - Pairing groups by arrival order misaligns the streams for good after an abort, a reset in mid-group or a lagging motion estimator
     - high
     - One group per source MB in every picture type, paired by stream, tag and position; stale groups discarded, later ones left on the input
     - ``reset_mid_group``, ``abort_lag``, ``missing_group``
   * - 3
     - A commit one cycle after a picture start changes I to P one picture late and the engine waits for groups that never come
     - high
     - Groups are always sent, so bank and motion estimator cannot disagree; candidates in an I picture are ignored and flagged
     - ``commit_race_ptype``, ``cand_ignored``
   * - 4
     - An abort is marked on the record stream only; the pixel stream loses MBs silently
     - high
     - Abort markers on both outputs in the same order; pixel packets carry stream, tag and position; an MB with either packet started completes both
     - ``abort``, ``abort_stall_one``, ``tq_abort_chk``
   * - 5
     - An abort that races the same stream's next picture start can hit either picture
     - medium
     - ABORT names stream and tag; the marker carries the tag and the generation; an abort of no open picture is flagged
     - ``abort_race``
   * - 6
     - Disabling a stream inside a picture drops MBs without a marker and leaves a stale left neighbor
     - medium
     - The enable is sampled at picture start, like a commit
     - ``enable_toggle``, ``streams``
   * - 7
     - The pruned policy can issue a mode whose samples are unavailable
     - high
     - The availability mask applies to every source of candidate modes; DC stands in for an unavailable most probable mode
     - ``tq_ipred_chk`` and ``tq_cost_chk`` check every issued mode, the SATD pass included, in every test; ``pruned_edges``, ``pruned_slices`` and unit ``tb_cost_seq`` in the pruned policy
   * - 8
     - The median MV predictor treats an available intra neighbor as unavailable
     - medium
     - Only an unavailable neighbor triggers the substitution of D for C; an intra neighbor gives MV 0 with no reference
     - ``mvp_neighbors``, ``rand_inter``, ``clip_p``
   * - 9
     - The two-pass 16x16 and chroma schedule needs each prediction twice in one cycle
     - medium
     - Prediction store, double-buffered DC collectors, separate luma and chroma outputs, chroma on the second TQR
     - ``perf``, ``perf_p`` (cycles per MB, full policy)
   * - 10
     - The pruned I4 loop has no cycles to form the next block's list
     - medium
     - Candidate list formed at most 2 cycles after the decision
     - ``tq_cost_chk`` (list within 2 cycles of each commit), unit ``tb_cost_seq`` (first request of each block at most 3 cycles after the previous commit), ``perf_pruned`` (cycles per MB)
   * - 11
     - The table RAM is too small per bank and a wide word needs read-modify-write
     - medium
     - 16 kbit per bank in 32-bit words, layout fixed in the specification
     - ``regs``, unit ``tb_regs``
   * - 12
     - A pooled level and reconstruction array is oversubscribed
     - medium
     - Each pool buffer has its own arrays in flops
     - ``make synth`` (12 one-port macros, no flop array over 4,096 bits); not run in CI

Table 2 lists the cases of the second reading.

Table 2. Second reading.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 13
     - A group lost at the end of a picture leaves the head group of the next picture unmatched: stage 1 either hangs or discards a good group
     - high
     - A group of another picture is stale when its tag is its stream's latest started tag or up to seven behind; any other group stays on the input and the MB is decided intra-only
     - ``missing_group``
   * - 14
     - An abort is ignored when the source has paused and no MB of the picture is in the stages
     - medium
     - A picture is open from its (0,0) acceptance until its last MB has left both outputs, tracked outside the queue
     - ``abort_idle``
   * - 15
     - The record has no QP, slice start or picture type, so the entropy coder cannot form mb_qp_delta or reset its contexts
     - high
     - The record header carries the clipped luma QP, the slice start and the picture type
     - every bit-exact test (the scoreboard compares the whole header)

3 Later changes
===============

The pruned policy and the switch-bubble definition were reviewed in the same
way before they were merged, by a reviewer who read only the requirements,
the specification and the reference paper. Table 3 lists the findings and
the open questions that changed the specification.

Table 3. Review of the pruned policy.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 16
     - In the pruned policy with early termination an MB can leave stage 2 in about 165 cycles, while the next picture's first MB needs about 208 cycles in stage 1 to fetch its working set, so a switch could take more than 40 bubbles
     - medium
     - None in the RTL yet; measured at up to 130 bubbles and listed as a known issue
     - ``switch_pruned``, ``switch_policy`` (known failures)
   * - 17
     - The direction order 8, 1, 6, 4, 5, 0, 7, 3 was read as a line, so modes 3 and 8, whose prediction lines are 18 degrees apart, were not adjacent
     - low
     - The order is circular
     - model self-test, unit ``tb_cost_seq``, ``pruned_exits``
   * - 18
     - The SATD winner was the least of four values with zero for a mode not issued, so MB (0,0) would pick vertical
     - low
     - The winner is the least among the issued modes
     - unit ``tb_satd``, ``tq_cost_chk`` (every issued I16 mode available)
   * - 19
     - The MAD exits can issue M1 where the most probable mode gives the same prediction for fewer mode bits
     - low
     - None; the paper's rule is kept, and its cost is inside the measured cost ratio
     - ``make ratio``
   * - 20
     - Open: rounding of the DC before the second Hadamard, and whether neighbor modes inside the current MB count
     - low
     - The shift rounds toward minus infinity; decided blocks of the current MB give their modes
     - model self-test, unit ``tb_cost_seq``, ``tb_satd``
   * - 21
     - Open: which cycles count as bubbles under output backpressure, and when a picture is dropped or aborted
     - low
     - Bubbles are stage-2 idle cycles with both inputs valid; switches into a dropped or aborted picture are not measured
     - ``switch``, ``switch_last_mb``

A code review of the RTL and the flow found the cases of Table 4.

Table 4. Code review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 22
     - The APB slave decoded the raw address, write and strobes into read data, error and the bank write logic in the first access cycle, and the table RAM took its address from the port (-346 ps before repair)
     - high
     - The request is registered and decoded in the next cycle, with one more wait state, and every output is driven from a flop
     - ``make synth``, ``regs``, unit ``tb_regs`` (wait states)
   * - 23
     - The source descriptor went from the port through the bank select and the QP add into the descriptor queue (about 35 ps of margin)
     - medium
     - Both input streams enter through a two-beat buffer
     - ``make synth``, every top-level test
   * - 24
     - A proof run folder with a log and a stale copy of the RTL was committed
     - low
     - Removed; every proof runs under ``build/``
     - ``make formal``
   * - 25
     - The coverage and mutant scripts were far longer than their work
     - low
     - Replaced by short scripts on Verilator's own coverage tool and the normal test runner
     - ``make coverage``, ``make mutants``


The four-lane table RAM and the quad-wide working-set fetch (microarchitecture
chapter, Section 2.3) changed the architecture after the first release, so
the plan was reviewed again in the same way before its RTL was written. Table
5 lists the findings. The review also recomputed the quad counts, the fetch
time with and without APB traffic and the lane and row of every table word,
and found them right.

Table 5. Review of the four-lane table RAM.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 26
     - With stage 2 idle (first picture, or after an abort), MB (1,0) starts stage 1 about 51 cycles after MB (0,0), while the first fetch still runs, and the plan gave no queue, so one of the two slots would never be marked done
     - high
     - The fetch holds one pending start and runs fetches in start order, each setting only its own slot's done flag
     - unit ``tb_regs``, ``clip_i`` and every top-level test's first picture, ``tq_regs_chk``
   * - 27
     - An abort drops the MB whose working set is being fetched, and the next picture's first MB starts in the same slot before that fetch ends, so the old fetch would mark the slot done with the wrong bank and tables
     - high
     - A start for the slot being fetched cancels that fetch, drops its reads in flight and sets no done flag
     - unit ``tb_regs``; no top-level test restarts a running fetch (Known issues of the README)
   * - 28
     - A switch whose previous picture was aborted is counted, although the abort shortens stage 2 and the discarded rest of that picture holds the source input, and the release of an MB dropped in stage 2 was not defined
     - medium
     - Such switches are not measured, and an MB dropped in stage 2 pulses ``cost_s2_release`` as it leaves (microarchitecture chapter, Section 4.10)
     - ``switch``, ``switch_policy``

The changes of this release that touch the architecture (the budget rule
between units of microarchitecture Section 5.1, the registered stage-2 views
of the working set and the neighbor context, the write-back route from tq_pool
to tq_nbr, and the rules for misplaced MBs and ``CAND_MISSING``) were reviewed
after they were written into the specification, by a reviewer who read only
the requirements and the specification. Table 6 lists the findings. Rows 29 to
33 were fixed in the specification and the constraint file. The reviewer
worked row 34 from the specification text, and a reading of the slot handling
of tq_pre and tq_cost showed that the RTL has no such race. Rows 35 to 38 were
closed in the interface chapter by stating what the design does, without a
change to the RTL. ``port_cycles`` races an ABORT write and a stray descriptor against the close of
row 36. No test aims at the cases of rows 37 and 38 yet, which the README lists
among its known issues.

Table 6. Review of this release's changes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 29
     - The stage-2 slot path reaches tq_regs on ``pre_s2_slot_ws``, which Table 17 seemed to leave at the default input share, so the path would add up to 130% of the period
     - medium
     - Table 17 states that ports carry the unit's own names: tq_regs takes ``pre_s2_slot_ws`` on its port ``pre_s2_slot``, which has the 65% input
     - ``make pnr`` of tq_regs, ``make synth``
   * - 30
     - The input buffers have no row in Table 17, so laid out alone their side of the descriptor path would not add up
     - low
     - The input buffers are not laid out alone, and their side is timed in the whole-design synthesis (Section 5.1)
     - ``make synth``
   * - 31
     - ``regs_abort_*`` in Table 17 also matched ``regs_abort_ack``, which has its own share
     - low
     - The abort request ports are named one by one in Table 17 and ``pnr/tq_unit.sdc``
     - ``make pnr`` of tq_regs and tq_pre
   * - 32
     - A restart (a (0,0) descriptor while another picture is entering) was both misplaced (dropped, no record) and a picture start (encoded)
     - high
     - A restart is not misplaced: it sets ``SRC_MALFORMED``, aborts the entering picture and starts its own, and its MB is encoded (interface Section 4)
     - ``malformed_restart``, ``rand_probe``
   * - 33
     - The luma source read (``cost_src_blk`` to ``pre_src_l``) and the SPP ranking read (``cost_spp_blk`` to ``pre_spp_*``) were described as combinational round trips through tq_pre that no share covers
     - medium
     - Both reads are paths through tq_pre and now have shares of 20, 45 and 35 (Tables 16 and 17). A layout of tq_pre without them missed setup by 488 ps on the luma source read
     - ``make pnr-unit UNIT=tq_pre``
   * - 34
     - An abort accepted in the cycle ``cost_mb_start_next`` commits a waiting MB could let tq_pre drop and refill the slot that stage 2 starts in the next cycle
     - high
     - Not a fault of the RTL: tq_pre marks a slot of an aborted picture and frees a stage-2 slot only on ``cost_s2_release``, and a started MB that sees ``pre_s2_abort`` stops at its next job boundary
     - ``abort``, ``abort_race``, ``abort_bank_race``, ``tq_pre_chk``
   * - 35
     - The interface accepts a misplaced MB's abort in the cycle after the descriptor transfer, while the microarchitecture has tq_pre take the descriptor a cycle after the transfer and raise the abort a cycle later, so a stray meeting an ABORT write one cycle later has two outcomes
     - medium
     - The interface now states what the RTL does: the abort is raised two cycles after the stray descriptor is accepted, so a stray that transfers one cycle before an ABORT write completes meets the APB abort, whose marker leaves first (Section 10)
     - ``abort_stray_race``
   * - 36
     - A stray MB whose abort lands in the cycle its picture's last beat leaves may or may not produce a marker, because "left both outputs" is not tied to a port transfer
     - medium
     - The last MB has left one cycle after the clock edge that transfers the later of its two TLAST beats, and the picture closes then; an abort accepted in that cycle still gives a marker (interface Section 10)
     - ``port_cycles``
   * - 37
     - A stray of another stream whose own picture is still open in stages 2 and 3 while a picture is entering: the interface does not say which picture is aborted
     - medium
     - While a picture is entering, a misplaced descriptor aborts that picture, and its own open picture is not aborted (interface Section 10)
     - no directed test
   * - 38
     - A stray of a disabled or uncommitted stream while a picture is entering is both dropped with ``MB_DROPPED`` and misplaced (``SRC_MALFORMED`` and an abort)
     - medium
     - Both rules apply: the MB is dropped with ``MB_DROPPED``, and it is misplaced, so it sets ``SRC_MALFORMED`` and aborts the entering picture (interface Section 10)
     - no directed test
