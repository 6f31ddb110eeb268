Protocol models
===============

The ordering and replay rules of the feed state are checked in two Murphi
models. The feed model follows the messages of one feed at the smallest size
where requests collide, and the pipeline model follows the feed table's read,
decision and write stages cycle by cycle. Both are checked with rumur, and the
C that rumur generates is compiled with ``gcc -O2 -mcx16``. Idle fields
(empty queue slots, free locks and their saved values, consumed list entries)
are undefined so that they do not multiply the states.

``model/run.sh`` builds and runs both models in ``build/model`` and exits
non-zero when either reports an error. The models are not part of CI.

Results
-------

========================================  ==========  ============  ==========  ========
run                                       states      rules fired   check time  result
========================================  ==========  ============  ==========  ========
feed model, heartbeat and session plan    7,123,363   46,464,696    249 s       passed
feed model, plan of single frames         9,393,763   59,395,098    281 s       passed
feed table pipeline model                 2,385       48,338        1 s         passed
========================================  ==========  ============  ==========  ========

The times were measured on one 8-core machine of the project and exclude
compiling the generated C, which takes about a minute for each feed run. The
run of single frames is close to the five-minute limit. A cover point that is
never reached counts as an error.

Feed model
----------

The model contains one feed, lines A and B of its pair and the recovery line.
It runs with two publisher plans, chosen by the constant ``PLAN``. In the
first the publisher sends [1,2), [2,4), a heartbeat that carries 4, [4,5),
and a frame [1,2) of a second session, and the hole FIFO holds two holes. In
the second it sends [1,2), [2,3), [3,4), [4,5) and [5,6), and the hole FIFO
holds one hole, so that two holes already overflow it. Each live line
delivers the plan in order or loses any frame of it, and every frame ends
good or bad. The retransmit server answers with any range of one or two
messages of the current session while a committed hole is open, at most
twice. jfh_recover is reduced to a loss declaration that may come at any time
while a committed hole is open, which covers the hold time, the timeout, the
retries and quota pressure. The output grant is a free choice at every
decision.

The state holds the feed fields of jfh_arb: N, F_fill, the drain point D with
its epoch, the hole FIFO and its overflow flag, gap_hi, the session, the
previous session and the epoch, the head and tail locks with the values their
decisions replaced, and the backlog. jfh_gapbuf contributes the fill list and the
buffered list with up to three entries each, the pending loss and the epoch
close. A consumer at the output keeps the next sequence it expects per
session.

======================================  ==========================================
property                                how it is checked
======================================  ==========================================
each sequence commits at most once,     every committed range (a cut-through frame
in order, and nothing is skipped        at its END good, a drained frame when it
without a GAP                           leaves its list) and every GAP must start
                                        at the consumer's next sequence
an SES record closes a complete epoch   at the SES record the consumer has reached
                                        the old epoch's N
no lock or buffered frame is orphaned   a held lock belongs to the first frame of
                                        its line, and at the end of traffic both
                                        locks are free, the backlog is zero and
                                        every accepted sequence was delivered
no deadlock                             deadlock detection in mode ``stuck``, with
                                        one rule that keeps the finished state
                                        live
F stays within the feed                 F is at or before N except while an epoch
                                        closes or the hole FIFO has overflowed
unexpected messages                     assertions on a lock taken twice, a pop of
                                        an empty hole FIFO, a drained frame that
                                        starts past D, an empty head gap, a hole
                                        report without a hole, a full list, and an
                                        aborted fill whose holes no longer fit
======================================  ==========================================

Cover points report the cut-through, head fill, recovery fill, marker and
session-change decisions, aborted cut-through and fill frames, a frame that
waits behind a lock, both locks held by different lines, hole FIFO overflow,
a hole pushed out by an aborted fill, a drain hole report, GAP and SES
records, and a feed delivered to the end of its plan. Covers of one plan
only are removed from the other plan's run.

