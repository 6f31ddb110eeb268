Register reference
==================

Firmware configures Jurmala-FH and reads its counters through an APB4 slave
on ``clk``. Every register is 32 bits wide and sits at a word address in a
14-bit byte address space. The C register header gives every address,
stride, field shift and mask, and reset value below, and a test checks it
against the RTL's address package for every build.

Access
------

An access completes without wait states. ``fh_apb_pready`` is high in every
access phase once the block is out of reset, and low while the synchronized
reset is asserted, so an access started in reset waits and completes in the
second cycle after reset ends. An access whose setup phase falls in the first
cycle after reset completes normally.

The register is decoded, and a read value sampled, in the setup phase. A
write takes effect at the end of its access phase, so the next access sees
it. The two low address bits are ignored, and ``apb_fh_pprot`` is ignored.

A write changes only the bytes whose ``apb_fh_pstrb`` bit is set. The other
bytes keep their value, and every refusal rule below is applied to the
merged word. A write with no strobe set is accepted and changes nothing,
except in the ``fh_apb_pslverr`` cases below, which apply whatever the
strobes. Bits that a register does not implement read as zero and ignore
writes.

``fh_apb_pslverr`` is raised in the access phase, and the access then has no
effect, in these cases:

* the address is not a register in the map below (a read then returns zero),
* a write to a read-only register,
* a write refused by a rule of the feed group or of ``FLOOR``.

``fh_apb_pslverr`` is low in every other cycle.

Address map
-----------

=====================================  ========================================
address                                content
=====================================  ========================================
0x000 to 0x03C                         global registers
0x400 + n * 0x40, n below ``NRX``      registers of line n
0x1000 + n * 0x80, n below ``NFEEDS``  registers of feed n
=====================================  ========================================

Line ``NLINES`` is the recovery line. Every other address is unmapped,
including the line slots from ``NRX`` up to 0xFC0, the feed slots from
``NFEEDS`` up to 0x3F80, and the unused words within a line or feed slot.

Global registers
----------------

=======  ===================  ======  ===========  ==============================
offset   name                 access  reset        content
=======  ===================  ======  ===========  ==============================
0x000    ``ID``               RO      0x4A464831   block identification
0x004    ``BUILD``            RO      see below    build sizes
0x008    ``LOCAL_MAC_LO``     RW      0            bits 31:0 of the local MAC
0x00C    ``LOCAL_MAC_HI``     RW      0            [15:0] bits 47:32 of the local MAC
0x010    ``LOCAL_IP``         RW      0            local IPv4 address
0x014    ``SERVER_MAC_LO``    RW      0            bits 31:0 of the server MAC
0x018    ``SERVER_MAC_HI``    RW      0            [15:0] bits 47:32 of the server MAC
0x01C    ``SERVER_IP``        RW      0            retransmit server IPv4 address
0x020    ``SERVER_PORT``      RW      0            [15:0] server UDP port
0x024    ``RECOV_PORT_BASE``  RW      0            [15:0] UDP port of feed 0
0x028    ``REQ_VLAN``         RW      0            request VLAN tag
0x02C    ``RECOV_TIMEOUT``    RW      20000        [31:0] recovery timeout in ns
0x030    ``REQ_RATE``         RW      0            [15:0] cycles per request token
0x034    ``REQ_BURST``        RW      4            [7:0] token bucket depth
0x038    ``FLOOR``            RW      see below    pages reserved per feed
0x03C    ``BUF_STATUS``       RO      (live)       gap-buffer occupancy
=======  ===================  ======  ===========  ==============================

A MAC address is the 48-bit value whose bits 47:40 are the first octet on the
wire, and an IPv4 address is the 32-bit value whose bits 31:24 are the first
octet. Port ``RECOV_PORT_BASE + f`` of ``LOCAL_IP`` receives the responses for
feed f and is the source port of its requests. A ``REQ_RATE`` of zero means
no rate limit.

