Verification
============

The top-level testbench drives ``jfh_top`` from behavioral models of the
MACs, the PTP time unit, firmware on APB, the application and the retransmit
server. It is written from the interface specification and the port list of
``jfh_top`` alone. Every test is self-checking, runs from random initial
state (``--x-initial unique --x-assign unique`` and
``+verilator+rand+reset+2``) with assertions on, and uses a fixed seed.

Testbench
---------

The testbench is a set of plain SystemVerilog classes in ``dv/tb`` around one
virtual interface. One loop advances every model once per cycle. It drives
inputs after the falling edge of ``clk`` and samples just before the next
rising edge, so a beat counts as transferred in the cycle whose rising edge
takes it.

===================  =========================================================
model                behavior
===================  =========================================================
MAC, per line        plays frames from byte arrays as 64-bit beats, byte 0 in
                     ``tdata[7:0]``, with ``tkeep``, ``tlast`` and the FCS
                     error in ``tuser`` at ``tlast``. Idle cycles before each
                     frame give A/B skew. A beat is never held back, and a beat
                     offered while ``fh_mac_tready`` is low out of reset is an
                     error. A frame may carry bytes for the lanes of its last
                     beat that ``tkeep`` leaves out.
PTP time             ``ptp_fh_time`` counts picoseconds and advances by 2,560
                     every cycle.
APB requester        APB4 setup and access phases, checks ``pready`` and
                     ``pslverr`` against what each test expects.
record monitor       one per pair, with a ``tready`` duty cycle and stalls on
                     demand, assembles records from beats and ``tuser``.
request monitor      assembles request frames under a random ``tready``,
                     writes them to a pcap file and checks every field.
retransmit server    answers each request on the recovery line after a
                     round trip, from the messages that the publisher sent,
                     and can drop, split, repack or delay its responses.
===================  =========================================================

The testbench raises ``rst_n`` at time zero and drops it between two clock
edges, before the first rising edge, so the reset is asserted asynchronously
from random initial state. Before each test except ``reset_first`` it then
sends one ARP frame on every line. The frame matches no feed and is the one
that each ingress discards as its first frame after reset.

Reference model and scoreboard
------------------------------

The transaction-level model in ``dv/model`` classifies every ingress frame
by the acceptance, matching and status rules of the specification and
counts frames, FCS aborts and malformed frames per line. It then applies the
decision rules of each feed in decision order. A frame whose word 7 arrives
while a frame of the same feed from another line, the recovery line
included, is still arriving waits for that frame's end. In a tie line A
goes first and the recovery line last. A frame that ends bad
is counted as a duplicate or trimmed by its decision and changes nothing
else. The model gives the expected sequence N, the holes, the duplicate and
trimmed counts, and the gap, recovered and lost counts.

The model follows these rules where the specification leaves a time or a
count to the design, each from the observation point named.

* Sessions are compared as 8-byte big-endian unsigned numbers. A frame of an
  older session is stale, and one of a newer session changes the session.
  Until the SES record of a change has left the output, the old epoch is
  taken as still draining, and a frame of a further session whose word 7
  came before that record is stale. The SES record leaves a few cycles after
  the drain has ended, so a frame decided in that window is one that tests
  avoid.
* A disable drops a frame of the feed that is still deferred when the
  access phase ends. The model takes a frame as deferred at that point when
  its word 7 came while a frame of another line whose range overlaps its
  own was arriving, and that frame has not ended.
* A recovery-line header in the same cycle as a header of line A or B of
  the same feed is decided after it. The interface specification orders
  only the two live lines in a tie, and offset 0 of ``recovery_under_fill``
  and ``recovery_order`` rests on this choice.
* Past the depth of the hole FIFO (``HOLE_DEPTH`` holes) F follows the
  drain point D, and a hole opened while the FIFO was full becomes the head
  gap only when D reaches its start. The model takes D from the record
  stream, as the sequence after the feed's last END good or GAP, so it sees D
  later than the block does, by at most the lead that the interface
  specification gives under Drain point and the port.
* The model keeps the range of every open hole, kept or not, with no limit on
  their number. A hole counts in ``GAPS`` at the END good of the frame that
  reveals it, in ``RECOVERED`` when a fill closes it or reaches past its end,
  kept or not, and in ``LOST`` when it is declared lost or a session change
  finds it open. The losses of a disabled feed are taken from its GAP
  records, each of which must match the model's head gap, and a disabled feed
  that has gone idle must leave none of the model's holes open.
* A request carries the range that the head gap had when it was issued, at
  most 6 cycles before its first beat is valid, however long
  ``req_fh_tready`` then holds it. The model decides a frame at its ingress
  end, a few cycles ahead of the block, but sees the drain point only in the
  record stream, after the data before it has left. A request must therefore
  match the model's head
  gap at some cycle from 12 cycles before its first beat was valid to 400
  cycles after, and the log notes how late the model came to it. A GAP
  record waits behind every buffered record of its feed before it, so with
  the output held back the model can learn of a loss much later. A request
  that the model's head gap matches only after those 400 cycles is therefore
  also accepted when that head gap kept its first sequence from the end of
  the window until records at the port (a GAP record, or D reaching a hole
  past the FIFO) moved it to the request's range. Such a check waits for
  those records and fails at the end of the test if they never come.
* A frame dropped at its header for lack of pages or line-buffer space is
  known to the model only in ``buffer_full``, the quota tests
  (``quota_zero``, ``quota_one`` and ``proof_quota_zero``), the refusal
  tests and the random mix, which read the overflow counters of their lines
  throughout the test. An increase belongs to the line's latest frame whose
  word 7 came before the read, and every frame is committed 24 cycles (48 in
  the refusal tests) after its end so that the read comes first. The random mix counts only frames of its feeds under quota
  pressure, which keep 300 cycles apart on each line, and commits frames and
  scores records 300 cycles after they end, so that a frame deferred behind
  the other line's copy is also known in time. Elsewhere a pair whose lines
  can overflow has its duplicates and overflows checked as one sum.
* A loss is declared in the model when it falls due, and moves F at once. A
  refusal for lack of pages declares the head gap lost at the refused
  frame's word 7. A refused frame that ends good and starts after N still
  reveals the hole [N, s) when the feed has no other hole open at its
  decision, and a head gap that an earlier refusal has declared lost is not
  open then. That hole is counted in ``GAPS``, N becomes s, and the refusal
  declares the hole lost at once, or when D reaches it past the hole FIFO,
  so that no quota can stop a feed. While another hole is open the refused
  frame leaves no trace but its overflow, and a later frame reveals the same
  range. A refused frame or heartbeat of a newer session still changes the
  session at its END good: the old epoch's holes are lost as at any session
  change, N becomes s, and the refusal declares [1, s) lost. For the hole of
  a refused frame, a hole whose fill has not ended is open. The model takes
  a fill as not ended when its word 7 came before the refused frame's and
  its ``tlast`` not before it, and commits such a fill first. The request
  that brings the head gap's requests to ``retries + 1`` declares it lost
  ``RECOV_TIMEOUT`` after its first beat, rounded up to whole cycles, and a
  request counts for the head gap it starts in. The model times the retries
  from the first beat, at most 6 cycles after the issue, so a frame decided
  in those cycles is one that tests avoid. A declaration applies to the head
  gap as it stands when it falls due, after every declaration due before
  it, and is dropped when a fill has closed the gap it was made for or the
  session has changed. A GAP record at the port can bring a refusal's
  declaration into the model before its frame is committed, and the frame
  is then taken as decided while that gap was open. A refusal while the
  oldest hole lies past the FIFO and D, as the record stream shows it by the
  refusal's cycle, has not reached its start declares nothing either,
  because that hole is not yet the head gap. This holds also when a loss or
  fill of the kept hole before it has already taken F to that start, since
  the hole becomes the head gap only when D reaches it. The block's D leads
  the port, so a GAP record that it sends for such a hole is applied when it
  is seen.
  Several declarations can fall due at once when the model catches up, and
  the model's head gap after each of them is kept as a view that a request
  may match. The GAP record must then carry the declared range, which starts
  at the hole, or at F when a partial fill left F inside it, and ends at the
  hole's end. A loss that the model does not time (the holes of a disabled
  feed) is applied when its GAP record is seen.
* A refused frame that opens its hole while nothing of its feed is buffered
  and the output is idle is not counted, waits for the hole's GAP and is
  decided again. Neither condition is seen at the ports, and the overflow
  counter shows only a refusal that was counted, so the model bounds the
  outcome. A good frame that reveals a hole while no other hole is open,
  whose pages exceed ``quota_kib * 4`` and whose overflow was not counted,
  was refused and waited. The model opens its hole, declares it lost at the
  frame's word 7 and decides the frame again as an in-order frame. A frame
  that its quota could hold has the same counts and records whether it was
  granted or waited, and the model takes it as granted new data whose hole's
  GAP is applied when it is seen. A counted frame is dropped, at its first
  decision or at its second. The testbench checks the bound at the output
  port, where it also sees the cut-through decision and D. A frame whose
  port was quiet with ``tready`` high from 8 cycles before to 8 cycles after
  its word 7, and whose feed's D at the port was N 8 cycles before its word
  7, opened its hole at an idle output with nothing buffered, so it must not
  be counted before its ``tlast``. A frame whose port held a beat back with
  ``tready`` low from its word 7 to 6 cycles after it met a busy output and
  must not wait. Between the two either outcome is accepted. A refused frame
  that changes the session is dropped and counted, as the session change
  rules give, also when it opens [1, s).
* A frame of another line whose word 7 comes up to 32 cycles after the
  ``tlast`` of a waiting frame may be decided before the waiting frame's
  second decision. The model also decides the two in that order, on the
  state that the refusal left, and allows the duplicates and trimmed
  messages of each line to differ by that order's outcome.
* In the pool tests the model also keeps the pages of the gap buffer. At
  each frame's word 7 it takes the decision the frame would get, and a frame
  that is buffered reserves the pages given by its area length. The
  reservation is granted when the feed stays within ``quota_kib * 4`` pages
  and the growth of the larger of its pages and its floor fits in the pool.
  The requests of one cycle are decided together, as the gap buffer
  reference states under Reservations: a request with no growth is granted,
  and any other fits only with the growth of every lower lane that passed
  its quota check. A refused frame is an overflow of its line, and its
  feed's head gap must go out as a GAP soon after. Pages return when a
  drained frame's END leaves the output, except that a list keeps the page
  its drain stopped in while frames remain behind it. These tests use
  untagged frames whose rows fill whole pages, so a frame's reservation is
  exactly what it keeps, and they change the pool only while no drain is
  returning pages.

The scoreboard reads the record streams. A MSG record must come from an
ingress frame of its feed with the same timestamp and cover that frame's
message with the same bytes, also when the frame has a framing error. A frame
that ends before its IP total length starts a MSG record only for a message
whose 2-byte length came whole and that fits in the IP total length, and
completes that record with zero bytes past its last byte. Records of one
frame keep one feed, consecutive sequences and one timestamp, and the END names the first sequence, the number
of MSG records and the frame's status. At END good the messages commit, and
each feed's committed sequences must follow each other with no repeat. A GAP
must start at the next uncommitted sequence and match the model's head gap,
or a range that a session change declared lost. An SES record restarts the
feed at sequence 1. At the end of a test every feed must have delivered up to
the model's N, and every counter read over APB must equal the model.

After every test the testbench checks each feed at rest, that is not busy and
with no hole open. Every hole counted in ``FEED_GAPS`` has then closed by
fills or been declared lost, so ``FEED_GAPS`` must equal ``FEED_RECOVERED``
plus ``FEED_LOST``, and every loss has a GAP record of its own, so
``FEED_LOST`` must equal the feed's GAP records at the output. An enable does
not clear the counters, so the records are counted from the last reset. The
check waits up to 5,000 cycles for a feed to leave busy. A feed that is still
busy, or that is enabled with a hole open in the model or a head gap in
``FEED_STATUS``, is skipped, and the log names it and the reason. A disabled
feed that is idle must not show a head gap.

The bound checker ``jfh_top_chk`` watches the ports of ``jfh_top``: quiet
outputs in reset, ``fh_mac_tready`` high from the first cycle after reset,
APB without wait states, stable beats under backpressure, contiguous
``tkeep``, a constant ``tuser`` within a record, and single-beat END, GAP and
SES records. From random initial state an internal reset net can start low
and never fall, so its flops clear only at the first rising edge. The
checker's reset checks therefore start one edge into the first reset.

Stimulus
--------

``dv/scripts/jfh_gen.py`` builds every frame with scapy and writes one case
file per test into ``dv/tests/cases``. Each record is one line.

======  ==========================================================
record  content
======  ==========================================================
``G``   global register name and value in hexadecimal
``C``   feed, pair, group, port, quota_kib, hold_ns and retries
``F``   line, idle cycles before the frame, FCS error flag, frame
        bytes in hexadecimal
``M``   feed, session, sequence and message bytes, as the publisher
        sent them, for the retransmit server
``T``   a cycle after the traffic starts at which the test reads
        ``BUF_STATUS`` and compares it with the model
======  ==========================================================

Frames that the server builds at run time are assembled in SystemVerilog with
their own header checksum.

Tests
-----

=============  ==============================================================  ==================
test           what it checks                                                  covers
=============  ==============================================================  ==================
basic          one feed on two lines in order, B behind A, end to end          build order
pairs          both pairs, three feeds each, random sizes, VLAN tags and       build order
               skews, 75 % ``tready``
latency        first message beat within 6 cycles of ingress word 7,           latency target
               maximum reported
errors         FCS, zero length, count mismatch, truncated frames, checksum,   DR-10
               options, fragments, length mismatches, short frames, traffic
               for no feed, heartbeats; counters checked
reset          reset in mid-frame, APB access and a frame in the first cycle   reset rules
               after reset, random ``tready`` on every output
throughput     large build, every line at full rate with 96-byte frames and    throughput target
               1- to 30-byte messages, A/B duplicates with skew
stall          3,000-cycle stall of pair 0 while both lines run                output held
abort          the winner ends bad after more than three messages, cut         corner case 1
               through; B's deferred copy must commit exactly once
abortbuf       the same with the output stalled, so the winner is buffered     corner case 1, DR-8
straddle       B's frames straddle the expected sequence                       corner case 2
sametime       A and B headers 0 to 3 cycles apart, in both orders             DR-3
skew           A leads by three frames and loses two, B fills                  DR-5
opposite       two feeds on one pair with opposite skews                       DR-1
drain          losses on both lines with buffered frames behind, one fill;     drain target,
               idle cycles between drained records measured                    DR-13