Decisions made in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Sequence numbers are small integers, so serial-number wrap is not
  exercised.
* An END bad restores only the fields that its lock protects. The tail lock
  restores N and gap_hi and removes the hole it opened if that hole is still
  the last in the FIFO. The head lock restores F_fill and puts back the holes
  it closed ahead of any hole opened since. A newer hole that no longer fits
  falls off the back of the FIFO and sets the overflow flag, which was added
  after counterexample 7.
* A tail frame (append, marker or session change) moves F_fill to N at its
  END good when no hole is open and F_fill had reached the N that its lock
  saved. This is the rule "F_fill reaches the tail frame's end at its END
  good" of the Microarchitecture manual, section "Feed rules that settle open
  cases", applied to every tail frame.
* A list head is ready at or before D, and a marker at or before D is
  skipped, as in the Microarchitecture manual, section "Loss and close
  events".
* While a loss is pending and D equals its first sequence, the GAP record
  goes ahead of any list head.
* jfh_recover sees only committed holes, so the hole opened by a tail frame
  that has not ended is neither requested nor declared lost.
* A frame that needs buffer space while the backlog is three is refused and
  dropped, which stands in for quota pressure.
* A fill passes a held tail lock only when it ends at or before the N that
  the lock saved, and a recovery frame lands only when it also ends at or
  before N. Both rules were added after counterexamples 1 and 2 below.

Left out
~~~~~~~~

* Each line holds one frame before its decision. With two, the run passed
  8 million states after four minutes with 4 million still queued and was cut
  down, so a line's second frame waiting behind a deferred first frame is not
  explored.
* The feed starts on the first session. A first frame of the second session
  is dropped by the model, because of counterexample 3.
* Feed disable and enable, quota floors, other feeds of the pair, output
  stalls and line-buffer overflow are not modeled.
* The hole FIFO overflow is reached only with the second plan, whose FIFO
  holds one hole. The second plan has no heartbeat and no session change.

Feed table pipeline model
-------------------------

The model contains the table entry of one feed (N, F_fill, the end of the
open hole, the head and tail locks with the values they replaced) and the
drain point D. Every cycle is one rule, in this order:

#. The decision stage decides every lane that read the table in the previous
   cycle, line A first, then line B, then the recovery lane.
#. The ENDs of the cycle are applied, including the END of a frame decided in
   the same cycle.
#. D may move up to the committed F_fill.
#. Lanes with an early feed read the table, or a line loses its next frame.
#. Updates that are two cycles old are written to the table.

The decision stage uses the newest update of any lane that is at most
``BYPASS`` cycles old, and the value it read from the table when there is
none. END updates travel the same update pipeline as decisions. Lines A and B
each carry [1,2) and [2,4), and the recovery lane a response [1,2) while a
hole is open, so headers of A, B and the recovery lane reach the same feed
zero to three cycles apart in every order.

At every decision the entry that the stage uses must equal the entry of the
atomic order, in which every earlier decision and END was applied at once.
The model also checks that no sequence is accepted twice by decisions that
stand, that each lock is taken only when it is free, that a held lock belongs
to a frame in flight, and that the table equals the atomic entry whenever no
update is in flight. Each cycle has a step in which nothing happens, so only
these safety properties are checked and deadlock detection is off.

==============================================  ====================================
variant                                         result
==============================================  ====================================
``BYPASS`` 2, ENDs in the update pipeline       passed
``BYPASS`` 1                                    stale entry at a decision, case 5
ENDs written to the table directly              stale entry at a decision, case 6
==============================================  ====================================

Decisions made in the model: a write lands two cycles after its decision and
carries the whole entry. A deferred frame returns to its line and may be
presented again in any later cycle. The two failing variants are not shipped.
They are obtained by setting the constant ``BYPASS`` to 1 or ``END_BYPASS``
to false, and show that the checks catch a bypass one cycle short and ENDs
outside the pipeline.

