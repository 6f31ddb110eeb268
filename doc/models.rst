Protocol models
===============

The ordering and replay rules of the feed state, with the quota refusal, the
live head fill past N, the disable and the drain's hole report of the present
design, are checked in two Murphi models. The feed model follows the messages
of one feed at the smallest size where requests collide, and the pipeline
model follows the feed table's read, decision and write stages cycle by cycle.
Both are checked with rumur, and the C that rumur generates is compiled with
``gcc -O2 -mcx16``. Idle fields (empty queue slots, free locks and their saved
values, consumed list entries) are undefined so that they do not multiply the
states.

``model/run.sh`` builds and runs both models, each once per plan, in
``build/model`` and exits non-zero when any run reports an error. Its second
argument is the number of checker threads (2 by default). The models are not
part of CI.

Results
-------

==========================================  ==========  ============  ==========  ========
run                                         states      rules fired   check time  result
==========================================  ==========  ============  ==========  ========
feed model, heartbeat and session plan      9,659,622   61,340,182    185 s       passed
feed model, plan of single frames           5,555,249   34,738,836    102 s       passed
feed model, plan of three sessions          4,571,813   28,779,880    96 s        passed
feed model, lines framed differently        4,531,013   26,651,126    76 s        passed
feed table pipeline model, first plan       126,064     2,616,176     104 s       passed
feed table pipeline model, hole report      6,160       112,430       7 s         passed
feed table pipeline model, declared loss    11,882      304,106       12 s        passed
==========================================  ==========  ============  ==========  ========

These runs are of the models with this release's rules and the cut plans
given below. They used two checker threads on a machine shared with other
builds, at a load of about 18 on 8 cores. The feed plans took 268 s, 149 s,
123 s and 110 s of CPU time, and the pipeline plans 169 s, 12 s and 22 s.
The times exclude compiling the generated C, which takes about a minute for
each feed run. A cover point that is never reached counts as an error.

Feed model
----------

The model contains one feed, lines A and B of its pair and the recovery line.
It runs with four publisher plans, chosen by the constant ``PLAN``. In the
first the publisher sends [1,2), [2,4), a heartbeat that carries 4, [4,5), and
a frame [1,2) of a second session, and the hole FIFO holds two holes. In the
second it sends [1,2), [2,3), [3,4), [4,5) and [5,6), and the hole FIFO holds
one hole, so that two holes already overflow it. In the third it sends [1,2)
of session 1, [1,2) and [2,3) of session 2 and [1,2) of session 3, so that a
third session can meet an old epoch that is still draining. In the fourth the
two lines are framed differently: A carries [1,2), [3,4) and a heartbeat that
carries 5, and B carries [1,2) and [2,5), so that B's second frame can be a
live head fill that ends past N. Each live line delivers its plan in order or
loses any frame of it, and every frame ends good or bad. The retransmit server
answers with any range of one or two messages of the current session while a
committed hole is open, at most twice (once in the second plan). jfh_recover
is reduced to a loss declaration that may come at any time while a committed
hole is open, even under the head lock, which covers the hold time, the
timeout, the retries and quota pressure. The declaration carries the epoch and
the F of the committed view, and jfh_arb decides it when the head lock is
free. The output grant is a free choice at every decision.

The buffer quota refuses any frame that would be buffered (an append, a
marker, a fill or a session change) as a free choice, up to ``QMAX`` frames in
a run, and always while the lists are full. A refusal declares the committed
head gap lost at once. A refused append or heartbeat that starts after N
opens hole [N, s) with a lose mark, moves N to s and holds the tail lock until
its END, when no other hole is open (a hole that a fill in flight closed
counting as open, and a head gap that an earlier refusal declared lost or
that carries the lose mark not counting). A refused session change takes
both locks, changes the session at its END good, moves N to s and opens
[1, s) with a lose mark. Every other refused frame is dropped. In the fourth
plan the feed may also be disabled once while traffic runs. No later frame
is decided, and once no frame holds a lock and any epoch close has finished,
every hole is declared lost and the drain gives a GAP record for every range
up to N that no buffered frame covers.