heartbeat      heartbeats reveal gaps that the server fills                    corner case 4, DR-4
heartlost      the same with a silent server, so the gaps end in GAP           corner case 4, DR-4
reqlat         hold 0, request within 32 cycles of the revealing frame         request target
recover        losses on both lines filled by the server                       recovery
lost           the same with a silent server, GAP after the retries            recovery
late           the server answers after the loss was declared, so each         corner case 3
               response is a recovery-line duplicate
bigfill        1,514-byte live appends while short responses fill a gap        DR-11
session        session change with a sequence reset while a gap is open, B     corner case 5, DR-6
               lagging on the old session
registers      ID, refusal of configuration writes to an enabled feed,         DR-7
               disable in mid-frame, reconfigure, enable; no old frame in
               the new feed
regmap         reset value of every register, unmapped and read-only           register reference
               addresses, unimplemented bits, byte strobes, PAIR out of
               range, ``FLOOR`` and feed refusals
=============  ==============================================================  ==================

The review tests settle the cases of the design review and the model
counterexamples one scenario each. Every one compares the delivered stream of
its feeds, as committed sequences, GAP and SES records in output order, with
the stream that the case states.

==============  ==============================================================  =================
test            what it checks                                                  covers
==============  ==============================================================  =================
review_sr1      hole [10,12) with 12 to 19 buffered, A's append [20,30) ends    review SR-1
                bad while B's copy waits, and the fill lands during A's frame;
                [20,30) comes once from B's copy, no GAP
review_sr2      both lines lose 10, 20 and 30 with a hole FIFO of two, the      review SR-2
                server answers; every sequence once, no GAP
review_sr2lost  the same with a silent server; one GAP per lost sequence        review SR-2
review_sr3      hole [10,12) with 12 and 13 buffered and the output idle; the   review SR-3
                fill goes out before 12
review_sr4      B fills [10,12) while a long frame of another feed of the       review SR-4
                pair is buffered, then the server fills [12,14)
review_sr5      output stalled, 5 to 9 buffered, [10,12) declared lost, 12      review SR-5
                onward buffered; GAP first=10 count=2 between them
review_sr6      1,514-byte frames back to back, B one cycle behind A, every A   review SR-6
                copy with an FCS error; every sequence delivered from B, no
                overflow, GAP or request
review_model_1  a fill into the hole of a frame that then aborts; no request    model case 1
review_model_2  a response [3,5) runs past N; 4 comes only from a live line     model case 2
review_model_3  the feed starts while B carries the second session and A the    model case 3
                first; only the second session is delivered
review_model_4  session change followed by a loss of [2,4); GAP first=2         model case 4
                count=2 after sequence 1 of the new session
review_model_5  B, A and recovery-line headers of one range 1 to 3 cycles       model case 5, DR-3
                apart; each sequence once
review_model_6  B's one-byte frames end next to A's decision; each sequence     model case 6
                once
review_model_7  an aborted fill while a third hole overflows the hole FIFO;     model case 7
                the overflowed hole is reported by GAP later
==============  ==============================================================  =================

The rule tests cover the amended feed rules, the early close of aborted
frames, the busy window after a disable and the first frame after reset.

=================  ==============================================================  =================
test               what it checks                                                  covers
=================  ==============================================================  =================
review_sr6_96      ``review_sr6`` with 96-byte frames                              review SR-6
review_sr6_512     ``review_sr6`` with 512-byte frames                             review SR-6
review_sr6_stall   ``review_sr6`` with the output stalled for 3,000 cycles, so     review SR-6
                   B's copies are buffered; line B has no overflow
session_afirst     two feeds enabled while their lines straddle a session          session order
                   change, line A first: the feed that saw the older session
                   first ends on the newer one with one SES, the other with
                   none; sessions ordered only as big-endian unsigned numbers
session_bfirst     the same with line B first                                      session order
session_heartbeat  a heartbeat of a newer session changes the session, opening     corner case 4,
                   [1, s) that the server fills, or no hole when s is 1            session order
buffer_reenable    feed disabled while its records wait behind a stalled output;   DR-7
                   every ``FEED_PORT`` write is refused until the last record
                   has left, then the feed is enabled on another port and
                   carries only the new traffic
reset_first        no ARP frame after reset, so each line drops its first frame;   reset rules
                   the feed starts at the second frame and no record comes from
                   the dropped one
=================  ==============================================================  =================

The buffer tests load the gap buffer, the recovery path and the registers at
their limits. Times are converted from nanoseconds at 25/64 cycles per ns, and
a request is timed from the ``tlast`` of the frame that opened its gap.

================  ==============================================================  =================
test              what it checks                                                  covers
================  ==============================================================  =================
buffer_quota      96-byte frames at full rate behind a gap filled after a 7,813   DR-9
                  cycle round trip at ``quota_kib`` 64; one request, recovered,
                  no GAP, lowest ``BUF_STATUS.FREE`` reported
buffer_full       a 1 KiB quota on pair 0 and a ``FLOOR`` of 300 on pair 1 with   quota and floor
                  a silent server; an enable whose floor does not fit is
                  refused, overflows are counted, the first GAP comes before
                  the hold and retry timers, the feeds go on to the end, and
                  every request, GAP and counter matches the model
buffer_pages      large frames behind a slow fill use over 80 % of the pages;     page leak
                  ``FREE`` is back at ``NPAGES`` after the drain, and ``POOL``
                  too once the feed is idle
buffer_alldrain   eight feeds on both pairs with one 1-byte message per frame     DR-12
                  drain at once; idle cycles between drained records at most 2
buffer_retry      silent server; retries + 1 requests one timeout apart, one      loss bound
                  GAP within hold + (retries + 1) x timeout + 32 cycles
buffer_rate       eight feeds gapped at once with ``REQ_RATE`` 400 and            rate limiter
                  ``REQ_BURST`` 2; every window of requests within the bucket,
                  no slower than the bucket allows, all recovered
buffer_holdtimer  request at ``hold_ns`` with line B enabled and silent, within   hold timer
                  32 cycles with line B disabled, and at B's next frame when B
                  lags 400 cycles behind a 10 us hold
buffer_txstall    ``req_fh_tready`` low for 30,000 cycles; requests go out whole  request port
                  afterwards, every gap filled or reported by GAP
buffer_partial    the server drops 30 % of its responses, packs at most 3         partial fills
                  messages in one and often only 1; each sequence once or in
                  a GAP
buffer_disable    disable with two open gaps and buffered data gives two GAP      DR-7, disable
                  records and the data in order while ``BUSY`` reads 1;
                  disable in mid-frame, writes refused while busy, enable
                  again with no old frame in the new feed
buffer_counters   FCS errors, malformed frames, duplicates, trims, gaps,          counters
                  requests, recovered and lost on every line at once, every
                  counter against the model, and the shared HI latch
================  ==============================================================  =================

The drain limit is checked before every drained MSG and END record that
follows a drained record on its pair, when ``tready`` was high in every cycle
between the two. The idle cycles are counted from the cycle after the earlier
record's last beat, or from 20 cycles after the ``tlast`` of the later
record's own frame at the ingress when that is later. The 20 cycles are the
fewest measured from a drained frame's ``tlast`` to its first record at the
port (in ``drain``, ``buffer_alldrain`` and ``drain_backlog``), and a drained
record that reaches the port sooner fails the test. The tests that check the
limit are ``drain``, ``buffer_alldrain``, the drain tests below, ``edge_dr1``,
``edge_dr2``, ``loss_behind_backlog`` and ``proof_switch``. The random
mix does not check it, because there a frame decided only after another
frame's END (decision step 2) can reach the drain later than its own
``tlast`` shows, and the testbench does not time that decision.

The request latency is measured from the ``tlast`` of the frame that opened
the feed's first hole to the first request beat, with ``hold_ns`` zero and
``req_fh_tready`` high.

In the stall test the lines of the stalled pair may drop frames at the line
buffer, at a time the specification does not fix, so there the duplicates and
overflows of the two lines are checked as one sum against the model's
duplicates. A dropped frame that would have ended bad is no duplicate in the
model, so the sum may exceed the model's duplicates by at most the pair's
frames that ended bad. The same sum is checked in ``buffer_quota``, because a
frame held behind the fill's lock and a fresh copy from the other line may be
decided in either order.

The drain and hazard tests measure the drain run-ahead and the decision
hazards of the amended rules.

=================  ==============================================================  =================
test               what it checks                                                  covers
=================  ==============================================================  =================
drain_alternate    two feeds of a pair, each filled by line B while the other      AR-2
                   drains; three fills per feed and at least six feed switches,
                   idle cycles at most 2
drain_trim         fills that cover the long first messages of buffered frames,    DR-13
                   so three drained frames are trimmed by D; idle at most 2
drain_backlog      500 one-row frames drained after a fill while the other ports   AR-2
                   load the banks; idle at most 2
drain_lists        fill and buffered list heads that alternate in sequence after   DR-1, AR-2
                   a stall; at least 39 list switches, idle at most 2
hazard_latency     B 0 to 15 cycles behind A with 65- to 1,514-byte frames;        AR-1
                   latency at most 6 cycles at every skew, no in-order frame
                   buffered
hazard_tail        B's copy of an aborted cut-through frame decided while A's      AR-3
                   next append, which opened the hole, is still arriving; each
                   range comes from B
hazard_quota       a quota refusal while a recovery fill holds the head lock;      AR-4
                   the fill lands and nothing is declared lost
hazard_quotabad    the same with the fill ending bad; GAP first=100 count=10       AR-4
hazard_epoch       an old-epoch loss falls due while the session change is in      AR-4
                   flight; it is dropped, the old hole goes out as a GAP before
                   SES
hazard_epochfill   the same with the old hole filled by the server                 AR-4
hazard_sessions    S2 and then S3 arrive while S1 is buffered behind a stalled     AR-5
                   output; two SES records, S3's first sequences recovered
abort_hole_copy    a frame that opens the hole [h, h+2) ends bad, and word 7 of    first arrival
                   the other line's copy of exactly [h, h+2) comes 3 cycles        and replay
                   before to 15 cycles after its ``tlast``, so that the copy's
                   word 7, and also its first beat, come 0 to 8 cycles after
                   it; line A and line B opening the hole, with F at N and
                   behind a head gap that the server fills after the last
                   round, on pair 0 with the output ready and on pair 1 with
                   the output held low through each bad frame; every range
                   once and in order, the hole from the copy, one request and
                   no GAP per feed, every counter against the model (known
                   failure, see the known-failure list)
=================  ==============================================================  =================

The edge tests drive the limits of the frame format, the sequence space and
the registers, and load every path at once. Each compares the delivered
streams and every counter with the model, and checks the exact figures named
below.

==============  ==============================================================  =================
test            what it checks                                                  covers
==============  ==============================================================  =================
edge_wrap       holes, fills and B-first straddles across the 64-bit wrap and   serial order
                across 2\ :sup:`63`; each stream in order, the request for the
                hole across the wrap is first=2\ :sup:`64`-2 count=3, two
                messages trimmed per pair
edge_bigjump    a jump of 100,000 sequences and a heartbeat 60,000 ahead with   request count
                a silent server; every request counts 65,535 and 60,000, the
                GAP records count 100,000 and 60,000, ``retries`` 0 and 1
edge_sizes      1-byte messages tagged and untagged, lengths 1 to 17, 1,514-    frame limits
                and 1,518-byte frames with one 1,450-byte message, 484 1-byte
                messages in one frame, IP total length 1,501 (malformed),
                padding after the IP total length, end of session, 12 1-byte
                messages trimmed; cut through on pair 0, drained on pair 1
edge_match      two feeds of a pair with one group and port (the lower index    matching
                wins until it is disabled), the same address on the other
                pair, another pair's group, recovery frames to a wrong
                address, outside the port range, for a disabled or unstarted
                feed, of an older session, past N and tagged; four
                recovery-line duplicates
edge_recfcs     half of the responses end with an FCS error; no trace of them,  recovery abort
                the retries fill the gaps
edge_dr1        output held inside a cut-through frame, [1000,1010) buffered,   DR-1
                [1010,1020) filled by line B on pair 0 and by the server on
                pair 1; each stream 990 to 1039, [1000,1010) drained
edge_dr2        cut-through frames, a backlog behind a stall, a loss that       DR-2, loss
                falls due while the backlog drains at 30 % ``tready``; GAP      during drain
                first=100 count=5 after 99, the next frame cut through
edge_reset      reset with buffered data, a request held by ``req_fh_tready``   reset rules
                and an APB read set up in reset, which completes 2 or 3
                cycles after ``rst_n`` rises; registers and ``BUF_STATUS`` at
                reset values, request identification from 0, new traffic
                end to end
edge_lineoff    the recovery line off for the first response and line A off     LINE_CTRL
                while line B loses a frame, both written during traffic; the
                hold ends on line B alone, both gaps recovered
edge_heartbeat  feeds started by a heartbeat on line A and on line B,           corner case 4
                heartbeats at and before N dropped uncounted, a heartbeat with
                an FCS error and one with a stray byte, a third hole revealed
                by a heartbeat; three gaps, every sequence once
edge_stress     both pairs, three feeds each, losses on one or both lines,      all paths
                aborts, B-first straddles, tags and heartbeats at random,
                70 % ``tready``, a lossy server
edge_storm      two feeds per pair, 10 % of frames lost on both lines,          loss bound,
                heartbeats that reveal gaps, aborts on either line, one retry,  all paths
                a server that drops 35 % of its responses, 55 % ``tready``
                and stalls; each gap ends in a fill or a GAP
edge_disable    a feed disabled inside a response that fills its gap, with      DR-7, disable
                data behind the gap and a busy feed beside it; ``BUSY`` set
                and writes refused, GAP for the rest of the gap, nothing after
                idle, enabled again with only new traffic
edge_inflight   feeds disabled inside a long live frame, on pair 0 the frame    DR-7, disable
                that opens a hole and on pair 1 an append behind an open hole;
                each frame completes, every hole goes out as a GAP, delivery
                reaches the model's N
edge_timers     ``hold_ns`` 16383, ``retries`` 15, ``RECOV_TIMEOUT`` 12345      timers
                with line B enabled and silent; first request no earlier than
                the hold, 16 requests one timeout apart, then one GAP
edge_bothbad    both copies of six ranges end with an FCS error, A first and B   corner case 1
                first, at 60 % ``tready``; six gaps opened by the next frames
                and recovered, six FCS aborts per line
edge_apb        misaligned addresses, unmapped and read-only writes, field      register
                widths, PAIR out of range with ENABLE 0, strobed writes to an   reference
                enabled feed (clearing ENABLE alone is taken), ``FLOOR``
                refused in the busy window after a disable, three enables in
                a row with a pool for two floors, a ``FLOOR`` above the buffer
proof_wrap      proof build: the 8-bit sequence across its wrap and across      serial order
                128 on two feeds, a hole filled by the server and B-first
                straddles