Counterexamples
---------------

Each case is written as a directed top-level test. Observed is what the model
showed with the rule as it stood.

1. **Fill into the hole of a frame that then aborts.** Stimulus: A sends
   [1,2) good and then [4,5) with an FCS error and a long message, so that
   its END comes late. B lost [1,2) on its own line, and B's [2,4) header
   arrives while A's [4,5) is in flight. B then sends a heartbeat carrying 4.
   Expected: B's copy waits for A's END, then fills [2,4), and after A's END
   bad N and F are both 4 and no request is sent. Observed: B's fill lay
   below the start of A's frame and did not wait. It closed the hole that
   A's decision had opened, A's END bad put N back to 2 while F_fill was 4,
   B's heartbeat opened hole [2,4) again over buffered data, and the head gap
   [F, H) was [4,4), a request or GAP with a count of zero.

2. **Recovery response that runs past N.** Stimulus: [1,2) cuts through, a
   heartbeat carrying 4 opens hole [2,4), and the server answers with [2,3)
   and then [3,5). Expected: sequence 4 is not accepted from the response
   before a live line delivers it, and F never passes N. Observed: [3,5) was
   a head fill, the drain moved D to 5 while N was 4, so F passed N and every
   later live frame at or after N would be classified as a head fill.

3. **Feed enabled while its lines straddle a session change.** Stimulus: the
   feed is enabled when B already carries the second session and A still
   carries the first. B's [1,2) of the second session arrives first, then
   A's [1,2) and [4,5) of the first. Expected: the feed follows the second
   session and drops A's old frames as stale. Observed: the first frame
   adopted the second session with no previous session, A's frame then
   counted as a session change back to the first session, and from then on
   every frame of the second session on both lines was stale. This case is
   open. The model starts the feed on the first session.

4. **Session change leaves F_fill behind.** Stimulus: A's session-change
   frame [1,2) of the second session ends good, A then sends [4,5) of the
   second session while [2,4) is lost on both lines, and the hole is
   declared lost. Expected: GAP first=2 count=2 after the messages of
   [1,2). Observed: F_fill stayed at 1 behind the buffered session-change
   frame, the loss took [1,4), the drain delivered [1,2) and moved D past
   the loss's first sequence, and the GAP was never emitted.

5. **Feed table bypass one cycle short** (the failure DR-3 of the design
   review). Stimulus: B's header for [1,2) is decided as an append, and A's
   copy reads the table two cycles later, before B's write lands. Expected:
   A's copy sees B's tail lock and waits. Observed with ``BYPASS`` 1: A's
   decision used the old entry. The test sends the headers of A, B and the
   recovery lane one, two and three cycles apart.

6. **END applied outside the update pipeline.** Stimulus: B's frame [1,2)
   ends in the cycle of its decision (a 62-byte frame whose tlast is word 7),
   and A's copy reads the table in that cycle. Expected: B's END releases the
   tail lock and A's copy is a duplicate. Observed when the END writes the
   table directly: the END found no lock in the table because the decision's
   write had not landed, the decision's write then restored a tail lock that
   no END would release, and A's copy waited behind it for ever. ENDs must
   use the same write pipeline and bypass as decisions.

7. **Aborted fill whose hole no longer fits.** Stimulus, with the hole FIFO
   holding two holes: [1,2) cuts through, and A loses [2,3) and [4,5) while
   it delivers [3,4) and [5,6), so two holes fill the FIFO. The recovery
   line sends [2,3) with an FCS error, and while that fill is in flight A
   loses [6,7) and delivers [7,8), which opens a third hole. Expected: the
   aborted fill puts hole [2,3) back at the head of the FIFO, the newest hole
   falls off the back and sets the overflow flag, and the drain reports that
   hole later. Observed: the rules as planned have no outcome for this,
   because the FIFO was full when the fill's END bad put its hole back. The
   model reached the case with a FIFO of one hole.
