Gap buffer
==========

``jfh_gapbuf`` holds every buffered frame, heartbeat marker and head fill of
the block in per-feed lists of pages, and drains them in sequence order to
the output lanes. Its channels are specified in the microarchitecture manual.
This reference describes how the unit is built and the waits that size its
queues.

Organization
------------

The store holds ``NPAGES`` pages of ``PAGE_ROWS`` rows of 256 bits. Global
row ``page * PAGE_ROWS + row`` is placed in bank ``row_index mod NBANKS`` at
address ``row_index / NBANKS``, so the rows of a page lie in consecutive
banks. Each bank is one ``jfh_ram_1p``, which maps onto ``fakeram7_256x256``
macros.

=========  ======  =========  =====  =================  =====
build      pages   page rows  banks  macros per bank    lanes
=========  ======  =========  =====  =================  =====
large      4,096   8          16     8                  9
small      1,024   8          8      4                  3
proof      8       2          2      flops              2
=========  ======  =========  =====  =================  =====

The unit contains these parts.

=========================  ==================================================
module                     function
=========================  ==================================================
``jfh_gapbuf``             list and feed state, drain actions, hole reports,
                           busy flags
``jfh_gapbuf_store``       banks and per-bank arbitration
``jfh_gapbuf_link``        next-page links, one ``jfh_ram_1r1w`` entry per
                           page
``jfh_gapbuf_free``        free list
``jfh_gapbuf_rsv``         reservations, quotas, floors and the pool
``jfh_gapbuf_write``       one write port per lane
``jfh_gapbuf_drain``       one drain engine per pair, with its row queues
                           and merger
``jfh_gapbuf_issue``       the drain's pick stage and row issuer
``jfh_gapbuf_emit``        the drain's token ring, output rows and emitter
=========================  ==================================================

Lists
~~~~~

Each feed has a fill list and a buffered list. A list is a chain of pages
linked through the link RAM and holds a head position, a committed tail
position and, in flops, the head frame's header (sequence, count, area
length and epoch). A frame that joins an empty list hands its header over
from the write port, so a fill's header is known without a read. After the
drain has taken frames from a list it writes back the header of the next
frame from the row it has already fetched. The header is marked unknown only
when the drain stopped exactly at the end of its fetched rows, and the next
stream then reads it first. A position is a page and a row, and row
``PAGE_ROWS`` marks the end of a page. A list is empty when its head equals
its tail. An empty list gives its last page back once no write port holds
it and no drain serves its feed, so a drained feed holds no pages.

A frame that joins an empty list which still holds its last page starts in
that page, or in a new page linked from it when the tail is at the page end.
While no drain serves the feed, the head moves to the frame's start and a
page left behind is given back at once. While a drain serves the feed, the
head stays at the old tail, because the drain has loaded it as its position,
and the drain gives the old page back when it follows the link. Moving the
head and giving the page back there too would release the page twice.

Free list
~~~~~~~~~

The free list is a ring of page numbers in a ``jfh_ram_1r1w`` with a
two-entry output queue. After reset the pages are handed out in order from
a counter, so the ring needs no initialization. One page is allocated and one
page is released per cycle, each round robin over its requesters. A released
page is written to the ring in the next cycle, which keeps the release
arbitration off the RAM's write inputs. ``gb_csr_free_pages`` counts the
pages on the free list, and a page counts as free from its release.

Write ports
-----------

A write port takes a header and then the frame's words, and packs them into
rows in the stored layout of the microarchitecture. Rows after the first go
through a staging queue of ``WR_STAGE_ROWS`` (4) rows and are written as they
fill. A page is taken from the free list only when a row needs it, and the
link from the previous page is written before any row of the new page. The
header row is held until the last word arrives. After END good, the frame
moves to a commit slot, whose header row write has priority over the port's
other rows, and the frame joins its list in the cycle after that write. The
port takes the next header as soon as the frame enters the commit slot, so
a stream of minimum frames runs at one header and its words per frame. After
END bad the staged rows are dropped, the frame's pages go back to the free
list and the list's tail is left where it was. A header with ``aborted`` set
is the marker of a heartbeat that has already ended bad. It takes no page and
retires as bad, returning its whole reservation.