proof_dr2       proof build: a cut-through frame held by a stall, frames        DR-2
                buffered behind it, a loss across the 8-bit wrap; GAP
                first=0 count=4, the next frame cut through
proof_switch    proof build, line B disabled: in each of 16 rounds a hole of    drain target
                two messages on each feed with a frame behind it, and the two
                fills back to back on the recovery line; at least 16 drain
                switches between the feeds, idle at most 2
==============  ==============================================================  =================

The edge tests whose pair is stalled or held behind a lock (``edge_dr2``,
``edge_reset``, ``edge_stress``, ``edge_storm`` and ``proof_dr2``) check the
duplicates and overflows of each such pair as one sum, for the reason given
above for ``stall``. In ``edge_storm`` up to ten holes are open past the hole
FIFO under backpressure, where F follows D. The block moves D when a record is
handed to ``jfh_out``, and the model when the record leaves the port, so a
frame whose range reaches into the lead of D over the port may be decided
differently by the two. A recovery frame that the model took for a duplicate
there, and whose END the block sends from the model's F on, was a head fill
against the block's D, so the model applies it as a fill when that record is
seen. The GAP records and requests that follow then carry the block's
range. The interface specification bounds the counters' difference (section
Drain point and the port), and ``edge_storm`` checks every counter within
that bound. The testbench takes the port's D of each
feed from its END good, GAP and SES records, and D at most three of these
records of the pair ahead. A frame is taken as decided from 8 cycles before
its word 7 to 8 cycles after the end of every frame of its feed on another
line that was arriving at its word 7, and after the decision of the frame
before it on its own line. It meets the lead when its range reaches into
the interval from the port's D at the start of that window to the most that
D can be at its end. That is the port's D after the three following
records, counted no further than the frame's own END or an END whose frame
had not ended by then, because records reach the port in the order they
are handed over. Only a frame decided while its feed had a hole outside the
FIFO, or while a newer session was refused, counts, because D enters the
rules only then. Each line's duplicates and overflows (for a stalled
pair, their sum) may then differ from the model's by the line's frames that
meet the lead, and its trimmed messages by their sequences in the lead, at
most 971 per frame. Each feed's ``RECOVERED`` and ``LOST`` may differ by the
holes that the model did not keep in its FIFO. Frames, FCS aborts,
malformed frames, gaps and requests are compared exactly, and the case has
one session per feed, which the test checks, so the bound's term for newer
sessions is zero. The log gives each bound with the count it was checked
on. The proof-build tests run on their own testbench build
(2 lines, 2 feeds, 8 pages of 64 bytes), in which the retransmit server keys
its messages by the low 8 bits of session and sequence.

The pool tests load the gap buffer's floors, quotas and pool with frames
whose rows fill whole pages, and check every refusal, the GAP it causes and
``BUF_STATUS`` against the page accounting of the model.

==============  ==============================================================  ==================
test            what it checks                                                  covers
==============  ==============================================================  ==================
pool_pressure   ``FLOOR`` 120 on eight feeds and bulk data behind holes on      quota, floor and
                each pair leave a pool of 6 pages. In one cycle line A of pair  pool, same-cycle
                0 takes 5, line A of pair 1 is refused 5 and a recovery fill    reservations
                within its feed's floor is granted. With the pool empty, a
                feed whose quota is below its floor is granted 40 pages, in
                one cycle with a recovery fill from another floor, and is
                refused its 41st by quota. Two pool refusals meet in one
                cycle. ``BUF_STATUS`` at four points and after the drain, one
                GAP per refusal within 400 cycles, overflows per line
pool_samecycle  the same bulk with a pool of 4 pages. In one cycle 5 pages for  same-cycle rule of
                pair 0 do not fit, so 3 pages for pair 1 are refused as well,   the reservations
                and a fill within its floor is granted. In another cycle an
                append fits its feed's quota and the recovery fill of the same
                feed, checked on top of it, does not. 2 and 2 pages then fill
                a pool of 4 exactly
pool_race       a quota refusal decided 6 cycles before to 9 cycles after the   loss by pressure
                end of the frame that opens the gap (pair 0), and 12 cycles     as the gap opens
                before to 12 after the hold ends (pair 1); every refusal        and as its request
                declares the gap lost, with its GAP within 200 cycles           is issued
==============  ==============================================================  ==================

The recovery tests build their frames in the testbench and place them at
exact cycles on one feed of pair 0. The server stays silent, so every
recovery frame is one that the test places, and ``hold_ns`` (10,000) and
``RECOV_TIMEOUT`` (1 ms) keep retries out of the rounds. Besides the
streams and every counter against the model, each round checks where its
headers fell and which line delivered the sequences in question.

===================  ==============================================================  =================
test                 what it checks                                                  covers
===================  ==============================================================  =================
recovery_under_fill  line A loses [s+5, s+10) and opens the hole, line B's copy is   first arrival
                     the head fill, and the response for [s+5, s+10), or for         and replay,
                     [s+5, s+7) with the rest 150 cycles later, has its word 7 0,    recovery frame
                     1, 2, 3 or 8 cycles after B's, inside B's frame; with B's fill  under a lock
                     ending bad the range comes from the responses, with it ending
                     good from B and the responses are recovery-line duplicates;
                     20 rounds, each closed by a response for the whole hole so
                     that a round that goes wrong leaves no hole to the next
recovery_order       both lines lose [s+4, s+5) and line B opens it and then         decision order
                     [s+9, s+15); the recovery fill of the head hole and a decision
                     of line B on the feed (a new frame, or a duplicate) have their
                     word 7 in one cycle, and line A's copy of [s+9, s+15) comes 0
                     to 6 cycles later; from 1 cycle on the fill is decided first
                     and A's copy is the head fill, at 0 cycles A's copy is a
                     duplicate and a later response fills the hole; 14 rounds
disable_past_fifo    nine holes with a hole FIFO of two, frames 80 cycles apart so   disable, hole
                     that the drain after each fill has reached the port before the  FIFO
                     next frame is decided; line B fills the first, fills the
                     second with a frame that passes the third, and fills the
                     fourth at the head gap; responses fill the fifth, passing the
                     sixth, and the seventh; the disable sends GAP records for the
                     eighth and ninth between the buffered frames; ``FEED_GAPS`` 9,
                     ``FEED_RECOVERED`` 7 and ``FEED_LOST`` 2, from the model and
                     from the rules alike
===================  ==============================================================  =================

Each runs in under 14,000 cycles.

``cut_frame_bytes`` sends frames of four 13-byte or four 31-byte messages,
untagged and tagged, cut at chosen bytes of the message area (inside a
message, at a message's end, after the first and after the second byte of a
length field) and inside the framing fields. Further frames have a 300-byte
second message, whose length does not start with a zero byte, or a second
length in the last two bytes of an area word, and others carry a length that
runs past the IP total length, whole or cut. Every cut frame on line A
is followed by its good copy on line B. The MAC drives 0x05 on the null lanes
of every last beat. Every MSG record of a frame that ends with a framing error
is compared with the wire: whole messages as sent, the cut message's bytes
followed by zeros, and no record from a length that is not whole or that runs
past the IP total length. Pair 0 cuts the frames through. On pair 1 each cut
frame follows the previous good copy by 2 cycles under an output that is
ready 20 % of the time, so it is buffered and ends there, and the test fails
unless at least one cut frame was buffered.

The rule tests below build their frames in the same way, on any feed, and
keep the exact spacing at which each rule is at risk. Where a range of
spacings is at risk, the test sweeps it, one round per spacing.

=====================  ==============================================================  =================
test                   what it checks                                                  covers
=====================  ==============================================================  =================
quota_zero             ``quota_kib`` 0, ``retries`` 1, ``hold_ns`` 200,                quota refusal,
                       ``RECOV_TIMEOUT`` 500, a silent server; both lines carry        loss bound
                       [1000,1002), lose [1002,1004) and carry ten frames of two
                       messages up to 1024, 60 idle cycles apart with B 10 cycles
                       behind A, and then a heartbeat at 1024. A refused frame
                       that reveals a hole while no other hole is open opens it
                       and declares it lost, and at an idle output with nothing
                       buffered it waits for the GAP and is decided again, so
                       every range up to 1024 is delivered or in a GAP, and the
                       bound of the model holds. ``FEED_EXPECTED`` reads 1024, and
                       each GAP comes within
                       ``hold_ns + (retries + 1) * RECOV_TIMEOUT`` plus 64
                       cycles of the tlast of the frame that opened its hole,
                       which is a later frame than the
                       first one past the range when that one was refused while
                       another hole was open. Overflows are read from
                       the counters of both lines, and every counter is checked
                       against the model
quota_one              the same with ``quota_kib`` 1 and 1,514-byte frames             quota refusal
proof_quota_zero       ``quota_zero`` on the proof build                               quota refusal
fill_past_n            both lines carry [n, n+2), line A loses n+2 and sends           decision step 9,
                       [n+3, n+19) of 30-byte messages, and line B sends [n+2, n+20),  corner case 2
                       starting 1 to 8 cycles after A's frame or 5 to 65 cycles
                       after its ``tlast`` (15 rounds); B's frame is the head fill,
                       N becomes its end, the hole comes from B, every round is
                       recovered and no GAP is sent
large_fill_past_n      ``fill_past_n`` on the large build                              decision step 9
hole_overtaken         ``retries`` 3, ``hold_ns`` 2000, ``RECOV_TIMEOUT`` 3000, line   holes past the
                       B enabled and silent; line A sends [b, b+2) and five holes      FIFO, request
                       with data behind each (1 and 1 messages, 1 and 1, 2 and 4, 2    range
                       and 2, 3 and 3), so the last three holes are past the hole
                       FIFO. The server answers the one request 40 cycles later with
                       one-message frames back to back. 24 rounds sweep the message
                       length from 1 to 48 bytes, with each block of data sent as
                       one frame or as one-message frames. Every hole is recovered,
                       no GAP, and no request reaches past N
large_hole_overtaken   ``hole_overtaken`` on the large build, 12 rounds                holes past the
                                                                                       FIFO
proof_hole_overtaken   ``hole_overtaken`` on the proof build, where a request's        request range
                       count is taken over 8 bits, 8 rounds of data blocks sent
                       whole with messages of 1 to 8 bytes
large_covered_head     large build, feed 14 on both lines of pair 1 and five other     drain list
                       feeds in order on other pairs. Each of 108 rounds has line      heads, hang
                       A's frame open a hole and line B's head fill cover both the
                       hole and A's buffered frame, so the drain skips A's frame, and
                       a second hole that the server fills with data buffered behind
                       it, sent after B's fill or, in half of the rounds, on line A
                       right behind the covered frame. The rounds sweep B's start
                       (during A's last frame, or 3 or 60 cycles after its
                       ``tlast``), A's covered frame of 5 or 18 rows and an output
                       stall of 60 to 100 cycles starting 0 to 25 cycles after B's
                       ``tlast``, or none. The covered range must come from B. A
                       last phase holds six holes at once, four of them past the
                       hole FIFO, with a heartbeat that reveals
                       one, a buffered frame of line B that wins and ends with an
                       FCS error, and a server that answers the first part of the
                       request in frames of up to 18 messages. Every hole ends in a
                       fill or a GAP, the data behind it is delivered up to the
                       model's N, and the counters are checked within the lead of
                       D over the port
=====================  ==============================================================  =================

Every rule test above passes on this design except ``quota_one``, which
fails on the fault given in the known-failure list.

The line tests also build their frames in the testbench, for feed 0, and
place each frame and each ``FEED_CTRL`` access phase at a chosen cycle. They
check the parsing of frames cut short, the records of a frame that ends
early, and the enable and disable against a frame's word 7. Each round
compares what it added to the counters of its lines with what it added in
the model, and checks the records of its own frames, so the log names every
round that differs.

======================  ==============================================================  ==================
test                    what it checks                                                  covers
======================  ==============================================================  ==================
line_cut_header         matching frames of 57 to 59 bytes untagged and 57 to 63          Matching
                        tagged, so ``tlast`` falls in word 7 before the count is
                        whole, as a straddling copy and as the in-order frame, with
                        the lanes past ``tkeep`` carrying the whole frame's bytes or
                        random ones, each followed by the good frame; only
                        ``LINE_MALFORMED`` +1 per cut frame and no record from it
line_cut_area           in-order frames of four 13-byte messages cut after 1 to 59       Records, error
                        bytes of the message area, and of four 31-byte messages after    cases
                        1 to 110, untagged and tagged, with an IP total length that
                        counts all four and random bytes in the lanes past ``tkeep``
                        (the next length byte when the cut splits a length), cut
                        through, each followed by its good copy. The cut frame leaves
                        its whole messages as on the wire, the cut message's wire
                        bytes followed by zeros, no record for a length that is not
                        whole, and END bad, or no record at all when its ``tlast``
                        came no later than the beat after word 7; the log counts the
                        rounds by the kind of difference
line_cut_area_buffered  the same rounds buffered behind a hole that line A fills every   Records
                        ten rounds; a cut frame leaves no record and the good copies
                        drain with the ``buffered`` bit
line_pair_move          feed 0 runs on pair 0 and is disabled until idle, then           Events that meet
                        ``FEED_CTRL`` sets ENABLE and PAIR 1 with its access phase 1,
                        2, 3 or 12 cycles before word 7 of a frame on line 0, whose
                        copy has its word 7 on line 2 one cycle later; line 0 ignores
                        its frame and line 2's frame starts the feed.
                        ``line_pair_move_large`` runs it on the large build, from pair
                        1 to pair 2
line_disable_decided    line B carries [s, s+3), and line A's copy (B good, B with an    Events that meet,
                        FCS error, or A's copy with one) or the next range has its       Enable and
                        word 7 one cycle after B's ``tlast``, or 20 cycles after it;     disable
                        ``FEED_CTRL`` clears ENABLE 0 to 3 cycles after A's word 7, or
                        30. A's frame is decided with the old enable: a copy is
                        counted as a duplicate, and new data is delivered before
                        ``BUSY`` reads clear and moves ``FEED_EXPECTED``. A copy whose
                        word 7 comes 10 cycles after the word 7 of B's long frame is
                        still deferred at the access phase and is dropped uncounted
======================  ==============================================================  ==================

All of them pass on this design.

The review tests take the cases of the review of the amended decision rules
(design review, RR-5 to RR-11) to the top level. They build their frames in
the same way, for feeds 0 and 1 of pair 0, and keep the spacing of each
case. Except in ``cut_trimmed``, whose rounds follow each other on one feed,
every round starts from a feed that was disabled until idle and enabled
again. Each round checks the records of its own frames, and what it added to
the counters, against values taken from the specification, and every record
and counter is also scored against the model.

