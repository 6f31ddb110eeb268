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
``jfh_gapbuf_drain``       one drain engine per pair
``jfh_gapbuf_walk``        one walker per pair, which skips covered frames
=========================  ==================================================

Lists
~~~~~

Each feed has a fill list and a buffered list. A list is a chain of pages
linked through the link RAM and holds a head position, a committed tail
position and a copy of the head frame's header (sequence, count, area
length and epoch) that is either known or to be read. A position is a page
and a row, and row ``PAGE_ROWS`` marks the end of a page. A list is empty
when its head equals its tail. An empty list gives its last page back once
no write port holds it, so a drained feed holds no pages.

Free list
~~~~~~~~~

The free list is a ring of page numbers in a ``jfh_ram_1r1w`` with a
two-entry output queue. After reset the pages are handed out in order from
a counter, so the ring needs no initialization. One page is allocated and one
page is released per cycle, each round robin over its requesters.
``gb_csr_free_pages`` counts the pages on the free list.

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
list and the list's tail is left where it was.

``gb_arb_retire_valid`` follows the list update by one cycle and keeps the
order of frames on the port.

Reservations
------------

A reservation of ``n`` pages for feed ``f`` is granted when the feed's pages
held or reserved plus ``n`` stay within ``quota_kib * 4``, and the growth of
``max(used, floor)`` fits in the pool. The floor is ``csr_cfg.floor_pages``
for every enabled or busy feed and zero otherwise. The lanes of one cycle are
served in lane order, so a lane sees the grants of the lanes before it. A
granted reservation counts against the feed until the frame retires. The
unused part then returns, and every page the frame kept returns when the
drain, the walker or the list itself gives it back.

The pool sum is pipelined over three cycles. Grants of the last three cycles
are added back, so the pool is never overcommitted, but pages returned in
those cycles show up three cycles late. ``gb_rec_pressure`` pulses one cycle
after the refused answer. ``gb_csr_pool_pages`` is ``NPAGES`` less the pool
sum.

Drain engine
------------

Each pair has one drain engine, made of an issuer, a parser and an emitter.

``jfh_gapbuf`` computes a registered action for every feed from its lists,
its drain point D and its loss and close state, in the order given by the
microarchitecture (loss GAP when D has reached the loss range, head fetch,
ready frame or marker with the lower head first, discontinuity GAP or SES in
a close mode). The issuer takes feeds of its pair with an action round
robin. GAP and SES become records at once. A frame action starts a stream on
one list. When another feed of the pair also has an action, the stream reads
exactly the frame's rows and the row of the next header. Otherwise it reads
the list from its head at up to one row per cycle until the tail.

The parser sees the returned rows in order and decides at each header row:
a covered frame or marker is skipped, a ready frame goes to the emitter and
moves the parser's running D, and anything else stops the stream and leaves
the header in the list's head copy. After a frame has gone out the stream
also stops at the next header when another feed of the pair waits. Rows
after a stop are discarded, and pages are given back only between rows the
parser has accepted, so a stopped stream never frees a page its list still
needs.

A stream that ends while no other feed of the pair has an action is followed
at once by a stream on the other list of the same feed, without a new
action. The parser keeps its running D and epoch for such a chained stream,
so a switch between the fill list and the buffered list does not wait for
the last record's handover. A feed chains at most once per action,
and never while a loss, an epoch close, a disable or a flush is pending. The
walker is not started on a list while a chained stream of its feed is being
issued or parsed.

The emitter hands segments to ``jfh_out`` back to back. D and its epoch move
when a segment header is handed over, and a feed with a segment not yet
handed over takes no new action. ``gb_arb_drained_valid`` reports each frame
at its header handover and each skipped frame when it is skipped.

While the issuer or parser serves one list of a feed, the pair's walker
reads the feed's other list and skips every frame that D already covers.
It stops at the first frame it cannot skip and gives back the pages it
passes. Covered frames behind a long fill are therefore gone before the fill
has been handed over.

Bank arbitration and waits
--------------------------

Each bank serves one access per cycle. Readers (the drains and the walkers,
``NREAD = 2 * NPAIRS``) are served round robin ahead of writes. A write that
has waited ``NREAD`` cycles is served ahead of the readers for one cycle, and
writes are served round robin among themselves. A read is returned to its
engine three cycles after its grant.

=====================  ==========================  ======  ======  =====
requester              worst-case wait (cycles)    large   small   proof
=====================  ==========================  ======  ======  =====
drain or walker read   ``NREAD``                   16      4       2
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

Drain prefetch is sized from the read wait. A row of a minimum frame feeds
at least two transfers on the drain channel, so covering a wait of
``NREAD`` cycles, the three cycles from grant to parse and one cycle in the
emitter needs ``(NREAD + 4) / 2`` rows, rounded up. The prefetch queue holds
``max(8, (NREAD + 5) / 2)`` rows, which is 10 rows in the large build and 8
in the others, and the issuer reads ahead only while the queue and the reads
in flight leave room. Links are read one page ahead, so a page change costs
no wait.

Write staging is sized from the usual wait. Four rows hold 16 words, which
covers a wait of 16 cycles at the full word rate, a full round of the large
build's readers. A longer wait only happens when writes meet on one bank. The
port then holds ``gb_arb_wr_word_ready`` low, and ``jfh_arb`` keeps the words
in its line buffer, so no data is lost.

Special cases
-------------

* A loss reaches the drain as an explicit range. Its GAP is issued when D
  has reached the range's start, and ``gb_arb_loss_pending`` falls when the
  GAP header has been handed over.
* In ``CLOSE_EPOCH`` and ``CLOSE_DISABLE`` a head of D's epoch that starts
  after D produces GAP [D, start). In ``CLOSE_EPOCH`` the SES record follows
  when no head of the old epoch is left, and D becomes 1 in the new epoch at
  its handover. ``CLOSE_DISABLE`` ends when both lists are empty.
* The hole report is sent once per hole. It is sent again only after D has
  moved, a loss has arrived or ``hole_overflow`` has cleared.
* ``csr_feed_clear`` clears D, the loss and close state and the feed's
  reservation count. Pages still on the feed's lists are then drained
  silently and given back without counting against the feed.
* ``gb_csr_feed_busy`` is high while a list holds pages, a write port or
  commit slot holds a frame of the feed, a loss or close mode is pending, or
  the feed is being cleared.

Latency
-------

A frame that commits while its drain is idle reaches the drain channel six
cycles after ``gb_arb_retire_valid``. The time is spent in the action
pipeline, the bank read, the parser and the emitter. A drain that is kept
busy only by frames committing just ahead of it therefore idles up to five
cycles between records, while a backlog drains back to back.

Checks
------

The bound checker ``jfh_gapbuf_chk`` keeps a shadow of page ownership and of
the rows written since each allocation. It asserts that a page is allocated
only when free and released only when held, that free and held pages always
add up to ``NPAGES``, that every row read by a drain or walker lies in a held
page and was written after that page was allocated, that list heads and tails
name held pages, that D is never after ``arb_feed_view`` frontier once both
have settled, that ``gb_arb_loss_pending`` falls only at a GAP handover or a
clear, and that the drain channel holds a header or word stable until it is
taken.
