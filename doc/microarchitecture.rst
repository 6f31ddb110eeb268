Microarchitecture
=================

This manual describes the units of Jurmala-FH and the channels between them.
What is seen at the block's ports is specified in the interface specification
(``interface.rst``). Type and field names refer to ``rtl/jfh_pkg.sv``, and
every channel below is a port of ``rtl/jfh_top.sv``.

Conventions
-----------

All logic runs on ``clk`` and is reset by the synchronized ``rst_n``. A
``_valid`` signal without a ``_ready`` partner is a one-cycle event that the
receiver must take. A ``_valid``/``_ready`` pair transfers when both are high
in the same cycle. Arrays indexed by line use lines ``0 .. NLINES-1`` for the
live lines and ``REC_LINE`` for the recovery line. Arrays indexed by lane use
pair lanes ``0 .. NPAIRS-1`` and ``REC_LANE`` for the recovery lane. Every
sequence comparison uses ``seq_before`` and ``seq_at_or_before`` of the
package, which implement serial-number order over ``SEQ_W`` bits.

Message area alignment
----------------------

The message area of a frame starts with the first 2-byte message length.
Every unit downstream of ``jfh_line_rx`` sees the area in the alignment of an
untagged frame, so the first area word carries the first length in bytes 6
and 7 and the first message's payload starts on a word boundary. Byte 0 of a
word is ``data[7:0]``, the first byte on the wire. An area of ``area_len``
bytes therefore occupies ``ceil((area_len + 6) / 8)`` words. For a tagged
frame ``jfh_line_rx`` removes the 4-byte tag offset before the area leaves
it. Bytes 0 to 5 of the first area word and the bytes after the area in the
last word are undefined, except that bytes which ``tkeep`` marked as null
arrive as zero. When a frame ends after the first byte of a length field,
that byte also arrives as zero, so ``jfh_out`` reads a zero length and starts
no record from it. A whole length field in the last two bytes of a cut
frame's last word starts a record whose bytes are all zero.

Parser to arbitration
---------------------

``jfh_line_rx`` presents each accepted frame as follows.

=====================  ====================================================
signal                 meaning
=====================  ====================================================
``rx_arb_early_valid`` one cycle before ``rx_arb_hdr_valid``, with
                       ``rx_arb_early_feed``, so the feed table can be read
                       ahead of the decision
``rx_arb_hdr_valid``   one pulse per frame, with ``rx_arb_hdr``
``rx_arb_word_valid``  one area word per pulse, in order, never before the
                       frame's header; the last word has ``last`` set and
                       carries the frame status
=====================  ====================================================

A frame is presented only when its feed was enabled and assigned to the
line's pair in the cycle of word 7, and when its count bytes have arrived.
The group and port are compared when they arrive and registered, while enable
and pair are applied in the cycle of word 7.

There is no backpressure. Words of a frame may have idle cycles between them
when the MAC has them. Every frame whose header was presented ends with a
word that has ``last`` set, even when the frame ended before its area began
(the word then carries no data and a framing error). A frame is good when
neither ``fcs_error`` nor ``framing_error`` is set. The header of the next
frame never comes before the last word of the previous one.

For an untagged frame the header and the first area word (ingress word 7)
leave ``jfh_line_rx`` one cycle after word 7 is accepted, and each later area
word one cycle after its ingress word. ``rx_arb_early_valid`` is combinational from the
ingress beat of word 7. A tagged frame's last area word can follow its
``tlast`` by up to two cycles, because of the 4-byte shift.

Cut-through channel
-------------------

Per pair, ``jfh_arb`` sends a cut-through frame to ``jfh_out``.
``out_arb_idle`` is high when the lane has no frame in progress and will take
a frame started in this cycle. ``jfh_arb`` offers a frame by raising
``arb_out_ct_start`` for one cycle, and the frame is taken exactly when
``out_arb_idle`` is high in that cycle. Both units judge the same
``out_arb_idle``: ``jfh_out`` then takes the frame ahead of any drain header
offered in the same cycle, and ``jfh_arb`` decides it as cut through. An offer
made while ``out_arb_idle`` is low is not taken, sends no word, and its frame is
buffered. The offer does not wait for ``out_arb_idle``, because that signal
arrives late in the cycle from ``jfh_out``. ``out_arb_idle`` is also
high in the cycle in which the previous frame's END record is queued, and in
that cycle only a ``SEG_FRAME`` drain header can be taken. Either channel may
deliver its first area word in the same cycle as the frame's header. The header
``arb_out_ct_hdr`` is valid with ``arb_out_ct_start``. Its ``kind`` is
``SEG_FRAME``, ``trim`` is the number of leading messages to skip, and
``buffered`` is low. The area words follow on ``arb_out_ct_valid`` and
``out_arb_ct_ready``, the last with its status. ``jfh_out`` may hold
``out_arb_ct_ready`` low at any word.