The state holds the feed fields of jfh_arb: N, F_fill, the drain point D with
its epoch, the hole FIFO and its overflow flag, gap_hi, the session and the
epoch, the head and tail locks with the values their decisions replaced, and
the backlog. jfh_recover contributes one pending declaration with its tag and
whether a refusal made it. jfh_gapbuf contributes the fill list and the
buffered list with up to three entries each, the pending loss, the epoch close
and the disable close. A consumer at the output keeps the next sequence it
expects per session.

======================================  ==========================================
property                                how it is checked
======================================  ==========================================
each sequence commits at most once,     every committed range (a cut-through frame
in order, and nothing is skipped        at its END good, a drained frame when it
without a GAP                           leaves its list) and every GAP must start
                                        at the consumer's next sequence
an SES record closes a complete epoch   at the SES record the consumer has reached
                                        the old epoch's N
a disable leaves no hole without a GAP  when the disable's drain has finished, the
                                        consumer has reached the N of the feed
no lock or buffered frame is orphaned   a held lock belongs to the first frame of
                                        its line, and at the end of traffic both
                                        locks are free, the backlog is zero and
                                        every accepted sequence was delivered
no deadlock, and every hole ends in a   deadlock detection in mode ``stuck``, with
fill or a GAP                           one rule that keeps the finished state
                                        live, and that state requires an empty
                                        hole FIFO with no overflow
F stays within the feed                 F is at or before N except while an epoch
                                        closes or the hole FIFO has overflowed
unexpected messages                     assertions on a lock taken twice, a pop of
                                        an empty hole FIFO, a drained frame that
                                        starts past D, an empty head gap, a hole
                                        report without a hole, a full list, an
                                        aborted fill whose holes no longer fit,
                                        and a refused frame's hole that does not
                                        fit
======================================  ==========================================

Cover points report the cut-through, head fill, recovery fill, marker and
session-change decisions, aborted cut-through and fill frames, a frame that
waits behind a lock, both locks held by different lines, a fill decided under
the tail lock of the other line, hole FIFO overflow, a hole pushed out by an
aborted fill, a drain hole report, a dropped loss declaration, a third session
refused while the old epoch drains, GAP and SES records, a feed delivered to
the end of its plan, a live head fill past N and its abort, a refused fill, a
refused first frame, a refused frame that opens a hole, one that opens it
behind a head gap an earlier refusal declared lost and one that another open
hole keeps closed, a refused session change, an old-epoch GAP that no buffered
entry ends, and at a disable an undecided frame dropped, holes and a refused
frame's hole open at the close, and its GAP records. Covers that a plan cannot
reach are removed from its run.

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
* A live frame that would be dropped between F and N waits for a held tail
  lock when it ends after the N that the lock saved, so that the tail
  frame's END bad does not lose it. The rule was added after counterexample
  9.
* Sessions are small integers ordered by value, and the feed starts on the
  session of its first frame. An older session is stale, and a newer one is
  a session change unless the old epoch is still closing, in which case the
  frame is refused (counterexample 8).
* A loss declaration is decided when the head lock is free, no loss is
  pending and no epoch is closing. It applies when its epoch is the feed's
  and its F lies in the committed head hole, and is dropped otherwise. A
  declaration applied to whichever hole is at the head, without the tag or
  without waiting for the head lock, gives a consistent record stream in the
  model, because the hole it removes still ends in a GAP record. What the tag
  prevents, a loss of a hole that was never requested, is a matter of the
  recovery policy, so the model checks the tagged rule but has no
  counterexample for it.
* A refused frame is refused at its decision, after the deferrals of step 2.
  A refused append or heartbeat that may open a hole therefore waits for the
  tail lock, and a refused session change for both locks, as the frames that
  the buffer takes do.
* "A head gap that the refusal of an earlier frame has declared lost" is
  read literally. The refusal of a frame declares the head gap lost, but the
  same frame still finds that gap open and opens no hole of its own. A hole
  opened by a refused frame counts as declared once it is the head gap,
  because it is declared lost at once.
* The first frame after enable is started by step 3 before the buffer is
  asked, so a refused first frame starts the feed with N and F at s and
  takes the tail lock until its END. Its END bad returns the feed to not
  started. The Interface specification does not say whether a refused first
  frame starts the feed.
* A live head fill that ends past N (step 9) takes both locks, closes every
  hole in the FIFO and past it, sets F_fill and N to e and goes to the fill
  list trimmed to F. Its END bad restores the feed fields that the locks
  saved.
