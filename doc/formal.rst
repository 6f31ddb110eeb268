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
locked by a fill. At the loss it keeps its value and from then on advances
in every cycle in which the pair's output is idle. The output is idle when it carries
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
never passes ``loss`` until the loss and ``loss + drain`` after it, where

.. code-block:: text

   loss  = hold + 2 + (retries + 1) * round + 3    (until the loss)
   round = timeout + 1 + NFEEDS * (interval + 5)
   drain = record + 2 * ahead                      (from the loss to its GAP record)

in cycles, so a gap ends within ``loss + drain`` cycles that count. The
interface specification bounds the whole life of a gap, not the part after
the loss, so a loss taken early (at once on quota pressure, or at a session
change) leaves the rest of ``loss`` to the GAP record. The top harness keeps
the stricter form, in which the age restarts at 1 at the loss and the part
after it must stay within ``drain`` alone, so a GAP record that never comes
fails within its depth. The stricter form implies the bound checker's. The 5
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
output in step 48. The registered close adds one cycle. In the random mix
of the small build (``random_s30``, 43, 51, 86, 91 and 151) the first record
after a loss was a drained frame of another feed of the pair, which went out
after 10 or 11 idle cycles, so the stricter form fails there by one or two
cycles while the gap ends far inside the bound of the specification.

At the proof build registers the loss bound is 30 cycles. In ``life_bmc``
gap [2,3) opens in step 14, and the two requests hold ``jfh_req_tx`` for 18
cycles, so a gap that is never declared lost fails ``a_gap_progress`` by
step 63 and a GAP record that never comes fails it by step 50. The run goes
to step 69, past both. In ``skew_bmc`` the gap opens in step 10, so its run
to step 59 is past the same limits. In both scripts the only cut-through frame
is [1,2), whose END record leaves long before any loss, so no cut-through
frame holds the output between a loss and its GAP record and these steps
hold for the bound with the cut-through rule.

``jfh_recover_prove`` uses the same formula with its own registers (hold 1
cycle, one retry, timeout 4 cycles, a token every 4 cycles), so a round is
4 + 1 + 2 * (4 + 5) = 23 cycles and the loss bound 1 + 2 + 2 * 23 + 3 = 52
cycles. Reset ends after step 1, so a head gap that opens in step 2 and is
never declared lost fails ``a_gap_progress`` by step 54 in a trace without
stalls, and ``progress_bmc`` runs to step 59, past it.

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

The figures below come from ``make formal`` at this commit, run with
``FORMAL_JOBS=2`` on a machine of 8 cores beside a synthesis, a layout and
other builds (load average about 18), so the times are wall times under that
load. The gap buffer rows were run again, by ``formal/run.sh`` with those two
tasks and ``FORMAL_JOBS=2``, after the stream id change of the drain and its
harness invariants. Each top harness run costs the
model build in sby (Yosys) and then two runs of abc, and the table gives each
part. The whole run took about 13 minutes.

=====================  =======  =====  ============  ====================  =======
run                    mode     depth  engine        result                time, s
=====================  =======  =====  ============  ====================  =======
``life_bmc`` model                     sby, Yosys    built                 125
``life_bmc``           bounded  70     abc bmc3      13 assertions pass    283
``life_bmc``           cover    70     abc bmc3 -a   3 scenarios reached   112
``order_bmc`` model                    sby, Yosys    built                 106
``order_bmc``          bounded  15     abc bmc3      13 assertions pass    68
``order_bmc``          cover    15     abc bmc3 -a   4 scenarios reached   7
``skew_bmc`` model                     sby, Yosys    built                 128
``skew_bmc``           bounded  60     abc bmc3      13 assertions pass    216
``progress_bmc``       bounded  60     smtbmc yices  pass                  147
``owner_bmc``          bounded  16     abc bmc3      pass                  200
``owner_cover``        cover    16     smtbmc yices  pass                  115
``progress_cover``     cover    60     smtbmc yices  pass                  8
=====================  =======  =====  ============  ====================  =======

