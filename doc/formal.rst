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
at once (``FORMAL_JOBS``), prints one line per task with its mode, depth,
engine, result and wall time, and exits non-zero unless every assertion task
ends in PASS and every scenario is reached. A scenario that the top harness
cannot reach at its depth is listed with its reason in
``formal/known_unreached.txt`` and reported as ``NOT_REACHED (known)``, the
way a failing test is kept on the known-failure list, and the README lists
it among the known issues. An undecided,
unknown, timed-out or failed task fails ``make formal``. A bounded result is
a pass only up to its stated depth. Depths are counted in clock cycles from
the first cycle of reset, and reset takes two cycles in every harness.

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
``req_interval``       0             no rate limit
``req_burst``          1
``quota_kib``          1             4 pages
``floor_pages``        1
``enable``             1 from reset  a feed may be cleared once and stays off
=====================  ============  ==========================================

Both feeds are on pair 0, and every line is enabled. Request frames are
always accepted by the MAC.

Results
-------

The figures below come from one run of ``make formal`` with the default
``FORMAL_JOBS=3`` on a shared machine of 8 cores with a load average of
about 25, so the times are wall times under that load, and the whole run
took 27 minutes. The scenario run goes to depth 15 (``SCENE_DEPTH``), and
three scenarios (a fill from the recovery line, a declared loss with its GAP
record, and a session change) are not reached within it. Every assertion holds in
every run.

=====================  =======  =====  =================  ============  =======
task                   mode     depth  engine             result        time, s
=====================  =======  =====  =================  ============  =======
``order_bmc``          bounded  14     abc bmc3           pass          1221
``scenes``             bounded  15     abc bmc3 -a        4 of 7 hit    1310
``owner_bmc``          bounded  16     abc bmc3           pass          1173
``owner_cover``        cover    16     smtbmc yices       pass          67
``progress_bmc``       bounded  60     smtbmc yices       pass          312
``progress_cover``     cover    60     smtbmc yices       pass          17
``order_prove``        prove    k = 4  smtbmc yices       undecided     573
=====================  =======  =====  =================  ============  =======

``order_bmc`` checks every assertion of the top harness with the full
traffic. ``scenes`` checks them again with the narrow traffic, together with
one failing assertion per scenario, and passes only when every scenario is
reached and no other assertion fails. ``order_prove`` is run by hand
(``formal/run.sh <build folder> jfh_top:order_prove``) and is not part of
``make formal``.

=====================  ===========================
scenario               step reached in ``scenes``
=====================  ===========================
``c_heartbeat_gap``    11
``c_disable_drain``    12
``c_commit``           14
``c_replay``           14
``c_fill``             not reached
``c_loss_gap``         not reached
``c_session``          not reached
=====================  ===========================

Ordering and page ownership
---------------------------

``jfh_top_prove`` contains the units of ``jfh_top`` and their wiring, with
two changes. The configuration is a constant in place of ``jfh_csr``, and one
frame generator per line drives the parser outputs in place of
``jfh_line_rx``. The register block and the parsers are therefore left out
of this proof, and the wiring must be kept equal to that of ``jfh_top`` by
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

The narrow traffic (``JFH_NARROW``) adds three assumptions: at most four
frames in all, sequences below 16, and a payload of zero bytes. The
scenario run uses it.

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
``a_free_parts``     the free count equals the unused pages, the free ring,
                     the ring read in flight and the prefetch together (an
                     invariant for the induction)
``a_no_leak``        every page is free when no feed is busy, no lane has a
                     frame in flight and no release is pending (gap buffer
                     harness and bound checker)
==================== ==========================================================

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

Gap progress
------------

A head gap is the first hole of a feed in the view of ``jfh_arb``. Its life
cycle is followed per feed, one gap at a time:

* The gap opens when the view shows a head gap with a new ``hole_end`` or
  epoch, and its age starts at 1.
* The age advances in every cycle, except while ``jfh_req_tx`` is not ready
  for a request (``jfh_recover`` picks a request only while it is ready),
  while ``jfh_arb`` holds an offered loss, or while the feed's head is
  locked.
* The gap ends in a fill when the view no longer shows it without a loss
  having been taken.
* When ``jfh_arb`` takes the feed's loss, or the epoch changes, the gap waits
  for its GAP record, the record of the feed whose range ends at the gap's
  ``hole_end``.
* A feed that is disabled leaves the property, because its gaps are then
  declared lost by the disable and drained as part of it.

``a_gap_progress`` states that the age never passes

.. code-block:: text

   bound = hold + 2 + (retries + 1) * round + 3
   round = timeout + 1 + NFEEDS * (interval + 5)

in cycles, where the 5 cycles of a round are the pick and the three staging
stages ahead of the request, and NFEEDS requests of other feeds can come
first. At the proof build registers the bound is 30 cycles.