==============  ==========  ===================================================
register        bits        content
==============  ==========  ===================================================
``BUILD``       7:0         ``NLINES``, live lines
``BUILD``       15:8        ``NFEEDS``, feeds
``BUILD``       31:16       ``NPAGES``, pages of the gap buffer
``REQ_VLAN``    15:0        TCI of the request tag
``REQ_VLAN``    16          ENABLE, requests carry an 802.1Q tag
``FLOOR``       PAGE_W:0    pages reserved for every enabled or busy feed
``BUF_STATUS``  15:0        FREE, pages on the free list
``BUF_STATUS``  31:16       POOL, free pages not backing a floor
==============  ==========  ===================================================

``PAGE_W`` is 12 in the large build, 10 in the small build and 3 in the
proof build.

=========  ===========  ===========  ===========
register   large        small        proof
=========  ===========  ===========  ===========
BUILD      0x10002010   0x04000804   0x00080202
FLOOR      16           16           2
=========  ===========  ===========  ===========

The ``FLOOR`` reset lets every feed be enabled at once while half or more of
the buffer remains shared.

Line registers
--------------

==========  ======================  ======  ======  ===============================
offset      name                    access  reset   content
==========  ======================  ======  ======  ===============================
0x00        ``LINE_CTRL``           RW      1       [0] ENABLE, the line takes part
0x08, 0x0C  ``LINE_FRAMES``         RO      0       frames accepted by the parser
0x10, 0x14  ``LINE_DUPLICATES``     RO      0       frames dropped as duplicate or stale
0x18, 0x1C  ``LINE_TRIMMED``        RO      0       messages trimmed from straddling frames
0x20, 0x24  ``LINE_FCS_ABORTS``     RO      0       frames that ended with an FCS error
0x28, 0x2C  ``LINE_MALFORMED``      RO      0       frames dropped or ended for a format error
0x30, 0x34  ``LINE_OVERFLOWS``      RO      0       frames dropped for lack of buffer space
==========  ======================  ======  ======  ===============================

Feed registers
--------------

==========  ======================  ======  ======  ===============================
offset      name                    access  reset   content
==========  ======================  ======  ======  ===============================
0x00        ``FEED_GROUP``          RW      0       IPv4 multicast group
0x04        ``FEED_PORT``           RW      0       [15:0] UDP destination port
0x08        ``FEED_CTRL``           RW      0       control, below
0x0C        ``FEED_STATUS``         RO      (live)  status, below
0x10, 0x14  ``FEED_SESSION``        RO      (live)  current session
0x18, 0x1C  ``FEED_EXPECTED``       RO      (live)  expected sequence N
0x20, 0x24  ``FEED_GAPS``           RO      0       gaps opened
0x28, 0x2C  ``FEED_REQUESTS``       RO      0       retransmission requests sent
0x30, 0x34  ``FEED_RECOVERED``      RO      0       gaps closed by fills
0x38, 0x3C  ``FEED_LOST``           RO      0       gaps declared lost
==========  ======================  ======  ======  ===============================

In the proof build the session and the expected sequence are 8 bits wide and
their upper bits read as zero.

=======  ==========  ===============================================================
bits     field       content
=======  ==========  ===============================================================
0        ENABLE      the feed takes frames
3:1      PAIR        line pair whose output carries the feed, below ``NPAIRS``
7:4      RETRIES     requests after the first before the gap is declared lost
17:8     QUOTA_KIB   buffer quota in KiB, counted as 4 pages per KiB
31:18    HOLD_NS     wait in ns before the first request of a gap
=======  ==========  ===============================================================

The example ``pair=2 quota_kib=64 hold_ns=2000 retries=3 enable=1`` is the
word 0x1F404035.

=======  ==========  ===============================================================
bit      field       content
=======  ==========  ===============================================================
0        ENABLED     ``FEED_CTRL.ENABLE``
1        BUSY        the feed still holds state, below
2        GAP         a head gap is open
3        HEAD_LOCK   a fill of the feed, an in-order frame, the first frame after
                     enable or a frame of a newer session is arriving
