Interface specification
=======================

Jurmala-FH receives sequenced multicast feeds from up to sixteen live lines,
organized as A/B pairs, and from one recovery line. It hands each pair one
AXI4-Stream of records in which every feed assigned to the pair appears in
sequence, each sequence exactly once after its frame's END good, or inside a
GAP record. Lost ranges are requested from a retransmit server by unicast UDP
frames, and the responses return on the recovery line. Firmware configures
the block over APB.

This specification covers what is seen at the ports and registers. The
internal organization is described in the microarchitecture manual.

Builds
------

==========================  =========  =========  =========
parameter                   large      small      proof
==========================  =========  =========  =========
live lines ``NLINES``       16         4          2
pairs ``NPAIRS``            8          2          1
feeds ``NFEEDS``            32         8          2
gap buffer                  1 MiB      256 KiB    8 pages
pages of 256 bytes          4,096      1,024      8
sequence width ``SEQ_W``    64         64         8
session width               64         64         8
largest IP total length     1,500      1,500      298
==========================  =========  =========  =========

Line ``2p`` is line A of pair ``p`` and line ``2p+1`` is line B. The
recovery line has index ``NLINES`` in every per-line array and register
group. The proof build uses pages of 2 rows (64 bytes) and is meant for
formal proofs and small directed tests. Its line buffers hold 32 words, and
a frame above the largest IP total length of the table is dropped there and
counted as an overflow.

Sequence numbers are compared in serial-number order over ``SEQ_W`` bits:
``a`` is before ``b`` when ``b - a``, taken modulo ``2**SEQ_W``, is nonzero
and below ``2**(SEQ_W-1)``. In the proof build the 64-bit wire sequence and
session are truncated to their low 8 bits.

Clock and reset
---------------

The block has one clock, ``clk``, at 390.625 MHz (2.56 ns), and APB runs on
it. ``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset two rising edges after ``rst_n``
rises. Reset clears the whole block, including every register and counter.
Because the block has one clock domain, there is no partial reset.

While the synchronized reset is asserted:

* ``fh_mac_tready`` is low on every ingress,
* ``fh_app_tvalid`` and ``fh_req_tvalid`` are low,
* ``fh_apb_pready`` is low, so an APB access waits.

From the first cycle after reset, every ingress has ``fh_mac_tready`` high
and never lowers it, APB accesses complete without wait states, and the
register reset values hold. A MAC may be in mid-frame when reset ends, so
each ingress discards beats up to and including the first ``tlast`` after
reset, without counting them. A line that is idle when reset ends therefore
drops its first frame. Every frame whose first beat comes after that
``tlast`` is handled normally.

A reset cuts a record or request frame in progress without ``tlast``. The
application's receiver and the recovery MAC must therefore be reset with the
block, or discard a frame that is open when the block's reset is asserted.

Ports
-----

=====================  =====  ===============  ====================================
port                   dir    width            meaning
=====================  =====  ===============  ====================================
``clk``                in     1                clock
``rst_n``              in     1                asynchronous reset, active low
``ptp_fh_time``        in     64               PTP time, sampled per frame
``apb_fh_psel``        in     1                APB4 select
``apb_fh_penable``     in     1                APB4 enable
``apb_fh_pwrite``      in     1                APB4 write
``apb_fh_paddr``       in     14               APB4 byte address
``apb_fh_pwdata``      in     32               APB4 write data
``apb_fh_pstrb``       in     4                APB4 write strobes
``apb_fh_pprot``       in     3                APB4 protection, ignored
``fh_apb_prdata``      out    32               APB4 read data
``fh_apb_pready``      out    1                APB4 ready
``fh_apb_pslverr``     out    1                APB4 error
``mac_fh_tdata``       in     (NRX) x 64       ingress data, per line
``mac_fh_tkeep``       in     (NRX) x 8        ingress byte enables
``mac_fh_tlast``       in     NRX              ingress last beat of a frame
``mac_fh_tuser``       in     NRX              FCS error, valid with ``tlast``
``mac_fh_tvalid``      in     NRX              ingress valid
``fh_mac_tready``      out    NRX              ingress ready
``fh_app_tdata``       out    (NPAIRS) x 64    record data, per pair
``fh_app_tkeep``       out    (NPAIRS) x 8     record byte enables
``fh_app_tlast``       out    NPAIRS           last beat of a record
``fh_app_tuser``       out    NPAIRS x struct  ``jfh_out_user_t``, see below
``fh_app_tvalid``      out    NPAIRS           record valid
``app_fh_tready``      in     NPAIRS           record ready
``fh_req_tdata``       out    64               request frame data
``fh_req_tkeep``       out    8                request byte enables
``fh_req_tlast``       out    1                last beat of a request frame
``fh_req_tvalid``      out    1                request valid
``req_fh_tready``      in     1                request ready
=====================  =====  ===============  ====================================