``gb_arb_retire_valid`` follows the list update by one cycle and keeps the
order of frames on the port.

Reservations
------------

A reservation of ``n`` pages for feed ``f`` is granted when the feed's pages
held or reserved plus ``n`` stay within ``quota_kib * 4``, and the growth of
``max(used, floor)`` fits in the pool. The floor is ``csr_cfg.floor_pages``
for every enabled or busy feed and zero otherwise. A granted reservation
counts against the feed until the frame retires. The unused part then
returns, and every page the frame kept returns when the drain or the list
itself gives it back.

The requests of one cycle are decided together, from the counts at the start
of the cycle, by these rules:

* A feed belongs to one pair, so in one cycle its requests come from at most
  its pair lane and the recovery lane. The quota check is exact: the recovery
  lane's request is checked on top of the pair lane's pages when the pair
  lane is granted, and so is its growth. A pair lane whose feed is also
  requested by a lower pair lane in the same cycle is refused.
* A request within the quota whose pages all come from the feed's unused
  floor has no growth and is never refused by the pool.
* Any other request within the quota is granted when its growth, plus the
  growth of every lower lane of the cycle that passed its own quota check,
  granted or not, fits in the pool left.

Every lane therefore needs only the counts and the lower lanes' requests, and
no lane waits for another lane's pool update. The pool rule refuses more than
a rule in lane order only when the requests of one cycle together need more
than the pool left.

The headroom of every feed below its quota and its floor is formed from flops
before the requests arrive, with registered copies of the quota, the floor and
the feed's enabled or busy state. In the cycle in which a feed's floor appears
or the floor is written, a request of the feed sees no floor, and in the cycle
in which its quota is written it is refused. The pages of a grant are
registered apart from the feed's count and added to it from flops in the next
cycle, so a grant only gates them into their register. Returned pages are
registered first, so the quota check sees a return two cycles after it. The
pool sum is pipelined over three further cycles, and the growth granted in the
last three cycles is added back, so the pool is never overcommitted while
returns show up in the pool five cycles late.
``gb_rec_pressure`` pulses one cycle after the refused answer.
``gb_csr_pool_pages`` is ``NPAGES`` less the pool sum. The pool sum sees a
feed's enabled or busy state three cycles late, so a feed that has gone idle
keeps ``gb_csr_feed_busy`` set for those three cycles, and a register read
that finds the feed idle finds its floor back in the pool.

Drain engine
------------

Each pair has one drain engine. It streams the rows of one feed's two lists
at a time, merges them in sequence order, and hands records to ``jfh_out``.
The engine is a pipeline of five stages.

.. code-block:: text

   act     per feed: next action from the lists, running D, loss and close state
    |      (registered, one stage for all feeds)
   pick    per pair: round robin over the feeds with an action (registered)
    |
   issue   per list: linear row reads from the head to the committed tail,
    |      one read port and one link port per list
   store   bank arbitration and RAM (read data 2 cycles after the grant)
    |
   merge   per list: head register and a row queue of DR_LIST_ROWS rows;
    |      header decisions against the running D, one row a cycle per list
   emit    token queue of DR_TOKENS records and an output queue of DR_OUT_ROWS
           rows; header and words to jfh_out

Actions
~~~~~~~

``jfh_gapbuf`` registers one action per feed from its lists, its running
drain point and its loss and close state, in this order of priority.

===========  ================================================================
action       condition
===========  ================================================================
``RUN``      silent, while the feed is being flushed after a clear
``GAP``      a loss is pending and its first sequence is at or before D
``RUN``      a list head is unknown, covered by D, or ready
``GAP``      in a close mode, a head of D's epoch starts after D
``SES``      in ``CLOSE_EPOCH``, no head of D's epoch is left and no loss
             is pending
``DONE``     in ``CLOSE_DISABLE`` with both lists empty and no loss pending,
             or a flush is done
===========  ================================================================