====================  ==============================================================  ==================
test                  what it checks                                                  covers
====================  ==============================================================  ==================
report_session        session S1 keeps the holes [101,102) and [103,104), [105,106)   Session change,
                      lies past the hole FIFO, and [102,103), [104,105) and           Gaps and recovery
                      [106,110) are buffered. Line B's head fill [101,105) closes
                      both kept holes, and line A's frame [1,5) of a newer session
                      has its word 7 from 4 cycles before to 40 cycles after the
                      fill's ``tlast`` (45 rounds), a range that holds the cycle
                      in which the drain reports [105,106). The stream
                      is 100 to 104, GAP first=105 count=1, 106 to 109, SES, and
                      1 to 14 of the new session, whose last frame comes after
                      ``hold_ns + (retries + 1) * RECOV_TIMEOUT``. No request is
                      sent, ``FEED_GAPS`` adds 3, ``FEED_RECOVERED`` 2 and
                      ``FEED_LOST`` 1
keep_past_fifo        the output is held from the start of the round, and line A's    Gaps and recovery
                      one-message frames [94,95) to [100,101) fill the output unit.
                      Holes [101,102) and [103,104) are kept and [105,106) is not,
                      line B fills both kept holes, and line A appends [110,111)
                      and reveals [111,112) with [112,113). The output is released
                      300, 500 or 1,500 cycles into the round. With the server
                      silent the stream is 94 to 104, GAP first=105 count=1, 106
                      to 110, GAP first=111 count=1 and 112, after the requests
                      first=105 count=7 and first=111 count=1, and
                      ``FEED_RECOVERED`` and ``FEED_LOST`` add 2 each
disable_deferred_top  feed 0 at F = N = 100. Line B's [110,120) of 1,402 bytes has    Events that meet,
                      its word 7 in cycle t, opens [100,110) and ends with an FCS     Enable and
                      error at t+168. Line A's [100,110) has its word 7 at t+20 and   disable
                      is deferred behind it, and A's [110,120) has its word 7 at
                      t+36. ``FEED_CTRL`` clears ENABLE 1, 2, 3 or 20 cycles after
                      that. A's [100,110) is still deferred when the access phase
                      ends and is dropped uncounted, while A's [110,120) saw the old
                      enable and opens [100,110) at B's END bad. The stream is GAP
                      first=100 count=10 and 110 to 119, all before ``BUSY`` reads
                      clear, and ``FEED_GAPS`` and ``FEED_LOST`` add 1 each
disable_busy_wait     feed 1 takes the shape of ``disable_deferred_top``, and feed 0  Feed enable and
                      on the same pair, started and idle, has a heartbeat at N with   refusal rules
                      its word 7 on line A at t+36, behind feed 1's deferred frame.
                      ``FEED_CTRL`` of feed 0 clears ENABLE 1, 2 or 3 cycles later.
                      Further rounds give B's frame 61 to 190 beats, put a copy or
                      nothing behind the deferred frame, move the shape to feed 2
                      on pair 1, or queue 2 to 22 heartbeats back to back behind
                      it (22 is the most whose word 7 comes before the ``tlast`` of
                      a 1,514-byte B). In 12 rounds nothing waits: feed 0's
                      heartbeat or copy comes alone, or the write follows B's
                      ``tlast`` by 184 to 203 cycles (46 rounds). ``FEED_STATUS``
                      read with its setup phase at the later of 17 cycles after
                      the access phase and 200 cycles after B's ``tlast``, and
                      every read after it, must show feed 0 idle
short_enable          a frame of feed 0 cut to 50 bytes, so that it ends in word 6    Matching,
                      after its destination IP and port. ``FEED_CTRL`` or             Events that meet
                      ``LINE_CTRL`` sets or clears ENABLE with its access phase in
                      the cycle of word 1 to word 9 of the frame (36 rounds). The
                      frame takes the enables of its ``tlast`` cycle: it is counted
                      in ``LINE_MALFORMED`` when both are set there and ignored
                      otherwise, reaches no other counter and leaves no record
cut_trimmed           F = N = n, and line A's [n-5, n+5) of ten 4-byte messages is    Records
                      cut through with its first five messages trimmed. It is cut
                      inside message n-2 (after 81 to 85 bytes), inside message n
                      (93 to 97) or inside message n+1 (99 to 103), and its good
                      copy follows. Every cut frame ends with END bad, framing
                      error and seq n, after the MSG records of the messages whose
                      length is whole, and adds 5 to ``LINE_TRIMMED``
====================  ==============================================================  ==================

All six pass on this design.

The two figures of the idle rule for a disabled feed (register reference,
Feed enable and refusal rules) come from ``disable_busy_wait``, whose log
gives the first idle read of every round, with reads two cycles apart. With
the write no later than B's ``tlast`` and at most one frame of feed 0 behind
the deferred frame, the feed read idle 21 to 29 cycles after that ``tlast``
(23 to 24 in the shape of RR-9). Every further frame queued behind the
deferred frame in its line buffer adds 8 cycles, so 22 heartbeats read idle
191 cycles after B's ``tlast``. This is the largest figure measured, and the
register reference rounds it up to 200. With nothing waiting, every read 17
cycles after the write found the feed idle.

The hole-count tests take the cases of the review of the hole counts past
the FIFO (design review, HC-1 to HC-5) to the top level. They build their
frames in the same way for feed 0 of pair 0, with line B enabled and silent
except where a case gives it a frame, and each round starts from a feed that
was disabled until idle and enabled again. ``hold_ns`` is 2,000,
``RECOV_TIMEOUT`` 4,000 ns and ``retries`` 1 unless the table says
otherwise, ``REQ_RATE`` is 0, ``req_fh_tready`` is always high, and the
server answers a request 200 cycles later (100 in the proof build) or stays
silent. A round waits for its feed to come to rest, that is, for its records
to reach the expected N and for ``FEED_STATUS`` to show no head gap and no
lock. The wait is bounded by the loss bound of Gaps and recovery,
``hold_ns + (retries + 1) * RECOV_TIMEOUT``, counted from the later of the
last frame's ``tlast`` and the release of the output, plus 1,000 cycles for
the drain of the data before the gap and the request's way out. At rest the
round checks its stream, what it added to ``FEED_GAPS``, ``FEED_REQUESTS``,
``FEED_RECOVERED`` and ``FEED_LOST`` against the rules, that ``FEED_GAPS``
rose by ``FEED_RECOVERED`` plus ``FEED_LOST``, and that ``FEED_LOST`` rose by
the number of GAP records. Every record and counter is also scored against
the model. Where the output is held past the last frame, the log also notes
whether ``FEED_STATUS`` shows a head gap just before the release.

====================  ==============================================================  ==================
test                  what it checks                                                  covers
====================  ==============================================================  ==================
review_hc1            line A carries [100,102), [103,104), [105,106), [107,110),      Gaps and recovery,
                      [110,112), [112,115) and [116,120), and line B [102,112) after  decision step 9
                      A's [107,110), a live head fill past N that closes both kept
                      holes and [106,107) past the hole FIFO. A's [110,112) is then
                      a duplicate, and its [116,120) opens [115,116) past the FIFO.
                      A's last three frames start 160 cycles into the round, or 112
                      or 126, where they wait for B's END, or 140, where the first
                      has its word 7 two cycles after B's ``tlast``. The output is
                      held after [100,102) until 190, 300 or 1,500 cycles into the
                      round, or runs, each with the server answering or silent, and
                      the release is also swept from 150 to 450 cycles in steps of
                      25 with the server answering (60 rounds). The stream is 100 to
                      119, with 115 from the server or in GAP first=115 count=1,
                      ``FEED_GAPS`` adds 4, ``FEED_RECOVERED`` 4 or 3, ``FEED_LOST``
                      0 or 1, and ``FEED_REQUESTS`` 1 or 2
review_hc2            session S1 at D = 1000 with the output held. Line A loses       Session change,
                      1000, 1002 and 1004, so [1000,1001) and [1002,1003) are kept    Gaps and recovery
                      and [1004,1005) lies past the hole FIFO, and A's [50,60) of a
                      newer session S2, 124, 140 or 300 cycles into the round,
                      changes the session and opens [1,50). The output is released
                      200, 300, 400, 600, 1,000 or 1,500 cycles into the round, with
                      the server answering or silent (36 rounds). The stream is 990
                      to 999, GAP first=1000 count=1, 1001, GAP first=1002 count=1,
                      1003, GAP first=1004 count=1, 1005 to 1009, SES, then 1 to 49
                      from the server or GAP first=1 count=49, then 50 to 63.
                      ``FEED_GAPS`` adds 4, ``FEED_LOST`` 3 or 4 and
                      ``FEED_RECOVERED`` 1 or 0
proof_review_hc3      proof build, ``QUOTA_KIB`` 2, ``RECOV_TIMEOUT`` 3,000 ns. With  Gaps and recovery
                      F and N at 10, line A loses 10, 20 and 30, and a response       at 8 bits
                      [10,40) fills the kept holes and [30,31) past the hole FIFO.
                      The output is held for 80 cycles and then ready one cycle in
                      three, while A sends frames of ten messages every 32 cycles
                      from [40,50) on, so that the feed's data stays buffered. The
                      test fails unless each frame from the fifth segment on is
                      decided before the END of the segment four before it has left
                      the port, since the output unit holds at most three segments.
                      Both lines lose 160, and A's [161,170) opens [160,161) past
                      the FIFO. D then reaches 160, where at 8 bits 161 lies before
                      the 31 that the response passed. The server fills [160,161)
                      after one request, and [170,200) follows. The stream is 5 to
                      199, and ``FEED_GAPS`` and ``FEED_RECOVERED`` add 4
proof_review_hc4      the same without the loss at 160, with A's frames on to         Gaps and recovery
                      [290,300), which is [34,44) on the wire. At least four frames   at 8 bits
                      must be decided with data buffered after the port's D passed
                      180, so that D lies more than half the space past 40 at their
                      decisions. Every frame is delivered (5 to 255 and 0 to 43),
                      with no GAP and no duplicate
review_hc5            ``hold_ns`` 1,000, ``RECOV_TIMEOUT`` 1,000 ns, with frames      quota refusal,
                      committed and records scored 48 cycles late and the overflow    Gaps and recovery
                      counters read throughout, as in the refusal tests below. Holes
                      [101,102) and [103,104) are kept and [105,106) is not, with
                      [102,103), [104,105) and [106,110) buffered and the output
                      held, and a response [101,110) fills all three. Line A's
                      [112,115) has its word 7 4, 8, 16, 40 or 150 cycles after the
                      response's ``tlast`` and is refused with no hole open, so it
                      opens [110,112). In the row's own shape [100,101) is cut
                      through before the hold, ``QUOTA_KIB`` is 1 and [112,115)
                      takes five pages. In the other, [80,81) is cut through and
                      [81,101) is buffered in five frames of 8 rows, so that pages
                      stay taken, under ``QUOTA_KIB`` 2 with [112,115) of six pages.
                      The output is released 900 or 1,600 cycles into the round (20
                      rounds), and line B's [112,115) follows 600 cycles later. The
                      test fails unless line A's [112,115) is refused. The stream
                      runs to 109, then GAP first=110 count=2 within ``hold_ns`` of
                      the release, then 112 to 114. ``FEED_GAPS`` adds 4,
                      ``FEED_RECOVERED`` 3 and ``FEED_LOST`` 1 with one GAP record,
                      line A's overflows 1, and no request is sent
====================  ==============================================================  ==================

All five pass on this design. In ``proof_review_hc4`` the data stayed
buffered through five decisions made after the port's D had passed 180, and
every frame was delivered, so the loss that HC-4 works out from the
microarchitecture manual does not occur at the ports.

The cases of the review of heartbeats decided at the header (design review,
HB-1 to HB-4) run on feed 0 of pair 0 with heartbeats padded to 1,514 bytes,
so that the heartbeat is still arriving when the register is read or the
disable is written.

====================  ==============================================================  ==================
test                  what it checks                                                  covers
====================  ==============================================================  ==================
review_hb1            a first-frame heartbeat at 1000. ``FEED_STATUS`` 50 cycles      FEED_STATUS,
                      after its word 7 shows ENABLED, BUSY, HEAD_LOCK and TAIL_LOCK,  Decisions
                      and after its END STARTED, no lock, the session and
                      ``FEED_EXPECTED`` 1000. [1000, 1002) is then delivered
review_hb2            the same heartbeat with ENABLE cleared 10 cycles after its      BUSY, Enable and
                      word 7. BUSY is still set 17 cycles after the write, and the    disable
                      first read 20 or more cycles after the ``tlast`` shows it
                      clear, after line A's counters have moved. The feed leaves no
                      record, and [2000, 2002) is delivered after a new enable.
                      Then a 1,514-byte [2012, 2057) past the hole [2002, 2012)
                      ends with an FCS error and is disabled the same way, and
                      the first read 28 or more cycles after its ``tlast`` must
                      show the feed idle with no further record
review_hb3            a first-frame heartbeat of session 0x55 and a first in-order    Decisions,
                      frame [600, 603) of session 0x56, each ending with an FCS       FEED_SESSION
                      error. After each END ``FEED_SESSION`` reads 0,
                      ``FEED_EXPECTED`` is unchanged and STARTED is clear. A good
                      [700, 703) then starts the feed
review_hb4            ``QUOTA_KIB`` 0, the feed at 50 in session S1. A refused        Enable and
                      heartbeat of S2 at 1 ends at E, line B's [1, 4) of S2 waits     disable, Session
                      for it, and ENABLE is cleared with its access phase at E+1.     change
                      The records after [47, 50) are the SES alone, line A counts
                      one overflow and line B one frame
====================  ==============================================================  ==================

``review_hb4`` fails and is listed in ``dv/known_failures.txt``.

The refusal tests build their frames in the same way and read the overflow
counters of their lines throughout. Each round enables its feed afresh,
places every frame at a chosen cycle, and checks the feed's records of the
round, the increase of ``FEED_GAPS``, ``FEED_LOST``, ``FEED_RECOVERED``,
``FEED_REQUESTS``, the overflows of both lines and the recovery line's
duplicates, and ``FEED_EXPECTED``, each against the rules as the test states
them, besides the model. A GAP that a refusal declares must leave within
``hold_ns`` of the refused frame's ``tlast``, sooner than the requests could
end its hole. The feed is then disabled until idle, and the log names every
round that differs. ``hold_ns`` is 1,000, ``RECOV_TIMEOUT`` 1,000 ns,
``retries`` 1 and the server is silent.