``NRX`` is ``NLINES + 1``. All streams follow AXI4-Stream: a beat transfers
when ``tvalid`` and ``tready`` are both high, and a source that raised
``tvalid`` holds the beat unchanged until it transfers. Byte 0 of a beat is
``tdata[7:0]`` and is the first byte on the wire. ``tkeep`` is all ones
except on the last beat of a frame, where its set bits are contiguous from
bit 0.

Ingress frames
--------------

A MAC delivers each frame without its FCS and flags a bad FCS in ``tuser``
on the beat with ``tlast``. The MAC cannot be stalled. The PTP timestamp of
a frame is the value of ``ptp_fh_time`` in the cycle its first beat
transfers.

A frame is accepted when it has EtherType 0x0800, directly or after one
802.1Q tag (TPID 0x8100), IPv4 version 4 with IHL 5, neither the MF flag nor
a fragment offset, protocol 17, a correct header checksum, an IP total length
from 48 to 1,500, and a UDP length equal to the IP total length less 20. The
UDP checksum is not checked. Bytes after the IP total length are padding and
are ignored. Every multi-byte field is big-endian.

The UDP payload carries the feed framing.

=============  =======  ========================================================
field          bytes    meaning
=============  =======  ========================================================
session        8        the feed's session
sequence       8        sequence of the first message
count          2        number of messages, 0 for a heartbeat
flags          2        bit 0 heartbeat, bit 1 end of session
messages       rest     each a 2-byte length followed by that many bytes
=============  =======  ========================================================

A message carries at least one byte. The messages of a frame have sequences
``s, s+1, ... s+count-1``, and the frame covers the range [s, e) with
``e = s + count``. A heartbeat carries no messages, and its sequence is the
next sequence the sender will use.

Matching
~~~~~~~~

A live line of pair ``p`` matches the destination IP and UDP destination
port against every feed that is enabled and assigned to pair ``p``. The
lowest matching feed index wins. The recovery line matches frames whose
destination IP is ``LOCAL_IP`` and whose destination port lies in
[``RECOV_PORT_BASE``, ``RECOV_PORT_BASE + NFEEDS``), and the feed is the
port less ``RECOV_PORT_BASE``. That feed must be enabled. A line whose
``LINE_CTRL`` enable is clear ignores all traffic.

Traffic that matches no feed, including frames of another EtherType, is
ignored silently and not counted. A frame that ends before its UDP
destination port matches no feed. A frame that matches a feed and fails an
IPv4 or UDP check, or ends before its sequence and count are complete (an
untagged frame of fewer than 60 bytes, a tagged one of fewer than 64), is
dropped and counted as malformed, and in no other counter. A frame that
passed these checks is counted in the line's frames counter.

Frame status
~~~~~~~~~~~~

A counted frame ends with a status. It is good when the FCS is good, no
message length is zero, the ``count`` messages exactly fill the UDP payload
after the framing fields, and the frame carries all IP total length bytes.
Otherwise the frame is bad, with an FCS error or a framing error. A frame
with a framing error is also counted as malformed, and one with an FCS error
as an FCS abort. A heartbeat is good only when its UDP payload holds exactly
the 20 bytes of framing fields.

Feed behaviour
--------------

Each enabled feed has these visible quantities.

==============  ==============================================================
quantity        meaning
==============  ==============================================================
N               one past the highest sequence accepted for output or
                buffering, shown as ``EXPECTED``
