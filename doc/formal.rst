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

``formal/run.sh <build folder>`` runs every task in parallel, prints one line
per property with its status, mode, depth and engine, and exits non-zero
unless every task ends in PASS. A bounded result is a pass only up to its
stated depth.

Results
-------

=====================  =======  =====  ================  =====================
task                   mode     depth  engine            properties
=====================  =======  =====  ================  =====================
``order_bmc``          bounded  14     smtbmc boolector  ordering and page
                                                         owners at the top
``order_cover``        cover    14     smtbmc boolector  commit and replay
                                                         reached
``owner_bmc``          bounded  16     smtbmc boolector  page owners in
                                                         ``jfh_gapbuf``
``owner_cover``        cover    16     smtbmc yices      release and retire
                                                         reached
``progress_bmc``       bounded  60     smtbmc yices      gap progress
``progress_cover``     cover    60     smtbmc yices      request and late loss
                                                         reached
=====================  =======  =====  ================  =====================

The depth is counted in clock cycles from the first cycle of reset. Reset
takes two cycles in every harness.

Ordering
--------

``jfh_top_prove`` contains the units of ``jfh_top`` and their wiring, with
two changes. The configuration is a constant in place of ``jfh_csr``, and one
frame generator per line drives the parser outputs in place of
``jfh_line_rx``. The register block and the parsers are therefore left out
of this proof, and the wiring must be kept equal to that of ``jfh_top`` by
hand.

Each generator follows the parser-to-arbitration rules. It raises the early
valid one cycle ahead of the header, presents the first area word with the
header as for an untagged frame, and may idle before the last word. Headers
of one line are at least 8 cycles apart, which is the length of a
heartbeat frame on the wire. Every frame has a free line, feed, session (1
or 2), sequence and FCS error, and carries one or two one-byte messages
(area length 3 or 6, two area words) or is a heartbeat (count zero, one
word). The application stream has a free ``tready``. Both feeds are enabled
from reset on pair 0 with a quota of 4 pages, a floor of 1 page, a hold of
2 ns, one retry and a timeout of 8 ns. Request frames are always accepted.

A monitor per pair tracks, per feed, the sequence expected next. The first
END good or GAP record of a feed starts it, and an SES record sets it to 1.

==================  ==========================================================
property            statement
==================  ==========================================================
``a_commit_next``   an END good of a started feed starts at the expected
                    sequence, so no sequence commits twice, out of order or
                    after a skip
``a_gap_next``      a GAP record of a started feed starts at the expected
                    sequence, so every skip is covered exactly
``a_gap_count``     a GAP record counts at least one sequence
``a_msg_next``      the MSG records of one frame belong to one feed and
                    have consecutive sequences
``a_end_msgs``      an END good matches the feed, first sequence and number
                    of the MSG records before it
==================  ==========================================================

The covers show how far the bounded proof reaches. ``c_commit`` asks for an
END good of a started feed, and ``c_replay`` for an END good at or below the
first sequence of an earlier END bad of the same feed. Both are reached at
step 13, so the ordering proof covers a replay. A buffered commit (a fill
drained behind its gap) was not reached by step 15, and a GAP record needs
the hold, a request and its timeout first, so neither a fill nor a gap is
covered at the stated depth.

Page ownership
--------------

A page is free or held. Each harness follows the grants of the free list
(``free_write_grant`` with ``free_write_page``) and the releases that the
free list accepts, and checks:

===================  =========================================================
property             statement
===================  =========================================================
``a_alloc_free``     a page is granted only while it is free, so no page has
                     two owners
``a_release_held``   a page is released only while it is held
``a_release_single`` at most one release is accepted per cycle
``a_free_count``     the free count of ``jfh_gapbuf`` equals the number of
                     free pages, so no page leaks from the free list
``a_no_leak``        every page is free when no feed is busy, no lane has a
                     frame in flight and no release is pending
===================  =========================================================

``jfh_gapbuf_prove`` drives ``jfh_gapbuf`` alone. Each lane keeps one frame
in flight. It reserves the pages of the frame, then writes the header with
the same page count and the area words, and the last word may carry an FCS
error. The pair lane writes either list and the recovery lane writes fills.
A feed's fill list has one writer from its reservation until the frame
retires. Sequences on a list start no earlier than one below the end of the
previous frame and end after it. Drain point sets, loss closes (one pending
per feed) and epoch closes are free, and disable closes and feed clears are
left out. The feed view shows both feeds enabled with no hole overflow, so
the drain never reports a hole.

The ordering harness checks ``a_alloc_free``, ``a_release_held`` and
``a_free_count`` on the whole datapath. In the bound checker, ``a_no_leak``
applies once ``jfh_gapbuf`` shows no busy feed, no active or held write port
and no pending release for two cycles in a row.

Within depth 16 the gap buffer harness reaches a retired frame (step 10) and
a released page (step 8, from a frame that ends bad), but no drain, so pages
released by the drain and the walkers are checked only in the ordering
harness and in simulation.

The proofs check that no page has two owners and that the count is
conserved, but not which list holds a held page. Membership of the fill
list, the buffered list, a write port's staging or a drain's prefetch is left
out, and a page that is held forever shows only through ``a_no_leak``.

Gap progress
------------

``jfh_recover_prove`` drives ``jfh_recover`` alone with a hold of 2 ns
(1 cycle), one retry, a timeout of 8 ns (4 cycles) and one request token
every 4 cycles. The feed view, the hole events, the buffer pressure and both
readies are free, with two rules taken from ``jfh_arb``. A loss that
``jfh_arb`` takes is popped, so the same head gap does not show in the next
cycle. A head lock that is released stays free for at least two cycles. Both
feeds are enabled.

The age of a head gap counts the cycles in which the view shows the same
``hole_end`` and epoch for the feed. It starts again when the gap changes or
``hole_valid`` falls, and it ends when ``jfh_arb`` takes the feed's loss. The
age does not advance while ``jfh_req_tx`` holds an offered request, while
``jfh_arb`` holds an offered loss, or while the feed's head is locked.
``a_gap_progress`` states that the age never passes

.. code-block:: text

   bound = hold + 2 + (retries + 1) * round + 3
   round = timeout + 1 + NFEEDS * (interval + 5)

in cycles, where the 5 cycles of a round are the pick and the three staging
stages ahead of the request, and NFEEDS requests of other feeds can come
first. At the proof configuration the bound is 52 cycles. ``a_loss_open``
states that a loss is offered only for an open head gap.

The proof ends at the loss declaration. The GAP record that follows waits
for the drain of the buffered data ahead of it and is not part of the bound.

Limits
------

Every proof is bounded, so a failure deeper than the stated depth is not
found. The gap progress proof reaches its bound of 52 cycles only for gaps
that open within the first 7 cycles after reset. PDR (``abc pdr``) and
k-induction did not close it within 20 minutes. The ordering harness and the
gap buffer harness grow by minutes per step past the stated depths, which
are the deepest that finish within the 15-minute budget on 8 cores. At depth
14 the ordering harness has delivered at most two frames per line, so it
proves ordering across cut-through, arbitration and replay but not across
the drain of a fill or a declared loss. Those paths are covered only by the
bound checker in the Verilator tests.