* An in-order frame (step 8) waits while a GAP record of a declared loss or
  an epoch close is on its way with nothing of the feed buffered, and is
  then decided again. The epoch close was added after counterexample 10.
* An epoch close gives a GAP record for every old-epoch range up to the old
  N that no buffered entry covers, whether or not a buffered entry ends it.
  Before the refused frame's hole, every hole other than the head hole ended
  at a buffered entry.
* The disable's close waits until no frame holds a lock and any epoch close
  has finished. A declaration pending at the disable is dropped, because the
  disable declares every hole lost.

Left out
~~~~~~~~

* Each line holds one frame before its decision. With two, the run passed
  8 million states after four minutes with 4 million still queued and was cut
  down, so a line's second frame waiting behind a deferred first frame is not
  explored.
* Only the third plan lets a frame of a later session start the feed. The
  first and second plans start on session 1, because with later starts the
  first plan passed 11 million states and was cut down.
* The declaration of jfh_recover on a timeout is formed only while the head
  lock is free, as the view that jfh_recover reads allows. In the first,
  second and fourth plans it is decided in the same step, as jfh_arb takes
  an offer in the cycle it sees it. Only the third plan keeps such a
  declaration pending across fills and session changes, because a pending
  declaration in the first plan took the run past 7 million states. The
  declaration that a refusal makes stays pending in every plan until the
  head lock is free.
* The third plan has four frames. With a fifth frame of session 3 the run
  passed 6 million states and seven minutes and was cut down.
* In the second plan the retransmit server sends one response. With two, as
  in the other plans, the run took 12,839,827 states and 312 s, past five
  minutes, because a refusal on full lists now declares the head gap lost
  and may open a hole, so it was cut down.
* Quota refusals by free choice run only in the third and fourth plans (one
  and two refusals). In the first and second plans a frame is refused only
  while the lists are full, because one free refusal took the first plan
  past 11 million states after three minutes with 2 million queued, and it
  was cut down. A refused heartbeat and a refused frame behind a declared
  head gap are therefore reached only in the fourth plan, and a refused
  session change only in the third.
* The disable runs only in the fourth plan, which has no session change, so
  a disable that meets an epoch close is not explored. Enable after a
  disable, quota floors, other feeds of the pair, output stalls and
  line-buffer overflow are not modeled.
* The hole FIFO overflow is reached only with the second plan, whose FIFO
  holds one hole, and in the fourth plan when a refused frame's hole and a
  second hole meet. A refused frame's hole is opened only when it fits in
  the FIFO together with the holes that a fill in flight closed, which in
  the second plan means only when no fill is in flight (case 15). The second
  plan has no heartbeat and no session change.
* The model checks safety and the finished state. A hang in which frames go
  on arriving and every later frame is refused (a quota below every frame
  on a feed that one line carries) cannot show in a finite plan, because
  losing every frame is a legal outcome of the model.

Feed table pipeline model
-------------------------

The model contains the table entry of one feed (N, F_fill, the end of the
kept hole, the overflow flag, the head and tail locks with their ranges and
the values they replaced), the drain point D, the buffered sequences not yet
handed over, the drain's hole report on its way to ``jfh_arb`` and a
declared loss whose GAP record has not been handed over, with the stages of
``jfh_arb`` as built: a line reads the entry in one cycle, fires in the next
(s1), is classified in the one after (s2) and writes at the end of the third
(s3). There is no forwarding. Every cycle is one rule, in this order:

#. Lock holders reach their END and update the entry directly. A frame still
   in the stages may end too, and its END then travels with its write.
#. Decisions at s3 are resolved and written. A deferred frame returns to its
   line, and a frame that ended bad before its write changes nothing.
#. Decisions at s1 are classified on the entry they read, with D, the
   backlog and the loss as they stood at the read.
#. A pending hole report waits while the head lock is held. Once it is free,
   the report holds every new decision of the feed back, and it is pushed
   as the kept hole from F, or dropped when it ends at or before F, in the
   first cycle in which no decision is at s1 or s2. The push is a write of
   the entry.
#. A loss declaration of the committed head gap may be taken when the head
   lock is free, no decision is at s1 or s2, no line is ready to fire and no
   earlier loss is on its way. It pops the hole, moves F_fill as a fill that
   closes it would, and is a write of the entry.