F               the frontier: every sequence before it has been delivered,
                is being delivered, or is held in the buffer with no hole
                before it
head gap        [F, H) while at least one hole is open, H being the end of
                the oldest open hole
session, epoch  the feed's current session and a bit that toggles at each
                session change
==============  ==============================================================

Decisions
~~~~~~~~~

A frame of a matched feed is decided once, at the word that completes its
sequence and count, by these rules in order.

====  ================================================  ==========================================
step  condition                                         outcome
====  ================================================  ==========================================
1     feed disabled or still draining after a disable   dropped, not counted
2     range overlaps a frame of the feed that is still  deferred until that frame ends, then
      arriving on another line, the decision would      decided again
      change what that frame changed, or step 11 would
      drop a frame that ends after the N which that
      frame found
3     first frame after enable                          the feed adopts the frame's session, and
                                                        N and F become s; then step 6 applies to
                                                        a heartbeat and step 7 to any other frame
4     session older than the current one                stale: dropped, counted as duplicate
5     session newer than the current one                session change, below
6     count zero (heartbeat)                            if s is after N, hole [N, s) opens and N
                                                        becomes s; otherwise dropped
7     e at or before F                                  duplicate: dropped and counted
8     s at or before F, F equal to N                    in order, or straddling with the first
                                                        F - s messages trimmed
9     s at or before F, F before N                      head fill, first F - s messages trimmed.
                                                        When a live frame's e is after N, N
                                                        becomes e and the messages from N on
                                                        are new data
10    s at or after N                                   new data; hole [N, s) opens when s is
                                                        after N
11    s between F and N                                 new data with the first N - s messages
                                                        trimmed when e is after N, otherwise
                                                        dropped as duplicate
====  ================================================  ==========================================

Sessions are ordered. One session is newer than another when its 8 bytes,
read as a big-endian unsigned number, are greater (in the proof build, its
low 8 bits). Step 4 and step 5 compare against the current session only, so
no previous session is kept.

Duplicates and trimmed messages are counted per line, by the outcome that
these rules give the frame, whatever its own status. A copy that ends bad is
therefore counted as a duplicate when the rules make it one, whether its END
came before or after its decision. Step 2 applies to recovery-line frames
too, ahead of the head-gap test below, so a response that overlaps a frame
still arriving waits for that frame's END. A recovery-line frame is accepted only
when it carries the current session and lies at the head gap: s at or before
F, F before N, e after F, and e at or before N. A response that reaches past
N would be a head fill that moves F past N. Every other recovery frame of an enabled feed
is dropped and counted as a duplicate of the recovery line, which covers a
response that arrives after its gap was declared lost.

In-order frames are cut through to the output when the feed has nothing
buffered and the pair's output is idle. Otherwise the frame is written to
the gap buffer and drained to the output in sequence order. While the GAP
record of a declared loss of the feed, or the SES record of its session
change, is on its way to the output with nothing of the feed buffered, an
in-order frame that would be cut through waits until that record has been
handed to the output unit and is then decided again, so the GAP or SES
record comes first. An in-order frame that would be written to the buffer
is written to it and drains after that record.
The ``buffered`` bit of a record shows which path it took. The choice
changes latency, never content or order.

First arrival and replay
~~~~~~~~~~~~~~~~~~~~~~~~

When lines A and B carry the same range, the first frame decided wins and the
other is deferred. A header of line A and one of line B for the same feed
in the same cycle are decided A first. If the winner ends good, the deferred
copy is dropped and counted as a duplicate. If the winner ends bad, every
record it produced is void, the feed returns exactly to its state before the
winner, and the deferred copy is decided as the first arrival, so the range
is delivered from it. A frame of the other line that lies below the
winner's range and ends after the N that the winner found, that is, reaches
into the hole that the winner opened, is deferred in the same way, because
the winner's END bad removes that hole. While the first frame after enable
is arriving, every frame of the other line waits for its END, because that
frame's END bad returns the feed to not started and a frame below its start
would otherwise be judged against it. While a frame of a newer session is
arriving, every frame of the feed from another line waits for its END. A
winner's END bad therefore never loses a range that the other line delivered
good.