Drain channel
-------------

Per pair, ``jfh_gapbuf`` sends segments to ``jfh_out`` on two streams.
``gb_out_hdr`` carries one segment header per transfer. A ``SEG_FRAME``
header is followed by its area words on ``gb_out_word``, the last with
``last`` set and a good status, whose ``end_of_session`` comes from the
stored frame. ``SEG_GAP`` (``seq`` is the first lost sequence, ``value`` the
count) and ``SEG_SES`` (``value`` is the new session) have no words.
``out_gb_hdr_ready`` is low whenever ``arb_out_ct_start`` is high or a frame
is in progress, so a drain segment starts only on an idle lane. Drained
frames have ``buffered`` set.

The trimmed messages of a drained frame are passed over in ``jfh_gapbuf``.
A ``SEG_FRAME`` header's ``value`` gives the index of the first area word
sent (bits 11 to 0) and the byte of the first kept length in that word (bits
18 to 16). Words before it are not sent, and ``jfh_out`` starts its walk
there with ``trim`` messages already counted. An untrimmed frame starts at
word 0, byte 6.

Page reservation
----------------

When a lane decides to buffer a frame or a marker it raises
``arb_gb_rsv_valid[lane]`` with the feed and the number of pages the frame
can need, ``ceil(rows / PAGE_ROWS)`` where
``rows = ceil((16 + ceil((area_len + 6) / 8) * 8) / 32)`` for a frame and 1
for a marker. ``gb_arb_rsv_ok[lane]`` answers in the next cycle. A refusal
means the frame is dropped and counted as an overflow of its line. Every
refusal writes the feed table in its third stage, so it holds back later
decisions of the feed like any decision that writes. It sets the ``lose``
mark of the oldest committed hole whose mark is still clear, also when its
frame has already ended bad: the head hole, or the second hole when an
earlier refusal has marked the head hole. When both kept holes are marked,
or the oldest hole not yet declared lies past the FIFO, the refusal marks
nothing, because such a hole is no head gap until the drain reports it.

A refused append that starts after N, or a refused heartbeat, also pushes
hole [N, s) with its ``lose`` mark set, moves N to s, and holds the tail lock
until its END as it would have. This push is made only while no
hole past the FIFO waits to be reported (``unkept`` is zero), the head lock is
free, and the hole FIFO is empty or holds one hole whose ``lose`` mark an
earlier refusal has set, as the mark and the lock are read in the decision's
table read. A fill in flight keeps the push out, because the hole it fills
counts as open until its END. The hole goes into the FIFO also while
``hole_overflow`` is set. F then reaches its start only with D, the
declaration is taken once the frontier lies in it, and the drain reports no
hole while it is in the FIFO. No buffered frame or marker ends such a hole,
and it reaches the drain only as an explicit range: its own ``CLOSE_LOSS``,
or one of the two ranges of a ``CLOSE_EPOCH`` or ``CLOSE_DISABLE``. A refused session change holds both
locks until its END like a buffered one, with its range taken as [s, s), so
at its END good the session changes, N becomes s and the hole [1, s) opens
with its ``lose`` mark set. ``gb_rec_pressure`` pulses for every refusal. It
is left unconnected in ``jfh_top``, because ``jfh_recover`` learns of a
refusal from ``hole_lose`` in the view.