A head is ready when it is of D's epoch and starts at or before D, and
covered when it ends at or before D (a marker when it starts at or before
D). The pick stage takes the feeds of its pair round robin. A feed stays out
of the pick while the issuer or the merger holds it and for two cycles after,
so its registered action has caught up before it is picked again. A
``GAP``, ``SES`` or ``DONE`` pick passes through the stages as a stream
without rows.

Running drain point
~~~~~~~~~~~~~~~~~~~

Each feed has two drain points. The running D is the point that the records
already decided will leave, and it moves when the merger decides a record.
Actions and header decisions use it, so a feed can be served again while
its last records still wait in the token queue. The handed-over D moves when
a record's header is handed to ``jfh_out``. It is the D that
``gb_arb_drain_seq`` reports and that the hole report uses, so every rule of
the microarchitecture manual about D, markers, loss ranges and epochs is
seen at the handover exactly as before. ``arb_gb_dset`` sets both, and a
stream of that feed reloads its running D before its next decision. The
stream keeps its position in every list it has taken rows from, because the
list head then still names the row where the stream began or last changed
page.

Issuer
~~~~~~

A ``RUN`` pick starts a stream on both lists of the feed at their heads, and
the first rows are requested in the cycle the pick is taken. Each list is
read linearly up to its committed tail, one row a cycle, because frames are
packed on rows and the next address needs no header. Each list has its own
read port, link port and credit of ``DR_LIST_ROWS`` rows, counted from the
read request until the merger takes the row, so a list queue never
overflows. The link of the page under a cursor is read as soon as the cursor
enters the page, so a page change costs no wait. A stream that reaches the
tail stays open and follows new commits until the merger ends it.

A ready feed keeps its pair for a share of ``DR_SHARE_ROWS`` rows (two
pages). When another feed waits and the share is used, or both cursors are
at their tails, the issuer closes the stream. It first requests the rest of
every frame that the merger has already accepted, then takes the next pick,
so the next feed's row requests follow the current feed's last rows without
a gap. At most two streams are open, one in the merger and one in the
issuer.

Stream ids
~~~~~~~~~~

Every stream has a two-bit id, and every row read for it carries that id. A
stream is open from the cycle it is taken until the merger ends it, and a
row whose stream is no longer open is dropped in the cycle it reaches the
head of its queue. The merger often ends a stream with rows still on their
way, for example at a frame that is not ready, and streams of the ``GAP``,
``SES`` and ``DONE`` kinds read no rows, so four streams can pass while such
dead rows are still queued. The issuer therefore counts the rows of each id
on each list from the read grant until the row leaves its queue, and it does
not take a stream whose id still has rows counted. An id then names exactly
one stream among the rows in flight, and a dead row can never be taken for
a row of a later stream. The wait ends when the last dead row of that id has
left, at most ``DR_LIST_ROWS + 3`` cycles after its stream ended.

Merger
~~~~~~

Returned rows enter the queue of their list and carry their stream and
position. The first row of each queue is held in a head register, which is
loaded from the read data when the queue behind it is empty, in the third
cycle after the grant. The end of a frame (start plus count), its row count
and its marker flag are formed as the row arrives and are kept with it, so
every decision of the merger starts from registers. The merger decides when
a list's head register holds a header row of its stream.

* A covered frame or marker is skipped. Its rows are dropped one a cycle,
  and this happens on one list while a frame of the other list is still
  moving, so frames covered by a long fill are gone by the time the fill has
  been handed over.
* A ready frame goes out. When both heads are ready the lower sequence goes
  first. The merger waits for the other list when that list still has rows
  on the way, unless that list's head header, known from the list, already
  shows a higher sequence.
* A pending loss whose first sequence has been reached by the running D
  produces its GAP in the same pipeline, and D moves to the range's end.
* Otherwise the stream ends.

A frame is accepted only when all of its rows have been requested or the
issuer still requests freely. When a stream ends the merger writes back each
list's head, which is the row after the last row it took, with the next
frame's header when it holds it, and drops the stream's remaining rows as
they arrive. Pages are given back when the merger takes the first row of the
next page, so a stream that ends early never frees a page its list still
needs, and a list head never names a page that has been given back.