Gaps and recovery
~~~~~~~~~~~~~~~~~

A hole opens when a good frame or heartbeat reveals missing sequences. It is
counted in ``GAPS`` once, when that frame or heartbeat ends good, however
many other holes are open and whether a later response fills it alone or
together with other holes. The block requests the head gap after a hold,
which ends when every enabled line of the pair has delivered a frame of the
feed starting after F, or when ``hold_ns`` has passed since the head gap
appeared, whichever is first. A frame counts as delivered at its END good,
whatever its decision. The hold may also end at a frame that starts at F,
and, after a session change, at frames of the old session. The request
covers first = F and count = min(G - F, 65535), where G is the end of the
highest open hole, so one request covers every known hole of the feed.

The block keeps the two oldest open holes of a feed in order. A fill closes
every kept hole whose end it reaches, so one response can close both. F then
moves to the later of the fill's end and the start of the next kept hole, or
to N when no hole is left. A fill that ends inside the next kept hole leaves
the rest of that hole as the head gap. A hole is kept when fewer than two
kept holes are open at the decision of the frame that reveals it, a hole
whose fill has not yet ended counting as open, and no hole that was not kept
is open. Once a hole is not kept, no later hole is kept until the feed has
no open hole and nothing buffered. Otherwise it is not kept, and
from then on F moves only as far as the data before it has been handed to
the output. That is, F is the larger of the end of the last kept hole to
close and D, where D is one past the last sequence of the last frame or GAP
record of the feed handed to the pair's output unit. A record is handed over
before it appears at the output port, by at most the records given under
Drain point and the port. The hole becomes the head gap when D reaches its
start and every record of the feed before it has been handed over. Recovery
frames are accepted against this F, so a response that arrives while
buffered data before such a hole is still draining is accepted with the part
below F trimmed. Once no hole is open and the feed has nothing buffered, F
and N agree again.

A request is issued when the round robin picks its feed, and its range is
taken from the feed's state at that moment, in which a fill still arriving
has not moved F. No request is issued while the previous request frame has a
beat left to transfer, so the first beat of an issued request is valid on
``fh_req_tdata`` at most 6 cycles later. A frame
held back by ``req_fh_tready`` goes out unchanged, also when fills have
closed part or all of its range meanwhile, and the responses to a range that
is already filled are dropped as recovery-line duplicates.

If the head gap is still open ``RECOV_TIMEOUT`` nanoseconds after the
request was issued, the remaining range is requested again, up to the feed's
``retries``. The timeout runs while the frame waits for ``req_fh_tready``,
so a retry can fall due before its predecessor has left, and it is then
issued once that frame has left. A response that fills part of the gap does not restore
retries. When retries are exhausted, or at once when the feed's buffer quota
refuses a frame, the head gap is declared lost: a GAP record for it follows
every buffered message before it, and the loss is counted in ``LOST``. For
a refusal, a hole already declared lost is no longer the head gap, so each
refusal declares the oldest open hole not yet declared. A hole that is not
kept is no head gap until D reaches its start, so a refusal made while every
older hole is declared and the oldest open hole is not kept declares
nothing. That hole is requested after its hold, or declared by a later
refusal, once it is the head gap. A declaration names the epoch and the
head gap it was made for. It waits while
a fill of the feed is in flight and then applies to the head gap [F, H) as
it stands, or is dropped without a record when a fill has closed that gap or
the session has changed. A declaration therefore never reaches a later hole
or a hole of a newer epoch. A hole
that closes by fills is counted in ``RECOVERED``. A hole that is not kept is
counted in ``RECOVERED`` or ``LOST`` when D passes it, or in ``RECOVERED``
as soon as fills have passed every such hole, so each hole is counted once
and a feed at rest reads ``GAPS`` = ``RECOVERED`` + ``LOST``, with ``LOST``
equal to its GAP records. Each request frame is counted in ``REQUESTS``.