======================  ==============================================================  ==================
test                    what it checks                                                  covers
======================  ==============================================================  ==================
refuse_twice            ``quota_kib`` 1; both lines carry [b, b+2), lose [b+2, b+4),    quota refusal,
                        carry [b+4, b+6), buffered behind the head gap, lose [b+6,      Gaps and recovery
                        b+10), and carry a frame X past N that the quota refuses on
                        both lines. The first refusal declares the head gap lost and
                        opens no hole. The second copy, decided after it, finds no
                        hole open, opens [b+6, b+10) and declares it lost, so two GAP
                        records leave. A second copy that is counted leaves X's range
                        to a later frame, lost after two requests. One that waits, not
                        counted, is delivered after the GAP, and a one-message X that
                        is granted opens its hole as new data. The bound of the model
                        (see above) decides which is allowed. X is a 1,514-byte frame
                        whose second copy starts 0 to 12 cycles after the first or has
                        its word 7 0 to 12 cycles after the first copy's ``tlast``, or
                        one 8-byte message refused because a frame of four pages holds
                        the quota, with the copies' word 7 0 to 12 cycles apart; B
                        behind A and A behind B, the head gap's response never sent or
                        sent after its loss (78 rounds). In 8 further rounds a
                        response is in flight at the first refusal and fills the whole
                        head gap, or its first sequence, whose rest the refusal then
                        declares lost
proof_refuse_twice      the first two shapes of ``refuse_twice`` on the proof build,    quota refusal
                        with frames of 298 IP bytes (52 rounds)
refuse_pairs            the first two shapes of ``refuse_twice`` on feed 0 of pair 0    quota refusal
                        and feed 1 of pair 1 in the same cycles, copies 0 to 12 cycles
                        apart in steps of 3 (10 rounds)
refuse_disable          ``quota_kib`` 0; line A carries [b, b+2), loses [b+2, b+4) and  Enable and
                        carries X, a heartbeat at b+4 or a frame [b+4, b+6) of two      disable, quota
                        20-byte or two 361-byte messages, which the quota refuses and   refusal
                        which reveals [b+2, b+4). ``FEED_CTRL`` clears ENABLE with its
                        access phase 12 cycles before to 30 cycles after X's ``tlast``
                        (129 rounds). X decided with the old enable counts its hole
                        once in ``FEED_GAPS`` and ``FEED_LOST`` and leaves one GAP
                        record, which transfers before ``BUSY`` reads clear, whichever
                        of the refusal and the disable declares it. A heartbeat X is
                        counted. A frame X waits for the GAP, and is delivered and not
                        counted when its second decision comes before the access
                        phase, or counted otherwise, within the bound of the model. An
                        X whose word 7 comes after the access phase leaves nothing
refuse_session          the old session carries [b, b+2) on both lines; line A then     Session change,
                        carries Z of a newer session, refused: under ``quota_kib`` 0 a  quota refusal
                        heartbeat, a frame of two 20-byte messages or a 1,514-byte
                        frame, under ``quota_kib`` 1 a 1,514-byte frame with and
                        without an old hole and buffered old data, each at s = 1 and s
                        = 5 (10 rounds). Z changes the session at its END:
                        ``FEED_SESSION`` reads the new session 300 cycles later, the
                        old hole's GAP, the old data and the SES record leave within
                        ``hold_ns``, then the GAP [1, s) at once. The first frame of
                        the new session, 600 cycles after Z, reveals Z's range, lost
                        at once under ``quota_kib`` 0 and after two requests under
                        ``quota_kib`` 1. Under ``quota_kib`` 0 that frame is refused
                        at an idle output with nothing buffered, so it is not counted
                        and is delivered after the GAP. In-order frames on both lines
                        follow for 4,000 cycles and are delivered
refuse_one_line         ``quota_kib`` 0, line B disabled; line A carries [b, b+2),      quota refusal,
                        loses [b+2, b+4) and carries 20 frames of two messages from     Gaps and recovery
                        b+4 on, 60 idle cycles apart. The first of them is refused at
                        an idle output with nothing buffered, so GAP first=b+2 count=2
                        leaves at once and every frame follows it, with
                        ``LINE_OVERFLOWS`` unchanged and no request. Again with
                        ``quota_kib`` 1 and frames of 1,500 IP bytes (six pages) 240
                        idle cycles apart, because the waiting frame is cut through
                        only after its ``tlast`` and holds the output for about 185
                        cycles, and with feed 1 on line B holding a stalled output
                        through the decision of [b+4, b+6), which is counted, while
                        [b+6, b+8), 180 cycles later at an idle output, reveals its
                        range and waits in its turn
refuse_gap_stall        feed 0 (``quota_kib`` 0) and feed 1 (``quota_kib`` 64) on pair  quota refusal,
                        0, feed 1's 96-byte frames on both lines every 60 cycles and    output held
                        feed 0's on line A 20 cycles after them, [b+2, b+4) lost. X =
                        [b+4, b+6) waits for its hole's GAP, and ``tready`` goes low
                        for 2 us from X's ``tlast``, so X meets a held output at its
                        second decision and is counted after its ``tlast``. Every
                        frame of feed 0 decided at the held output is counted and its
                        range revealed by the next frame, the frames after the stall
                        keep to the bound of the model, the last five, alone, are
                        delivered, and feed 1 loses nothing
refuse_session_copy     ``quota_kib`` 0, session S1 with nothing buffered; line A's     Session change,
                        frame [s, s+4) of S2 is refused and changes the session, and    quota refusal
                        line B's copy starts 3 cycles later. The SES record, and with
                        s = 5 the GAP first=1 count=4, come before every record of S2,
                        and [s, s+4) is delivered from B's copy; s = 1 and s = 5
======================  ==============================================================  ==================

Every refusal test fails on this design, on the faults given in the
known-failure list.

The disable tests build their frames in the same way for feed 0 alone on
line A of pair 1 (pair 0 in the proof build), with line B disabled and the
server silent, so that a hole past the hole FIFO is still open when the feed
is disabled. Each round enables the feed afresh and checks its records, the
increase of its counters, its request and ``FEED_STATUS`` against the
interface specification (Enable and disable), besides the model.

======================  ==============================================================  ==================
test                    what it checks                                                  covers
======================  ==============================================================  ==================
disable_report          ``hold_ns`` 300, ``retries`` 3; line A carries [b, b+2),        Enable and
                        [b+6, b+7), [b+10, b+11) and [b+14, b+16), each 12 cycles       disable, Gaps and
                        after the previous ``tlast``, so [b+2, b+6) and [b+7, b+10)     recovery
                        are kept, [b+11, b+14) is not, and the request first=b+2
                        count=4 leaves at once. ``FEED_CTRL`` clears ENABLE 32 to 55
                        cycles after the last ``tlast``, with the output held in
                        every other round from before the access phase to 60 cycles
                        after it (24 rounds). The stream is b and b+1, GAP first=b+2
                        count=4, b+6, GAP first=b+7 count=3, b+10, GAP first=b+11
                        count=3, b+14 and b+15, all before ``BUSY`` reads clear.
                        ``FEED_GAPS`` and ``FEED_LOST`` add 3, ``FEED_REQUESTS`` 1
                        and ``FEED_RECOVERED`` 0, and once the drain has ended
                        ``FEED_STATUS`` has ENABLED, BUSY and GAP clear, also 100
                        cycles later
proof_disable_report    ``disable_report`` on the proof build, with 4-byte messages     Enable and
                        and b from 16 to 196                                            disable
======================  ==============================================================  ==================

The old-epoch tests build their frames in the same way for feed 0 alone on
pair 0, in session 0x20 with 20-byte messages, with line B enabled and silent
and the server silent. Line A sends [1, 3), which is cut through, and then
[5, 9), [9, 13) and [13, 17), each 2 cycles after the previous ``tlast``, so
the kept hole [3, 5) holds them in the buffer. The output is held from 20
cycles after the last ``tlast``, and a frame [n, n+2) of session 0x21 starts
in that cycle. Its END good declares [3, 5) lost and keeps the new epoch's
hole [1, n) while the old epoch's drain waits at the held output. Each test
checks every record of the feed, in the model and as a list.

=======================  ==============================================================  ==================
test                     what it checks                                                  covers
=======================  ==============================================================  ==================
disable_old_epoch        ``hold_ns`` 16,000, ``retries`` 3, ``RECOV_TIMEOUT`` 2,000 ns   Enable and
                         and n = 14. ``FEED_CTRL`` clears ENABLE 42 cycles after the     disable, Session
                         ``tlast`` of [14, 16), and the output is released 30 cycles     change
                         after the access phase. The records are those of [1, 3), GAP
                         first=3 count=2, those of [5, 9), [9, 13) and [13, 17), SES
                         0x21, GAP first=1 count=13 and those of [14, 16).
                         ``FEED_GAPS`` and ``FEED_LOST`` add 2, with two GAP records,
                         and ``FEED_REQUESTS`` and ``FEED_RECOVERED`` add 0
large_disable_old_epoch  ``disable_old_epoch`` on the large build                        Enable and disable
proof_disable_old_epoch  ``disable_old_epoch`` on the proof build                        Enable and disable
disable_old_epoch_low    ``disable_old_epoch`` with n from 6 to 13, at or below the old  Enable and
                         epoch's drain point, one round each with the feed enabled       disable, Session
                         afresh. GAP first=1 count=n-1 follows SES, and no GAP has       change
                         count 0
loss_old_epoch           n = 14 with ``retries`` 0, ``hold_ns`` 400 and                  Gaps and recovery,
                         ``RECOV_TIMEOUT`` 400 ns, and the output held until 800 cycles  Session change
                         after the ``tlast`` of [14, 16). The one request, first=1
                         count=13, times out while the old epoch is held, and the
                         records and counts are those of ``disable_old_epoch`` with
                         ``FEED_REQUESTS`` adding 1
=======================  ==============================================================  ==================

The tests of holes past the hole FIFO build their frames in the same way on
feed 0 of pair 0, with messages of one byte. Each compares what a round adds
to ``FEED_GAPS``, ``FEED_RECOVERED``, ``FEED_LOST`` and the feed's GAP records
with the counts that Gaps and recovery gives the round, and the model's counts
with the same figures. Each runs in under 10,000 cycles.

=====================  ==============================================================  =================
test                   what it checks                                                  covers
=====================  ==============================================================  =================
unkept_rounds          ``retries`` 3, ``hold_ns`` 500, ``RECOV_TIMEOUT`` 2000, and a   Gaps and
                       server that answers every request with one frame. Line A        recovery, holes
                       sends [n, n+2) and then [n+2, n+122), which ends with an FCS    past the FIFO
                       error. From 2 cycles after its start line B sends twelve
                       heartbeats back to back at n+2+9k (k = 1 to 12), which wait
                       behind A's frame, and both lines then send [n+122, n+124).
                       At A's END bad the heartbeats open twelve holes and the last
                       frame a thirteenth, two kept and eleven past the FIFO. In two
                       rounds every sequence is delivered once, no GAP is sent, each
                       request covers every open hole, ``FEED_GAPS`` and
                       ``FEED_RECOVERED`` read 26 and ``FEED_LOST`` 0
large_unkept_rounds    ``unkept_rounds`` on the large build                            holes past the
                                                                                       FIFO
proof_unkept_rounds    ``unkept_rounds`` on the proof build with [n+2, n+32) and       holes past the
                       nine heartbeats 10 cycles apart at n+2+3k, so that the header   FIFO
                       queue of line B holds the waiting ones. Each round opens ten
                       holes, eight past the FIFO, whose markers and response fit in
                       7 of the 8 pages, and the second round crosses the 8-bit wrap;
                       ``FEED_GAPS`` and ``FEED_RECOVERED`` 20, ``FEED_LOST`` 0
unkept_long_frame      ``hold_ns`` 10,000, so that the first request follows all of    holes past the
                       line B's traffic. Line A's [n+2, n+364) ends with an FCS        FIFO
                       error, and line B sends a heartbeat at n+3+3i and a frame
                       [n+4+3i, n+5+3i) for i = 0 to 119, back to back, each opening
                       a hole of one sequence, and the last frame opens a 241st. One
                       response fills the two kept holes and passes the others;
                       ``FEED_GAPS`` and ``FEED_RECOVERED`` 241, ``FEED_LOST`` 0
unkept_session_passed  a silent server and a long hold. From a fresh enable line A     Gaps and
                       keeps [b+1, b+6) and [b+79, b+95) and leaves [b+100, b+118)     recovery,
                       past the FIFO. Line B fills the first, and then [b+79, b+118)   Session change
                       closes the second and passes the third. Line A then opens
                       [b+120, b+130), [b+132, b+140), [b+142, b+150) and
                       [b+152, b+900), during B's second fill (none kept) or after
                       its drain (two kept), and a frame [1, 4) of a newer session
                       ends the round. The stream is b to b+119, a GAP for each
                       later hole between its frames, SES, and 1 to 5; each of the
                       two rounds adds 7 to ``FEED_GAPS``, 3 to ``FEED_RECOVERED``
                       and 4 to ``FEED_LOST``, with four GAP records
unkept_disable_passed  the rounds of ``unkept_session_passed`` ended by a disable      Enable and
                       instead of the session change, with the four GAP records        disable
                       before ``BUSY`` clears, and the feed's counters against the
                       model as well
=====================  ==============================================================  =================

The heartbeat tests place a heartbeat of feed 0 on line A against a frame
of line B that arrives while the heartbeat is still on the wire. The
heartbeat takes three forms: untagged (62 bytes, ``tlast`` in word 7), with
an 802.1Q tag (66 bytes, ``tlast`` one beat after word 7), and tagged with 8
bytes of padding after the IP total length (``tlast`` two beats after word
7). Messages are 4 bytes long. Each round starts from a fresh enable and
checks its records, the counters of both lines and of the feed, and
``FEED_EXPECTED`` against the rules and the model.

=========================  ==============================================================  ==================
test                       what it checks                                                  covers
=========================  ==============================================================  ==================
beat_first_skew            the feed just enabled, line A's heartbeat at s and line B's     Decisions, First
                           untagged [s-20, s) starting d = 0 to 8 cycles later, then line  arrival and replay
                           A's [s, s+2), for each form (27 rounds, s below 256). The
                           heartbeat is decided first and starts the feed at N = F = s,
                           B's frame is a duplicate with no record and adds 1 to line B's
                           ``LINE_DUPLICATES``, the first record is MSG s, and no hole
                           opens
large_beat_first_skew      ``beat_first_skew`` on the large build                          Decisions
proof_beat_first_skew      ``beat_first_skew`` on the proof build                          Decisions
beat_started_skew          the feed at N after line A's [N-2, N), line A's heartbeat at    Decisions, Gaps
                           N+10 and line B's [N+5, N+12) with its word 7 1 to 6 cycles     and recovery
                           after the heartbeat's, for each form (18 rounds). The
                           heartbeat opens [N, N+10), B's frame is trimmed by 5 (step 11,
                           ``LINE_TRIMMED`` + 5), the one request is first=N count=10,
                           and the server's answer completes the stream N-2 to N+11
