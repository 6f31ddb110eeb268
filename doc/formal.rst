Formal proofs
=============

The proofs run under SymbiYosys at the proof build (``+define+JFH_PROOF``):
two live lines and the recovery line, one pair, two feeds, eight pages of two
rows, an 8-bit sequence and session, line buffers of 32 words and header
queues of four. Each proof is a harness module in ``formal/`` that
instantiates the design, drives its inputs from free variables under the
channel rules of the microarchitecture, and states the properties as
immediate assertions. The same properties are written as concurrent SVA in
the checker ``jfh_formal_chk``, which is bound into ``jfh_top``, so every
Verilator test runs them at the size it was built for.

``formal/run.sh <build folder>`` runs the tasks below, at most three solvers
at once (``FORMAL_JOBS``), and prints one line per task, and one per
assertion and scenario of the top harness, with its mode, depth, engine,
result and wall time. It exits non-zero unless every assertion holds to its
depth, or fails in a run on the known-failure list, and every scenario is
reached. An undecided, unknown or timed-out run also fails ``make formal``
(abc is stopped after ``ABC_TIMEOUT``, 1,200 s), and so does a run of abc
that stops short of its depth. A bounded result is a pass only up to its
stated depth. Depths are counted in clock cycles from
the first cycle of reset, and reset takes two cycles in every harness.

For the top harness, sby only builds the model, and abc then checks it
twice. The assertions are joined into one output, which abc solves several
times faster than one output per assertion in the deep runs, and the
scenarios are checked
one by one, so that abc reports the step at which each is reached. A failure
of the joined output names no assertion. To find it, the task is run under
sby with its depth raised past the failing step and without the define that
adds the scenarios (``JFH_SCENE_LIVE`` or ``JFH_SCENE_DEEP``), and sby gives
the assertion and its trace. The scenario names start with ``r_`` and
sort after the others, so they are the last outputs of the model, and
``formal/run.sh`` checks that they are.

Proof build registers
---------------------

The top harness drives the configuration in place of ``jfh_csr``. The values
keep the hold, the timeout and the retry bound small.

=====================  ============  ==========================================
register field         value         in cycles
=====================  ============  ==========================================
``hold_ns``            2             1
``retries``            1
``recov_timeout_ns``   2             1
``req_interval``       0             no rate limit, so no rate wait
``req_burst``          1
``quota_kib``          1             4 pages
``floor_pages``        1
``enable``             1 from reset  a feed may be cleared once and stays off
=====================  ============  ==========================================

Both feeds are on pair 0, and every line is enabled. Request frames are
always accepted by the MAC.

Top harness
-----------

``jfh_top_prove`` contains the units of ``jfh_top`` and their wiring, with
two changes. The configuration is a constant in place of ``jfh_csr``, and one
frame generator per line drives the parser outputs in place of
``jfh_line_rx``. The register block and the parsers are therefore left out
of these proofs, and the wiring must be kept equal to that of ``jfh_top`` by
hand.

Each generator follows the parser-to-arbitration rules. It raises the early
valid one cycle ahead of the header, presents the first area word with the
header as for an untagged frame, and may idle for one cycle before the last
word. Headers of one line are at least 8 cycles apart, which is the length
of a heartbeat frame on the wire. Every frame has a free line, feed, session
(1 or 2), sequence and FCS error, and carries one or two one-byte messages
(area length 3 or 6, two area words) or is a heartbeat (count zero, one
word). The application stream has a free ``tready``, and a feed may be
cleared once.

The harness is run three times, with different traffic.

* ``order_bmc`` keeps the traffic free.
* ``life_bmc`` runs one gap through its whole life. A script drives the
  generators in place of the free variables. Feed 0 alone carries traffic,
  payload bytes are zero, no word idles, the output is always ready and no
  feed is cleared. Line A sends [1,2) and then [3,4), so gap [2,3) opens,
  each frame as early as the generator allows and each with a free FCS
  error. A free choice made during reset picks one of four endings: the
  recovery line sends [2,3) right after the first request, right after the
  second, or never, or line A sends [2,3) of session 2 instead. The last
  frame of each ending also has a free FCS error, so the run holds fills,
  aborted fills, retries, late responses, losses and a session change with a
  gap open, 28 traces in all.
