Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. Each row below is a failing case that held
against the plan, its severity, the fix now in the design, and the test or
run that covers it. Rows DR-1 to DR-13 come from the first review, rows
SR-1 to SR-6 from a second reading of the plan, and rows AR-1 to AR-5 from
the review of the amended plan (session order, drain run-ahead, locks, loss
and epoch rules).

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - label
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-1
     - With the output busy, [1000,1010) is appended. Both lines then lose
       [1010,1020) and B's copy goes to the fill list. The drain takes the
       fill list first, D jumps to 1020, and [1000,1010) is freed unsent.
     - data corruption
     - A list head is ready only when it starts at or before D, and the lower
       of two ready heads goes first.
     - unit test ``gapbuf_dr1``; top-level ``edge_dr1``
   * - DR-2
     - Cut-through frames never moved D, so a later appended frame was never
       ready and a later GAP began at a stale D. At 8 bits the stale D also
       broke the serial maximum.
     - hang, wrong GAP
     - D is set to s at the first frame and to e at each cut-through END
       good, and F uses D only within its epoch.
     - unit test ``gapbuf_dr2`` at 64 and 8 bits; top-level ``lost`` and ``edge_dr2`` at 64 bits and ``proof_dr2`` at 8 bits
   * - DR-3
     - A's header read the feed table one cycle before B's copy, and A's
       decision was not yet written. B was appended as new data and
       1000-1009 went out twice.
     - data corruption
     - The decision stage forwards every decision still in the
       read-to-write window on all lanes.
     - pipeline model ``jfh_feedtab_pipe``; unit test ``arb_dr3``; top-level ``sametime`` and ``review_model_5``. The RTL holds a decision behind one that writes the feed for up to three cycles instead of forwarding (see AR-1 and the microarchitecture manual)
   * - DR-4
     - A heartbeat opened hole [1000,1010) with a marker. The drain took the
       marker at once, so the range was skipped without GAP or never
       requested.
     - hang or skip
     - A marker is skipped only at or before D, and H comes from the hole
       FIFO.
     - top-level ``heartbeat`` and ``heartlost``; unit test ``gapbuf_dr4``
   * - DR-5
     - A leads B by three frames and loses one. After B's fill, F did not
       pass A's buffered frames, so each later B copy became another fill,
       doubling buffer writes and overflowing line buffers.
     - target miss
     - A FIFO of two holes per feed, and F_fill jumps to the next hole or to
       N when a hole closes.
     - top-level ``skew``
   * - DR-6
     - After a session change, F mixed the old epoch's D with new numbers and
       dropped new frames as duplicates. A lagging B on the old session
       switched the feed back.
     - data corruption
     - The previous session is kept and its frames are stale. D carries its
       epoch, and F uses F_fill alone across an epoch change.
     - top-level ``session``
   * - DR-7
     - A feed disabled with an appended frame in flight showed idle, was
       reconfigured and enabled, and the old frame linked into the new feed.
       Its floor had been released while its pages were held.
     - data corruption
     - A feed is busy until both locks are free, its backlog is zero and its
       lists are empty. Configuration writes to a busy feed are refused, its
       floor stays reserved, and enable clears all of its state. The disable
       closes the feed only after its decisions in flight have written the
       feed table and every buffered frame has joined its list.
     - top-level ``buffer_disable`` and ``buffer_reenable`` (a feed stays busy until its last record beat has left jfh_out); ``edge_disable`` and ``edge_inflight`` (disable while a fill or a hole-opening frame is in flight)
   * - DR-8
     - With the buffer engine lagging, a fill linked at its ingress END
       before its rows were written and the drain read stale rows. After END
       bad its pages were reused while rows were still staged.
     - data corruption
     - The END status travels with the frame through staging. The header row
       is written last, and the frame links or rewinds only after it retires.
     - unit test ``gapbuf_dr8``; formal task ``owner_bmc``
   * - DR-9
     - One frame per 256-byte cell used a 64 KiB quota in 9.5 us with
       96-byte frames, less than a 20 us round trip, so every gap was lost.
     - target miss
     - Frames are packed at row granularity in their list's pages, and quota
       is counted in pages. 64 KiB holds about 1,000 such frames.
     - top-level ``buffer_quota``
   * - DR-10
     - A zero-length message made a 96-byte frame need 16 output beats per
       14.5 cycles and put four boundaries in one word.
     - target miss
     - A zero message length is a framing error, so a frame needs at most 11
       beats and a word holds at most three boundaries.
     - top-level ``errors`` and ``throughput``
   * - DR-11
     - A recovery fill waited 180 cycles behind a live append's lock while 12
       more recovery headers arrived and overflowed an 8-entry queue.
     - data loss
     - Separate head and tail locks, so a fill below the append's start
       proceeds, and header queues of at least 24 entries.
     - top-level ``bigfill``
   * - DR-12
     - With one-message frames, eight drains each needed a row per two
       output beats, and with their rows in one bank the last drain idled
       five cycles.
     - target miss
     - Drains stream rows at up to one per cycle, banks serve drains round
       robin, and prefetch covers the documented worst wait.
     - top-level ``buffer_alldrain`` (1 idle cycle); unit test ``gapbuf_dr12`` still idles 5 cycles, see the known issues
   * - DR-13
     - One response covered 47 buffered frames, and the drain skipped them
       one descriptor read at a time, idling 141 cycles.
     - target miss
     - The drain streams its list at four times the output rate and skips
       covered frames ahead of the output.
     - unit tests ``gapbuf_dr13`` and ``gapbuf_trim``; top-level ``drain`` and ``drain_trim`` (1 idle cycle each)
   * - SR-1
     - F=10, hole [10,12), N=20. A's [20,30) is appended under the tail lock
       and B's copy deferred. A fill of [10,12) closes the last hole and
       F_fill jumps to the speculative N of 30. A then ends bad, B's copy is
       dropped as a duplicate, and [20,30) is never requested.
     - data loss
     - While a tail lock is held, closing the last hole moves F_fill only to
       the N saved in the lock.
     - top-level ``review_sr1``; unit test ``arb_tail_rule``
   * - SR-2
     - Holes at 10, 20 and 30 with a FIFO of two. After both queued holes
       fill, F_fill either jumps past 30 or follows D, which stops at 30
       with no gap known to recovery, so 30 is skipped or the feed stalls.
     - data loss or hang
     - An overflow flag blocks the jump to N. The drain reports the unknown
       hole [D, start) and jfh_arb pushes it as the head hole.
     - top-level ``review_sr2`` and ``review_sr2lost``; unit tests ``arb_overflow`` and ``gapbuf_hole_report``
   * - SR-3
     - A fill closes the hole and F passes the buffered data while the
       fill's rows still wait for their bank. The drain sends the buffered
       data first, D passes the fill, and the fill is skipped without GAP.
     - data loss
     - Drain readiness and marker skipping test against D, not F.
     - top-level ``review_sr3``
   * - SR-4
     - The head lock ended at the ingress END while the fill still waited
       for its buffer engine, so a recovery fill of the next range was
       written first and the fill list went out of order.
     - data corruption
     - A fill list has one owner from the decision until the fill retires,
       and other lanes' fills for the feed wait.
     - top-level ``review_sr4``; unit test ``arb_fill_owner``
   * - SR-5
     - With the output stalled, 5-9 buffered, D=5 and hole [10,12) lost, the
       drain emitted GAP first=5 count=7 and discarded 5-9.
     - data loss
     - A loss reaches the drain as an explicit range, and its GAP goes out
       only when D reaches the range's start.
     - top-level ``review_sr5``; unit test ``gapbuf_close_loss``
   * - SR-6
     - With A aborting every frame and B clean at 1,500 bytes, B's deferred
       copy and its next frame did not fit in a 256-word line buffer, so
       every second frame was dropped.
     - data loss
     - Line buffers hold 512 words, two full-size message areas, and the
       buffer engine closes a frame whose END bad has already arrived after
       one word. The buffer engine reads each buffered frame at its own
       line-buffer entry, so a cut-through frame held by a stalled output
       blocks no other frame.
     - top-level ``review_sr6``, ``review_sr6_96``, ``review_sr6_512`` and ``review_sr6_stall`` (output stalled inside A's cut-through frame); unit tests ``arb_line_buffer``, ``arb_abort_1514`` and ``arb_abort_cut_stalled``
   * - AR-1
     - One feed on a pair and B 13 cycles behind A. B's duplicate decision
       was held for its write, and A's next header waited behind it, so A's
       first message word left 8 or 9 cycles after word 7.
     - target miss
     - A decision that only drops, defers or counts a duplicate writes
       nothing and holds nothing back. Only a decision that writes the feed
       table holds a later one on the same feed, for at most three cycles.
     - top-level ``hazard_latency`` (at most 6 cycles at every skew from 0 to 15, 65- to 1,514-byte frames); unit test ``arb_skew_latency``; pipeline model ``jfh_feedtab_pipe`` with the holds as built
   * - AR-2
     - A fill closes a hole behind 500 one-row frames. With only list heads
       in flops, each next header needs a read, and every frame boundary
       costs the bank wait and read latency.
     - target miss
     - Each list streams its rows linearly to the committed tail, headers
       are parsed as rows return and tested against the running D, and a
       ready feed keeps its pair for a share of rows.
     - top-level ``drain_backlog`` (1 idle cycle), ``drain_alternate`` and ``drain_lists``
   * - AR-3
     - F=N=100. A's [100,110) is cut through and aborts. A's [110,120) is
       appended and opens hole [100,110) under the tail lock. B's [100,110)
       fills it and moves F to 120. A's [110,120) aborts, N returns to 100,
       and B's good [110,120) is dropped as a duplicate.
     - data loss without GAP
     - A fill passes the tail lock only when it ends at or before the N
       that the lock saved, otherwise it waits for that frame's END.
     - top-level ``hazard_tail``; unit test ``arb_tail_hole_fill``; Murphi message model
   * - AR-4
     - Holes [100,110) and [200,210). A quota refusal declares the head gap
       lost while a recovery fill of [100,110) holds the head lock, and the
       pop takes [200,210). Also, a loss meant for the old epoch pops the
       new epoch's hole [1,6) after a session change.
     - data loss or duplicate
     - A loss declaration carries the feed, its epoch and the frontier that
       jfh_recover saw. jfh_arb takes it only with the head lock free and
       nothing in flight for the feed, and applies it to the committed head
       hole of that epoch or drops it. Old-epoch holes reach the drain
       through the epoch close at a session change.
     - top-level ``hazard_quota``, ``hazard_quotabad``, ``hazard_epoch`` and ``hazard_epochfill``; unit tests ``arb_loss_fill`` and ``arb_loss_epoch``
   * - AR-5
     - With the output stalled and S1 data still buffered, S2 and then S3
       arrive. The one-bit epoch returns to S1's value, D looks current,
       and S3's frames are dropped as duplicates.
     - data loss
     - A further session change is refused (dropped and counted as a
       duplicate) until the old epoch has drained. The new session's first
       sequences then come back by recovery.
     - top-level ``hazard_sessions``; unit test ``arb_third_epoch``; Murphi three-session plan (counterexample 8)

Review of the amended decision rules
------------------------------------

The amended rules of the interface specification were reviewed by a reader
who had only the requirements, the plan, the specification and the
microarchitecture manual's rules for the drain's hole report: the refusal
that reveals a hole and the refused session change, the live head fill that
ends past N, the drain's report of a hole past the hole FIFO, the in-order
frame that waits for a GAP record, the enable and pair taken at word 7 with
the disable that waits for frames decided before it, and the short and cut
frames. Each row gives the fix that the reader proposed, and its last
column says what was done and which test covers it. RR-2 and RR-8 are
open.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - label
     - failing case
     - severity
     - proposed fix
     - covering test or run
   * - RR-1
     - Feed 0 with QUOTA_KIB 0, line B disabled, output idle. Line A sends
       [1000,1002), loses [1002,1004), then sends [1004,1006),
       [1006,1008) and so on, 60 cycles apart. [1004,1006) lies past N, is
       refused, opens [1002,1004) and sets N to 1004. After that loss
       F = N = 1004, so [1006,1008) again lies past N, is refused and opens
       [1004,1006). Every later frame does the same, and nothing after 1001
       is ever delivered although each frame arrives good with the output
       idle.
     - data loss
     - A refused frame that reveals a hole opens it and sets N to s as now,
       then waits in its line buffer until the GAP record of that hole has
       been handed to the output unit, and is decided again. It then lies
       at F = N and is cut through as RR-2 proposes.
     - fixed as proposed: the refused frame waits uncounted for its hole's GAP
       and is decided again. Top-level ``refuse_one_line``; unit test
       ``arb_refused_wait``
   * - RR-2
     - The case of RR-1 with both lines, B 10 cycles behind A, and
       app_fh_tready low for 4 cycles from the handover of GAP first=1002
       count=2. B's [1004,1006), decided after that loss has been applied,
       is in order and waits for the GAP. When it is decided again the
       output unit still holds the GAP, so the output
       is busy, the frame is appended, and the quota refuses it. It starts
       at N, so it reveals no hole and is dropped. A's [1006,1008) then
       reveals [1004,1006) and is refused, and the case repeats at every
       frame. With app_fh_tready high the outcome depends on whether the
       GAP beat has left before the grant, which is not stated.
     - data loss
     - After the wait the frame is cut through behind the GAP: the output
       unit grants it as idle when the only segment it holds is that GAP.
     - open: the interface specification does not define an idle output. The
       design counts the output as idle while the output unit can take a
       record, so the frame is cut through behind the GAP and nothing is
       lost. ``refuse_gap_stall`` expects the frame dropped and fails
       (known failure)
   * - RR-3
     - Feed in session S1 with nothing buffered and no hole, QUOTA_KIB 0.
       A's S2 frame [1,5) is refused. B's copy, 3 cycles behind, waits for
       A's END because a newer session is arriving. At A's END good the
       session changes, N becomes 1 and no hole opens, while the SES record
       has still to come from the drain. B's copy is then decided in order
       with nothing buffered, no GAP on its way and the output idle, so it
       is cut through and its MSG and END records reach the port ahead of
       the SES record.
     - records out of order
     - The in-order frame waits for an SES record on its way as it does
       for a GAP record: while a GAP or SES record of the feed is on its
       way to the output with nothing of the feed buffered, an in-order
       frame waits until it has been handed to the output unit.
     - fixed as proposed: the in-order wait also holds behind an SES record.
       Top-level ``refuse_session_copy``; unit tests ``arb_record_stall``
       and ``arb_refused_session``
   * - RR-4
     - S1 has hole [100,110) open and N = 200. A's S2 frame [50,60) is
       refused. The refusal rule opens a hole only while no other hole is
       open and otherwise drops the frame with no other effect, so the
       session stays S1. The session-change rule says the session changes
       at the frame's END good, N becomes 50 and [1,50) is declared lost,
       "as for any refused frame that reveals a hole". The two rules give
       different records (SES and GAP first=1 count=49, or neither).
     - rules in conflict
     - State that at a session change the old epoch's holes do not count
       as open, because the change declares every one of them lost.
     - fixed in the specification: the hole [1, s) is declared whatever holes
       of the old epoch are open. Top-level ``refuse_session``
   * - RR-5
     - S1 keeps holes [101,102) and [103,104), [105,106) is past the FIFO,
       and [102,103), [104,105) and [106,110) are buffered. Fills close
       both kept holes. A's S2 frame [1,5) is decided in cycle t, and in
       cycle t+1 D reaches 105 and the drain, whose view does not yet show
       the head lock, reports [105,106). The report is held until the head
       lock is free, which is at the S2 frame's END good, after the epoch
       has changed. It is then pushed against the new epoch's F = 5 as the
       head hole [105,106), the head gap becomes [5,106) while N is 5, and
       a request first=5 count=101 goes out. If S2 has not passed 106 when
       that gap is declared lost, GAP first=F count=106-F goes out and the
       new session's frames up to 105 are dropped as duplicates.
     - data loss, request past N
     - The report carries the epoch of the D it was formed from, and
       jfh_arb ignores a report whose epoch is no longer the feed's.
     - the design drops a report whose epoch is no longer the feed's.
       Top-level ``report_session``
   * - RR-6
     - Holes [101,102) and [103,104) are kept, [105,106) is not, and
       [102,103), [104,105) and [106,110) are buffered. The output is held,
       so D stays at 101 while fills close both kept holes. Then [110,111)
       is appended, [111,112) is lost, and [112,113) reveals [111,112). No
       kept hole is open, so by the rule "a hole is kept when fewer than
       two kept holes are open" it is kept, and with the FIFO no longer
       empty the drain never reports [105,106). D stops at 105, the head
       gap is [105,112), and its loss sends GAP first=105 count=7 and
       discards the buffered [106,111). The sentence "the block keeps the
       two oldest open holes" and the head gap's H, the end of the oldest
       open hole, give [105,106) instead.
     - data loss
     - While a hole past the FIFO has not been reported, a newly revealed
       hole is not kept either. The drain reports each in its turn.
     - fixed in the specification, which now states the design's rule: once a
       hole is not kept, no later hole is kept until the feed has no open
       hole and nothing buffered. Top-level ``keep_past_fifo``
   * - RR-7
     - Pair 0 carries feed 0 (QUOTA_KIB 0) and feed 1, whose drained
       frames fill the output unit. Feed 0's heartbeat at 1004 is refused
       and has [1002,1004) declared lost, and app_fh_tready goes low for
       2 us just after. That GAP cannot be handed over, so feed 0's
       in-order [1004,1006) waits at the head of line A and its copy at the
       head of line B. Every later frame of both lines,
       feed 1's included, waits behind them, and once the header queues are
       full (24 headers of 96-byte frames arrive in about 0.9 us) both lines
       drop frames as overflows. Feed 1 loses the same ranges on both
       lines, although its quota could have buffered them, as the error
       case "output held by the application" says.
     - data loss on another feed
     - The frame waits only when it would otherwise be cut through, that
       is while the output is idle. With the output busy it is decided at
       once, and a buffered frame drains after the GAP.
     - fixed as proposed: the frame waits only when it would be cut through.
       Unit test ``arb_record_stall``. Top-level ``refuse_gap_stall`` covers
       it too but fails on the open point of RR-2
   * - RR-8
     - Feed 0 with F = N = 100. B loses [100,110), and B's [110,120) of
       1,400 bytes is appended at cycle t and opens hole [100,110). A's
       [100,110) of 100 bytes has its word 7 at t+20 and is deferred. A's
       [110,120) has its word 7 at t+36 and waits behind it. The disable's
       access phase is at t+37, and B's frame ends bad at about t+168. A's
       [100,110) is still deferred and is dropped, while A's [110,120) saw
       the old enable and is decided with it: N is back at 100, so it opens
       [100,110) and is appended. The disable's drain sends GAP first=100
       count=10 and then MSG 110 to 119, so a range that arrived good
       before the disable is reported lost and a later frame of the same
       line is delivered.
     - data loss reported by GAP
     - A frame deferred by step 2 whose word 7 came before the disable's
       access cycle is decided with the old enable at its holder's END,
       like every other frame whose word 7 came first. BUSY already covers
       a frame still to be decided with the old enable.
     - open: the design follows the present rule, and top-level
       ``disable_deferred_top`` checks that outcome
   * - RR-9
     - Feed 1 on pair 0 as feed 0 in RR-8, so A's [100,110) of feed 1 is
       deferred from t+20 to about t+168. Feed 0 on the same pair is idle,
       and its heartbeat with s = N has its word 7 on line A at t+36,
       behind that deferred frame. FEED_CTRL of feed 0 is written with
       ENABLE clear, access phase at t+37. The heartbeat saw the old enable
       and keeps feed 0 busy until it is decided at about t+168, yet feed 0
       has nothing to deliver and the drain has no work, for which the
       register reference promises an idle status 17 cycles after the
       write, at t+54.
     - rules in conflict
     - Add to the 17-cycle condition that no frame of the feed whose word 7
       came before the write is still waiting to be decided, or count the
       17 cycles from the last such decision.
     - fixed in the register reference: the 17-cycle bound holds when no
       frame of any feed waits for its decision, and after such a wait from
       200 cycles after the tlast of the frame it waits for. Top-level
       ``disable_busy_wait``
   * - RR-10
     - A frame of feed 0 cut to 50 bytes, so its destination IP and port
       arrive and it ends in word 6. FEED_CTRL of feed 0, or LINE_CTRL of
       its line, is written with its access phase at the frame's word 5.
       The frame has no word 7, so the rule that sets the enable against
       word 7 does not say whether it is counted as malformed or ignored.
     - outcome unstated
     - State the cycle at which a frame that ends before word 7 takes the
       enable and pair, for example its tlast.
     - fixed in the specification: the cycle of the tlast takes the place of
       word 7. Top-level ``short_enable``
   * - RR-11
     - F = N = 105. A's [100,110) straddles F, so messages 100 to 104 are
       trimmed, and is cut through. Its tlast falls inside message 103,
       after word 8, so the frame ends with an END bad and no MSG record.
       The END's seq is "the first sequence delivered by the frame", and
       the frame delivered none.
     - outcome unstated
     - State that an END carries s plus the trim as its seq whether or not
       a MSG record went out.
     - fixed in the specification as proposed. Top-level ``cut_trimmed``

The reader also worked these rule texts without finding a fault: the live
head fill that ends past N (step 9), with the other line's copy and a
straddling frame decided before or after it, END good and bad, and kept and
unkept holes behind it; the refused frame's END bad, which returns the hole
and N; the rule that a refused frame opens a hole only while no other hole
is open, which never puts more than two holes in the FIFO; the drain's hole
report, held for the head lock and a decision in flight and trimmed to F,
against a fill that crosses it; the order of a GAP record and an in-order
frame that waits for it; the enable and pair taken at word 7 for frames on
the old and the new pair; the short-frame bound of 60 and 64 bytes against
the field offsets; and the records of a cut frame, with wire bytes, zero
fill and no record for a message whose length is not whole.

Review of the hole counts past the FIFO
---------------------------------------

The counting of holes past the hole FIFO was reviewed by a reader who had
only the requirements, the plan, the interface specification (gaps and
recovery, session change, enable and disable, drain point and the port) and
the microarchitecture manual's sections on the drain point, the drain's hole
report, the feed view and the feed rules. The reader worked the pass
channel, the points base and kept_hi, the counts unkept and old_unkept, the
count of holes that fills passed and the drop of a stale report, and read no
RTL or testbench and ran nothing. Each row gives the fix that the reader
proposed, and the last column what was done. HC-4 is older than this
change but lies on the same path, and is open.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - label
     - failing case
     - severity
     - proposed fix
     - covering test or run
   * - HC-1
     - Line A carries [100,102), [103,104), [105,106), [107,110),
       [110,112), [112,115) and [116,120). Line B lags and carries
       [102,112) as one frame. [100,102) is cut through (D = base = 102)
       and app_fh_tready is then held low. A's frames keep [102,103) and
       [104,105) and leave [106,107) past the FIFO (unkept = 1, gap_hi =
       107). B's [102,112) is a live head fill past N (step 9), so it
       closes every hole and sets F_fill and N to 112, and the count of
       holes that fills passed takes [106,107) as filled (kept_hi = 107).
       A's [112,115) is appended because data is buffered, and A's
       [116,120) opens [115,116), which is not kept for the same reason
       (unkept = 1). When the output runs, the fill takes D to 112 and the
       covered frames are skipped. The pass of [112,115) starts after base
       (110) and after kept_hi (107), so it is counted as a hole that fills
       covered. [115,116) goes into RECOVERED and unkept drops to 0. At
       D = 115 the drain reports [115,116), and jfh_arb drops the report
       because no hole past the FIFO is counted. The hole never enters the
       FIFO, so it is neither requested nor declared and D stays at 115.
       If the quiet cycle for the count comes only after A's [116,120),
       the pass of [107,110) counts [106,107) and the pass of [112,115)
       still counts [115,116). A later disable sends GAP first=115 count=1,
       which is counted in LOST as well, so GAPS reads 4 against
       RECOVERED + LOST = 5.
     - hang, wrong counter
     - The break [110,112) in the buffered list is no hole, because the
       fill moved N. At the END good of a live head fill that ends past N,
       count every hole past the FIFO as filled and move kept_hi to the
       fill's end, in the step that closes the kept holes and without
       waiting for a quiet cycle.
     - fixed as proposed: a live fill past N counts the holes past the FIFO as
       filled at its END good and moves kept_hi to its end. Top-level
       ``review_hc1``, which also passes on the design before the fix, so
       it may not reach the row's state
   * - HC-2
     - The requirement's corner case of a session change with a sequence
       reset while a gap is open. Session S1 with D = base = 1000 and
       app_fh_tready held low. A loses 1000, 1002 and 1004, and its
       [1001,1002), [1003,1004) and [1005,1010) keep [1000,1001) and
       [1002,1003) (kept_hi = 1003) and leave [1004,1005) past the FIFO.
       A's frame [50,60) of S2 changes the session at its END good. The
       kept holes go with CLOSE_EPOCH, unkept moves to old_unkept, and
       [1,50) opens. It is not kept, because data is buffered, so unkept
       is 1. The manual moves neither base nor kept_hi at the change. The
       old epoch drains with its GAP records and SES, and D becomes 1. The
       drain then reports [1,50), and jfh_arb drops the report because 50
       lies before kept_hi (1003). If the point rules also take the old
       epoch's passes, the GAP of [1004,1005) ends after both points, is
       counted a second time in dropped and takes unkept to 0, and the
       report is dropped for that reason instead. [1,50) never enters the
       FIFO, refusals mark nothing because the oldest open hole lies past
       the FIFO, and nothing of S2 drains until a disable, whose GAP
       first=1 count=49 ends before kept_hi and is not counted in LOST.
     - hang
     - At a session change set base and kept_hi to 1 in the new epoch, and
       apply the point rules only to passes of the feed's current epoch,
       so that the old epoch is counted through old_unkept alone.
     - no fault in the design: the new epoch's first hole is always kept,
       kept_hi moves to s at the change, and the old epoch's passes count
       only through old_unkept; the manual now says so. Top-level
       ``review_hc2``
   * - HC-3
     - Proof build, 8-bit sequence. Feed 0 shares the pair's output with
       feed 1, whose drained frames keep it busy, so feed 0's frames are
       buffered and its backlog does not empty. With F = N = 10, A loses
       10, 20 and 30, so [10,11) and [20,21) are kept and [30,31) is not
       (gap_hi = 31). A response [10,40) fills all three. F_fill becomes
       40, and [30,31) is counted as filled with kept_hi set to 31, by the
       count of holes that fills passed or by the pass of [31,40).
       hole_overflow stays set while the backlog lasts, and frames [40,50)
       to [150,160) are appended and drain. Both lines lose 160, and A's
       [161,170) opens [160,161), which is not kept (unkept = 1). At D =
       160, F is still correct (160 lies after 40), and the drain reports
       [160,161). Over 8 bits 161 lies before 31 (31 - 161 is 126 modulo
       256), so the report ends at or before kept_hi and is dropped. The
       hole is never requested or declared and D stays at 160. B's copy of
       [160,161), if it arrives before D reaches 160, is dropped by step
       11.
     - hang (proof build)
     - Keep kept_hi within the window of live sequences. Whenever a pass
       or a D set moves base past kept_hi, move kept_hi to base. No hole
       that unkept still counts ends at or before base, so the rule for
       kept_hi still holds.
     - no fault in the design: kept_hi moves to the start of a hole that goes
       past the FIFO while none is counted, which the manual now states.
       Proof-build ``proof_review_hc3``
   * - HC-4
     - The case of HC-3 without the loss at 160. F_fill stays at 40 while
       hole_overflow is set, and F = max(F_fill, D), as the specification's
       "the larger of the end of the last kept hole to close and D". Once D
       reaches 170, 170 lies before 40 over 8 bits (40 - 170 is 126 modulo
       256), so F becomes 40. A's next frame [190,200) then ends before F
       (40 - 200 is 96), is taken as a duplicate by step 7 and dropped,
       and so is B's copy and every later frame of both lines until the
       sequence comes round again, without a GAP record.
     - data loss without GAP (proof build)
     - While hole_overflow is set, move F_fill to D whenever D passes it,
       so that F never compares points half the sequence space apart.
     - open, older than this change and listed in the known issues;
       proof-build ``proof_review_hc4`` passes, so its stimulus does not
       reach the row's state or the row's reasoning does not hold
   * - HC-5
     - Holes [101,102) and [103,104) are kept and [105,106) is not, with
       [102,103), [104,105) and [106,110) buffered and the output held. A
       response [101,110) fills all three, and the count of holes that
       fills passed sets kept_hi to gap_hi = 106. hole_overflow stays set.
       A's [112,115) is refused by the quota with unkept zero and the FIFO
       empty, so it pushes [110,112) with its lose mark and N becomes 112.
       The manual moves kept_hi only at a counted pass, at a report and at
       that count, so kept_hi stays 106. The loss is declared and counted
       in dropped, and its GAP, emitted after the buffered data below 110,
       ends after base (110) and after kept_hi (106). The point rule
       counts it in dropped a second time and takes unkept below zero, so
       LOST reads 2 against one GAP record and hole_overflow never clears.
     - wrong counter
     - State that every hole that enters the FIFO, from a decision, a
       refusal or a report, moves kept_hi to its end, and apply the GAP
       point rule only to GAP records that no loss range gave.
     - no fault in the design: every hole that enters the FIFO moves kept_hi
       to its end, and a GAP that a loss range gave is left out of the
       rule. Top-level ``review_hc5``

The reader also worked these cases without finding a fault: a fill from D
that covers the start of a hole past the FIFO, followed by the drain's
report of the rest, which is pushed from F and counted once in the FIFO;
one response that covers two holes past the FIFO and the frames between
them, counted by the passes or by the count of holes that fills passed,
whose late passes then start at or before gap_hi; that count with a pass or
a report in flight, the report ending at or before F; a report held behind
a fill of the same hole, ignored after the fill's END good and pushed after
its END bad; heartbeat markers at the end of holes past the FIFO, filled
and lost, and a marker followed by a frame with the same start; a cut-through
frame between buffered ones, whose decision needs a zero backlog, so every
earlier pass has arrived and its D set comes before the later passes; the
order of a pass, a report and the handover, in which the pass of the frame
before a hole always comes before the report of that hole; a disable with
holes past the FIFO that are filled, partly filled or open, each counted
once, and a report in the cycle of the close, which is dropped; a session
change without a sequence reset, with old-epoch holes past the FIFO filled
before the change or sent as GAP records; and the 8-bit order of base,
which every pass and D set moves. The manual does not say how a pass and a
decision's table write combine on unkept in one cycle, how a pass meets the
END good of a session change in the same cycle, whether an END bad restores
an unkept count that a pass has changed since the decision, or whether the
holes dropped at a disable are counted from the FIFO as it stands at the
close or as captured when the close became pending, against a report pushed
in between. These cases were worked on the reading that both updates apply
and that the FIFO at the close is counted, and the manual should state it.

Review of heartbeats decided at the header
------------------------------------------

Two changes were reviewed by a reader who had only the requirements, the
interface specification, the register reference and the microarchitecture
manual before and after them: a heartbeat decided at its word 7 with its
outcome speculative until its END, and a disable close that waits until the
drain has reached the feed's epoch. The reader read no RTL or testbench and
ran nothing. HB-4 is open.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - label
     - failing case
     - severity
     - proposed fix
     - covering test or run
   * - HB-1
     - Feed 0 is enabled and nothing has been received. Line A sends a good
       heartbeat padded to 1,514 bytes. ``FEED_STATUS`` read 50 cycles
       after its word 7 shows TAIL_LOCK but not HEAD_LOCK, where the
       register reference sets both while the first frame after enable is
       arriving. A frame of a newer session holds both locks, which the
       field's text did not list.
     - wrong register value
     - Take both locks for a heartbeat that starts a feed, and name the
       session change in the field's text.
     - mended as proposed. Top-level ``review_hb1``
   * - HB-2
     - The same heartbeat, and a write clearing ENABLE 10 cycles after its
       word 7, with no other traffic. The feed has nothing to deliver and
       no frame waits for its decision, so the BUSY paragraph makes an
       access 17 cycles after the write see the feed idle, but the
       heartbeat holds its lock, and BUSY with it, until its END about 155
       cycles later.
     - document
     - Bound BUSY also from the ``tlast`` of a lock holder of the feed that
       is arriving at the write.
     - mended in the register reference, with a bound of 20 cycles from
       that ``tlast``, and 28 for a frame that was going to the buffer.
       Top-level ``review_hb2``
   * - HB-3
     - Feed 0 is enabled. Line A sends a first-frame heartbeat of session
       0x55 with an FCS error. After its END ``FEED_SESSION`` reads 0x55,
       where the feed returns exactly to its state before the frame. The
       same holds for a first in-order frame that ends bad, which is older
       than this change.
     - wrong register value
     - Restore the session at the END bad of a first frame, and keep the
       view's session at its old value while the first frame arrives.
     - mended as proposed. Top-level ``review_hb3``
   * - HB-4
     - Feed 0 is started at 50 in session S1 with every reservation
       refused. Line A's heartbeat of session S2 at 1, padded to 200 beats,
       is refused and holds both locks; line B's [1,4) of S2 waits for its
       END at cycle E. At E the session changes and B's frame, now in
       order, waits for the SES record to be handed over. A disable has
       its access phase at E+1. The specification drops B's frame, as it
       is decided again after the disable, and the design cuts it through
       with the enable of the lock holder's END.
     - extra records of a disabled feed
     - Decide a frame that waited for a record's handover with the enable
       of its new decision.
     - open, older than these changes, listed in the README's known issues.
       Top-level ``review_hb4``

The reader also worked these cases without finding a fault: a speculative
heartbeat that ends bad while frames of the other line wait, which are then
decided against the saved N; heartbeats of both lines with the same or
different starts; a request issued while the heartbeat arrives, which sees
only committed holes; a response into the heartbeat's hole, which waits for
its END; a declared loss of an earlier hole in the same cycles; a heartbeat
whose hole lies past the hole FIFO, counted only at its END good; a refused
heartbeat with or without a declared head hole; a first-frame heartbeat
that ends bad, followed at once by the other line's frame; a session-change
heartbeat that ends bad, whose aborted marker returns its page; a disable
during a later speculative heartbeat; a disable while the old epoch drains
with the output held, the re-enable, clear or floor write refused while the
feed is busy, and a second session change after it; and the 200-cycle BUSY
bound for frames queued behind a heartbeat.