The rows still to move are counted from a frame's header, less the header
row when the frame starts to move in the cycle of its decision, as a
skipped frame does. That row must then leave its queue in the same cycle,
or the count would end one row into the next frame and a data row would be
taken for its header. One page is given back per cycle, the fill list's
first. A decision on the buffered list that gives back a page therefore
waits while the fill list's moving frame could reach a new page in the same
cycle. A skipped frame can in any cycle, a frame that goes out only when the
output queue has room, and a walked frame in any cycle of its walk.

A list head update reaches the list state one cycle after the merger's
decision, which keeps the decision out of the list write logic. A commit to
the list in that cycle compares the tail with the updated head, and the
merger's own view of the list is forwarded the same way. The feed stays out
of the pick until its action has been formed from the updated list.

Emitter
~~~~~~~

The emitter hands records to ``jfh_out`` back to back from the token queue,
with the frame's rows from the output queue. The handed-over D and its epoch
move when a record's header is taken. ``gb_arb_drained_valid`` reports each
frame at its header handover and each skipped frame when it is skipped.

Bank arbitration and waits
--------------------------

Each bank serves one access per cycle. Readers (two per drain, one for each
list, ``NREAD = 2 * NPAIRS``) are served round robin ahead of writes. A write that
has waited ``NREAD`` cycles is served ahead of the readers for one cycle, and
writes are served round robin among themselves. A read reaches its
engine's head register three cycles after its grant.

=====================  ==========================  ======  ======  =====
requester              worst-case wait (cycles)    large   small   proof
=====================  ==========================  ======  ======  =====
drain read             ``NREAD``                   16      4       2
write port row         ``NLANES * (NREAD+1) - 1``  152     14      5
link read              ``NREAD - 1``               15      3       1
link write             ``NLANES - 1``              8       2       1
page allocation        ``NLANES - 1``              8       2       1
page release           sources ``- 1``             33      9       5
=====================  ==========================  ======  ======  =====

A read waits for at most every other reader once and for one starved write.
A write's bound needs every other lane's write and every reader to meet on
one bank at once. Consecutive rows of a stream lie in consecutive banks, so
the usual wait is a cycle or two.

The drain queues are sized from the read wait. A row feeds at least three
transfers on the drain channel (a one-row frame is a header and two words),
so the worst wait of ``NREAD`` cycles and the three cycles from grant to the
merger cost at most ``ceil((NREAD + 3) / 3)`` rows, 7 in the large build.
Each list queue holds ``DR_LIST_ROWS`` (8) rows, counted from the read
request, and the output queue another ``DR_OUT_ROWS`` (4), so the engine
runs at least 12 rows ahead of the emitter and the wait never shows at the
output. The token queue holds ``DR_TOKENS`` (8) records.

Write staging is sized from the usual wait. Four rows hold 16 words, which
covers a wait of 16 cycles at the full word rate, a full round of the large
build's readers. A longer wait only happens when writes meet on one bank. The
port then holds ``gb_arb_wr_word_ready`` low, and ``jfh_arb`` keeps the words
in its line buffer, so no data is lost.

Special cases
-------------

* A loss reaches the drain as an explicit range. Its GAP is issued when D
  has reached the range's start, and ``gb_arb_loss_pending`` falls when the
  GAP header has been handed over. A close can carry a second range, which
  becomes the pending loss when the first one's GAP is handed over, and
  ``gb_arb_loss_pending`` stays high until both have gone out.
* In ``CLOSE_EPOCH`` and ``CLOSE_DISABLE`` a head of D's epoch that starts
  after D produces GAP [D, start). In ``CLOSE_EPOCH`` the SES record follows
  when no head of the old epoch is left, and D becomes 1 in the new epoch at
  its handover. ``CLOSE_DISABLE`` ends when both lists are empty and its
  ranges have gone out.