* ``skew_bmc`` runs the same script with [3,4) on line B, in the same cycle
  as [1,2) on line A, and the session-2 frame as line A's second frame. The
  gap then opens four steps earlier, while B's frame is still on its way to
  the gap buffer when the session changes. It has no scenarios.

The traffic of ``life_bmc`` and ``skew_bmc`` is narrowed because each step
of a free run takes several times as long as the one before. It only shapes
the stimulus, so every assertion that holds in it holds for those traces,
and every scenario reached in it is reachable with free traffic.

The order monitor restarts a feed's expected sequence at every SES record,
so it cannot see old-epoch sequences that are lost at a session change.
``a_gap_progress`` covers that case for the head gap, because the gap must
end in its own GAP record.

Properties
----------

A monitor per pair tracks, per feed, the sequence expected next. The first
END good or GAP record of a feed starts it, and an SES record sets it to 1.
The page monitor follows the grants of the free list (``free_write_grant``
with ``free_write_page``) and the releases that it accepts.

==================== ==========================================================
property             statement
==================== ==========================================================
``a_commit_next``    an END good of a started feed starts at the expected
                     sequence, so no sequence commits twice, out of order or
                     after a skip
``a_gap_next``       a GAP record of a started feed starts at the expected
                     sequence, so every skip is covered exactly
``a_gap_count``      a GAP record counts at least one sequence
``a_msg_next``       the MSG records of one frame belong to one feed and
                     have consecutive sequences
``a_end_msgs``       an END good matches the feed, first sequence and number
                     of the MSG records before it
``a_alloc_free``     a page is granted only while it is free, so no page has
                     two owners
``a_release_held``   a page is released only while it is held
``a_release_single`` at most one release is accepted per cycle (gap buffer
                     harness and bound checker)
``a_free_count``     the free count of ``jfh_gapbuf`` equals the number of
                     free pages, so no page leaks from the free list
``a_free_bitmap``    the free pages of the page monitor are as many as its
                     free count (an invariant for the induction)
``a_free_parts``     the free count equals the unused pages, the free ring,
                     the ring read in flight and the prefetch together (an
                     invariant for the induction)
``a_no_leak``        every page is free when no feed is busy, no lane has a
                     frame in flight and no release is pending (gap buffer
                     harness and bound checker)
``a_gap_progress``   every head gap ends in a fill or its GAP record within
                     the gap bound below
==================== ==========================================================

Gap bound
---------

A head gap is the first hole of a feed in the view of ``jfh_arb``. Its life
cycle is followed per feed, one gap at a time. The gap opens when the view
shows a head gap with a new ``hole_end`` or epoch, and its age starts at 1.
It ends in a fill when the view no longer shows it without a loss having been
taken. When ``jfh_arb`` takes the feed's loss, or the epoch changes, the gap
waits for its GAP record, the record of the feed whose range ends at the
gap's ``hole_end``, and then ends. A feed that is disabled leaves the
property, because its gaps are then declared lost by the disable and drained
as part of it.

Until the loss, the age advances in every cycle except while ``jfh_req_tx``
is not ready for a request (``jfh_recover`` picks a request only while it is
ready), while ``jfh_arb`` holds an offered loss, or while the feed's head is
locked by a fill. At the loss it restarts at 1 and then advances in every
cycle in which the pair's output is idle. The output is idle when it carries
no beat and no cut-through frame holds it. A cut-through frame holds the
output from the cycle ``jfh_out`` grants it to the cycle its END record
leaves, because ``jfh_out`` starts a drained record only when no cut-through
frame is in progress, and a live frame that meets a drained record at an idle
output is cut through (see the interface specification, events that meet).
A cut-through frame of another feed of the pair can therefore be granted in
the cycle the GAP record reaches ``jfh_out``, and the cycles up to its first
beat belong to that frame. The bound checker also asserts ``a_ct_open``,
that every cut-through END record follows its grant, so the count of frames
that hold the output cannot stick. ``a_gap_progress`` states that the age
never passes

.. code-block:: text

   loss  = hold + 2 + (retries + 1) * round + 3    (until the loss)
   round = timeout + 1 + NFEEDS * (interval + 5)
   drain = record + 2 * ahead                      (from the loss to its GAP record)