large_beat_started_skew    ``beat_started_skew`` on the large build                        Decisions
proof_beat_started_skew    ``beat_started_skew`` on the proof build                        Decisions
beat_request               ``hold_ns`` 400, ``RECOV_TIMEOUT`` 2000 and a silent server.    Gaps and recovery
                           Line A's [b, b+2) and [b+3, b+5) open the head gap [b+2, b+3),
                           whose request is first=b+2 count=1. A heartbeat at b+9 of
                           each form opens [b+5, b+9) with its word 7 swept from 24
                           cycles before to 4 cycles after the first request's offer
                           plus ``RECOV_TIMEOUT`` (87 rounds). A retry offered 12 or more
                           cycles after the heartbeat's word 7 must be first=b+2 count=7,
                           and one offered before it count=1. Line A's [b+2, b+11) then
                           fills both holes
=========================  ==============================================================  ==================

The random mix runs every path of the block at once on both pairs of the
small build, with the recovery line, from stimulus drawn with ``$urandom``
from the run's seed (``+seed=N``). CI runs it at seeds 1 to 5 as
``random_s1`` to ``random_s5``, and ``make -C dv random-seeds SEEDS=200``
runs seeds 1 to 200 three at a time outside CI and writes the seeds run,
passed and failed, with the failing seeds, to ``build/tb/random/summary.txt``.
A failing seed that is kept in the suite runs as ``random_s<N>``.

Six feeds, three per pair, are enabled. Each run draws ``hold_ns`` (0, 400,
1,000 or 2,000), ``retries`` (1 or 2), ``RECOV_TIMEOUT`` (3,000 to 5,000 ns),
the request tag, the token bucket and the first sequence of every feed.
About 100,000 cycles of traffic follow, in which each frame takes one of
these shapes.

==========================  ================================================================
shape                       stimulus
==========================  ================================================================
both lines                  A and B carry the frame, B behind or ahead of A by a skew that
                            changes every 10 to 40 frames: within 8 cycles, 12 to 128 cycles
                            either way, or 142 to 408 cycles behind
one line                    the frame is lost on A or on B
lost on both                the range is lost on both lines, so the next frame opens a hole
winner aborts               the first copy ends with an FCS error, most often after its
                            messages were cut through, and the other copy is replayed
loser aborts                the later copy ends with an FCS error
both abort                  both copies end bad, so the next frame opens a hole
straddle                    A sends [s, s+n) and [s+n, s+m), B the same messages shifted by
                            k, so the later line's first frame straddles N
heartbeat                   a heartbeat at N on both lines
heartbeat reveals a hole    the range is lost on both lines and a heartbeat reveals it
no feed                     a heartbeat to an address of no enabled feed
==========================  ================================================================

One of the first four feeds changes its session while an unrecoverable hole
is open, with the end-of-session flag on the frame before the change and the
new session from sequence 1 or a few sequences later, so a second hole may
open. Another of them is disabled over APB in mid-run, waits until
``FEED_STATUS.BUSY`` clears and is enabled again. One feed per pair has a
quota of 1 or 2 KiB and sends larger frames, so that the gap buffer refuses
its frames behind a hole or a stalled output, and the refusal declares the
gap lost. The server answers each gap of the other feeds early (150 to 500
cycles), late (the first request after its retry was sent, the retry early),
never, or after the gap was declared lost, and it drops up to 10 % of its
response frames and splits others. The feeds under quota pressure are never
answered. The outputs get stalls of 50 to 200 cycles and ``tready`` duty
cycles of 40 to 100 %, and the request port 70 to 100 %. The generator
spaces the shapes that can open a hole (every shape but both lines and the
heartbeat at N) so that at most two of a feed fall within the time a gap can
live, which keeps the hole FIFO from overflowing in most runs.

Every record of both pairs is scored against the model as described above,
and at the end every line and feed counter, ``FEED_EXPECTED`` and
``FEED_STATUS`` are compared. Four rules differ from the other tests, each
because the specification leaves an order free or the model sees an event
late:

* The duplicates of the two lines of a pair are compared as one sum, because
  a frame deferred behind a lock and a fresh copy from the other line may be
  decided in either order (interface specification, Events that meet), which
  moves a duplicate from one line to the other. The model finds such pairs
  (a frame whose word 7 came while another line's frame that changed the
  feed was arriving, and the earliest later frame of the feed on a third
  line, the recovery line included), decides them in the other order on a
  copy of the feed's state, and allows the duplicates and the trimmed
  messages of each line, and the gaps and recovered holes of the feed, to
  differ by that order's outcome. A fresh frame decided first can start
  past an N that the deferred frame has not yet moved, so it opens a hole
  that the deferred frame then fills as a head fill. The
  specification gives no time within which a deferred frame is decided
  after its lock is released, and a deferred header gives up its place to
  later headers. Its bound comes only from the deferred frame's own line:
  the next header of the feed on that line keeps its place, so a frame of
  the third line whose word 7 comes after that header, or in its cycle
  when the third line is decided later in a tie, cannot go first.
* The duplicates, trimmed messages and overflows of each line, and the
  recovered and lost counts of each feed, are compared within the bound of
  the interface specification (Drain point and the port), measured as for
  ``edge_storm`` above, because the generator keeps the hole FIFO from
  overflowing in most runs but not in all. Every other counter is compared
  exactly, apart from the order allowance above.
* A request must start at the model's head gap, and its count may stop short
  of the model's, because a hole that opens between a loss and its GAP
  record is already in the model's head gap when the model sees the loss.
* A gap answered after its loss is answered with its first sequence only,
  so that the late response cannot fill a later hole of the requested range
  just as that hole's own loss falls due, a race that the model, which times
  a loss to within 6 cycles only, cannot order.

The output and request monitors start at the first rising edge of ``clk``,
because from random initial state (``+verilator+seed+N`` differs per seed)
the outputs are undefined until the first edge clears the flops. The refused
first frame of a feed starts the feed, as rule 3 of the decision table
applies before its pages are refused, so its range returns as a hole and may
be the feed's first record as a GAP. The feed that changed its session must have
given exactly one SES record, and the disable and enable must have taken
place. The log lists how often each shape, stall, quota refusal and server
mode occurred. A seed runs about 110,000 cycles in 5 to 16 s.

``make random-seeds SEEDS=200`` failed 74 of 200 seeds on its first run.
The figures of its last run are given with the known issues of the README. The failures and the seeds kept in ``make test`` for
them are listed with the known issues of the README and in
``dv/known_failures.txt``. ``+random_quiet_output`` keeps every output ready, to tell
backpressure effects apart when a seed fails.

Cover points
------------

Each test reports its measured figures in its log: the maximum cut-through
latency, the maximum request latency, the maximum drain idle time, the output
beats and ingress frames of the throughput test with the records and drained
records of every pair, and the number of END bad,
GAP and SES records per feed. A test that measured nothing for its target
fails.

Running
-------

``make -C dv test`` builds the small and large testbenches in
``build/tb`` and runs every test. It prints ``PASS`` or ``FAIL`` per test and
a final line of the form ``N passed, N failed``. A test passes only when it
prints its own pass line, no assertion fired, and tshark found every IPv4
header checksum of its captured requests correct. A missing tshark fails the
test. ``make -C dv gen`` rebuilds the case files with scapy.

Not yet covered
---------------

Only ``proof_wrap``, ``proof_dr2``, ``proof_switch``, ``proof_quota_zero``,
``proof_hole_overtaken``, ``proof_refuse_twice``, ``proof_unkept_rounds``,
``proof_review_hc3``, ``proof_review_hc4``, ``proof_beat_first_skew`` and
``proof_beat_started_skew`` run the proof build at the top level.
Every top-level test except the random mix runs with one seed. The random
tests of the ``jfh_gapbuf`` and ``jfh_arb`` unit testbenches run at a few
fixed seeds in CI, and ``make unit-seeds`` runs them at seeds 1 to 200 outside
CI, with the results in the README. No test reaches a counter's wrap at 2\ :sup:`48`,
and none places a counter read in the same cycle as one of its events.

Unit testbenches
----------------

``jfh_arb`` and ``jfh_gapbuf`` each have a testbench of their own, in
``dv/units/arb`` and ``dv/units/gapbuf``. Each drives the unit's ports from
behavioral models of the units around it, runs from random initial state
with assertions and the bound checkers of the unit on, and compares the
unit's outputs with a reference kept in the testbench from the
specification. ``make test`` builds each testbench at the small and proof
builds (``make -C dv/units/arb test``, ``make -C dv/units/gapbuf test``)
and runs every test below at the small build with seed 1. A run is named
after its unit and test (``arb_in_order``). Random tests run at seeds 1, 2
and 3 (``arb_random_s2``), and the listed tests run again at the proof build
(``gapbuf_proof_dr2``).

The ``jfh_arb`` testbench sends frame headers and message words on every
line, models the cut-through channel of ``jfh_out`` with a ``tready`` duty
cycle, the reservations, write ports and drain of ``jfh_gapbuf`` with the
drain point it exports, and the loss declarations of ``jfh_recover``. It
offers one declaration at a time until the feed table takes it, which it
reads from the table's ready inside ``jfh_arb`` (``tab_loss_ready``). Its
reference applies the decision rules to every header in arrival order and
keeps each feed's N, F, holes, session, epoch, locks and backlog. Every
feed's delivered ranges must follow each other exactly. At a checkpoint the
view of every started feed must match the reference, no lock may be held
while the lines are idle, and every frame must have been decided and cut
through or written.

===================  ==============================================================
test                 what it checks
===================  ==============================================================
in_order             line A in order with line B's copies 1 to 12 cycles behind;
                     each range delivered once
straddle             line B's frames straddle N, cut through and then appended
                     behind a held output
replay               the cut-through winner aborts after messages went out, ends
                     early on a framing error, or aborts while buffered, and the
                     deferred copy delivers the range; after a good winner the
                     copy is a duplicate
fill                 line B fills a hole; recovery frames are taken only at the
                     head gap, and a second copy, a newer session and a range
                     past N are dropped
overflow             three holes with a hole FIFO of two; the view shows the
                     overflow, the drain's report makes the third the head gap,
                     and the flag clears with the backlog
heartbeat            heartbeats open holes that line B fills, and a heartbeat's
                     hole declared lost
session              a session change with a sequence reset while holes are open;
                     one SES record and one epoch close
enable               a recovery frame before the first live frame, disable with
                     buffered data and with a frame in flight, enable again with
                     the output held so that only D drains the first frame
loss                 a loss after a partial fill, and a response after the loss
dr3                  A and B headers of one feed 0 to 3 cycles apart, both orders
                     and straddling
tail_rule            under a tail lock, a fill that closes the last hole moves F
                     only to the saved N
fill_owner           a recovery fill waits until line B's fill of the same feed
                     has retired behind a slow write port
line_buffer          three 1,400-byte frames on both lines, B 3 and 0 cycles
                     behind; no overflow
overflow_count       line A's buffer overflows behind a stalled cut-through frame,
                     and a refused reservation; every overflow is counted and
                     line B supplies the ranges
reset                reset with frames on every path; no transfer in the first
                     cycle after it, and a frame from that cycle on
abort_1514           line A aborts every 1,514-byte frame at the wire rate and
                     line B, one cycle behind, carries it intact; no hole opens
abort_96             the same with 96-byte frames
abort_512            the same with 512-byte frames
abort_stalled        ``abort_1514`` with the output held, so aborted copies are
                     closed short
abort_cut_stalled    ``abort_1514`` with the output stopped for 3,000 cycles inside
                     line A's first cut-through frame; line B has no overflow
skew_latency         cut-through start after line A's header, alone and with line
                     B 0 to 15 cycles behind, for 12- to 1,440-byte areas; never
                     later than alone
tail_hole_fill       a fill of a hole that the tail-lock frame opened waits for
                     that frame's END, and the view keeps F and N meanwhile
loss_fill            a loss declared while the head hole's recovery fill is in
                     flight waits for it, is dropped when the fill ends good and
                     leaves the next hole, and applies when the fill ends bad
loss_epoch           a loss of the old epoch held across a session change is
                     dropped and leaves the new epoch's hole [1,6)
third_epoch          a third session is refused while the first epoch drains
                     behind a held output, then taken, with its first sequences
                     as the head gap
disable_old_epoch    a disable while the old epoch of a session change is held in
                     the drain; the disable close, which carries the new epoch's
                     hole [1,14), waits for the SES record and the feed stays
                     busy meanwhile
session_order        sessions ordered by value with the newer or the older first,
                     and a heartbeat of a newer session opening [1, s)
pick_order           a header queued behind its own line's deferred copy is decided
                     before the other line's later copy of the same range, for
                     both lines, leads of 0 to 3 and gaps of 0 to 10 cycles
fill_two_holes       a recovery frame closes two adjacent holes at once, and a line
                     B fill closes the head hole and ends inside the next, which
                     stays the head gap from the fill's end
response_under_fill  line B's head fill of the head gap is in flight when the
                     recovery response for the same range arrives 0, 1, 2, 3 and
                     8 cycles later; the response waits for the fill's END and is
                     the fill after END bad and a duplicate after END good
fill_past_expected   line A loses one message and sends the rest of the range, and
                     line B's frame covers the lost message and one past A's frame,
                     starting 1 to 8 cycles after A's or 5 to 65 cycles after its
                     END; B's frame fills the hole and moves N
quota_reveal         every reservation of the feed refused; both lines lose two
                     messages, then carry ten frames 60 cycles apart with B 10
                     cycles behind; each refused frame's hole is marked, declared
                     lost, and its GAP goes out before any later cut-through frame;
                     a refusal that waits for its hole's GAP is not an overflow
refused_wait         line A alone, every reservation of the feed refused and the
                     output idle; the first frame after a lost range opens its
                     hole, waits for the GAP and is cut through, and every later
                     frame follows in order with no overflow
record_stall         feeds 0 and 1 on pair 0, feed 0's reservations refused; a
                     refused heartbeat's hole is declared lost while the output
                     stalls, and feed 0's in-order frames on both lines are
                     refused instead of waiting, so none of feed 1's frames behind
                     them is lost
refused_session      a refused frame [1,3) of a newer session with nothing buffered,
                     and its copy on line B 20 cycles later, ahead of the session's
                     next frames; [1,3) is delivered with no GAP, and no frame of
                     the new session goes out before the SES
refused_copies       hole [s, s+2) open when both copies of [s+6, s+8) are refused
                     0 to 6 cycles apart; the first refusal declares the hole, the
                     second copy reveals [s+4, s+6), and both give GAP records
disable_refused      a disable 0 to 4 cycles after a refused frame's END, alone
                     and after two refused copies; every hole gives its GAP in
                     sequence order and the feed ends idle
session_refused      a refused session change, as a frame and as a heartbeat with
                     an old hole open, still changes the session at its END good;
                     the old holes go out as GAP records, then SES, then [1, s)