* ``CLOSE_EPOCH`` acts, with its GAP and SES rows, only once a frame of the
  new epoch has joined the feed's buffered list, or at once when the close
  has ``joined`` set. Every append of the old epoch is then on its list,
  because appends join in decision order. The non-empty ranges of an epoch
  or disable close are taken as loss ranges at once, as ``jfh_arb`` sends a
  close only when no loss is pending, so the GAP of a kept hole does not wait
  for that.
* The hole report is sent once per hole. It is sent again only after D has
  moved, a loss has arrived or ``hole_overflow`` has cleared.
* ``csr_feed_clear`` clears D, the loss and close state and the feed's
  reservation count. Pages still on the feed's lists are then drained
  silently and given back without counting against the feed.
* ``gb_csr_feed_busy`` is high while a list holds pages, a write port or
  commit slot holds a frame of the feed, the drain holds the feed or one of
  its records is not yet handed over, a loss or close mode is pending, or
  the feed is being cleared.

Trimmed frames
--------------

When D trims the first messages of a frame, the merger passes over them
before the frame reaches the emitter. It reads one length field a cycle, and
drops every row that lies wholly before the next length, so long trimmed
messages go by at one row (32 bytes) a cycle while earlier records are still
being handed over. A frame of the other list may be decided and walked while
the current frame's rows still move, once that list's next header, read from
its queue behind the moving frame, shows it to be the higher one. The
header on the drain channel then names the first area word sent and the
byte of the first kept length in it, and the words before it are not sent.

Latency
-------

A frame that commits while its drain is idle reaches the drain channel about
eight cycles after its commit: two in the action and pick stages, three in
the bank read, one in the merger and one in the emitter, with a bank wait on
top. Backlogs, list and feed switches and covered frames run ahead of the
emitter, so they drain back to back. Only a drain that is kept busy by
frames committing just ahead of it sees this latency between records.

Checks
------

The bound checker ``jfh_gapbuf_chk`` keeps a shadow of page ownership and of
the rows written since each allocation. It asserts that a page is allocated
only when free and released only when held, that free and held pages always
add up to ``NPAGES``, that every row read by a drain lies in a held
page and was written after that page was allocated, that list heads and tails
name held pages, that D is never after the ``arb_feed_view`` frontier, that
``gb_arb_loss_pending`` falls only at a GAP handover or a clear, and that the
drain channel holds a header or word stable until it is taken. The view is
registered, so its frontier follows D one cycle later, and the frontier
check skips the cycle in which D or its epoch has just moved.

The same checker keeps the header stored in every row, the rows at which a
committed frame begins, and the page links. It asserts that a list head
that no drain serves, or whose header is held in flops, is the first row of
a committed frame, and that the held header equals the stored one. A head
at the end of a page stands for the first row of the linked page.

A second checker, ``jfh_gapbuf_drain_chk``, is bound to each drain engine.
It asserts that a list queue never holds more than ``DR_LIST_ROWS`` rows with
its head register, that rows wait behind the head only while the head
register is full, that the merger takes a row only from a full head
register, that the feed of a list head update is still held out of the
pick and the page return when the update lands, and that the header row of a
frame that starts to move at its decision leaves its queue in that cycle.

The checker ``jfh_gapbuf_stream_chk``, also bound to each drain engine,
numbers the streams in full and follows every row from its read grant to its
queue head. It asserts that the merger takes only rows of its own stream,
that a row of a finished stream is dropped in the cycle it reaches the head,
and that no row of an open stream is dropped.

The checker ``jfh_gapbuf_rsv_chk`` recomputes every lane's request from
the counts at the start of the cycle and the grants of lower lanes for the
same feed. It asserts that a grant keeps its feed within the quota, that the
growth granted in a cycle fits in the pool left by the exact sum of
``max(used, floor)``, that a request within its quota and without growth is
granted, that no two pair lanes carry the same feed, and that an idle feed
shows busy until its floor has left the pool sum. The pool check starts three
cycles after a floor is added, because the registered pool sum takes a new
floor that late and ``jfh_csr`` admits a floor only when it fits. The check of
requests without growth skips the cycle in which a floor or a quota is
written. A cover point records a request refused although its own growth
fitted in the exact pool.