#. One ready line fires, unless a decision that writes the entry is at s2 or
   s3, a hole report holds the feed, or the line's read took place in a cycle
   in which the entry was written. The line is chosen freely, which covers
   the arrival order that ``jfh_arb`` uses between the recovery lane and the
   pair.
#. The drain may hand over the loss's GAP record when D is at its start, or
   the buffered sequence at D. With the overflow flag set, no kept hole and
   the head lock free in the entry as it stood at the start of the cycle, it
   may instead report the range from D to the lowest buffered sequence,
   while no other report is on its way. The overflow flag clears when no
   hole is kept and nothing is buffered.
#. New frames arrive or are lost, and every waiting line reads the entry as
   it stood in this cycle.

A decision that drops or defers a frame writes nothing and holds nothing
back. An in-order decision is deferred while a loss is on its way with
nothing buffered, and is cut through only when nothing was buffered at its
read. The model runs three plans, chosen by the constant ``PLAN``.

* In the first, lines A and B each carry [1,2), [2,3) and [3,4), and the
  recovery line a response [1,2) while a hole is open, so headers of the
  three lines reach the same feed zero to three cycles apart in every order,
  ENDs fall between a read and its write, and a frame of one line can lie
  inside the hole that a tail-lock frame of the other line opened.
* In the second, [1,3) is a hole past the FIFO with [3,4) buffered and N at
  4. Line A and the recovery line each carry [1,2) and [2,3), so the drain's
  report of the hole meets head fills in every stage, under the head lock
  and after the fill has moved F.
* In the third, [1,2) is the kept hole of a refused frame, nothing is
  buffered and N is 2. Lines A and B carry [2,3) and the recovery line a
  response [1,2), so the loss declaration and its GAP record meet in-order
  frames in every stage.

At every write the model classifies the frame again on the entry as it
stands, with D, the backlog and the loss as they stood at the read, and
requires the same outcome, and requires the write of the snapshot's outcome
to equal the atomic decision on that entry. It also checks that no two writes
land in one cycle, that no sequence is accepted twice by decisions that stand
(a sequence may be accepted again while a hole is open past the FIFO, or
once the drain has handed it over), that a cut-through frame starts at D,
so that every record of the feed before it has been handed over, that F lies
at or before N and before the end of the kept hole, and that a held lock
belongs to a frame in flight. Each cycle has a step in which nothing
happens, so only these safety properties are checked and deadlock detection
is off.

With a hole past the FIFO, F follows D, so a fill can accept a range that is
already buffered, or that the drain handed over after the fill's read. The
drain skips the covered copy, which the feed model checks, so the pipeline
model allows these second acceptances (case 14).

==============================================  ====================================
variant                                         result
==============================================  ====================================
as built, each plan                             passed
no hold behind a writing decision               decision differs from the current
                                                entry, case 5
read in the cycle of a write not held back      decision differs from the current
                                                entry, case 6
a duplicate inside a held tail frame's hole     decision differs from the current
dropped, not deferred                           entry, case 9
hole report pushed while a decision is at s1    write differs from the atomic
or s2, second plan                              decision, case 12
hole report not dropped when it ends at or      F at the end of the kept hole,
before F, second plan                           case 13
hole report pushed while the head lock is       passed
held, second plan
in-order frame not deferred while a loss is on  cut-through frame overtakes a record
its way, third plan                             of its feed, case 11
==============================================  ====================================

The failing variants are not shipped. The first two are obtained by removing
the hold or the ``dirty`` test from the firing step, and show that the checks
catch a missing hold. They were run on the earlier plan, in which each live
line carried [1,2) and [2,4). The third removes the deferral of step 11's
drop from the classification and was run on the plan of three frames. The
last four change one condition each and were run on the present model. The
wait of a hole report for the head lock is not needed in the second plan.
Without it, a fill's END bad removes a hole that was pushed under its lock,
and the drain reports the hole again.

Counterexamples
---------------

Cases 1 to 9 are each written as a directed top-level test. Cases 10 to 15
have no test yet. Observed is what the model showed with the rule as it
stood.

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
   every frame of the second session on both lines was stale. Sessions are
   now ordered by value, so A's older frames are stale and the feed stays on
   the second session.