When a refused append that pushes its hole was decided with the feed's
backlog zero and the pair's output idle, the lane defers it instead of
dropping it, counts no overflow, and marks its line's candidate. The backlog
here leaves out buffered frames that have ended bad and not yet retired (the
entry's ``aborted`` count), because they leave no record, so the other
line's good copy of an aborted frame is held like the first arrival. A marked
candidate is deferred again while its start lies after F or ``loss_unsent``
is set, so it is decided again once the hole's GAP has been handed to
``jfh_out``, normally in order. A marked candidate is never held back a
second time. When the feed's enable is cleared while a candidate is marked,
the candidate is deferred until its END and then dropped and counted as an
overflow. ``jfh_recover`` declares nothing for a disabled feed, so the hole's
GAP comes from the disable's close, which waits for that decision.

A frame that starts at N while every kept hole carries a ``lose`` mark, with
no hole past the FIFO, no fill in flight, the backlog zero and the output
idle, is in order once those declarations apply. It is deferred instead of
being buffered as an append, and is decided again after the losses, when
the wait for the GAP records above applies to it. This is how the other
line's copy of a waiting refused frame, or a frame after a refused session
change, waits for the same records. The feed must be enabled, because a
disabled feed declares nothing. The line
buffer steers its next table read as if every decision that was not deferred
at stage 2 had completed, because ``gb_arb_rsv_ok`` arrives too late for that
path, and a held candidate is read again during its backoff. Every granted
reservation is followed, in order, by the frame on the lane's write port
carrying the same page count in ``pages``. ``jfh_gapbuf`` returns the unused
part of a reservation when the frame retires.

Reservations of several lanes in one cycle are decided together, by the
rule of the gap buffer reference, section Reservations. A reservation
succeeds when the feed's pages in use or reserved stay within its quota
(``quota_kib * 4`` pages) and the pages come from the feed's unused floor or
from the shared pool. The pool is the store less the floors of all enabled
or busy feeds.

Write ports
-----------

Each lane has one write port. A frame is a header transfer on
``arb_gb_wr_hdr`` followed by its area words on ``arb_gb_wr_word``, the last
with its status. A marker is a header with ``count`` zero and no words. The
gap buffer links a marker when it takes the header, so the lane sends it only
after the heartbeat's END, with ``aborted`` set when that END was bad.
``jfh_gapbuf`` takes no page for an aborted marker, returns its reservation
and retires it as bad. The order of frames on a port is the lane's decision
order. ``jfh_gapbuf`` may hold either ready low at any time.

A frame with a bad status may end short. When a frame has already ended bad
by the time the lane's buffer engine reaches it, the engine sends its header
and then one area word with ``last`` and the bad status. A frame that ends bad
while the engine is copying it ends with the next word sent. The gap buffer
rewinds such a frame anyway, so its remaining words would only take write
cycles from the other line's replays.

The stored frame is a sequence of 64-bit words packed into 256-bit rows,
starting on a row boundary.

======  =============================================================
word    content
======  =============================================================
0       sequence (zero-extended to 64 bits)
1       timestamp
2       bytes 0-1 count, bytes 2-3 area length, byte 4 flags (bit 0
        epoch, bit 1 end of session), byte 5 zero, bytes 6-7 the first
        two area bytes
3 ...   area words 1 onwards
======  =============================================================

A frame of ``n`` area words therefore takes ``2 + n`` words, and a marker
takes 3. The header row is written last. When the last word retires with a
good status the frame joins its list. With a bad status the list's tail
rewinds to where the frame began. Either way ``gb_arb_retire_valid[lane]``
reports the feed, list and outcome, and ``jfh_arb`` uses it to release the
feed's fill ownership and to count down the backlog of a rewound frame.

Drain point and drained frames
------------------------------

``jfh_gapbuf`` owns the drain point D of every feed and exports it with its
epoch on ``gb_arb_drain_seq`` and ``gb_arb_drain_epoch``. ``jfh_arb`` sets D
through ``arb_gb_dset`` at a feed's first frame (to s) and at each
cut-through END good (to e), with the feed's current epoch. When a set and a
drain advance meet on one feed in the same cycle, the set wins, because a
lane never drains a feed while the same feed's cut-through frame is in
progress on it. ``gb_arb_drained_valid[pair]`` reports the feed of every
buffered frame or marker that leaves its list, output or skipped, and
``jfh_arb`` counts the backlog down with it.

``gb_arb_pass[pair]`` (``jfh_pass_t``) reports, registered once in
``jfh_gapbuf``, each frame or marker of a buffered (append) list that the
merger decides to output or skip, with its epoch, start and end, and each
GAP and SES record that it decides, with the GAP's range and whether a loss
range gave it. It comes at the merger's decision, ahead of the handover that
``gb_arb_drained_valid`` reports, and ``jfh_arb`` uses it only to count the
holes past the FIFO.

Loss and close events
---------------------

``jfh_arb`` sends ``arb_gb_close`` events to ``jfh_gapbuf``, at most one per
cycle. A ``CLOSE_LOSS`` event leaves a register in the cycle after
``jfh_arb`` has applied the loss to the feed table, and ``jfh_arb`` treats
the feed as having a loss pending from that cycle on. ``CLOSE_EPOCH`` and
``CLOSE_DISABLE`` are sent in the cycle they are granted, which is never a
cycle with a ``CLOSE_LOSS`` on the channel, and only once the feed has no loss
pending, from a registered copy of ``gb_arb_loss_pending``. Both carry the
first two committed holes of the FIFO, captured in the cycle the close became
pending, as [first, last_end) from F to the first hole's end and
[next_first, next_last_end) for the second hole. A range is empty when there
is no such hole.

=================  ========================================================
kind               effect in the drain
=================  ========================================================
``CLOSE_LOSS``     range [first, last_end) of the feed's epoch is lost. The
                   drain emits every buffered message below first, then
                   GAP first count=last_end-first, and sets D to last_end.
                   ``gb_arb_loss_pending`` is high from the event until the
                   GAP has been handed to ``jfh_out``, and ``jfh_arb`` sends
                   no other ``CLOSE_LOSS`` for the feed meanwhile.
``CLOSE_EPOCH``    the feed's session changed. Its two ranges are the old
                   epoch's kept holes, each handled like a ``CLOSE_LOSS``
                   range, the second once the first has gone out. The old
                   epoch's data drains, every other discontinuity in it
                   becomes a GAP, then SES with ``session`` goes out, and D
                   becomes 1 in the new epoch. ``joined`` is set when the
                   change was refused and every append of the old epoch
                   has joined its list.
``CLOSE_DISABLE``  the feed was disabled. Its two ranges are handled as in
                   ``CLOSE_EPOCH``. Its lists drain and every other
                   discontinuity becomes a GAP until both lists are empty
                   and no range is left. ``jfh_arb`` sends it once no
                   decision of the feed is in flight, both locks are free,
                   no session change's close is pending and every frame it
                   decided into the buffer has retired, so a frame that
                   ended good is on its list before the close. It is sent
                   only while ``gb_arb_drain_epoch`` is the feed's epoch.
=================  ========================================================

A list head is ready when it starts at or before D. When both heads are
ready, the lower sequence goes first. A marker at or before D is skipped. A
frame that lies wholly before D is skipped, and one that straddles D goes
out with trim D - s. When no head is ready, no loss is pending and no close
mode applies, and ``arb_feed_view`` shows an empty hole FIFO with
``hole_overflow`` set and the head lock free, the drain reports the range
from D to the lower head's start on ``gb_arb_hole``, and ``jfh_arb`` pushes
it as the head hole. A report can cross a fill that ``jfh_arb`` has just decided
for the same range. ``jfh_arb`` therefore holds a report until the head lock
is free, and then while a decision of the feed is between its table read and
its write, marking the feed written meanwhile so that no new decision of it
fires. The report is then pushed from the later of its start and F, or
ignored when it ends at or before F, so every decision is judged against
every hole pushed before its write, and the F it is compared with can no
longer fall back at a fill's END bad.
It also ignores a report of a feed whose ``CLOSE_LOSS`` was on the channel
in the cycle before, because the drain formed that report without the loss
and it can cover the range declared lost. The drain reports the hole again
once it has taken the loss. A report is dropped as well when the feed's
disable has closed it, in the cycle of that close, when no hole past the
FIFO is counted, or when it ends at or before ``kept_hi``, because the
feed's state has moved on since the drain formed it, and the hole is then
counted by the drain's passes.

Feed view and recovery
----------------------

``arb_feed_view`` shows every feed's committed state as held in the feed
table's registers, and ``enabled`` and ``frontier`` are registered. A field
moved by a decision whose frame has not yet ended shows the value the lock
saved, so an aborted frame never appears in the view. ``frontier`` is
F = max(F_fill, D) in serial order when D is of the current epoch, else
F_fill. ``hole_valid`` and ``hole_end`` describe the first hole of the FIFO,
and the head gap is [frontier, hole_end) while ``hole_valid`` is high.
``hole_lose`` is set when that hole was opened by a refused frame or a
refusal has marked it, and ``jfh_recover`` then declares the head gap lost at
once.
``arb_rec_hole_evt`` reports, per feed and cycle, the committed life of
holes: ``opened`` at the END good of the frame that reveals a hole, whether
the hole fits in the FIFO or not (a hole that ``gb_arb_hole`` reports later
is not counted again), ``filled`` when the head hole leaves the FIFO because
F reached its end by fills (a fill that closes both kept holes reports the
second in a later cycle), and ``dropped`` with the number of holes that a
session change or a disable declares lost. That number counts the holes in
the FIFO. A hole past the FIFO is counted when it ends, which ``jfh_arb``
learns from ``gb_arb_pass``. Each feed entry keeps ``unkept``, the number of
open holes past the FIFO, and two points in serial order. ``base`` is the end
of the feed's own records handed over: the buffered-list frames and markers
and the GAP records that the drain reports, 1 of the new epoch at an SES
record, and D at each ``arb_gb_dset``, but not fills, which lie on the fill
list. ``kept_hi`` lies at or after the end of every hole that went into the
FIFO or was already counted, and before the end of every hole that
``unkept`` still counts, because a hole goes past the FIFO only behind the
kept ones. It moves to the end of each hole that enters the FIFO at its
frame's END good, a refused frame's hole included, to the start of a hole
that goes past the FIFO while ``unkept`` is zero, and to s at a session
change, so it never lags the open holes by more than their span, which keeps
the serial compares of the proof build's 8-bit sequence right. A
buffered-list frame or marker of the current epoch that starts after both
points ends a hole past the FIFO that fills covered, and is counted as
``filled``. A GAP that ends after both ends such a hole as lost, which only a
disable's drain gives, and is counted in ``dropped``. Either moves
``kept_hi`` to that end. A report of the drain takes the first such hole
into the FIFO and moves ``kept_hi`` to its end. When F_fill reaches gap_hi
with both locks free and the feed enabled, fills have passed every hole past
the FIFO, so all of them are counted as ``filled``, one event per cycle, and
``kept_hi`` moves to F_fill, so their passes are ignored when they come. This
waits for a cycle with no pass or decision of the feed. A live fill that ends
past N does the same at its END good, with ``kept_hi`` at its end: its range
lies on the fill list, so the buffered list breaks at the old N where no hole
is. At a session change ``unkept`` moves to ``old_unkept``. Each GAP of the
old epoch that no loss range gave then counts one in ``dropped``, and the
holes left at the old epoch's SES record count as ``filled``, because only
fills can have passed them. Every hole past the FIFO is therefore counted
once, and ``LOST`` equals the GAP records of the feed. A pass, a decision and
a frame's END that meet in one cycle all apply, the pass first, and an END
bad leaves ``unkept`` as it is, because a hole is counted past the FIFO only
at its frame's END good. ``unkept`` is as wide as the backlog, because every
open hole past the FIFO has a buffered frame or marker at its end that the
drain has not passed.
A hole removed by a loss that ``jfh_recover``
declared is also counted in ``dropped``, in the cycle after ``jfh_arb``
applied the declaration, so a declaration that ``jfh_arb`` drops as stale is
never counted in ``LOST``.

``jfh_recover`` declares a gap lost with ``rec_arb_loss_valid`` and
``rec_arb_loss`` (``jfh_loss_t``: the feed, and the epoch and frontier that
the view showed for it in the cycle of the pick). Both leave registers in the
cycle after the pick, so no path from the view reaches ``jfh_arb``'s loss
compares, and the offer is not checked again against the view of its own
cycle. A gap stays in its loss phase until the view no longer shows it, so
the declaration is picked again every cycle while the view shows the same
head hole with the head lock free, with a fresh tag, and it may move to
another feed or drop without being taken. ``rec_tx_valid`` may also drop before
``tx_rec_ready`` takes it, when the feed's gap has moved on, which is how a
session change cancels a queued request. The request fields stay fixed while
it is offered. ``tx_rec_ready`` is high only while ``jfh_req_tx`` holds no
frame, not even a last beat waiting for ``req_fh_tready``, and ``jfh_recover``
picks a feed only in such a cycle. The range read from the view one cycle
after the pick is therefore the one that goes out, and a tready stall never
ages a queued range. ``jfh_arb`` decides a declaration like a frame. Its feed
table takes a declaration only when the feed's head lock is free, no decision
of the feed is between its table read and its write, no loss or epoch close
is pending in ``jfh_gapbuf``, no ``CLOSE_LOSS`` of the feed is on its way
there, and D is of the current epoch, so a declaration never meets a fill in
flight or an old epoch that is still draining. The channel has no ready,
because a declaration that is not taken is offered again. The table's ready
stays inside ``jfh_arb`` as ``tab_loss_ready``, which the bound checkers read
to tell a taken declaration. The declaration then applies when its
epoch is the feed's and its frontier lies in the committed head hole, from the
hole's start in the FIFO to H. It takes the range [F, H), pops the hole,
moves F_fill to the next hole's start, or to the tail lock's saved N or N
when none remains, and sends ``CLOSE_LOSS``. The feed's ``loss_unsent`` is
set from then until neither that close nor ``gb_arb_loss_pending`` is high.
While it is set, or while ``gb_arb_drain_epoch`` differs from the feed's
epoch because an SES record has not yet been handed over, an in-order
decision that would be cut through is deferred, because a GAP or SES record
with nothing buffered behind it (a hole opened by a refused frame, or a
session change whose frame was not buffered) is kept ahead of later data only
by its place in the drain, which a cut-through frame would overtake. An
in-order decision that would be buffered goes to the buffer as usual and
drains after the record. A declaration that does not apply is taken and
dropped, with no close event. Because the tag is a cycle older than the
state it meets, a fill that ends good in between and closes the hole, or a
session change, makes the declaration miss, and a fill that ends good short
of H leaves the rest [F, H) to it. A later recovery frame for
a range declared lost is a duplicate.

At a session change ``jfh_arb`` sends ``CLOSE_EPOCH``. The two kept holes of
the old epoch travel with the close as loss ranges, because a hole that a
refused frame revealed has no buffered frame behind it. Every hole past the
FIFO ends at the start of a buffered frame or marker of that epoch, so the
drain turns each of them into a GAP record before the SES record, and the new
epoch's holes are never part of that close. A disable sends ``CLOSE_DISABLE``
with the kept holes in the same way.

The drain holds a close's ranges without their epoch and takes a range once
the running D reaches its start, in whatever epoch it is draining. A range
is therefore sent only while the drain is in the range's own epoch. The
ranges of a ``CLOSE_LOSS`` or ``CLOSE_DISABLE`` are holes of the feed's
current epoch, so both wait until ``gb_arb_drain_epoch`` equals it, and a
disable that follows a session change waits for the old epoch's SES record
to be handed over. The ranges of a ``CLOSE_EPOCH`` are holes of the old
epoch, which drains until its SES record, and that record waits for them.
A feed whose disable close waits stays busy, because
``arb_feed_view.busy`` includes the pending close and the cycle after its
grant, before ``jfh_gapbuf`` shows the disable.

The close is sent at the END good of the frame that changed the session,
when an older append of the feed can still be in the pair's buffer engine.
The drain therefore acts on the close only after the new epoch's first
append has joined the buffered list. Appends join in decision order, so
every append of the old epoch is on the list by then. A refused session
change has no append of its own, so ``jfh_arb`` counts the appends that had
not joined at its END and grants the close only once as many have retired,
with ``joined`` set. Until the SES record has been handed over and D's epoch
is the feed's, an in-order decision that would be cut through is deferred,
as behind a loss with ``loss_unsent``.

Line buffers
------------

Each line of ``jfh_arb`` has a line buffer of ``LB_WORDS`` area words and a
queue of ``HDRQ_DEPTH`` frame headers. Both are 1R1W RAM behind
``jfh_ram_1r1w``. A frame is admitted at its header when both have room, and
otherwise dropped and counted as an overflow.

==========================  ===========  ===========  ==================================
store                       large        small        content
==========================  ===========  ===========  ==================================
area words                  512 x 64     512 x 64     message areas in arrival order
header RAM                  128 x 64     128 x 64     four rows per queue entry: session,
                                                      sequence, timestamp, unused
queue entry flops           32 entries   32 entries   feed, count, area length, area
                                                      start and size, status, decision
==========================  ===========  ===========  ==================================

The session row is written with the header, and the sequence and timestamp
rows in the two cycles after it. A line delivers at most one header every
nine cycles, so a header never waits for the write port.

Two clients read the header RAM, one row a cycle. The decision takes the
candidate's fields from a staging register, loaded from the ingress header
when the frame is the next candidate on arrival, from a copy of the last
accepted header when that is the next candidate, and otherwise by a
three-row fetch. A fetch therefore happens only when two or more frames
wait behind the one just decided, and it delays the next decision by five
cycles. The buffer
engine's write header takes its sequence and timestamp from a second staging
register, fetched for the oldest buffered entry whose header has not been
sent, so the fetch for a line's next buffered frame runs while the engine
sends the current one. The candidate's fetch goes first.

Buffer engine
-------------

Each lane's buffer engine copies buffered frames and markers from its line
buffers to the lane's write port. A queue in the lane records the line of
every buffered decision, so the engine serves the frames of both lines in
decision order. It reads each frame at the frame's own queue entry, which
may lie behind the line buffer's head. A buffered frame therefore waits only
for the buffered frames decided before it and for its own words, and not for
what sits at the head of either line buffer. In particular, a cut-through
frame that a stalled output holds at the head of line A blocks neither line
A's buffered frames behind it nor line B's frames decided after them.

The output engine reads only the head entry. When both engines want the
same line buffer in one cycle, the output engine takes the read port, so the
cut-through path keeps its latency and the buffer engine waits a cycle.

Entries retire in arrival order. A sent flag per entry is set when the
engine has passed the frame's last word to the write port, or for a marker
when its header has gone and the heartbeat has ended. A buffered entry
retires when it is at the head with its flag set.
A dropped entry retires at its END and a cut-through entry when the output
engine has sent its last word. The space of a buffered frame read ahead of a
stalled cut-through frame stays allocated until that frame has gone, so a
stall longer than the line buffer's space drops the stalled line's later
frames at their headers. The other line or recovery replaces them.

Decision spacing
----------------

The feed table is read one cycle before a decision (the read stage), compared
in the next (s1), classified in the one after (s2) and written at the end of
the third (s3). ``jfh_arb`` does not forward a decision's outcome. A later
decision on the same feed is held back instead, in ``jfh_arb_lane``, while
an earlier one that writes the table is at s2 or s3, and while its own read
took place in the cycle of such a write (``tab_lane_dirty``). Only decisions
that take a lock or move N, F_fill or the holes write the table. A duplicate,
a drop or a deferral writes nothing, and its line progress and counter events
travel outside the table, so it holds nothing back. Decisions that write a
feed are therefore at least four cycles apart, and two lines of a pair are
decided in consecutive cycles when the first of them only drops.

s2 sees a frame's end and status as its line buffer entry held them at the
start of the cycle, from a register that follows the line's candidate, so
neither the ingress word nor the receiving entry reaches the cut-through
start. s3 also sees an end that arrives in its own cycle. A frame that ends
bad in the cycle of its s2 is therefore classified as not yet ended and
written at s3 as ended bad.

A heartbeat is decided at its header like any other frame, whether or not it
has ended. One that has not ended by s3 holds the tail lock until its END, as
an append does, with its range taken as [s, s). The hole it reveals and its N
stay speculative until then, and its END bad removes them. A heartbeat that
starts a feed holds both locks as a first frame, like an in-order first
frame, so every frame of the other line waits for its END. A heartbeat of a
newer session holds both locks like any session change.

The END bad of a first frame also sets the session back to zero, the value
that the enable's clear left, and the feed view shows that value while a
first frame holds the tail lock.

A line whose read stage holds a frame of a feed, with no decision of that
line in flight and no backoff, counts as a decision of the feed between its
read and its write for a loss declaration and a disable, whether or not it
fires. The header that arrives in the same cycle therefore does not reach the
loss or disable logic.

A lane reads neither the enable nor the pair of a feed. A first decision
takes the feed as enabled, because the line matched it at word 7. A deferred
frame is decided again with the enable as it stood in the ingress cycle of
each lock holder's END of its feed since the frame became its line's
candidate, so it is dropped when the feed was disabled before that END.
Because such frames are decided after the disable, the feed table sees a
cleared enable only once every header that the line buffers had taken when
the disable arrived has been decided. Each line buffer keeps the tail pointer
of the latest disable of any feed as a barrier, and the feed stays busy until
every line's decisions have passed it.

A lock holder's END updates the table directly, outside these stages, so a
decision may have read the lock as still held. The holder's frame started
before its decision, so its END is always a word of a frame already in
progress and never comes with a new header. A decision that a held lock
affects is a deferral, and one that the lock does not affect gives the same
outcome either way, so the stale read costs at most a retry. A frame that
step 11 would drop inside the hole of a held tail lock counts as affected
(see the feed rules below). The write stage
applies the snapshot's outcome to the entry as it stands after that cycle's
ENDs (saved values and the hole FIFO position come from the current entry).

Within a pair the second copy of a frame is normally a duplicate, so neither
line waits for the other at any skew. A frame that waits behind a writing
decision is one that meets a recovery fill, a heartbeat or a frame of the
other line that was itself new, and the header queue absorbs the three
cycles. The pipeline model checks these holds as built.

Decision order
--------------

Each line decides its own frames in arrival order, and ``jfh_arb_lane`` keeps
the arrival order between the two lines of a pair. For every header queue
entry it keeps the number of the other line's headers that arrived earlier
and are still undecided. The number is written when the header is accepted,
with line A counted first when both lines accept a header in the same cycle,
and it drops by one with every decision of the other line. A header that
arrives while its own queue holds no undecided frame is compared with the
other line's count of undecided headers instead, and a line B header also
with a line A header that arrives in the same cycle.

A candidate is held while the other line has an earlier undecided header,
unless that header is the other line's candidate and is either in flight or
deferred. A deferred frame gives up its place because its retry can wait for
a lock, and its copy on the other line is normally the one that wins. The
frames queued behind it keep their places, so a header that waits behind its
own line's deferral, a fetch or a hazard is still decided before a later
header of the other line. Among the candidates that are not held, a fresh
frame goes ahead of a deferred one, and two deferred frames take turns,
except that two deferred frames of the same feed go in arrival order, line A
first on equal stamps. A refused frame and the other line's copy that both
wait for one GAP are therefore decided in the order they arrived, and the
first arrival wins. The hold is decoded from flops (the counts, the
undecided counts and the candidate's entry) and from line A's ingress header valid, which stands in
for its admission, so it adds no compare to the pick.

Only one lane may fire a decision on a feed in a cycle. Pair lanes keep a
fixed order among themselves, which matters only for a header of a feed that
has moved to another pair, and a pair lane and the recovery lane that try
the same feed in one cycle are ordered by arrival. Only the lane of the
feed's own pair takes part in that order. Another pair lane drops the frame
without a write, and ordering it as well could close a loop with the fixed
order in which no lane fires. Every header queue entry holds an arrival
stamp of ``ARRIVAL_W`` (9) bits, taken from a counter in ``jfh_arb`` when
the header is accepted, and a header decided in its arrival cycle carries
the counter itself. The recovery candidate goes first when its stamp is
earlier and neither or both candidates are deferred retries, or when only
the pair candidate is a deferred retry. On equal stamps the pair lane goes
first. Each pair lane compares the recovery candidate with both of its
lines' candidates from flops and hands the answer for its pick to the
recovery lane (``lane_tab_try_yield``), so the pick only selects a
precomputed bit beside the feed compare. Stamps more than 255 cycles apart
wrap and may be ordered either way. The order applies to tries in the same
cycle only: a recovery header that waits behind its own line's decision in
flight or a fetch holds no pair header back, and the reverse.

Feed rules that settle open cases
---------------------------------

* While a tail lock is held, closing the last hole moves F_fill only to the
  N that the lock saved. F_fill reaches the tail frame's end at its END good.
* A fill passes a tail lock only when it ends at or before the N that the
  lock saved. A fill of a hole that the tail-lock frame opened would
  otherwise close a hole that the frame's END bad removes again.
* A live head fill that ends after N (step 9) takes both locks, as a
  cut-through frame does, because it moves F_fill and N. It goes to the fill
  list with trim F - s, closes every hole, and sets F_fill and N to e. The
  buffered frames below e are then covered, and the drain skips them.
* A live frame that step 11 would drop waits for a held tail lock when it
  ends after the N that the lock saved (``end_le_tail_saved``, the compare
  that a fill under the lock uses). It lies in the hole that the tail frame
  opened, and that frame's END bad makes it new data. Decided as a
  duplicate, it would be lost from both lines whenever the tail frame
  aborts, and its decision would depend on whether the END came before or
  after the table read.
* A session newer than the current one is a session change only while D is
  of the current epoch and no epoch close is pending. Otherwise the frame is
  dropped and counted as a duplicate, because a second toggle of the epoch bit
  would make the old epoch's D look current.
* The hole FIFO holds ``HOLE_DEPTH`` holes. When a hole does not fit,
  ``hole_overflow`` is set, and F_fill no longer jumps to N when the FIFO
  empties, so F follows D. The flag clears when the backlog is zero, the
  FIFO is empty and no hole past the FIFO is counted, as the passes of holes
  that fills covered trail the backlog.
* A feed's fill list has one owner from the decision of a fill until that
  fill has retired in ``jfh_gapbuf``. A fill of another lane for the same
  feed is deferred until then.
* A loss reaches the drain as an explicit range and its GAP is emitted only
  when D reaches the range's start.
* Each line buffer holds 512 words, two full-size message areas, so a clean
  line's deferred copy and its next frame fit together.

Configuration
-------------

``jfh_csr`` drives ``csr_cfg``, ``csr_feed_cfg`` and ``csr_line_enable`` from
its registers. ``csr_feed_clear[f]`` pulses for one cycle when feed ``f`` is
enabled, and every unit then clears all of its state for the feed. A feed is
busy while ``arb_feed_view[f].busy``, ``gb_csr_feed_busy[f]`` or
``out_csr_feed_busy[f]`` of any pair is high. ``jfh_out`` keeps a feed busy
from the cycle it takes a segment header of the feed until the END, GAP or
SES beat of that segment transfers, and registers the result.

Times that depend only on configuration are converted to cycles once, one
cycle after the register write: ``hold_cycles`` in ``csr_feed_cfg`` by one
converter shared by all feeds, and ``recov_timeout_cycles`` in ``csr_cfg``.
``jfh_recover`` reads only these fields.
``gb_csr_free_pages`` is the number of pages on the free list and
``gb_csr_pool_pages`` the number of free pages not backing a floor.