4        TAIL_LOCK   a frame or heartbeat that moved N, an in-order frame, the first
                     frame after enable or a frame of a newer session is arriving
5        EPOCH       toggles at every session change
6        STARTED     the first frame since the enable has ended good
=======  ==========  ===============================================================

Two-word registers and counters
-------------------------------

A two-word register has its low word at the lower address (LO) and its high
word 4 bytes above (HI). A read of LO returns bits 31:0 and copies the upper
word of the same sample into a single latch shared by every two-word
register. A read of any HI address returns that latch. Software reads LO and
then HI of the same register with no other LO read between them, and gets
one coherent 64-bit or 48-bit value. A HI read with no LO read before it
returns the latch as left by the last LO read.

Counters are 48 bits wide and wrap to zero. Every event is counted, also
when several units report events in the same cycle, and ``LINE_TRIMMED``
adds the number of messages trimmed by a frame in one step. A read includes
an event when its setup phase begins two or more cycles after the cycle in
which the unit reported the event. Counters are cleared by reset only, and
enabling a feed does not clear its counters.

Feed enable and refusal rules
-----------------------------

A feed is busy while ``FEED_STATUS.BUSY`` is set. It is set while the feed
holds a lock, has frames or markers in the buffer or on their way to it, has
a frame still to be decided with the enable it had before a disable, has a
loss or disable drain pending, or has a record on its way to its pair's
output or waiting there for ``app_fh_tready``. It also stays set while the
units pick up a cleared enable. When the feed has nothing to deliver, holds
no lock, no frame of any feed is waiting for its decision, and its pair's
drain has no other work, an access whose setup phase falls 17 or more cycles
after the access phase of the write that cleared enable sees the feed idle.
When a frame or heartbeat holding a lock of the feed is arriving at the
write and the feed has nothing to deliver after its END, the same holds for
an access that also falls 20 or more cycles after that frame's ``tlast``. A
frame that was going to the buffer returns its pages first, so for it the
figure is 28 cycles while no other feed has frames going to the buffer or
leaving it. A frame waits for its decision while it is deferred until
another frame's END, and so do the frames queued behind it in its line
buffer. When such frames were waiting at the write, the same holds for an
access that also falls 200 or more cycles after the ``tlast`` of the frame
whose END they wait for. A busy feed keeps its floor reserved. Configuration
writes are refused while a feed is enabled or busy.

====================================  ========================  ==========================
write                                 feed state                outcome
====================================  ========================  ==========================
``FEED_GROUP`` or ``FEED_PORT``       disabled, not busy        accepted
``FEED_GROUP`` or ``FEED_PORT``       enabled or busy           refused
``FEED_CTRL`` with ENABLE 0           disabled, not busy        accepted
``FEED_CTRL`` with ENABLE 1           disabled, not busy        accepted if the floor fits
``FEED_CTRL`` clearing ENABLE only    enabled or busy           accepted
any other ``FEED_CTRL``               enabled or busy           refused
``FEED_CTRL`` with PAIR out of range  any                       refused
``FLOOR``                             any feed enabled or busy  refused
``FLOOR``                             every feed idle           accepted
====================================  ========================  ==========================

A write clears ENABLE only when it leaves every other field of ``FEED_CTRL``
unchanged. PAIR is out of range at ``NPAIRS`` or above. A feed is idle when it
is disabled and not busy.

The floor fits when ``BUF_STATUS.POOL`` is at least ``FLOOR``. Because
``BUF_STATUS`` shows an accepted enable only a few cycles later, the floor is
counted once more for every enable accepted in the 4 cycles before the
setup phase. Two enables written back to back therefore need a pool of at
least twice the floor for the second, and three need three floors for the
third. An exact fit may be refused for an enable whose setup phase falls
within 4 cycles after the access phase of an accepted one.

An accepted enable clears all of the feed's state in every unit, and the
feed starts at its next frame. Clearing ENABLE stops new decisions for the
feed, declares its open gaps lost and drains its buffered data, and the feed
stays busy until the last beat of its last record has transferred on the
output, as the interface specification states under Enable and disable.