4. **Session change leaves F_fill behind.** Stimulus: A's session-change
   frame [1,2) of the second session ends good, A then sends [4,5) of the
   second session while [2,4) is lost on both lines, and the hole is
   declared lost. Expected: GAP first=2 count=2 after the messages of
   [1,2). Observed: F_fill stayed at 1 behind the buffered session-change
   frame, the loss took [1,4), the drain delivered [1,2) and moved D past
   the loss's first sequence, and the GAP was never emitted.

5. **Decision not held behind a writing decision** (the failure DR-3 of the
   design review). Stimulus: B's header for [1,2) is decided as an append,
   and A's copy fires one or two cycles later, before B's write lands.
   Expected: A's copy sees B's tail lock and waits. Observed without the
   hold: A's copy was classified on the old entry as an append of its own.
   The test sends the headers of A, B and the recovery lane one, two and
   three cycles apart.

6. **Read in the cycle of a write.** Stimulus: B's append is written in the
   cycle in which A's copy reads the entry, and A fires in the next cycle,
   when B has left s3. Expected: A's copy reads again and waits for B's lock.
   Observed without the ``dirty`` test: A's copy used the entry from before
   B's write. In an earlier plan with forwarding, ENDs had to travel the
   write pipeline too. As built, a lock holder's END updates the entry
   directly, and a frame that ends before its own write takes no lock.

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

8. **Third session while the old epoch closes.** Stimulus, with the third
   plan: A's [1,2) of session 1 cuts through, A loses [1,2) of session 2 and
   delivers [2,3) of session 2, which changes the session with hole [1,2).
   Before the drain has closed session 1, A's [1,2) of session 3 arrives.
   Expected: the frame is refused, and the feed stays on session 2 until its
   SES record. Observed when it is taken: the epoch bit returned to session
   1's value, the drain treated the buffered frame of session 2 as part of
   the closing epoch, and a message of session 2 was committed before its
   SES record.

9. **Duplicate inside the hole of a tail frame that aborts.** Stimulus: both
   lines lose [1,2), B loses [2,3) too, and B's [3,4) is appended with hole
   [1,3) and ends bad. A's [2,3) arrives around that END. Expected: A's
   frame is decided after B's END, as new data when the END is bad.
   Observed: A's frame lay between F and N and was dropped as a duplicate
   when its read saw B's tail lock, and taken as new data when the read came
   after the END, so the outcome turned on the cycle of the END relative to
   the table read. When the lock was truly held, the range was lost from
   both lines at B's END bad, against the rule that a winner's END bad never
   loses what the other line delivered. The unit tests ``arb_end_race`` and
   ``arb_random_recovery_s10`` cover it.

10. **In-order frame ahead of the SES record of a refused session change.**
    Stimulus, with the third plan: A's [1,2) of session 1 cuts through, and B
    loses it. The quota refuses A's [1,2) of session 2, which changes the
    session at its END good with N at 1, opens no hole and leaves nothing of
    the feed buffered. B's [1,2) of session 2 then arrives. Expected: the SES
    record, then B's frame. Observed with the wait of an in-order frame
    limited to the GAP record of a declared loss, as the Interface
    specification states it (Decisions): B's frame was in order with
    nothing buffered, so it cut through, and a message of session 2 was
    committed before the SES record. The same holds for the GAP records of
    the old epoch's holes, which a refused session change also leaves with
    nothing behind them. The specification gives this order (Session
    change) but the wait that keeps it only for a declared loss. The model
    now holds an in-order frame back while an epoch close is on its way with
    nothing buffered. The specification has since gained that wait, and the
    design follows it (top-level ``refuse_session_copy``).

11. **In-order frame ahead of the GAP record of a refused frame's hole.**
    Stimulus, with the fourth plan: A's [1,2) cuts through, and B loses it
    and delivers [2,5). The quota refuses A's [3,4), which opens hole [2,3)
    with N at 3. The hole is declared lost at once, F moves to 3 and nothing
    is buffered. B's [2,5) is then in order with its first message trimmed.
    Expected: B's frame waits until GAP first=2 count=1 has been handed over,
    then cuts through [3,5). Observed without that wait: [3,5) was committed
    ahead of the GAP record. The Interface specification has the rule
    (Decisions), and the run confirms it is needed. The third plan of the
    pipeline model shows the same at cycle level when the wait is removed.