A frame or heartbeat whose pages the buffer refuses is dropped and counted
as an overflow of its line, with the one exception below. When it reveals a
hole (step 6, or step 10 with s after N), the hole opens all the same and is
counted in ``GAPS`` when the frame ends good, and it is declared lost at
once when it becomes the head gap. N becomes s, because the frame's own
range is not accepted. The hole opens only while no other hole is open, a
hole whose fill has not yet ended counting as open, and a head gap that the
refusal of an earlier frame has declared lost no longer counts as open. Otherwise the frame is dropped with no other effect, and a
later frame reveals the same range once the open holes have closed. If the
frame ends bad, the hole and N return to what they were.

When such a hole opens while nothing of the feed is buffered and the pair's
output is idle, a refused frame that is not a heartbeat is neither dropped
nor counted. It waits, like an in-order frame behind a GAP record, until the
hole's GAP record has been handed to the output unit, and is then decided
again as an in-order frame. In every other case, and when it is refused
again, it is dropped, and a later frame reveals its range as a hole in its
turn. A frame still waiting when its feed is disabled is dropped and counted
as an overflow at its END, and its hole's GAP record goes out before
``BUSY`` clears.

Each head gap ends in a fill or a GAP record within
``hold_ns + (retries + 1) * RECOV_TIMEOUT`` plus the rate limiter's wait,
the time ``req_fh_tready`` holds request frames back, and the drain of the
data before it. Nanosecond values convert to cycles at
exactly 25/64 cycles per ns, and no timer expires early.

Session change
~~~~~~~~~~~~~~

A frame or heartbeat whose session is newer than the current one is always
buffered. Its decision waits until no other frame of the feed is arriving,
and it changes the session at its own END good. The epoch toggles and the new
epoch's first expected sequence is 1, so a first frame with s after 1 opens
hole [1, s), and a heartbeat sets N to s. Every open hole of the old epoch is
declared lost and counted once in ``LOST``, kept or not. The old epoch's buffered data drains with a GAP record for
each of its holes, an SES record carrying the new session follows, and then
the new epoch's records. Frames of an older session arriving later, for
example on a lagging line, are stale. The end-of-session flag only marks the
END record of its frame.

When the buffer refuses the frame or heartbeat that changes the session, it
still changes the session at its END good. It is dropped and counted as an
overflow of its line, also when it reveals a hole, so it never waits as a
refused frame can in Gaps and recovery. N becomes s, and the hole [1, s) is declared lost at
once, as for any refused frame that reveals a hole, whatever holes of the
old epoch are open. A later frame of the new session reveals the refused
frame's own range in its turn.

At most two epochs are live. Until the SES record of a change has been
handed to the output, a frame of a session newer than the current one is
refused: it is dropped and counted as a duplicate, like a stale frame. The
sequences it carried then come back as the new session's head gap when a
later frame of that session is decided, and they are recovered or reported
by a GAP record.

A feed enabled while its two lines straddle a session change adopts the
session of the first frame it decides. When the other line then brings the
newer session, that is a session change with one SES record, and when it
brings the older one, its frames are stale. The feed therefore ends on the
newer session whichever line comes first, with exactly one SES record when
it saw the older session and none when it did not.

Drain point and the port
~~~~~~~~~~~~~~~~~~~~~~~~

D moves when a record of the buffer is handed to the pair's output unit, and
the record appears at the output port later. A frame is handed over with its
header, before all of its words have been read, so D covers all of its messages
from that cycle. The output unit holds at most three segments, each a frame
(its MSG records and END), a GAP or an SES: two in its segment queue and one
whose last beat waits in the output register. A GAP or SES is taken only
when the frame before it has queued its END. The port's D is one past the
last sequence of the last END, GAP or SES record of the feed that has
transferred. Whatever ``app_fh_tready`` does, D leads the port by at most
the amounts below, where M = 484 is the most messages a frame can carry
(1,452 bytes of messages under the 1,500-byte IP limit, at least 3 bytes
each). The queues have the same depths in every build, so the small and
large builds have the same figures.

==========================================================  ======  =====
lead of D over the port                                     bound   value
==========================================================  ======  =====
END, GAP and SES records handed over, not yet transferred   3       3
MSG records handed over, not yet transferred                M + 4   488
sequences from the port's D to D, GAP ranges left out       2M + 3  971
==========================================================  ======  =====

