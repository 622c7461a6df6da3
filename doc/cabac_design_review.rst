.. ============================================================================
.. cabac_design_review.rst : review findings of the coder and their tests
.. ============================================================================

============================
Tambaqui CABAC Design Review
============================

1 Method
========

The plan of the CABAC coder was reviewed before design work by a reviewer
who had no part in it and read only the requirements, the plan and the
record format of Tambaqui-MD. The reviewer worked concrete cases through
ordinary operation, limits, errors and mode changes, and recomputed the
budgets. The plan was fixed before the RTL was written. The covering tests
are top-level tests of ``dv/cabac/tests/regress.list`` unless named
otherwise.

2 Findings
==========

Table 1 lists the findings.

Table 1. Review of the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - The record's luma CBP is per 8x8 block with no rule for I_16x16. An I_16x16 MB with CBP 0001b would gate 4 AC blocks where the decoder parses 16, and the next MB's CBP context would differ from the decoder's
     - high
     - For I_16x16 the coder sets all four luma bits when any is set, and uses that value for gating, in ``mb_type`` and in the neighbor store (interface, Section 4.3)
     - ``rand_i16_cbp``
   * - 2
     - A per-MB target of bins plus 16 cycles cannot hold for sparse MBs. A skipped MB has 2 bins, but its record takes 56 beats to arrive, plus the ingest cycles lost to buffer reads
     - medium
     - The target is the larger of the bins and 112 cycles, plus 16, per MB (interface, Table 12)
     - ``perf`` (``make cabac-perf``)
   * - 3
     - Queue entries taken by position never realign after one header is pushed with a wrong first MB: each later picture takes the previous picture's entry and is dropped. Cutting a picture by resynchronizing at the next TLAST also loses the next picture's start
     - high
     - Entries are bound by picture tag. A picture whose head entry has another tag is dropped without taking it. Entries of a closed picture are discarded at once and later pushes with its tag are rejected. A well-framed record of a new picture after a cut starts its picture (interface, Sections 4.2, 5.2 and 5.3)
     - ``queue_mismatch``
   * - 4
     - A coder waiting on an empty queue stalls the record input, so the abort marker behind the waiting record never arrives, and all eight streams stop
     - high
     - An APB abort of a picture ends the wait, cuts the picture, drops its later records, and makes the following marker change nothing. ``STATUS`` shows the stream and tag waited for (interface, Sections 5.2 and 7.2)
     - ``abort_wait``
   * - 5
     - An entry of 32 words cannot hold a 1,024-bit header and its slice parameters
     - low
     - Header bits are kept in the queue RAM and the parameters in flops beside it (microarchitecture, Section 3)
     - ``hdr_max``