loss_stale_tag       a declaration tagged before a response's END good reaches only
                     what is left of the first hole, or is dropped, and never
                     pops the second hole
refused_two_holes    two holes open when both copies of a frame are refused 0 to 3
                     cycles apart; the first refusal declares the head hole and
                     the second the next one, so both give GAP records
refused_under_fill   a refused frame that would reveal a hole while a response
                     for the declared head hole is in flight opens no hole; the
                     response ends bad and only the head hole's GAP goes out
beat_word7           a heartbeat of 2, 3 or 6 words, and line B's frame 1 to 6
                     cycles behind it; the heartbeat is decided first as the
                     first frame after enable, at N + 10 with B's frame trimmed,
                     and with a newer session that makes B's frame stale; a
                     heartbeat that ends bad after its decision leaves no hole
                     and, as the first frame, leaves the feed to B's frame
stale_report         the drain's report of a hole past the FIFO arrives 1 to 16
                     cycles after the first of two back-to-back responses for it;
                     F never passes the head hole and both responses fill it
random               A/B traffic on three feeds of both pairs with aborts, losses
                     on one line and output holds; delivery only
random_recovery      both lines sometimes lose a frame, which a recovery response
                     (at times behind an aborted copy) fills or a loss closes;
                     also at seeds 10, 131, 154 and 169, which once failed
===================  ==============================================================

At the proof build the ``jfh_arb`` testbench runs ``in_order``,
``straddle``, ``dr3``, ``fill``, ``heartbeat`` and ``reset``.

The ``jfh_gapbuf`` testbench drives the reservation, write and close ports
and the drain point sets as ``jfh_arb`` does, and takes the drain channels
with ready duty cycles and holds. Its reference gives, per
feed, the records that the frames written, the drain point and the closes
must produce, and every header on a drain channel is compared with it. At a
checkpoint every feed's drain point must be exported, the lists empty, every
page back on the free list, and the free and pool page counts at their idle
values.

===================  ==============================================================
test                 what it checks
===================  ==============================================================
basic                every feed appends in order on its pair lane
ports                frames on every write port, holes, markers, frames that end
                     bad, and fills on the recovery lane and on the pair lane
dr1                  a buffered frame and a fill both ready; the lower sequence
                     goes first, in both orders of arrival
dr2                  appends after cut-through drain point sets across the 64-bit
                     wrap, a loss, and a loss ahead of D that waits until a
                     cut-through END brings D to it
dr4                  a heartbeat marker waits for the fill or the loss of the hole
                     below it, and a fill reaches past a marker
dr8                  END good and bad long after the frame's words, with the
                     banks loaded; a rewound fill and then the good one
dr12                 every write and drain port at one-message frames; drain idle
                     at most 2 cycles (known failure)
dr13                 one fill covering 47 buffered frames; drain idle at most 2
trim                 frames trimmed by D over long messages; five frames out,
                     drain idle at most 2
quota                a 16-page quota: the 17th one-page frame is refused, and 31
                     half-page frames fit where the 32nd is refused
floor                one feed takes its floor and the whole pool, another exactly
                     its floor; free and pool page counts checked
all_pages            every page in use, the next reservation refused, and every
                     page back after the drain
rsv_cycle            reservations of one cycle: the quota is exact over a feed's
                     pair lane and the recovery lane in both orders of refusal, a
                     lane refused for the pool also refuses a later lane, a fill
                     within its floor is granted, and a request alone takes the
                     last pool page
close_loss           a loss's GAP waits for the data below the range, and for the
                     fill of a hole below it
close_epoch          an epoch close with an old hole and a heartbeat hole gives two
                     GAP records and one SES, and the new epoch goes on
close_disable        a disable with holes and buffered data gives three GAP
                     records, busy until the lists drain, then a fresh enable
hole_report          a hole past the FIFO is reported once when D reaches it, and
                     not while the head lock is held
reset                reset with writes, drains and reservations in flight; every
                     page free and the drain channel idle, then a frame from the
                     first cycle after reset
stream_tags          a stream ends at a frame that is not ready with its row queue
                     full, and loss streams of three other feeds follow at once,
                     so a stream id comes due while rows of its last use are
                     queued; every round must reach that case, and the records
                     and the checker ``jfh_gapbuf_stream_chk`` must stay right
skip_head            a trimmed fill's walk changes page in the cycle that a covered
                     frame opening a buffered-list page is skipped, output queue
                     full, over 16 offsets; the frames behind it drain, and some
                     offset must reach that cycle
reload_head          a cut-through drain point set at each of 16 offsets of a
                     covered skip across a page; the next frame drains
random               appends with overlaps, holes, markers, fills on either lane
                     with aborted copies, losses, late and bad ENDs and
                     cut-through drain point sets, under drain backpressure
===================  ==============================================================

At the proof build the ``jfh_gapbuf`` testbench runs ``basic``, ``dr1``,
``dr2``, ``dr4``, ``trim``, ``close_loss``, ``close_epoch``, ``reset`` and
``random``.

Bound checkers
--------------

Assertions sit in checker modules in ``dv/sva``, bound into the RTL modules
below, so every testbench that builds a module runs its checker. The port
checker of the top-level testbench, ``jfh_top_chk``, is described above.

=========================  ======================  =================================================
checker                    bound into              checks
=========================  ======================  =================================================
``jfh_line_rx_chk``        ``jfh_line_rx``         ``tready`` low in reset, high from the first cycle
                                                   after it and never lowered; the early feed one
                                                   cycle ahead of its header; headers at least eight
                                                   cycles apart with an area within the limit; words
                                                   only inside a frame, status on the last word, the
                                                   word count of a good frame; counter events; every
                                                   area byte equal to its wire byte, zero past the
                                                   frame's last valid byte and at a length field cut
                                                   after its first byte, and the last word reaching
                                                   the wire's end or the area's end
``jfh_arb_chk``            ``jfh_arb``             cut-through starts only to an idle output and
                                                   between frames; write-port headers only with a
                                                   granted reservation; stable channel beats; drain
                                                   point sets in the feed's epoch; the locks exclusive;
                                                   backlog never negative; F_fill never after N; the
                                                   hole FIFO in order, below N and within its depth;
                                                   a declaration taken only with the head lock free,
                                                   and its loss close one cycle later, never while a
                                                   loss is pending
``jfh_arb_linebuf_chk``    ``jfh_arb_linebuf``     queue pointers in order; one header RAM write and
                                                   one fetch at a time; headers read back from the RAM
                                                   as written; a buffered frame ends once, after its
                                                   header and before its retirement
``jfh_gapbuf_chk``         ``jfh_gapbuf``          page ownership and conservation, drain reads of
                                                   written rows of held pages, D never after F, a
                                                   pending loss cleared only at its GAP, a loss
                                                   range turned into a GAP only in the epoch whose
                                                   hole it is, the drain channel handshake (gap
                                                   buffer reference, section Checks), and every
                                                   known list head at a frame's first row with
                                                   that row's stored header
``jfh_gapbuf_drain_chk``   ``jfh_gapbuf_drain``    list queue depths and head registers, a list head
                                                   update landing while its feed is held, and a frame
                                                   that moves at its decision taking its header row
                                                   in that cycle
``jfh_gapbuf_stream_chk``  ``jfh_gapbuf_drain``    every row read carries its stream's number from
                                                   grant to queue head: the merger takes only rows
                                                   of its own stream, a row of a finished stream is
                                                   dropped as it reaches the head, and no row of an
                                                   open stream is dropped
``jfh_gapbuf_rsv_chk``     ``jfh_gapbuf_rsv``      grants within the quota and the exact pool, a
                                                   request without growth granted, no feed on two
                                                   pair lanes, an idle feed busy until its floor has
                                                   left the pool sum
``jfh_recover_chk``        ``jfh_recover``         offered requests keep their fields and leave only
                                                   when their gap moves on; a pick reaches
                                                   ``jfh_req_tx`` four cycles later and is taken at
                                                   once; a token bucket kept on its own; every head
                                                   gap ends within its bound; a request before the
                                                   hold needs every enabled line past F; counter
                                                   events one cycle after their cause
``jfh_req_tx_chk``         ``jfh_req_tx``          beats held under backpressure, ``tkeep`` and eight
                                                   beats per frame, one frame per request with its
                                                   first beat two cycles after the take, quiet in
                                                   reset, and the IPv4 checksum, lengths, payload and
                                                   source port of every frame
``jfh_out_chk``            ``jfh_out``             output beats held under backpressure and quiet in
                                                   reset, a constant ``tuser`` within a record, the
                                                   framing and fields of every record kind, both input
                                                   channels' handshakes, the feed busy tracking, and
                                                   the MSG records of a frame, each with its length
                                                   field, inside the frame's area
``jfh_csr_chk``            ``jfh_csr``             APB requester and slave rules, ``pslverr`` for
                                                   unmapped and read-only accesses, ``FLOOR`` changed
                                                   only while every feed is idle, cycle conversions
                                                   one cycle after their registers, the feed clear at
                                                   an enable, configuration held while enabled or
                                                   busy, PAIR in range
``jfh_csr_counter_chk``    ``jfh_csr_counter``     zero after reset, and every event counted exactly
                                                   two cycles later
``jfh_formal_chk``         ``jfh_top``             the proved properties as concurrent SVA: order per
                                                   pair, page ownership and no leak, and the gap life
                                                   bound over the whole life of a gap, so a loss
                                                   taken early leaves the rest of the loss bound to
                                                   its GAP record (see Formal proofs)
=========================  ======================  =================================================

Coverage
--------

``make coverage`` runs every suite with ``COVERAGE=1`` and then reports. The
small top-level testbench and both unit testbenches are then built with
Verilator line and user coverage. Every test writes its own database.
``dv/coverage.sh`` merges them with ``verilator_coverage``, reports each
unit's figures, lists every line and branch point that no test reached in
``build/coverage/uncovered.txt`` and lists every cover bin with its count.
The report fails, and with it ``make coverage`` and ``make ci``, when:

* the line or the branch figure of ``rtl/`` as a whole is below 90 %,
* a cover bin is not hit and not excluded,
* an exclusion gives no reason, or names a bin that is hit or not in the
  databases,
* a suite left no database, a tool is missing, or a figure or the bins
  cannot be read.

Exclusions are listed in ``dv/coverage_exclusions.tsv``, one bin a line,
each with its reason after a tab. The top-level coverage build is compiled
at ``-O0`` to keep its compile time down.

These parts are left out of the figures. No pragma inside ``rtl/`` turns
coverage off.