The last figure is reached with a frame of M messages whose END waits in the
output register, a frame of at most three messages queued behind it, and a
frame of M messages just handed over. The MSG figure is reached with at most
four messages of one frame not yet transferred and a frame of M messages
behind it. A GAP record adds its count to the lead, but F has passed its
range before the GAP is handed over, and a cut-through END good sets D to an
e that F passed at the frame's decision, so neither changes a decision. An
SES record that has been handed over has at most four records of its pair
ahead of it at the port.

D enters the rules only through F while a hole is not kept, through the head
gap of a hole that is not kept, and through the refusal of a newer session
until the SES record is handed over. A count that applies the rules with the
port's D in place of D can therefore differ from the block's counters by at
most the amounts below. A frame meets the lead when its range holds a
sequence at or after the port's D and before D.

======================  ========================================================
counter                 difference from a count kept with the port's D, at most
======================  ========================================================
``LINE_DUPLICATES``     one per frame that meets the lead, on any line including
                        the recovery line, and one per frame of a newer session
                        decided while an SES record is handed over and not yet
                        transferred
``LINE_TRIMMED``        per frame that meets the lead, the number of its
                        sequences in the lead, at most 971
``LINE_OVERFLOWS``      one per frame that meets the lead, and the reservations
                        that the early return of pages below allows
``FEED_GAPS``           one per frame of a newer session counted above
``FEED_RECOVERED``      one per hole that is not kept
``FEED_LOST``           one per hole that is not kept
``FEED_REQUESTS``       ``retries + 1`` per hole that is not kept
======================  ========================================================

For example, a recovery frame counted as a duplicate because it ends at or
before D, where the port's D would make it a head fill, covers at most 971
sequences at or after the port's D, and at most 488 messages whose MSG
records have not yet transferred. A hole that is not kept becomes the head
gap, and starts its hold, while at most the three segments before it are
still in the output unit, so its fill or loss can move between
``FEED_RECOVERED`` and ``FEED_LOST``.

Pages go back to the quota and the pool when the drain has read past them,
before their records are handed over. Besides the pages of frames skipped as
covered, which leave no record, a page that has gone back can still hold
rows of the three segments in the output unit and of the four rows queued in
the drain behind them, so a reservation can be granted that a page count
kept at the port would refuse.

Enable and disable
~~~~~~~~~~~~~~~~~~

Setting a feed's enable clears all of the feed's state. Its first frame then
starts it. Clearing enable stops new decisions for the feed, declares its
open holes lost (each counted once in ``LOST``), and drains its buffered data with a GAP record for every
hole, in sequence order. ``FEED_STATUS.BUSY`` stays set until the last beat
of the feed's last record has transferred on its pair's output. A register
access whose setup phase falls in the cycle after that transfer, or earlier,
still sees the feed busy, and configuration writes to an enabled or busy
feed are refused (see the register reference). No record of a feed's old
configuration can therefore appear after it has been enabled again.

Records
-------

Each pair's stream carries records. A record is one or more beats, the last
with ``tlast``, and ``tuser`` is constant over its beats.

========  ==============  ===========================================================
record    beats           tdata
========  ==============  ===========================================================
MSG       ceil(len / 8)   the message payload, byte 0 of the first beat is the
                          message's first byte; ``tkeep`` marks valid bytes
END       1               zero, ``tkeep`` all ones
GAP       1               the number of sequences declared lost, ``tkeep`` all ones
SES       1               the feed's new session, zero-extended, ``tkeep`` all ones
========  ==============  ===========================================================

``tuser`` is the packed struct ``jfh_out_user_t`` of the package, in this
field order from the most significant bit.

==================  ============  ==============================================
field               width         MSG / END / GAP / SES
==================  ============  ==============================================
``kind``            2             0 MSG, 1 END, 2 GAP, 3 SES
``feed``            FEED_W        the feed
``seq``             SEQ_W         MSG: its sequence. END: s plus the
                                  number of messages trimmed from the
                                  frame's start, also when the frame ends
                                  before it delivers a message. GAP: the
                                  first lost sequence. SES: zero
``length``          16            MSG: payload bytes. END: the number of MSG
                                  records of this frame. GAP, SES: zero