The rows of the top harness were measured before ``a_gap_progress`` stopped
the age while a cut-through frame holds the output. The figures of the final
``make formal`` run are in the README. After the stream id change of the
drain, the three top harness runs were repeated by ``formal/run.sh`` with
``FORMAL_JOBS=2`` on a loaded machine. Every assertion held to its depth,
and every scenario was reached at the step given below. The abc runs of
the assertions took 662 s (``life_bmc``), 216 s (``order_bmc``) and 422 s
(``skew_bmc``).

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

Properties 1 to 3 were run as proofs by k-induction with ``smtbmc yices``,
and property 3 also with ``abc pdr``. Property 4 is a bound on time and stays
a bounded proof. None of the induction steps closes at this commit, so every
result below is undecided, the tasks are run by hand (for example
``formal/run.sh <build folder> jfh_gapbuf:owner_prove``) and are not part of
``make formal``, and properties 1 to 3 remain the bounded results of the
runs above. A task that closes would be added to the task list of
``formal/run.sh``, which fails ``make formal`` on any status other than a
pass.

==========================  ==========  ==  ============  =====================  =======
task                        properties  k   engine        result                 time, s
==========================  ==========  ==  ============  =====================  =======
``owner_prove``             3           4   smtbmc yices  undecided, step fails  96
                                                          ``a_stream_list``
``owner_prove``, strict     3           4   smtbmc yices  undecided, step fails  120
                                                          ``a_row_age``
``owner_prove``, strict     3           10  smtbmc yices  undecided, step fails  2,358
                                                          ``a_row_age``
``owner_prove``, strict     3               abc pdr       undecided, stopped     1,800
``order_prove``             1, 2        4   smtbmc yices  undecided, step fails  105
                                                          ``a_commit_next``
``frame_prove``             1 within a  4   smtbmc yices  undecided, step fails  77
                            frame                         ``a_walk_count``
==========================  ==========  ==  ============  =====================  =======

The rows marked strict ran an earlier form of ``a_row_age``, in which a dead
row could be at most one stream old. The row with k = 10 raises the
depth of ``owner_prove``, and the abc pdr row runs the model of
``owner_bmc`` with ``mode prove``. An abc pdr run of the harness without the
invariants of section Page owners was also undecided when it was stopped at
1,800 s. The times are wall times of runs by hand,
three solvers at a time beside other work on the machine.

Property 3 (``owner_prove``)
   The page owners close the counterexamples of the earlier attempt, in which
   a page was at once in the prefetch of the free list and held by a drain.
   Each new counterexample then asked for one more invariant: the count of a
   write port's page log, the start of an open frame at its list's tail, one
   writer per fill list, the release index of an aborted frame, the streams
   between the issuer and the merger of a drain, and the order of the rows in
   flight. With the strict row age the step failed on ``a_row_age``, from a
   row queue that still held rows of an abandoned stream when the merger had
   moved two streams on. The same assertion at the row queue heads fired
   three times in the top-level test ``lost`` at the small build, where the
   rows were dropped as dead, so such rows are reachable and the strict form
   is no invariant. The form that followed allowed them and forbade only a
   dead row whose two-bit stream id had come round to the stream after the
   merger's while the issuer had opened none, because the drain would have
   taken such a row as the next stream's own and released its page from the
   wrong list. The step then failed on ``a_owner_back``, and the aliasing
   case, stated in simulation as ``a_row_alias``, fired in drain 0 of the
   top-level random mix at seed 40. The drain now keeps an id away from a new
   stream while rows of its previous stream are in flight (gap buffer
   reference, section Stream ids). ``a_row_age`` and ``a_row_age_order`` now
   state that rows lie in stream order from the stream whose id comes next
   and that dead rows lie ahead of live ones, and ``a_row_count`` and
   ``a_stream_open`` tie the issuer's row count per id and its open ids to
   the rows and streams in flight. With them the step first failed on
   ``a_stream_member`` for the issuer's cursor, from a state in which the
   issuer and the merger held streams of the same feed, which the pick never
   allows, and ``a_stream_feeds`` now states that. The step then fails on
   ``a_stream_list``, ``a_stream_member`` and ``a_stream_order`` for the
   rows of the merger's stream, which need invariants between a stream that
   the merger holds and its feed's list state. The earlier failure on
   ``a_owner_back``, from a state in which the page chain of the recovery
   lane's waiting frame does not match the pages that the frame owns, also
   still needs invariants on the commit slot of a write port.