=================================  ==========================  =====================================
left out                           by                          reason
=================================  ==========================  =====================================
every file under ``dv/``:          ``coverage_off`` for        the figures are of ``rtl/`` only. The
testbenches, models, checkers and  ``*/dv/*`` in               bins of the cover modules are still
cover modules                      ``dv/coverage.vlt``         counted
points whose source file is not    ``dv/coverage.sh``          the same
under ``rtl/``
runs of the unit testbenches at    ``dv/coverage.sh``, which   their sizes give other branch points
the proof build (``*_proof_*``)    skips their databases
the large and proof builds of the  ``dv/Makefile``, which      none is given. The large build runs
top-level testbench                builds them without         ``throughput`` only
                                   coverage
toggle coverage of the top-level   ``dv/Makefile``             it halves the simulation speed, so
testbench in ``make coverage``                                 it is measured outside CI, by
                                                               ``make coverage-toggle``
toggle coverage of the unit        the unit Makefiles          none is given. The Makefiles take
testbenches                                                    toggle coverage from the top-level
                                                               testbench alone
=================================  ==========================  =====================================

Verilator keeps its coverage points per generated copy of a module, that is
per parameter set and often per instance, and the unit and top-level builds
copy the modules differently. The report therefore counts points of the
source, each once across all copies and builds:

=======  ====================================================================
kind     one point per
=======  ====================================================================
line     source line, hit when any copy executed it
branch   file, line, column and arm (``if``, ``else``, ``cond_then`` or
         ``cond_else``), hit when any copy in any build took that arm
toggle   file, signal bit and direction, hit when any copy toggled it
=======  ====================================================================

A branch figure of 100 % therefore means that every arm of the source was
taken somewhere, not that every lane or feed took it.

Toggle coverage is measured by ``make coverage-toggle``, outside CI. It
builds the small top-level testbench with line, user and toggle coverage of
``rtl/`` in ``build/tb_toggle``, runs every small top-level test and reports
as above with a toggle column. The unit testbenches are not part of it.

The cover modules are bound like the checkers and sample only. Each passes
its values to ``sample()`` as arguments, because Verilator resolves the
signals that a covergroup reads in one instance of its module only, so a
covergroup of a module with several instances of one parameter set would
count the values of that one instance for all of them.

=========================  =====================  ==================================================
module                     bound into             bins
=========================  =====================  ==================================================
``jfh_top_cov``            ``jfh_top``            MSG, END, GAP and SES records on each pair, END
                                                  good and bad, untagged and VLAN frames on line
                                                  A, line B and the recovery line
``jfh_arb_decide_cov``     ``jfh_arb_lane``       each decision rule per line kind (the nine live
                                                  classes on lines A and B, drop, defer, duplicate
                                                  and fill on the recovery line), and per line
                                                  kind a deferral, the replay of a deferred copy
                                                  and the discard of a deferred copy
``jfh_arb_feed_cov``       ``jfh_arb_feed``       hole FIFO full, hole FIFO overflow, a drain
                                                  report of a hole past the FIFO and the gap it
                                                  opens
``jfh_gapbuf_rsv_cov``     ``jfh_gapbuf_rsv``     reservations granted and refused, each from the
                                                  floor and from the pool, refusals by quota and
                                                  by pool
``jfh_recover_cov``        ``jfh_recover``        a request held by the rate limit
``jfh_recover_feed_cov``   ``jfh_recover_feed``   retry, and loss by retries, by pressure, by
                                                  session change and by disable
=========================  =====================  ==================================================

A reservation counts as from the floor when the feed's pages after it stay
within its floor, and as from the pool otherwise. A deferred copy is replayed
when its later decision takes it, and discarded when that decision drops it or
finds it a duplicate.

The coverage tests add cases for logic that the other tests leave unreached.
Each is checked against the reference model like every other test.

==============  ==============================================================  ==================
test            what it checks                                                  covers
==============  ==============================================================  ==================
cover_reqvlan   losses on both lines filled by the server with ``REQ_VLAN``     request VLAN tag,
                enabled, so every request carries the tag, and two fills that   VLAN on the
                arrive tagged on the recovery line before the hold time ends;   recovery line
                four gaps counted
cover_rules     recovery copies of two ranges that line B is filling, one with  heartbeat starts,
                an FCS error, are duplicates; one feed starts with a heartbeat  trimmed one-byte
                on line A and one on line B; line B's frames straddle N, so     messages, short
                ten one-byte messages of each are trimmed; tagged frames cut    tagged frames
                at 44, 46, 48 and 52 bytes are malformed and followed by good
                copies
cover_withdraw  line A drops one frame in five and line B brings it 30 to 93    requests whose
                cycles later, with a hold time of zero and ``req_fh_tready``    gap closes before
                high 10 % of the time; requests and counters against the        they leave
                model
cover_pressure  a 1 KiB quota on two feeds: feed 0's gap waits out its 10 us    loss by pressure
                hold while line B lags 2,500 cycles, feed 1's request cannot    in the hold and
                leave because ``req_fh_tready`` stays low; appends past the     ready phases
                quota declare both losses, the first within the hold time
cover_lines     line B leads and line A fills its loss; a heartbeat and a       line A fill, line
                session change are seen first on line B; a recovery copy        B heartbeat and
                reaching into line A's aborted append waits for its tail lock   session, recovery
                and is then discarded, or dropped when it ended bad itself      defer, discard
                                                                                and drop
cover_holes     line B fills the last hole while line A's long frame holds the  heartbeat ending
                tail lock; line B's frame starts between F and N and ends past  bad, append
                N, so five messages are trimmed; line A's heartbeat ends bad    trimmed by N
                and line B's copy opens the gap
cover_report    holes [11,16), [26,31) and [41,46) with a hole FIFO of two;     a hole past the
                line B fills the first two, so the third becomes the head gap   FIFO opening the
                when the drain reaches 41; one request for [41,46) one hold     head gap
                after that, filled by the server, no GAP
cover_retry     line A's and line B's short copies of the end of a recovery     retried
                fill's range, B's 0 to 15 cycles after A's, wait behind its     candidates of
                head lock with four frames of another feed queued behind each,  both lines, a
                and are decided again when it ends; the last of 17 fills ends   header fetched
                bad and the server fills that gap                               again
cover_losstail  the only hole is declared lost by its timeout while line A's    loss of the last
                1,500-byte append holds the tail lock; GAP first=10 count=10    hole under a tail
                one timeout after the request and no earlier, then the append   lock
                and the later frames
==============  ==============================================================  ==================

Coverage results
----------------

The figures below were merged by ``dv/coverage.sh`` from one database per
test: the 73 small top-level tests (46 of them from the toggle build of
``make coverage-toggle`` and the others from the coverage build of
``make coverage``, both of the same RTL), 30 unit tests of ``jfh_gapbuf``
and 38 of ``jfh_arb``. The tests that failed were ``cover_withdraw``,
``review_sr6_stall``, ``gapbuf_dr12`` and ``arb_abort_cut_stalled``, all on
the known-failure list. A failing test still writes its database.

======================  ======================  ======================
unit                    lines                   branches
======================  ======================  ======================
``jfh_line_rx``         100 % (157 of 157)      98.6 % (138 of 140)
``jfh_arb``             99.0 % (378 of 382)     97.6 % (322 of 330)
``jfh_gapbuf``          98.6 % (628 of 637)     97.7 % (424 of 434)
``jfh_recover``         95.1 % (77 of 81)       95.3 % (61 of 64)
``jfh_req_tx``          100 % (20 of 20)        100 % (20 of 20)
``jfh_out``             100 % (155 of 155)      100 % (84 of 84)
``jfh_csr``             99.4 % (154 of 155)     100 % (56 of 56)
``rtl/`` as a whole     98.9 % (1576 of 1594)   98.0 % (1125 of 1148)
======================  ======================  ======================

Both targets of 90 % are met. Toggle coverage of ``rtl/`` in the top-level
testbench was measured over the first 46 small top-level tests of the list
(up to ``buffer_alldrain``).

======================  ==========================
unit                    toggles
======================  ==========================
``jfh_line_rx``         95.8 % (5782 of 6038)
``jfh_arb``             78.9 % (16416 of 20804)
``jfh_gapbuf``          89.5 % (20737 of 23168)
``jfh_recover``         73.5 % (2076 of 2826)
``jfh_req_tx``          81.5 % (1214 of 1490)
``jfh_out``             91.7 % (7935 of 8654)
``jfh_csr``             80.4 % (2812 of 3496)
``rtl/`` as a whole     85.7 % (64210 of 74944)
======================  ==========================

The toggle build generates 53 MB of C++ against 30 MB for the line and user
coverage build, and both compiled in about ten minutes with two jobs on the
shared machine (566 s and 642 s). Simulation is the cost: ``basic`` and
``pairs`` ran at about 280 ns of simulated time per second against 500 to
600 in the coverage build under the same load, so the top-level suite takes
about twice as long. It stays outside CI for that reason.

These lines and branch points were not reached. Each is named by its module
and the block, signal or arm in the current sources, because line numbers
move with every edit.

==============================================  ==================================================
point                                           reason
==============================================  ==================================================
``jfh_csr``, global register write under        unreachable: a write outside the global map is
``write_commit``, default arm                   refused before the decode
``jfh_gapbuf``, case of ``arb_gb_close.kind``,  unreachable: every close kind has its own arm
default arm
``jfh_gapbuf_issue``, ``issuer_q``, and         unreachable: the issuer and emitter states are
``jfh_gapbuf_emit``, ``emitter_q``, default     all decoded
arms
``jfh_gapbuf_write``, ``state_q``, default arm  unreachable: the write port states are all
                                                decoded
``jfh_gapbuf_rsv``, guard of a feed's page      unreachable: a release never exceeds the pages
count against a return larger than the count    the feed holds, and the guard only keeps the count
                                                from wrapping. In the current source the guard
                                                shares one condition with the feed clear
                                                (``base_next``) and has no arm of its own
``jfh_gapbuf_rsv``, pool sum by groups of       unreachable in the small build: its 8 feeds fill
feeds, the arm for a slot past ``NFEEDS``       the one group of ``GROUP`` (8) feeds
``jfh_line_rx``, beat count ``beat_q``          unreachable: a frame of the longest allowed size
saturated at ``BeatMax``                        ends before the count saturates
``jfh_recover``, ``token_capacity`` for a       reachable, no test: the interface takes a
``REQ_BURST`` of zero                           ``REQ_BURST`` of zero as one, and no test writes
                                                zero
``jfh_recover``, ``rec_tx_valid_q``, the arm    unreachable: a request is picked only when
that holds an offer neither taken nor           ``jfh_req_tx`` is ready, and nothing else can
withdrawn                                       take it before the offer three cycles later
``jfh_recover_feed``, ``phase_d``, default arm  unreachable: the idle and done phases last one
                                                cycle, and a new head gap is handled first
``jfh_recover_feed``, pressure as a new head    reachable, no test in that run: a refusal in the
gap is seen (``head_new``)                      cycle in which a new head gap is seen
``jfh_recover_feed``, pressure in               reachable, no test in that run: the send phase
``PHASE_SEND``                                  lasts four cycles, and no refusal had fallen into
                                                it
``jfh_arb_feed``, declared loss of the last     reachable, not reached in that run:
hole while a tail lock is held (F_fill from     ``cover_holes`` closes the last hole with a fill
the lock's saved N)                             sent during a long tail-lock frame, and does not
                                                reach it
``jfh_arb_feed``, drain report of a hole past   reachable, no test in that run: a drain report
the FIFO (``gb_arb_hole_valid``), its           while the FIFO is empty (the same case as
``unkept`` and ``gap_hi`` updates               ``cg_hole_fifo.report_opens_gap``)
``jfh_arb_lane``, pick between retried          reachable, no test: retried candidates of both
candidates of both lines (``retry_turn_q``)     lines ready in the same cycle
``jfh_arb_linebuf``, fetch sequencer, a         reachable, no test in that run: three or more
candidate header fetched again from the         frames queued on a line behind a deferred one
header RAM (``cand_fetch_q``)
``jfh_arb_linebuf``, a word of a frame in       not analysed
progress that is not written (``word_old``
without ``word_write``)
``jfh_gapbuf``, drain action of a feed being    not analysed
flushed (``flush_q``), and a loss target taken
from D because D has passed the range's end
``jfh_gapbuf_store``, write starvation count    not analysed: a bank write held back by reads
``starve_q``                                    for several cycles
``jfh_gapbuf_write``, ``W_RELEASE`` with rows   not analysed: the release and handoff states
still staged, and ``W_HANDOFF`` and             with a spare page still held
``W_RELEASE`` with ``spare_valid_q``
``jfh_line_rx``, output select of the area      not analysed: recorded as the last beat of the
channel, its ``frame_end`` branch               message area without the frame end
==============================================  ==================================================

The tests added after these figures were run with ``COVERAGE=1`` on their
own. ``pool_race`` reaches both points of ``jfh_recover_feed`` (pressure as
a gap opens, 5 times, and in the send phase, 4 times). ``cover_report``
reaches the drain report of ``jfh_arb_feed`` with the FIFO empty, and
``cover_losstail`` the loss of the last hole under a tail lock.
``cover_retry`` alone reaches every line and branch of the header fetch of
``jfh_arb_linebuf``: the candidate and write-header fields, the fetch
sequencer and the header RAM reads. The pick between retried candidates of
both lines ready in one cycle (``retry_turn_q`` in ``jfh_arb_lane``) was
not reached with line B's copy 0 to 15 cycles behind line A's, both
candidates being of one feed. The points listed by later ``make coverage``
runs have not been analysed one by one against this table.

Of the 99 cover bins, 97 were hit. These were not.

=========================================================  ==================================================
bin                                                        reason
=========================================================  ==================================================
``cg_hole_fifo.report_opens_gap``                          not hit by ``cover_report`` either, which reaches the
                                                           report with the FIFO empty: the bin also requires
                                                           ``arb_rec_hole_evt.opened``, which the report path
                                                           does not raise, because the hole was counted when
                                                           it was revealed
``cg_reservation.cx_cause_source.pool_x_floor``            unreachable: a request that stays within the
                                                           feed's floor takes floor pages, so the pool cannot
                                                           refuse it
=========================================================  ==================================================

The unreachable bin is the one entry of ``dv/coverage_exclusions.tsv``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults in
``rtl/`` with their old text, new text and the test that catches them. They
are test bugs only: ``dv/mutants/run.sh`` applies each to a copy of the
committed tree and runs its catching test there, and the product carries no
switch for them. ``dv/mutants/draw.sh`` draws the lines with ``shuf`` from
a fixed seed, half in control logic, and picks each fault from a fixed list
of operators. A row leaves the table only when its line is gone, and later
draws add rows with new numbers. Five rows (M15, M16, M19, M22 and M25)
left when the drain rebuild and the register-time conversion removed their
lines, and M31 to M35 were drawn in their place. When edits have moved a
line, the runner mutates the nearest line that still holds the drawn text.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog or a fired assertion. A copy that does not build, or a run that
ends without a verdict line or a fired assertion (a crash or a wall-clock
time-out), is no kill. ``dv/mutants/waived.tsv`` lists the waived rows with
their reasons. ``dv/mutants/equiv.sh`` runs eqy on one module of one build,
committed against mutated, with the module's parameters as in its instance,
and succeeds only when eqy proves every partition equivalent. The eqy
results quoted in the waivers come from it.

``make mutants`` fails when a row survives, ends without a verdict, has
neither a test nor a waiver, does not build, or has lost its line. A row
whose test is in the known-failure list is reported as not run, because its
test already fails on the design.

Each copy builds the small top-level testbench at ``-O0`` and runs only the
catching test, or builds the unit testbench of ``jfh_gapbuf`` for the rows
caught there. The C++ compile of the flattened design takes most of a
row's time, about two CPU minutes, against 2 to 20 CPU seconds of
simulation for the catching tests.

Surviving mutants
~~~~~~~~~~~~~~~~~

Eight rows had no catching test: seven survived every candidate test of
their unit, and M08 survived the top-level tests once the deferral of a
frame in a tail holder's hole covered most of what its overlap test did. Six
now have a test written from the specification, which passes on the design
and fails on the mutant, and two are waived.

======  ==============================================  ==============================================
row     fault                                           disposition
======  ==============================================  ==============================================
M04     output register loaded only when empty and      ``out_offer_stalled``: with ``app_fh_tready``
        ready                                           held low and the output register empty, the
                                                        next record's first beat must still be offered
M05     no word advance when the next field lies past   waived
        the word
M08     a frame counted as overlapping a lock only      ``arb_response_under_fill``: a recovery
        when it overlaps both locks                     response for the range of a live head fill
                                                        in flight waits for the fill's END and fills
                                                        the gap after END bad
M18     a feed held for a pending loss only once its    ``loss_behind_backlog``: two pairs of holes
        GAP has been issued                             are lost while the data before them waits
                                                        for a slowed or stopped output
M20     link reads served round robin in the other      waived
        direction
M29     the line enable written by every line           ``line_ctrl_enable``: ``LINE_CTRL`` enables
        register except ``LINE_CTRL``                   read back and take effect on the traffic
M30     ``FEED_SESSION`` low word answered as a         ``session_readback``: every feed's session
        high-word read                                  reads back, also after a session change
M35     token bucket one deep unless ``REQ_BURST`` is   ``request_burst``: six gaps behind a full
        zero                                            bucket of four tokens get four or five
                                                        requests within 300 cycles
======  ==============================================  ==============================================

The two waivers are these.

======  ==========================================================================
row     reason
======  ==========================================================================
M05     The branch is reached in every test with messages, and no port shows a
        difference in 25 top-level tests. eqy proves 817 of the 822 partitions of
        ``jfh_out_walk`` at the small build and leaves the position, slot and
        walk-state registers open, because it compares each partition from
        arbitrary states rather than from the states reached after reset.
M20     The scan direction of the link-read round robin is reversed. In the proof
        build both directions give the same grant, and eqy proves
        ``jfh_gapbuf_link`` equivalent. In the small and large builds only the
        order of link reads waiting in the same cycle changes, which changes no
        record's content or order, and the drain tests that meet the drain
        target on the design pass on it with the same idle figures.
======  ==========================================================================

``trim_straddle_inflight`` and ``trim_straddle_serial`` trim short messages
on the cut-through and the drained path, the first with the frames of the
two lines overlapping in flight and the second with one frame at a time.
Both pass, with every per-line count equal to the model's, since the model
decides a deferred frame after the frame that blocked it.

Results
~~~~~~~

``make mutants`` on the design of this release, with two copies built at a
time on the shared machine:

=========================  ==================================================
result                     mutants
=========================  ==================================================
killed by the recorded     M01 to M04, M06 to M14, M17, M18, M21, M23, M24,
test                       M26 to M35
waived                     M05, M20
survived                   none
=========================  ==================================================

The run took 62 minutes of wall-clock time and 63 CPU minutes at
``MUTANT_JOBS=2``, on a machine shared with other builds. The default of
``MUTANT_JOBS=4`` was not measured to the end.