``timestamp``       64            MSG, END: the frame's PTP timestamp.
                                  GAP, SES: zero
``good``            1             END: the frame ended good
``fcs_error``       1             END: the frame had an FCS error
``framing_error``   1             END: the frame had a framing error
``end_of_session``  1             END: flags bit 1 of the frame
``buffered``        1             MSG, END: the record came from the gap
                                  buffer. GAP, SES: always set
==================  ============  ==============================================

Fields not listed for a kind are zero. A frame's records are its MSG records,
in sequence order after trimming, followed by its END. Where buffered frames
of a feed overlap, each sequence is delivered from the frame that starts
lowest, and a frame left with nothing to deliver is skipped without a record.
Records of different feeds on one pair never interleave inside a frame, and
their relative order across frames is free. MSG records become committed
only with their END good. After an END bad, the same sequences appear again
in a later frame or in a GAP record. Frames drained from the buffer always
end good.

A MSG record starts once its 2-byte length has arrived and only if the
message fits in the IP total length. A frame with a framing error may end
early. A MSG record started from it carries the message bytes that arrived,
followed by zero bytes up to its length, no further MSG record starts, and
the END is bad. Bytes that ``tkeep`` marks as null never reach a record. A
frame that is known to be bad when it is decided, because its ``tlast`` came
no later than the beat after word 7, may leave no record.

For every feed, over the records of its pair, the committed MSG records and
the GAP ranges together cover every sequence from the feed's first frame
onward, in increasing order, exactly once per epoch, and SES separates the
epochs.

Retransmission requests
-----------------------

A request is one frame of 60 bytes, or 64 with a VLAN tag, without FCS.

=====================  ======================================================
field                  value
=====================  ======================================================
Ethernet destination   ``SERVER_MAC``
Ethernet source        ``LOCAL_MAC``
802.1Q tag             TPID 0x8100 and ``REQ_VLAN`` TCI, when enabled
EtherType              0x0800
IPv4                   version 4, IHL 5, TOS 0, total length 46,
                       identification incrementing by one per request from 0
                       after reset, flags DF, TTL 64, protocol 17, header
                       checksum, source ``LOCAL_IP``, destination
                       ``SERVER_IP``
UDP                    source port ``RECOV_PORT_BASE + feed``, destination
                       ``SERVER_PORT``, length 26, checksum 0
payload                session (8 bytes), first sequence (8 bytes), count
                       (2 bytes)
=====================  ======================================================

A request frame carries the request-field registers as they stood when it
was issued. In the proof build the 8-bit session and first sequence are
zero-extended to their 8-byte fields.

The block holds every beat under backpressure. Requests of different feeds
are sent round robin under a token bucket: one token every ``REQ_RATE``
cycles up to ``REQ_BURST`` tokens, one token per request, and no limit when
``REQ_RATE`` is zero. A ``REQ_BURST`` of zero is taken as one. The bucket
is full after reset.

A response is any frame on the recovery line in the feed framing, addressed
as the matching rules say. It may cover any part of the requested range and
may be split over several frames.

Events that meet
----------------

==========================================  ====================================================
events in the same cycle or window          outcome
==========================================  ====================================================
A and B headers of one feed, same cycle     A is decided first
A and B headers one to three cycles apart   the earlier is decided first, the later sees its
                                            effect
a frame deferred behind a lock and a fresh  the order is free: either may be decided first
frame of the other line for the same feed   when the lock is released, and the one decided
                                            first wins
a header that waits behind its own line's   the earlier header is decided first. Only the
deferred frame, a decision in flight or a   deferred frame itself gives up its place
hazard, and a later header of the other
line
a recovery header and a live header of one  the earlier header is decided first, and the live
feed, ready to be decided in one cycle      header when both arrived in the same cycle. A
                                            deferred header gives up its place. A header that
                                            waits behind its own line's decision in flight
                                            may be passed by a later header of the other lane
live frame and a drained frame for a pair   the live frame is cut through only if its feed has
                                            nothing buffered and the output is idle; otherwise
                                            it is buffered. Either way the feed's order holds