12. **Drain hole report pushed while a decision is in flight.** Stimulus,
    with the second pipeline plan: [1,3) is a hole past the FIFO and [3,4)
    is buffered. A's [1,2) is a head fill that ends good, F_fill moves to 2
    and the drain hands the frame over (D 2). A's [2,3) reads the entry, which
    shows no kept hole, and fires. The drain reports hole [2,3), and
    ``jfh_arb`` pushes it while A's decision is at s2. Expected: the report
    waits for A's write and is then dropped, because F is 3. Observed
    without the hold: A's write, formed from a snapshot without the hole,
    moved F_fill to 3 and did not pop the kept hole [2,3), so F reached the
    end of an open hole and the write differed from the atomic decision.

13. **Drain hole report pushed below F.** Stimulus, with the second
    pipeline plan: A's [1,2) is a head fill that ends good and is handed
    over (D 2). A's [2,3) is written as a head fill (F_fill 3) in the cycle
    in which the drain, from the view at the start of that cycle, reports
    [2,3). The report waits for A's head lock and is pushed at A's END good.
    Expected: the report ends at F and is dropped. Observed when the report
    is pushed as it came: the kept hole ended at F, so the head gap [F, H)
    was empty and a request for it would have a count of zero, or in serial
    arithmetic one that reaches past N.

14. **Fill of a hole past the FIFO and the range that follows it.** Stimulus,
    with the third pipeline plan run with [2,3) and [3,4) on each live line:
    the recovery line's fill [1,2) is written and ends bad in the cycle in
    which B's append [3,4) is written. B's append, read while no hole was
    kept, meets the restored hole [1,2), so its hole [2,3) lies past the
    FIFO. The loss of [1,2) is declared (F_fill 2). A's [2,3) is a head fill
    and moves F_fill to 3, and A's [3,4) then reads F = 3 and is a head fill
    of the range that B buffered. Observed: [3,4) was accepted twice. The
    drain skips the covered copy, so the records are right, but the
    Interface specification (Gaps and recovery) gives F as the larger of the
    end of the last kept hole to close and D, which is 2 here, so A's [3,4)
    lies between F and N and is a duplicate (step 11), counted in
    ``LINE_DUPLICATES``. The model, like the plan, moves F_fill with a fill of
    a hole that is not kept. With the specification's F, a second copy of
    A's [2,3) would itself be a head fill accepted twice, and the
    specification does not say that such a frame is accepted and skipped.
    Either the specification or the design must change, and until then the
    counters of such a frame differ. The same run showed that D can move
    between a decision's read and its write while a hole is not kept. A
    frame read as a head fill is then a duplicate on the current entry, so
    the model takes D at the read, as it takes the entry.

15. **Refused frame's hole behind a fill in flight that aborts.** Stimulus,
    with the second plan and its one-hole FIFO: A's [1,2) and [3,4) are
    buffered, with hole [2,3). B's [2,3) is decided as a fill and closes the
    hole while its frame is still arriving, so the backlog reaches three.
    The lists are full, so A's [4,5) is refused, which declares the head gap
    lost, and A's [5,6) is refused too. The FIFO is empty and the head gap
    has been declared, so A's [5,6) opens hole [4,5) with N at 5. B's frame
    then ends bad. Expected: hole [2,3) is open again and hole [4,5) ends
    in a GAP record. Observed: the fill's END bad put [2,3) back at the head,
    [4,5) no longer fit and fell off the back of the FIFO, and no buffered
    frame ends it, so the drain never reported it and N stayed one past the
    last record. The model now counts the holes that a fill in flight closed
    as open, and opens a refused frame's hole only when those holes and the
    new one fit. No plan reaches a fill that closes two kept holes while a
    refused frame follows it, but by the same steps the design's FIFO of two
    holes overflows when one fill in flight closes both. The Microarchitecture
    manual (Page reservation) writes the refused frame's hole while the hole
    FIFO is empty and ``hole_overflow`` is clear, which such a fill allows,
    and the Interface specification (Gaps and recovery) did not say whether
    a hole that a fill in flight closed still counts as open for the
    refused frame. It now counts as open, and the design opens no refused
    frame's hole while a fill of the feed is in flight (unit test
    ``arb_refused_under_fill``).

