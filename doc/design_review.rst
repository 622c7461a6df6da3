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
of Table 2. The plan was fixed before the RTL was written.

2 Findings
==========

Table 1 lists the findings of the first review. The test column names the
top-level test (``dv/tests/regress.list``) or run that now covers each row,
or says plainly that none does yet.

Table 1. First review.

== ================================== ======== ============================== ===============================
#  Failing case                       Severity Fix                            Covering test or run
== ================================== ======== ============================== ===============================
1  An empty candidate group has no    high     Every group starts with a      ``zero_cand`` (a count-0
   beat for TLAST, so an MB without            header beat with a count of 0  header on every MB of P
   candidates takes the next MB's              to 4; an empty group is the    pictures), ``rand_inter``
   group                                       header alone                   (zero-candidate groups at
                                                                              random MBs)
2  Pairing groups by arrival order    high     One group per source MB in     ``reset_mid`` (reset in
   misaligns the streams for good              every picture type, paired by  mid-group, then a clean
   after an abort, a reset in                  stream, tag and position;      picture); the abort with the
   mid-group or a lagging motion               stale groups discarded, later  motion estimator two groups
   estimator                                   ones left on the input         behind is not covered yet
3  A commit one cycle after a picture high     Groups are always sent, so     ``commit_race``
   start changes I to P one picture            bank and motion estimator
   late and the engine waits for               cannot disagree; candidates
   groups that never come                      in an I picture are ignored
                                               and flagged
4  An abort is marked on the record   high     Abort markers on both outputs  not covered yet (abort is
   stream only; the pixel stream               in the same order; pixel       listed in the known issues)
   loses MBs silently                          packets carry stream, tag and
                                               position; an MB with either
                                               packet started completes both
5  An abort that races the same       medium   ABORT names stream and tag;    not covered yet
   stream's next picture start can             the marker carries the tag and
   hit either picture                          the generation; an abort of no
                                               open picture is flagged
6  Disabling a stream inside a        medium   The enable is sampled at       ``streams`` (a disabled
   picture drops MBs without a                 picture start, like a commit   stream's MBs dropped and
   marker and leaves a stale left                                             flagged); disable and
   neighbor                                                                   re-enable inside a picture
                                                                              is not covered yet
7  The pruned policy can issue a      high     The availability mask applies  The I4 and I16 issue checks of
   mode whose samples are                      to every source of candidate   the predictor and cost
   unavailable                                 modes; DC stands in for an     checkers run in every test
                                               unavailable most probable      (full policy); the pruned
                                               mode                           policy is not built
8  The median MV predictor treats an  medium   Only an unavailable neighbor   ``rand_inter`` (random
   available intra neighbor as                 triggers the substitution of D neighbors, bit-exact against
   unavailable                                 for C; an intra neighbor gives the model); the directed case
                                               MV 0 with no reference         is not written yet
9  The two-pass 16x16 and chroma      medium   Prediction store, double-      ``perf`` (cycles per MB in the
   schedule needs each prediction              buffered DC collectors,        full policy)
   twice in one cycle                          separate luma and chroma
                                               outputs, chroma on the second
                                               TQR
10 The pruned I4 loop has no cycles   medium   Candidate list formed at most  not covered (the pruned policy
   to form the next block's list               2 cycles after the decision    is not built)
11 The table RAM is too small per     medium   16 kbit per bank in 32-bit     ``regs`` (every table word of
   bank and a wide word needs read-            words, layout fixed in the     both banks written and read
   modify-write                                specification                  back, active-bank write
                                                                              rejected), unit ``tb_regs``
12 A pooled level and reconstruction  medium   Each pool buffer has its own   ``make synth`` (macro count);
   array is oversubscribed                     arrays in flops                not run in CI
== ================================== ======== ============================== ===============================

Table 2 lists the cases of the second reading.

Table 2. Second reading.

== ================================== ======== ============================== ===============================
#  Failing case                       Severity Fix                            Covering test or run
== ================================== ======== ============================== ===============================
13 A group lost at the end of a       high     A group of another picture is  ``missing_group``
   picture leaves the head group of            stale when its tag is its
   the next picture unmatched: stage           stream's latest started tag or
   1 either hangs or discards a good           up to seven behind; any other
   group                                       stays on the input and the MB
                                               is decided intra-only
14 An abort is ignored when the       medium   A picture is open from its     not covered yet
   source has paused and no MB of              (0,0) acceptance until its
   the picture is in the stages                last MB has left both outputs,
                                               kept outside the queue
15 The record has no QP, slice start  high     The record header carries the  every bit-exact test (the
   or picture type, so the entropy             clipped luma QP, the slice     scoreboard compares the whole
   coder cannot form mb_qp_delta or            start and the picture type     header)
   reset its contexts
== ================================== ======== ============================== ===============================