a frame inside the hole that a live append  the frame is decided after the append's END, as
of the other line opened, and that          a duplicate after END good and as new data after
append's END                                END bad
recovery fill and a live append, one feed   a fill that ends at or before the N that the
                                            append found proceeds without waiting. Any other
                                            fill, including one of a hole that the append
                                            itself opened, waits for the append's END
a duplicate of one line and a new frame of  the duplicate delays neither the decision nor the
the other, any skew                         cut-through of the new frame
two fills of one feed from two lines        the later is decided after the earlier has ended,
                                            against the F that it left
loss declaration and a fill in flight       the declaration waits until the fill has ended. If
                                            the fill ended good and closed the gap, nothing is
                                            declared lost and the next hole keeps its own hold
                                            and retries. Otherwise the range declared lost is
                                            what remains open then
loss declaration and a session change       a declaration of the old epoch is dropped. The old
                                            epoch's holes go out as GAP records before SES
a newer session while the old epoch drains  refused, dropped and counted as a duplicate
response after its gap was declared lost    dropped, counted as a recovery-line duplicate
several counter events in one cycle         every event is counted
counter LO read and an event                the read returns the value before the event, and
                                            the latched HI matches it
APB write to a feed or line enable, or to   the frame sees the new enable and pair when the
a feed's pair with its enable, and a frame  write's access cycle comes before the cycle of the
of that feed or line                        frame's word 7, and the old ones otherwise. For
                                            a frame that ends before word 7, the cycle of its
                                            ``tlast`` takes the place of word 7
disable during a frame of the feed          the frame in flight completes or aborts normally,
                                            and no later frame is decided. A frame decided
                                            with the old enable is delivered, or counted,
                                            before ``BUSY`` clears. A frame deferred by step 2
                                            stays deferred up to the cycle of the ``tlast``
                                            of the frame it waits for. A frame still deferred
                                            when the disable's access phase ends is dropped
two requests due in one cycle               round robin between feeds
request frame held by ``req_fh_tready``     the frame goes out unchanged, and the response to
and a fill of its range                     the filled part is dropped as a duplicate
disable and a record of the feed still in   ``BUSY`` stays set until the record's last beat
the pair's output                           has transferred
==========================================  ====================================================

Error cases
-----------

=============================================  ==============================================
case                                           outcome
=============================================  ==============================================
FCS error on a frame                           END bad, FCS abort counted
zero message length, count mismatch,           END bad with framing error, malformed counted
truncated frame
bad IPv4 checksum, options, fragment,          dropped before any record, malformed counted
length inconsistency, short frame
frame for no feed, other EtherType             ignored silently
line buffer or header queue full at a frame    frame dropped, overflow counted; the other line
                                               or recovery supplies the range
buffer quota or floor exhausted                frame dropped, overflow counted, head gap
                                               declared lost at once, and a hole that the
                                               frame reveals declared lost at once in its
                                               turn (see Gaps and recovery)
output held by the application                 live frames are buffered; a stall longer than
                                               the buffer can absorb drops frames at ingress,
                                               which are then recovered or reported by GAP
=============================================  ==============================================

A bad frame that is known to be bad when it is decided may leave no record at
all, as given under Records.

Targets
-------

These targets are measured by the testbench.

* Latency: for untagged, in-order frames with an idle output, the first
  message beat is valid on ``fh_app_tdata`` within 6 cycles of the cycle in
  which ingress word 7 (bytes 56 to 63) transfers. This holds with both
  lines of the pair active at any skew between them, because a decision
  that only drops a frame never delays a later one.
* Throughput: with both lines of every pair at full rate carrying 96-byte
  frames, nothing is lost and the output keeps up.
* Request latency: the first request beat is valid within 32 cycles of the
  ``tlast`` of the frame that makes the gap requestable, with ``req_fh_tready``
  high and the rate limiter idle.
* Drain: after a fill, drained records follow each other with at most 2 idle
  cycles between records while the application holds ``app_fh_tready`` high.

Registers
---------

The register map, with every field, reset value and refusal rule, is given
in the register reference. Counters are 48 bits wide and wrap. A read of a
counter's low word latches its high word for the next read of the high word.