in cycles, so a gap ends within ``loss + drain`` cycles that count. The 5
cycles of a round are the pick and the three staging stages ahead of the
request, and NFEEDS requests of other feeds can come first, so
``NFEEDS * interval`` is the rate-limit wait. ``record`` is 10 idle output
cycles from the loss to its GAP record when nothing is ahead of it, and
``ahead`` counts the records that the pair's output carries between the loss
and the GAP record. Those records are the drain of the data ahead of the
gap and the records of cut-through frames granted ahead of it. Each costs
its beats, which do not count, and at most 2 idle cycles, the drain figure
of the requirements. The requirements give no figure for
the path from the loss to the GAP record, so the 10 cycles are a design
figure: a trace of ``life_bmc``, taken before the loss close of ``jfh_arb``
was registered, takes the loss in step 39 and hands the GAP record to the
output in step 48. The registered close adds one cycle.

At the proof build registers the loss bound is 30 cycles. In ``life_bmc``
gap [2,3) opens in step 14, and the two requests hold ``jfh_req_tx`` for 18
cycles, so a gap that is never declared lost fails ``a_gap_progress`` by
step 63 and a GAP record that never comes fails it by step 50. The run goes
to step 69, past both. In ``skew_bmc`` the gap opens in step 10, so its run
to step 59 is past the same limits. In both scripts the only cut-through frame
is [1,2), whose END record leaves long before any loss, so no cut-through
frame holds the output between a loss and its GAP record and these steps
hold for the bound with the cut-through rule.

Scenarios
---------

The top harness covers one trace for each of these scenarios. Each flag is
sticky and is stated as an assertion that must fail, because abc takes only
assertions, and ``formal/run.sh`` fails unless abc reports every one of them
failing within the run's depth.

====================  ============  ==========================================
scenario              run           statement
====================  ============  ==========================================
``r_commit``          order_bmc     an END good of a started feed
``r_replay``          order_bmc     an END good at or below the first sequence
                                    of an earlier END bad of the same feed,
                                    which is the replay of the speculative
                                    copy
``r_heartbeat_gap``   order_bmc     a hole opens on a feed on which only
                                    heartbeats have been seen
``r_disable_drain``   order_bmc     a feed cleared while busy delivers an END
                                    record and then shows idle
``r_fill``            life_bmc      a buffered END good of a feed after a fill
                                    from the recovery lane retired good
``r_loss_gap``        life_bmc      a GAP record of a feed after ``jfh_arb``
                                    took a loss from ``jfh_recover``
``r_session``         life_bmc      an SES record
====================  ============  ==========================================

Results
-------

The figures below come from the ``make ci`` run on a clean clone, in which
``formal/run.sh`` ran with the default ``FORMAL_JOBS=3`` beside the tests and
the mutants on a machine of 8 cores, so the times are wall times under that
load. Each top harness run costs the model build in sby (Yosys) and then two
runs of abc, and the table gives each part.

=====================  =======  =====  ============  ====================  =======
run                    mode     depth  engine        result                time, s
=====================  =======  =====  ============  ====================  =======
``life_bmc`` model                     sby, Yosys    built                 317
``life_bmc``           bounded  70     abc bmc3      13 assertions pass    690
``life_bmc``           cover    70     abc bmc3 -a   3 scenarios reached   177
``order_bmc`` model                    sby, Yosys    built                 250
``order_bmc``          bounded  15     abc bmc3      13 assertions pass    244
``order_bmc``          cover    15     abc bmc3 -a   4 scenarios reached   24
``skew_bmc`` model                     sby, Yosys    built                 274
``skew_bmc``           bounded  60     abc bmc3      13 assertions pass    585
``progress_bmc``       bounded  60     smtbmc yices  pass                  438
``owner_bmc``          bounded  16     abc bmc3      pass                  135
``owner_cover``        cover    16     smtbmc yices  pass                  132
``progress_cover``     cover    60     smtbmc yices  pass                  13
``order_prove``        prove    k = 4  smtbmc yices  undecided             1,113
=====================  =======  =====  ============  ====================  =======

``order_prove`` is not part of ``make formal``. Its row is from a run by hand on
an earlier state of the design. The rows of the top harness were measured
before ``a_gap_progress`` stopped the age while a cut-through frame holds the
output, and ``make formal`` has not been run on the harness since.