Properties 1 and 2 (``order_prove``)
   The proof was tried at the top harness, because commit and skip are decided
   in ``jfh_arb``, in the drain of ``jfh_gapbuf`` and in the order in which
   ``jfh_out`` takes their segments, and a contract between those units would
   have to carry each feed's expected sequence across all three. The induction
   leaves out the page and progress assertions (``JFH_ORDER_PROVE``), which
   belong to properties 3 and 4. Invariants that tie the record monitor to the
   beat stage of ``jfh_out`` (its next message sequence, the output register,
   the segment at the head of its queue, and the message count that the END
   item carries through the item queue and the walker) took ``a_msg_next`` and
   ``a_end_msgs`` out of the counterexample. The step now fails on
   ``a_commit_next`` from a state in which the monitor's expected sequence of
   a feed and the next frame of that feed do not agree. Closing it needs the
   relation between each feed's expected sequence, the frontier and drain
   point of ``jfh_arb`` and ``jfh_gapbuf``, and every segment in flight to the
   output, which has not been written.

Property 1 within a frame (``frame_prove``)
   The same harness with ``a_commit_next``, ``a_gap_next`` and ``a_gap_count``
   also left out (``JFH_FRAME_PROVE``) checks only that the MSG records of one
   frame are consecutive and that its END record matches them. It was tried
   to see whether that part closes on the invariants of the beat stage
   alone. Each step asked for one more fact about the output register and the
   item and segment queues (an END in the output register is a last beat and
   follows an item pop that left the stage fresh, a last MSG beat in it does
   not), and the step now fails on ``a_walk_count``, the message count that
   ``jfh_out_walk`` keeps for the frame it is walking. Closing it needs the
   walker's field position and message index against the frame's header.

Unit harnesses
--------------

``jfh_gapbuf_prove`` drives ``jfh_gapbuf`` alone. Each lane keeps one frame
in flight. It reserves the pages of the frame, then writes the header with
the same page count and the area words, and the last word may carry an FCS
error. Sequences on a list start no earlier than one below the end of the
previous frame and end after it. A fill list has one writer lane at a time,
as the head lock of ``jfh_arb`` gives: a lane starts a fill of a feed only
while no other lane has a fill of that feed that has started and not yet
retired or been refused, and two lanes never start fills of one feed in the
same cycle. Drain point sets, loss closes (one pending per feed) and epoch
closes are free, and disable closes and feed clears are left out. In the
bound checker, ``a_no_leak`` applies once ``jfh_gapbuf`` shows no busy feed,
no active or held write port and no pending release for two cycles in a
row.

An earlier form of the fill rule kept one flag per feed, which the retire of
a lane's first fill cleared while its second fill of the same feed was
still in flight, so two lanes could hold frames of one fill list. The owner
invariants below failed on such a trace at step 11 (``a_back_full``), where
the old page assertions had passed.

Page owners
-----------