``a_gap_record`` covers the drain of the data ahead of the gap. While a gap
waits for its GAP record, the pair's output may stay idle for at most 8
cycles in a row, so the record follows the data ahead of it, however much
there is, with no wait longer than 8 cycles between records. Its count
restarts at every cycle in which the output is valid, including stalled
cycles. The requirements give no figure for the drain of the data ahead of
a gap, so the 8 cycles are a design figure. They cover the path from the
loss through the drain to the output, and the drain's idle time between
records, which is above the drain target (see the known issues in the
README).

``jfh_recover_prove`` drives ``jfh_recover`` alone with a hold of 2 ns
(1 cycle), one retry, a timeout of 8 ns (4 cycles) and one request token
every 4 cycles. The feed view, the hole events, the buffer pressure and both
readies are free, with two rules taken from ``jfh_arb``. A loss that
``jfh_arb`` takes is popped, so the same head gap does not show in the next
cycle. A head lock that is released stays free for at least two cycles. Its
``a_gap_progress`` ends at the loss, with a bound of 52 cycles, and
``a_loss_open`` states that a loss is offered only for an open head gap.

Scenarios
---------

The top harness covers one trace for each of these scenarios. Each flag is
sticky, so the cover at the last step of the run finds it.

====================  =========================================================
cover                 scenario
====================  =========================================================
``c_commit``          an END good of a started feed
``c_replay``          an END good at or below the first sequence of an
                      earlier END bad of the same feed, which is the replay
                      of the speculative copy
``c_fill``            a buffered END good of a feed after a fill from the
                      recovery lane retired good
``c_loss_gap``        a GAP record of a feed after ``jfh_arb`` took a loss
                      from ``jfh_recover``
``c_heartbeat_gap``   a hole opens on a feed on which only heartbeats have
                      been seen
``c_session``         an SES record
``c_disable_drain``   a feed cleared while busy delivers an END record and
                      then shows idle
====================  =========================================================

Induction
---------

The ordering and page properties were run as a proof by k-induction
(``order_prove``: ``smtbmc yices``, k = 4) on the top harness with the full
traffic. The base case passed and the induction step failed, so the result is
undecided and the task is not part of ``make formal``. It was run on the RTL
before the loss declarations of ``jfh_recover`` carried their epoch and hole
start, and took 573 s. The counterexample to induction starts in a state
that reset cannot reach and fails ``a_release_held``, and a run on an older
revision also failed ``a_msg_next``. The causes are these:

* ``a_msg_next``: the monitor's open frame (first sequence and message count)
  is not tied to the frame that ``jfh_out`` is splitting, so an arbitrary
  start state emits a MSG record that does not follow the monitor. Closing it
  needs invariants that relate the monitor to the segment header and message
  index of ``jfh_out_walk``, its item queue and the beat stage.
* ``a_release_held``: the page monitor is not tied to the gap buffer, so an
  arbitrary start state has a list, a write port or a drain holding a page
  that the monitor counts as free. Closing it needs an invariant that every
  page lies in exactly one of the unused range, the free ring, the ring read
  in flight, the prefetch, a write port, a list chain of the link RAM and a
  drain's row queues, which is a partition over RAM contents.

``a_free_parts`` is the first of these invariants, the free side of the
partition, and it is checked as an assertion of its own by every run of the
top harness. ``a_free_count`` needs no invariant, because the monitor and
``jfh_gapbuf`` count the same grants and releases. The commit and gap
properties would need, on top of both, the relation between each feed's
expected sequence, its drain point and the records in flight in ``jfh_out``.
Properties 1 to 3 of the requirements are therefore bounded checks.

Limits
------

The ordering and page properties hold with the full traffic only to depth
14, and with the narrow traffic to the scenario depth. Each step past these
depths takes the solver several times as long as the one before, because
the line buffers, the gap-buffer rows and the link RAM start free and every
frame adds their reads to the problem. At depth 14 a frame has been
committed and replayed, but no gap has been filled, requested or declared
lost.

The gap progress bound at the proof build registers is 30 cycles. No frame
ends before step 4, so no gap opens before it, and none can exceed the
bound before step 35. ``a_gap_progress`` and ``a_gap_record``
therefore cannot fail within the depth of the top harness runs, and
requirement 4 is not proved at the top. It is checked for ``jfh_recover``
alone up to the loss declaration (depth 60), and the bound checker runs it
in every Verilator test, where no test has fired it.

The scenarios of a fill from the recovery line, a declared loss with its GAP
record and a session change lie past the scenario depth, so they are not
reached and ``make formal`` fails on them. The Verilator tests ``recover``,
``lost`` and ``session`` run them.

Every run of the top harness leaves the parsers and the register block out.
The narrow traffic limits the runs that use it to four frames and sequences
below 16 with a fixed payload. A feed that is disabled leaves the progress
properties. ``setundef -anyseq`` gives the bits that are undefined after
memory mapping (reads past the end of an array) a free value, which can only
add behaviour.