=====================  ============  =====
scenario               run           step
=====================  ============  =====
``r_heartbeat_gap``    order_bmc     11
``r_disable_drain``    order_bmc     12
``r_commit``           order_bmc     14
``r_replay``           order_bmc     14
``r_session``          life_bmc      38
``r_fill``             life_bmc      45
``r_loss_gap``         life_bmc      50
=====================  ============  =====

``skew_bmc`` once failed ``a_gap_progress`` of feed 0 at a session change,
when the epoch close left before line B's frame of the old epoch had joined
its list. The close now waits for the new epoch's first append to join and
carries the old head hole as a loss range, and the run passes.

Induction
---------

Properties 1 to 3 of the requirements (ordering, skips and page ownership)
were run as a proof by k-induction (``order_prove``: ``smtbmc yices``,
k = 4) on the top harness with the free traffic. The base case passes and
the induction step fails, so the result is undecided and the task is not
part of ``make formal``. It is run by hand with
``formal/run.sh <build folder> jfh_top:order_prove`` and took about 19
minutes at a load average of about 22.

The first counterexample to induction fails ``a_release_held``. It starts in
a state that reset cannot reach, in which page 4 is at once the head of the
free list's prefetch and a page that the drain of pair 0 holds, and the page
monitor marks five pages free while counting one. The drain releases page 4
in the second step and again in the fifth, while the monitor holds it free.
``a_free_bitmap`` now states the monitor's own consistency, and
``a_free_parts`` ties the free count to the free list, but the induction
still needs the partition of the pages: every page lies in exactly one of
the unused range, the free ring, the ring read in flight, the prefetch, a
write port, a list chain in the link RAM and a drain's row queues, and the
page monitor marks it free exactly when it lies in one of the first four.
The chains are pointer paths through the link RAM, so the invariant needs a
ghost owner per page, set at every grant, link, drain take and release, and
related to each list's head, tail and links. It has not been written.

With ``a_free_bitmap`` added, the induction step fails ``a_msg_next``
instead. The monitor's open frame starts with an arbitrary first sequence
and message count, and ``jfh_out`` emits a MSG record that does not follow
it. Closing it needs invariants that relate the monitor to the segment
header and message index of ``jfh_out_walk``, its item queue and the beat
stage. The commit and gap properties need, on top of both, the relation
between each feed's expected sequence, its drain point and the records in
flight in ``jfh_out``.

Properties 1 to 3 are therefore bounded. ``order_bmc`` checks them with free
traffic to step 14, and ``life_bmc`` checks them through the whole life of a
gap, for every trace of its script, to step 69.

Unit harnesses
--------------

``jfh_gapbuf_prove`` drives ``jfh_gapbuf`` alone. Each lane keeps one frame
in flight. It reserves the pages of the frame, then writes the header with
the same page count and the area words, and the last word may carry an FCS
error. Sequences on a list start no earlier than one below the end of the
previous frame and end after it. Drain point sets, loss closes (one pending
per feed) and epoch closes are free, and disable closes and feed clears are
left out. In the bound checker, ``a_no_leak`` applies once ``jfh_gapbuf``
shows no busy feed, no active or held write port and no pending release for
two cycles in a row.

The proofs check that no page has two owners and that the count is
conserved, but not which list holds a held page. A page that is held forever
shows only through ``a_no_leak``.

``jfh_recover_prove`` drives ``jfh_recover`` alone with a hold of 2 ns
(1 cycle), one retry, a timeout of 8 ns (4 cycles) and one request token
every 4 cycles. The feed view, the hole events, the buffer pressure and both
readies are free, with two rules taken from ``jfh_arb``. A loss that
``jfh_arb`` takes is popped, so the same head gap does not show in the next
cycle. A head lock that is released stays free for at least two cycles. Its
``a_gap_progress`` ends at the loss, with a bound of 52 cycles, and
``a_loss_open`` states that a loss is offered only for an open head gap.

Limits
------

Every run of the top harness leaves the parsers and the register block out.
``order_bmc`` holds only to step 14, before any gap can be filled, requested
or declared lost. ``life_bmc`` covers those, but only for the 28 traces of
its script, on one feed, with the output always ready and no feed cleared.
The rate limiter is off at the top, so the rate-limit wait of the gap bound
is zero there, and only ``jfh_recover_prove`` runs with a token interval.
``setundef -anyseq`` gives the bits that are undefined after memory mapping
(reads past the end of an array) a free value, which can only add
behaviour.