The gap buffer harness gives every page a ghost owner: the free list, the
open frame of a write port, the frame of a write port waiting for its commit,
a list of a feed, the orphan slot of a list, or the release queue of a
drain. The owner moves at the grant of the free list, at the handoff of a
frame to its commit slot, at the commit (and to the orphan slot when an empty
list takes a frame that starts on a new page), at a drain's page change and
at every release that the free list accepts. A page's place is read from the
design state: the unused range, the ring, the ring read in flight, the
pending ring write and the prefetch of the free list, the page log and the
spare page of a write port, the chain through the link RAM from a frame's
start page or a list's head page to its end page, the orphan slot, and the
entries of the release queue. The list head includes a drain's head update
that has not yet reached the list state.

================================================  ==================================================
invariant                                         statement
================================================  ==================================================
``a_owner_free``                                  a page lies exactly once in the free list when its
                                                  owner is the free list, and nowhere in it
                                                  otherwise
``a_owner_front``                                 the same for the page log and spare page of a
                                                  write port's open frame
``a_owner_back``                                  a page is on the chain of a frame waiting for its
                                                  commit exactly when that frame owns it
``a_owner_list``                                  a page is on a list's chain exactly when the list
                                                  owns it
``a_owner_orphan``                                the orphan slot of a list holds exactly the pages
                                                  it owns
``a_owner_relq``                                  the release queue of a drain holds each of its
                                                  pages once
``a_owner_bitmap``                                the page monitor marks a page free exactly when
                                                  the free list owns it
``a_list_chain``, ``a_back_chain``                every list's chain reaches its tail page, and so
                                                  does the chain of a waiting frame
``a_front_*``, ``a_back_*``, ``a_release_index``  an open frame starts at its list's tail, or at the
                                                  end of the frame ahead of it on the port, its
                                                  pages are linked in log order, and an aborted
                                                  frame releases only pages of its log
``a_fill_pending``, ``a_fill_single``             the harness count of a lane's fills equals its
                                                  frames at each step, and one lane holds a fill
                                                  list
``a_stream_*``, ``a_open_*``, ``a_issuer_*``      a drain's streams, its row queues and the store's
                                                  reads in flight name pages in chain order from the
                                                  held page
``a_row_age``, ``a_row_age_order``                rows lie in stream order, the oldest possible
                                                  being the stream whose id the issuer takes next,
                                                  and rows of finished streams lie ahead of the
                                                  live ones
``a_row_count``, ``a_stream_open``,               the issuer's count of rows per stream id equals
``a_stream_feeds``                                the rows in flight with that id, its open ids are
                                                  those of the merger's stream and the streams
                                                  waiting for it, and a waiting stream is of
                                                  another feed than the merger's
``a_ring_*``, ``a_prefetch*``, ``a_fresh``        pointers and counts of the free ring and the
                                                  prefetch agree, and ``a_free_parts`` ties the free
                                                  count to the free list
================================================  ==================================================

The invariants are assertions of ``owner_bmc``, so they hold to its depth
and are bounded results as they stand. They are the strengthening that the
induction of ``a_alloc_free``, ``a_release_held`` and ``a_free_count``
needs, and section Induction shows where they still fall short.
In simulation the checker ``jfh_gapbuf_stream_chk``, bound into
``jfh_gapbuf_drain``, numbers the streams in full and carries each row's
stream number from its read grant to its queue head. It asserts that the
merger takes only rows read for its own stream (``a_row_alias``), that a
row of a finished stream leaves the queue head in the cycle it gets there
(``a_row_dead``), and that no row of an open stream is dropped
(``a_row_live``), so every simulation at every build checks the stream ids
without relying on them.

``jfh_recover_prove`` drives ``jfh_recover`` alone with a hold of 2 ns
(1 cycle), one retry, a timeout of 8 ns (4 cycles) and one request token
every 4 cycles. The feed view, the hole events, the request ready and the
cycles in which the feed table of ``jfh_arb`` takes an offered loss are free,
with two rules taken from ``jfh_arb``. A loss that ``jfh_arb`` takes is
popped, so the same head gap does not show in the next cycle. A head lock
that is released stays free for at least two cycles. Its ``a_gap_progress``
ends at the loss, with a bound of 52 cycles, and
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
