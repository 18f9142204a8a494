Mallow-TM interface specification
=================================

Mallow-TM is a shared-buffer traffic manager for 1 Gb/s Ethernet. Frames arrive on NUM_PORTS
AXI4-Stream slave ports, wait as 64-byte cells in one buffer of NUM_CELLS cells, sit as frame copies
in one of NUM_PORTS x NUM_CLASSES queues, and leave on NUM_PORTS AXI4-Stream master ports. APB
configures the block and reads its status and statistics. Everything runs on one clock, ``clk``,
of 64 MHz.

This document says what is seen at the ports and registers. It is written so that a reference
model and tests can be built from it alone.

Builds
------

============ ========= =========== =========== =========================================
build        NUM_PORTS NUM_CLASSES NUM_CELLS   victim selection
============ ========= =========== =========== =========================================
V16          16        8           4,096       quasi-longest queue (Max and scan)
V8           8         8           4,096       exact, pipelined maximum tree
small        4         2           32          quasi-longest queue, for proofs and quick tests
============ ========= =========== =========== =========================================

``mlw_tm_v16`` and ``mlw_tm_v8`` are the shipped tops. The small build is ``mlw_tm`` with its
parameters set. NUM_QUEUES is NUM_PORTS x NUM_CLASSES. Queue ``q`` belongs to egress port
``q / NUM_CLASSES`` and class ``q % NUM_CLASSES``. Class NUM_CLASSES-1 (class 7 at full size) is the
protected class. NUM_ENTRIES, the number of frame copies that can be queued at once, equals
NUM_CELLS.

Ports
-----

CB is ``$clog2(NUM_CLASSES)``, and one bit where NUM_CLASSES is 2. Arrays are packed with port 0 in
the low bits.

====================== ====== ============================= ==========================================
port                   dir    width                         meaning
====================== ====== ============================= ==========================================
clk                    in     1                             core clock, 64 MHz
rst_n                  in     1                             asynchronous reset, active low
s_axis_tvalid          in     NUM_PORTS                     ingress beat valid
s_axis_tready          out    NUM_PORTS                     ingress beat accepted
s_axis_tdata           in     NUM_PORTS x 64                ingress data, byte 0 in bits 7:0
s_axis_tkeep           in     NUM_PORTS x 8                 ingress byte enables
s_axis_tlast           in     NUM_PORTS                     last beat of a frame
s_axis_tuser           in     NUM_PORTS x (CB + NUM_PORTS)  ``{class, destination bitmap}``
m_axis_tvalid          out    NUM_PORTS                     egress beat valid
m_axis_tready          in     NUM_PORTS                     egress beat accepted
m_axis_tdata           out    NUM_PORTS x 64                egress data, byte 0 in bits 7:0
m_axis_tkeep           out    NUM_PORTS x 8                 egress byte enables
m_axis_tlast           out    NUM_PORTS                     last beat of a frame
egress_pause           in     NUM_PORTS                     stop starting new frames on the port
psel                   in     1                             APB select
penable                in     1                             APB enable
pwrite                 in     1                             APB write
paddr                  in     16                            APB byte address
pwdata                 in     32                            APB write data
prdata                 out    32                            APB read data
pready                 out    1                             APB ready
pslverr                out    1                             APB error
====================== ====== ============================= ==========================================

Ingress streams
---------------

A beat moves when tvalid and tready are both high at a rising edge of ``clk``. A frame is the beats
from the first beat after reset or after a tlast beat, up to and including the next tlast beat.
Bytes are packed from byte 0 (bits 7:0) upward. Every beat of a frame except the last must have
tkeep all ones. The last beat has tkeep of the form ``2^n - 1`` with n from 1 to 8.

tuser is sampled on the first beat of a frame only. Its low NUM_PORTS bits are the destination
bitmap (bit p sends a copy to egress port p) and the CB bits above are the traffic class. Bits of
the bitmap at or above NUM_PORTS do not exist. On later beats tuser may carry any value, held steady
while the beat waits.

tready is low while the block is in reset. Otherwise it is low only while both of the port's staging
cells are full, and a source that keeps tvalid high sees tready rise again within a bounded time.
The source is expected to be a MAC paced at 1 Gb/s, which presents on average one beat every 4.1
cycles. The block accepts one beat per cycle per port for bursts.

A frame is accepted or discarded as a whole. Nothing of a discarded frame reaches any egress port.

Ingress errors
~~~~~~~~~~~~~~

Each of these drops the whole frame, is counted once in the port's error counter of that kind, and
makes the port discard beats up to and including tlast. A frame with several faults is counted under
the first found, in the order of this table on the beat where it shows.

=================== ===========================================================================
kind                condition
=================== ===========================================================================
destination         the destination bitmap of the first beat is zero
length              the frame has more than 2,048 bytes, counted as the tkeep bits set
keep                a tkeep of zero, a tkeep not of the form ``2^n - 1``, or a tkeep not all ones
                    on a beat without tlast
=================== ===========================================================================

An errored frame is not counted in the port's received-frame counter. Its copies are not counted
as drops, except copies that admission had already refused at the first cell or dropped at a later
cell before the error showed. Those are counted in DROP_COUNT when they are refused or dropped, and
the error is counted as well.

Egress streams
--------------

A port sends one frame at a time. Its first beat appears once the port holds two cells of the frame
(or the whole frame, when it has one cell). A frame is never cut, and beats of two frames are never
mixed. tkeep is all ones on every beat but the last, whose tkeep has the form ``2^n - 1``. tdata
bytes outside tkeep are undefined.

The egress port is meant to feed a MAC that drains at 1 Gb/s from a transmit FIFO of at least eight
beats, the beat being sent included, and sends at least 20 bytes of preamble and inter-frame gap
between frames. With such a sink, which takes no more than eight beats ahead of its drain, tvalid
stays high from the first beat to tlast on every cycle in which tready is high, so the MAC never
runs empty inside a frame. One case is excepted at 16 ports. When the buffer holds every free cell
it can write in one bank, which happens only when it is nearly full, tvalid can be low for up to 13
cycles inside a frame. The MAC's eight beats last 33 cycles, so it still does not run empty. A sink
with a deeper FIFO may take beats faster than that and can then see tvalid low inside a frame. Every
beat is still delivered before a MAC that drains at 1 Gb/s behind the beats and gaps it has already
taken could need it, so such a sink does not run empty inside a frame either. Line rate on a port
holds with the eight-beat FIFO.

When the next frame is already queued and ``egress_pause[p]`` is low, the next frame's first beat
has tvalid high at most 43 cycles after the tlast beat of the previous frame is accepted. This is
the time that eight full beats and 20 bytes of preamble and gap take at 1 Gb/s (672 ns). A full
eight-beat sink whose last beat was full covers that gap, so line rate holds. When the last beat
carries b bytes the sink holds 76 + b bytes of work, 39 to 43 cycles, and a gap near 43 cycles can
leave the MAC idle for up to four cycles between frames. A port that turns over alone takes about 9
cycles. A port needs one dequeue and two cell reads before its first beat, and the block makes one
dequeue and one cell read per cycle, so when k ports turn over in the same cycle the last of them
waits about 2k + 5 cycles (37 cycles for 16 ports). The gap stays within 24 cycles only while about
nine ports or fewer turn over together.

A pushout can take the frame that a waiting port has just chosen, in the cycle in which the port
chose it. The port's dequeue is then cancelled and the port chooses again from its queues as they
are. For such a port the 43 cycles count from the third cycle after that pushout, or from the tlast
when that is later. Every such pushout starts the count again, so a port whose chosen frames keep
being pushed out can wait longer than 43 cycles after its tlast, about three cycles more for each
cancelled dequeue. A pushout from one of the port's queues that takes another frame cancels
nothing, and a test that does not know which frame the port chose may count from three cycles
after the last pushout from any of the port's queues during the gap.

A port's wait is counted from the cycle after its tlast beat is accepted, or, on an idle port, from
the first cycle in which a frame is queued for it and ``egress_pause[p]`` is low. A cancelled
dequeue does not restart the wait. The first two cells of a frame (its starts) and its later cells
(its refills) are read in this order:

* refills that would otherwise run late and the starts of ports that have waited 12 cycles or
  more, oldest first. A read takes its place when it joins this group. Once the first start of a
  frame is read, the second start takes a new place behind every read already waiting, so while a
  read waits here every other port is served at most once ahead of it, apart from the cycles in
  which the buffer's writer keeps the reader off that read's bank;
* the starts of a protected-class frame;
* the starts of any other frame;
* every other refill.

The last three groups are served in turn. In the dequeue order a protected-class frame always goes
ahead of the other ports' frames. A protected-class frame can therefore wait for refills that would
run late, for ports that have waited 12 cycles or more, and for other protected-class frames.

``egress_pause[p]`` stops port p from choosing a new frame. It never cuts a frame in progress. A
frame that the port had already chosen when pause rose is sent in full.

Scheduling
~~~~~~~~~~

Each port chooses its next frame when the last beat of its current frame is accepted, or at once
when it is idle. The protected class has strict priority over the other classes. The other classes
share the port by deficit round robin. Turns pass to the backlogged classes in ascending cyclic
order, starting after the class served last, or after class 0 from reset. Each class has a quantum
in bytes of at least 2,048 (the QUANTUM registers). A class's deficit grows by its quantum when its
turn comes, a frame is sent while its byte count is within the deficit, and the deficit is reset to
zero when the class's queue is empty. Frames of one queue always leave in the order they were
enqueued.

The protected-class latency bound is the customer's: class 7 sees an enqueue-to-first-byte latency
of at most 64 cycles plus one maximum frame already in transmission. At the ports this reads as
follows. Let a protected-class frame's last ingress beat be accepted in cycle T, with no earlier
protected-class frame waiting for the same egress port. While the buffer takes cells, the frame is
appended to its queue at most A = 3 x NUM_PORTS + 5 cycles after T. Its last cell can wait one round
of the write slot behind an earlier cell of its own frame and one round itself, and then a cycle
in the slot's look-ahead stage. The protected-class frames of other ports can be appended ahead of
it, one per cycle, and four cycles of pipeline follow. The frame that the port last chose before
the append is the one frame already in transmission.

Let E be the tlast of the last frame other than the protected one that the port chose in cycle
T + A or earlier, or T when there is none. The protected frame's first beat has tvalid high within
64 cycles after E, counting only cycles in which the port has ``egress_pause`` low and
``m_axis_tready`` high.

Admission
---------

Every cell passes one write slot, one cell per cycle. The slot serves the ports with a ready cell in
round robin. A cell is ready when eight beats or tlast have been taken. A decision is made for every
cell, in the cycle in which the cell is written or dropped. That cycle is at the earliest the third
after the cycle in which the cell's last beat is taken, because a granted cell waits one cycle in a
look-ahead stage. A port has at most one cell in the slot and its look-ahead stage together, so one
port alone fills the slot at most every third cycle. The cell pool, the queue counts and the
replicator FIFOs are taken as they are in the decision cycle, with the events of earlier cycles
applied. Held entries and RESERVE writes are seen later, as stated under The first cell and RESERVE
writes. The first cell of a frame decides which copies are accepted, and any cell may drop the whole
frame. A frame dropped after some of its cells were written gives those cells back at once, and the
port discards the rest of the frame.

Terms
~~~~~

All amounts are in cells, except those for entries.

=============== ================================================================================
term            meaning
=============== ================================================================================
free            cells that hold no frame data in use (FREE_CELLS)
len[q]          cells of the frame copies in queue q. A multicast frame counts in each queue.
frames[q]       frame copies in queue q
pending[q]      cells already written of frames still arriving or waiting for replication that
                carry an accepted copy for q
used[q]         cells charged to q's reserve. A cell is charged to at most one queue, from its
                write until it is free again.
held            the sum over q of ``max(0, reserve[q] - used[q])`` (HELD_CELLS)
shared free     ``free - held``, taken as zero when negative
key[q]          ``len[q] - reserve[q]`` when q is not a protected-class queue, holds a frame, and
                ``len[q] - head cells[q] >= reserve[q]``; otherwise 0
Max             the queue that victim selection names (MAX_QUEUE)
H               the cell headroom: 32 cells, or NUM_CELLS / 4 where that is smaller (8 in the
                small build)
H_e             the entry headroom: 2 x NUM_PORTS entries. For 43 cycles after a first cell
                had a copy refused for lack of a free or shared entry, H_e is 45 - NUM_PORTS
                where that is larger. A copy over its class limit is refused for the limit and
                does not raise H_e. Either value is taken as NUM_CELLS / 4 where that is
                smaller (V16 32, V8 16 or 37, small build 8)
=============== ================================================================================

Entries are a second pool. Free entries are those in no queue and promised to no accepted copy.
Held entries are the sum over q of ``max(0, reserve[q] - frames[q] - pending frames[q])``, where
pending frames[q] counts accepted copies for q not yet appended. Shared entries are free entries
minus held entries.

The first cell
~~~~~~~~~~~~~~

At the first cell of a frame of class c, each destination q is refused when any of these holds:

* ``len[q] + pending[q] >= CLASS_LIMIT[c]``;
* no entry is available for it. Copies are ranked by destination port, lowest first, and each
  accepted copy uses one entry. A copy is refused when the entries used by lower-ranked copies of
  the same frame leave no free entry for it, or when it is outside its entry reserve
  (``frames[q] + pending frames[q] >= reserve[q]``) and they leave no shared entry for it;
* the frame's replicator FIFO is full. Protected-class frames and the other classes have a FIFO of
  16 frames each.

The free-entry check counts every copy accepted up to the slot just before the decision. The
shared-entry check takes held entries as they were two cycles before the decision cycle, adds back
the copies dropped in the two slots before it, and adds four entries for the removals of those two
cycles. It therefore sees shared entries up to 2 x NUM_PORTS + 4 below their value in the decision
cycle, and never above it, apart from the RESERVE writes described below.

The accepted destinations form the copy mask. A frame with an empty copy mask is dropped. The frame
is within reserve when every accepted copy q has ``used[q] < reserve[q]``. Its cells are then
charged to the lowest-numbered accepted queue, called its charge queue.

Every cell
~~~~~~~~~~

A cell of a frame within reserve is charged and written while ``used`` of the charge queue is below
its reserve and free is above zero. In tail-drop mode a frame that is not exempt is charged only
while the charge queue's room (defined below) is above zero as well, so it never takes reserve that
an exempt frame in flight is owed. Any other cell is written when shared free is above zero and, for
the first cell, one of these holds:

* with pushout enabled (pushout mode), shared free is above H or ``key[Max] > 0``;
* with pushout disabled (tail-drop mode), shared free covers one maximum frame (32 cells) for the
  new frame and the rest of a maximum frame for each frame in flight that is not exempt. While an
  exempt frame that is not a tail-drop frame (defined below) is in flight, it must also cover the
  rest of a maximum frame for every exempt frame in flight.

In tail-drop mode every first cell is checked, whether the frame is within reserve or not. A frame
within reserve is exempt from the shared-free check when its charge queue's room is at least 32
cells and free is at least 32 cells plus the rest of a maximum frame for every frame in flight plus
the shortfall (see RESERVE writes). Room is ``reserve - used`` less the rest of a maximum frame for
each exempt frame in flight that is charged to the same queue. Exemption is decided at the first
cell, in either mode. The rest of a maximum frame is 32 less the cells the frame has written, plus,
for a frame that is not exempt, the cells it has charged to a reserve.

A tail-drop frame is a frame whose first cell was decided in tail-drop mode and for which pushout
has not been enabled in any cycle since. When a cell after the first of an exempt tail-drop frame is
not charged, it is written while free is above zero. The exemption needed free to cover the whole
rest of the frame, and later first cells keep that rest covered, because their checks count it in
held or in the shortfall (see RESERVE writes). So no tail-drop frame is cut, and this holds across
RESERVE writes as described below. In the small build a maximum frame is the whole buffer, so in
tail-drop mode a frame is admitted there only while no other frame is in flight.

Otherwise the frame is dropped whole. The pushout enable is read on every cell, so clearing it
takes effect at once. A cell that is to be written may wait a few cycles for a cell id in a bank
that the reader is not using. The port's staging cells and tready absorb the wait.

RESERVE writes
~~~~~~~~~~~~~~

A RESERVE write changes the register at the edge that completes the APB transfer. From the next
cycle on, held, shared free, the charging of cells and the exemption of new frames use the new
value. HELD_CELLS, HELD_ENTRIES and the entry checks of first cells use it from the third cycle
after the write. In pushout mode nothing else applies, and a frame in flight can be cut by the
shortage of shared free that a raise causes, as by any other shortage.

In tail-drop mode a write does not change what the tail-drop frames in flight can use. The frames in
flight at a write are those whose first cell was written in or before the cycle of the write and
whose frame had not ended by the end of that cycle. A frame ends when its last cell is written or
when it is dropped. A write in tail-drop mode to queue q sets two amounts of q:

* the raise of q. The write changes it by the change of ``max(reserve[q] - used[q], owed[q], 0)``
  from the old reserve to the new one, with owed and used as they are after the cycle of the write.
  That is the change of held plus the change of the shortfall of q (below), so the cells that a
  write moves from held into the shortfall stay in the raise, because the exempt frames still write
  them from free. The new raise is seen from the cycle after the write. The raise of q never falls
  below zero, and once it reaches 8,191 cells it stays there. The raise is the sum of the raises of
  all queues. A cell after the first that is not charged is written while free is above held less
  the raise, in place of shared free above zero, unless it is a cell of an exempt tail-drop frame,
  which is written from free (see Every cell). The cells that a raise moves into held therefore stay
  available to the frames in flight. First cells never see the raise.
* the shortfall of q, ``max(0, owed[q] - max(0, reserve[q] - used[q]))``, with the new reserve and
  with owed and used as they are after the cycle of the write. Here owed[q] is the rest of a maximum
  frame of every exempt frame in flight charged to q. The exempt tail-drop frames charged to q
  write the cells of the shortfall of q uncharged (see Every cell).

A later write to q in tail-drop mode replaces the shortfall of q, and a write to q in pushout mode
sets it to zero. After every other cycle in which used[q] or owed[q] changes, the same expression is
taken with reserve, owed and used as they are after that cycle, and the shortfall of q becomes that
value where it is smaller. The shortfall of q therefore falls as the owed cells are written and is
zero once q owes nothing, and it never rises between writes. A change in the cycle of a write to q
or in the cycle before it lowers nothing, because the write itself sets the shortfall of q.

The shortfall is the sum of the shortfalls of all queues. A first cell that takes the tail-drop check
needs shared free to cover the shortfall as well. It sees the value that a write sets from the cycle
after the write, and a lowered value from the third cycle after the cycle of the change.

The raise and every shortfall return to zero in the cycle after every frame in flight at any of
those writes has ended, and they are zero after reset. A write in pushout mode sets no raise and
does not extend the time they are kept.
A raise at a full buffer can also leave free below held. Exemption then still holds only while free
covers the frames in flight and the new frame, as stated under Every cell, so exempt frames on
different queues never compete for the same free cells.

For example, in V16 in tail-drop mode, free is 10 above held and port 3 has a frame in flight that
is not exempt and has 10 cells still to come. Raising RESERVE[5] from 0 to 20 while used[5] is 0
sets a raise of 20, and free falls to 10 below held. Port 3 still writes its 10 cells, because free
stays above held less the raise. Writing RESERVE[5] with 0 and then 20 again while that frame is
in flight leaves the raise at 20. Every first cell that takes the tail-drop check is refused, and
after port 3's frame has ended the raise is zero again.

Pushout
~~~~~~~

While pushout is enabled, key[Max] is above zero, and either shared free plus the cells promised by
pushouts in flight is at most H, or shared entries plus the entries promised by pushouts in flight
is at most H_e, the engine removes the head frame copy of Max, one removal per cycle. The entry
trigger sees shared entries as the shared-entry check of a first cell does (see The first cell), so
at rest it starts removals while shared entries are at most H_e + 4. The cells of every removed
copy's frame stay promised until that copy's release is counted, because any copy can be the last
one left, including a copy of a frame stored for several copies whose other copies have been sent.
Every removal is checked against the queue as it is at that cycle: the queue holds a frame, is not a
protected-class queue, is not being dequeued by its egress port in the same cycle, and keeps
``len - head cells >= reserve``. So the protected class is never a victim and no queue is pushed
below its reserve. A frame whose transmission has started has already left its queue, so pushout
takes the next frame.

The engine decides in cycle x whether a removal is requested in cycle x+1. It decides on shared free
of cycle x, which is FREE_CELLS as a read with its setup phase in cycle x returns it, less held of
cycle x (HELD_CELLS shows it in cycle x+2), together with the cells promised by the requests made up
to cycle x. A cell written in cycle x is counted in free from cycle x+1, and so is a chain freed in
cycle x. The cells of a multicast frame count only once the last copy's release has freed them.
Four more rules apply to the promised cells and to the requests:

* A request taken in cycle t promises the head cells of the queue, for a unicast and a multicast
  head alike, and 32 cells when the queue shows no head. The answer in cycle t+1 replaces this from
  cycle t+2 with the cells of the removed copy, or withdraws it.
* The cells of a removed copy stay promised up to and including the cycle in which the queue
  manager counts its release, unless a later removal has taken the promise over. Releases of
  removed copies are counted in the order of the removals, each no earlier than cycle t+3. When the
  copy is the last one of its frame, the frame's chain is freed in that cycle. Otherwise the
  promise is withdrawn there.
* While an earlier done removal of the same frame is uncounted in cycle t, a request on a
  multicast copy promises nothing in cycle t and, if it is done, takes the earlier promise over
  from cycle t+2, so the earlier one holds no cells from then on, its count cycle included. The
  earlier removal may be the one answered in cycle t. A removal counted in cycle t itself does not
  match, so the request promises the cells at once and they are counted twice in the decision of
  cycle t. So are they in cycle t when the request of cycle t-1 on another copy of the frame is
  answered as cancelled in cycle t. Otherwise the cells of a frame are never promised twice.
* No removal is requested while 15 or 16 removed copies wait for their releases to be counted. The
  queue manager takes no removal while its FIFO of pushout releases is full or the cell buffer has
  paused the chains, and it answers a request presented then as cancelled.

V16 keeps Max as the quasi-longest queue. Each append to q and each removal from q compares key[q]
with key[Max]. A removal from Max itself compares against a runner-up kept by a scan, which visits
one queue per cycle. Max is a queue of the largest key within NUM_QUEUES cycles of the last change
to any length, head or reserve. The engine decides each pushout from the Max and key of the
previous cycle and the pushout enable of the current cycle. A queue that holds a copy always shows
its head, including in the cycle after a removal, so its key is exact in every cycle. V8 takes Max
from a two-stage pipelined maximum over all 64 keys, which lags the keys by two cycles.

Multicast
~~~~~~~~~

A frame with several accepted copies is stored once. One copy is appended per cycle, the protected
class first, and a protected-class frame may be appended between two copies of another frame. The
frame's cells stay in the buffer until every copy has been sent or pushed out.

Frame order
~~~~~~~~~~~

Copies are appended to a queue in the order their frames' last cells were written. Two frames
arriving on one ingress port for the same queue keep their order. Frames arriving on different
ports meet in an order that depends on cell timing, and a test must not assume one.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - Dequeue and pushout of one queue in one cycle
     - The dequeue is done. The pushout is cancelled and the engine may try again.
   * - Pushout of the frame that an egress port chooses in the same cycle
     - The port's dequeue is cancelled and the port chooses again (see Egress streams).
   * - Append to a queue whose last copy leaves in the same cycle
     - The queue holds exactly the appended copy.
   * - Cell write and cell read in one bank
     - Never happens. The write uses another bank.
   * - Two releases of one frame in one cycle
     - Both count. The cells are freed once, after the last copy.
   * - A statistics event and a write of its counter in one cycle
     - The counter reads as the events of that cycle only.
   * - RESERVE write while len or used changes
     - Both take effect. The decisions on cells use the new reserve from the next cycle, and HELD_CELLS, HELD_ENTRIES and the entry checks from the third cycle after the write. In tail-drop mode the frames in flight keep what they were admitted with (see RESERVE writes).
   * - CONTROL write clearing the pushout enable
     - No pushout is issued from the next cycle on, and cells still deciding see the new value.
   * - Several ports with a ready cell
     - Round robin, one past the last winner. The order is free.
   * - Several egress ports asking for a dequeue
     - Round robin, protected-class requests first. The order is free.
   * - Several egress ports asking for a cell read
     - Refills of a started frame that has fallen close to its line-rate pace and the first two cells of a frame whose port has waited 12 cycles or more since its tlast, oldest first. Then round robin among the first two cells of protected-class frames, then those of any other frame, then the rest. The order is free.

APB
---

The APB slave follows AMBA APB with 16-bit byte addresses and 32-bit data. ``paddr[1:0]`` is
ignored. PREADY is low in the setup phase and rises in the second cycle of the access phase, so
every transfer has one wait state, and it is low while the block is in reset. PSLVERR is valid with
PREADY. It is high for an address that is not mapped and for a write to a read-only register. An
erroring write changes nothing, and an erroring read returns zero.

A read returns the register as it was in the setup cycle of the transfer: a status register shows
its value in that cycle, and a counter shows the events of the cycles before it. A write takes
effect at the edge that completes the transfer. A transfer may start in the cycle after the
previous one completed, with PSEL held high.

Register map
~~~~~~~~~~~~

Unused bits read as zero and ignore writes. Registers indexed by class exist for
``c < NUM_CLASSES``, by queue for ``q < NUM_QUEUES`` and by port for ``p < NUM_PORTS``. Any other
address is unmapped.

================== ============== ====== =============================================== ==============
name               address        access fields                                          reset
================== ============== ====== =============================================== ==============
ID                 0x0000         RO     32'h4D4C_5701                                   32'h4D4C_5701
BUILD              0x0004         RO     [7:0] NUM_PORTS, [15:8] NUM_CLASSES,            build
                                         [28:16] NUM_CELLS, [31] exact victim
CONTROL            0x0008         RW     [0] pushout enable                              1
FREE_CELLS         0x0010         RO     [12:0] free                                     NUM_CELLS
FREE_ENTRIES       0x0014         RO     [12:0] free entries                             NUM_CELLS
HELD_CELLS         0x0018         RO     [12:0] held                                     see RESERVE
HELD_ENTRIES       0x001C         RO     [12:0] held entries                             see RESERVE
MAX_QUEUE          0x0020         RO     [6:0] Max, [28:16] key[Max]                     0
CLASS_LIMIT[c]     0x0040 + 4c    RW     [12:0] queue limit in cells                     NUM_CELLS
QUANTUM[c]         0x0080 + 4c    RW     [15:0] DRR quantum in bytes                     2,048
RESERVE[q]         0x0400 + 4q    RW     [12:0] reserve in cells                         see below
DROP_COUNT[q]      0x0800 + 4q    RWC    [31:0] copies refused or dropped by admission   0
PUSHOUT_COUNT[q]   0x0C00 + 4q    RWC    [31:0] copies pushed out                        0
WATERMARK[q]       0x1000 + 4q    RWC    [12:0] highest len[q] since cleared             0
RX_FRAMES[p]       0x2000 + 32p   RWC    [31:0] frames received without error            0
TX_FRAMES[p]       0x2004 + 32p   RWC    [31:0] frames sent                              0
ERROR_DEST[p]      0x2008 + 32p   RWC    [31:0] destination errors                       0
ERROR_LENGTH[p]    0x200C + 32p   RWC    [31:0] length errors                            0
ERROR_KEEP[p]      0x2010 + 32p   RWC    [31:0] keep errors                              0
================== ============== ====== =============================================== ==============

RESERVE resets to NUM_CELLS / (8 x NUM_PORTS) for protected-class queues (32 cells in V16, 64 in
V8) and to 0 for the others, so the block works with no APB access. A QUANTUM write below 2,048
stores 2,048. The Max field of MAX_QUEUE can name any queue while key[Max] is 0. HELD_CELLS and
HELD_ENTRIES read 8,191 while the amount they show is larger.

RWC registers are statistics. They count up and stop at their largest value. A write of any value
clears a counter to zero, and an event in the cycle of the clear is counted after it. A write to a
WATERMARK sets it to the queue's current len. Events that meet in one cycle are all counted, so a
broadcast frame refused by every destination adds one to each of NUM_PORTS drop counters at once.

* RX_FRAMES counts frames whose tlast was taken without an ingress error, whether admitted or not.
* TX_FRAMES counts frames whose tlast beat left the port.
* DROP_COUNT[q] counts each copy for q that was refused at the first cell or dropped with its frame
  at a later cell.
* PUSHOUT_COUNT[q] counts each copy pushed out of q.

The C header ``include/mlw_tm_regs.h`` carries these offsets, fields and reset values.

Reset
-----

``rst_n`` resets the whole block at once. It is taken asynchronously and released through a
two-flop synchronizer. The block counts as in reset until the third rising edge of ``clk`` after
``rst_n`` rises, and s_axis_tready, m_axis_tvalid and PREADY are low until then. Reset drops every
frame in flight and every queued frame, clears the statistics and returns every register to its
reset value. The first cycle after reset, the one that follows that third edge, behaves as on a new
block: s_axis_tready is high on every port, a beat offered then is taken as the first beat of a
frame, and an APB transfer whose setup phase is in that cycle is served.

The block keeps no memory of a frame cut by reset. The MAC client logic on both sides must be reset
with the block. A source must restart at the first beat of a frame, and an egress MAC must abort a
frame whose tlast it had not seen. A source that resumes in the middle of a frame would have that
fragment taken as a new frame.

Scheduled-traffic egress
========================

``mlw_tas`` is a separate block that can be used on its own. It sits on the MAC client side of one
bridge egress port and implements IEEE 802.1Q scheduled traffic (enhancements for scheduled traffic
and frame preemption). It takes frames from NUM_CLASSES per-class queues and hands them to the two
MAC clients of an IEEE 802.3 MAC merge sublayer, the express MAC and the preemptable MAC. Every class
has a transmission gate that a cyclic gate control list opens and closes against the bridge time.
The MAC merge sublayer below the block fragments preemptable frames. The block itself never cuts a
frame. Frames carry no FCS on any of its ports. Everything runs on ``clk`` at 64 MHz.

================ =========== ========== ===================================
build            NUM_CLASSES LIST_DEPTH top
================ =========== ========== ===================================
shipped          8           64         ``mlw_tas`` (file list rtl/mlw_tas.f)
================ =========== ========== ===================================

NUM_CLASSES may be set from 2 to 8 and LIST_DEPTH to a power of two from 2 to 64.

Ports
-----

=========================== ====== ================ ============================================
port                        dir    width            meaning
=========================== ====== ================ ============================================
clk                         in     1                core clock, 64 MHz
rst_n                       in     1                asynchronous reset, active low
time_ns                     in     64               bridge time in nanoseconds
s_axis_tvalid               in     NUM_CLASSES      class queue beat valid
s_axis_tready               out    NUM_CLASSES      class queue beat accepted
s_axis_tdata                in     NUM_CLASSES x 64 data, byte 0 in bits 7:0
s_axis_tkeep                in     NUM_CLASSES x 8  byte enables
s_axis_tlast                in     NUM_CLASSES      last beat of a frame
s_axis_tuser                in     NUM_CLASSES x 12 frame length in bytes, first beat only
m_axis_express_tvalid       out    1                express MAC beat valid
m_axis_express_tready       in     1                express MAC beat accepted
m_axis_express_tdata        out    64               express MAC data
m_axis_express_tkeep        out    8                express MAC byte enables
m_axis_express_tlast        out    1                express MAC last beat
m_axis_preemptable_tvalid   out    1                preemptable MAC beat valid
m_axis_preemptable_tready   in     1                preemptable MAC beat accepted
m_axis_preemptable_tdata    out    64               preemptable MAC data
m_axis_preemptable_tkeep    out    8                preemptable MAC byte enables
m_axis_preemptable_tlast    out    1                preemptable MAC last beat
preempt_hold                out    1                hold request to the MAC merge sublayer
psel, penable, pwrite       in     1 each           APB control
paddr                       in     16               APB byte address
pwdata                      in     32               APB write data
prdata                      out    32               APB read data
pready                      out    1                APB ready
pslverr                     out    1                APB error
=========================== ====== ================ ============================================

The streams follow the beat and frame rules of Ingress streams. Class c's stream is index c of each
per-class port. Its tuser is sampled on the first beat of a frame and gives the frame length L in
bytes, from 1 to 2,048 for a correct frame. ``preempt_hold`` high asks the MAC merge sublayer to hold
the preemptable MAC (MM_CTL HOLD) and low releases it (RELEASE).

The block is a stream switch. While a class has a frame in progress on a MAC, the MAC's tvalid,
tdata, tkeep and tlast are the class's, and the class's tready is the MAC's tready, in the same
cycle. At every other time a class's tready is low and a MAC's tvalid is low.

Selection
---------

Each MAC sends one frame at a time. A MAC is free in a cycle when it has no frame in progress. A
frame is in progress from the cycle after its start up to and including the cycle in which its tlast
beat is taken, so a start decided in cycle n offers the first beat from cycle n+1 and the MAC is
free again in the cycle after the tlast beat.

In a cycle in which a MAC is free the block starts at most one frame on it. Class c belongs to the
preemptable MAC when bit c of FRAME_PREEMPTION is set and to the express MAC otherwise, as the
register reads in that cycle. Class c is eligible in cycle n when all of these hold:

* ``s_axis_tvalid[c]`` is high in cycle n and the class has no frame in progress;
* its gate is open;
* the guard band admits the frame (see Guard band);
* no list change is waiting for its change time to be computed (see List change);
* for a class of the preemptable MAC, ``preempt_hold`` is low in cycle n.

Among the eligible classes of the free MAC the highest-numbered class starts. With preemption
enable (CONTROL bit 1) set, the two MACs choose independently and can start frames in the same
cycle. With it clear they share one link, and a cycle in which the express MAC starts a frame starts
none on the preemptable MAC. A frame started on a MAC is sent whole there,
whatever later happens to the gates, the hold, FRAME_PREEMPTION or the list. FRAME_PREEMPTION and preemption enable act in the cycle in which they
are read.

Gate states, the guard band and the hold that decide a start in cycle n are those that the schedule
gives for the time_ns of cycle n-3, as described next. ``preempt_hold`` in cycle n is likewise the
hold state for the time_ns of cycle n-3.

Gate control list
-----------------

The block holds two lists of LIST_DEPTH entries. Software writes the admin list, and the oper list
is the one that runs. Each entry has a gate-state byte (bit c opens class c), an operation and a
time interval of 32 bits in nanoseconds.

======= ===================== =============================================================
code    operation             effect on ``preempt_hold`` when the entry starts
======= ===================== =============================================================
0       SetGateStates         none
1       Set-And-Hold-MAC      hold
2       Set-And-Release-MAC   release
3       reserved              none, as SetGateStates
======= ===================== =============================================================

While there is no oper list, every gate is open, ``preempt_hold`` is low and every class counts as
open in every entry for the guard band. This is the case after reset, while gate enable (CONTROL bit 0) is clear, and until the first list
change completes. Clearing gate enable drops the oper list (OPER_BASE_TIME and the other oper
registers keep their values) and cancels a pending change.

Schedule
~~~~~~~~

The oper list has N = OPER_LIST_LENGTH entries and cycle time C = OPER_CYCLE_TIME. A cycle that starts
at time S ends at S + C. Entry 0 starts with the cycle, and each entry ends its interval after its
start, but never after the cycle end. The last entry, and an entry whose end reaches the cycle end,
end at the cycle end, so entries after it in the list are cut from that cycle and the last entry's
gates stay until the cycle restarts. The next cycle then starts at the old cycle end.

The schedule moves in steps, one per clock cycle. Let T(k) be time_ns in cycle k. The step on T(k)
sees every register write that completed in cycle k or earlier, and a HOLD_ADVANCE or
RELEASE_ADVANCE write that completed in cycle k + 1. It does at most one of these, in this order:

1. Switch. A pending list change whose change time X is known, with ``T(k) >= X``, makes the admin
   list the oper list. Entry 0 of the new list starts a cycle at S = X.
2. Advance. When ``T(k) >= E``, the end of the running entry, and the running entry started at step
   k-3 or earlier, the next entry starts at E. After the last entry, or after an entry that ended at
   the cycle end, this is entry 0 of a new cycle at S = E, unless that cycle would already be over
   (``T(k) >= E + C``). In that case the block realigns instead (see Time steps).
3. Realign. When T(k) is before the start of the running entry, the block realigns (see Time
   steps).
4. Realignment done. Entry 0 of the computed cycle F starts, with S = F.

A step that starts an entry counts as that entry's start step, and so does a completed
realignment. An entry therefore lasts at least three steps (three clock cycles) even when its
interval is shorter, and a schedule that falls behind catches up at one entry every three cycles.

An event of the list at time t (an entry start) takes effect at the step on the first T(k) at or
after t, subject to the three-step rule, and is seen at the ports from cycle k+3. A gate counts as
open only while T(k) is before the end E of the running entry and no realignment is waiting or
running, so an entry that is already over (while the schedule catches up) or that a step has left
behind opens no gate. Its operation still counts for the hold.

The running order of the entries in a cycle is entry 0, 1 and so on up to the first entry that ends
at the cycle end. Entries after it are cut from the cycle and never run. The duration of an entry
that runs is its end minus its start, which is its interval cut at the cycle end, or the rest of
the cycle for that entry.

Guard band
~~~~~~~~~~

The block does not see the wire. A frame of L bytes (the tuser value, 0 to 4,095) is taken to occupy
the link for

``W(L) = (max(L, 60) + 24) x 8`` ns,

which adds FCS, preamble, start delimiter and inter-frame gap at 1 Gb/s. Each link keeps a busy time
B, the wire time still owed by frames already started on it. A start adds its W(L) to B, and B falls
by 15.625 ns (one clock cycle) every cycle, never below zero. With preemption enable set the express
and the preemptable MAC are two links. With it clear they are one link, and a start on either MAC
adds to the same B.
When preemption enable changes, the one link keeps the express link's B, and the preemptable link's
B is kept apart and goes on falling.

A start in cycle n is judged with the B that has fallen for every cycle before n but not for cycle
n. At the end of cycle n, B first falls by 15.625 ns (never below zero) and then the W(L) of every
frame started in cycle n is added, so a new frame's wire time starts to fall in the cycle after its
start. In symbols, ``B(n+1) = max(B(n) - 15.625, 0) + sum of W(L) started in cycle n``, with B kept
exactly in eighths of a nanosecond.

B is kept in 67 bits and stops at 2^64 ns less one eighth. Frames whose tuser gives their own length
raise B by at most 656.375 ns a cycle, so B reaches the cap only after 13.9 years of starts under an
unlimited open time (101 days with tuser lengths of 4,095), and a B that reached it falls to zero
early by the excess.

The open time of class c at the step on T(k) is the time from T(k) until its gate next closes,
counted across entries. While the gate is open, with E the end of the entry that runs after the
step's own action:

* the running list gives ``(E - T(k)) + P``, where P is the sum of the durations of the entries that
  follow the running one in running order, on through the end of the cycle and the entries of the
  next cycle, up to the first entry whose gate of c is closed (whatever its duration);
* when class c is open in every entry that runs in a cycle, the running list's part is unlimited, and
  so it is while there is no oper list;
* when a change time X is known and ``X - T(k)`` is at most the running list's part, the open time
  is ``(X - T(k)) + Q`` instead, where Q is the sum of the durations of the new list's entries from
  entry 0 up to the first one whose gate of c is closed. Q is zero when c is closed in entry 0 and
  unlimited when c is open in every entry that runs in the new list's cycle. The new list's
  durations follow from its admin entries, ADMIN_CYCLE_TIME and ADMIN_LIST_LENGTH.

A negative open time counts as zero, and an open time of 131,071 ns or more counts as unlimited.
The guard band admits a frame when ``W(L) + B <= open time``, with B rounded up to whole
nanoseconds. A frame that fills the open time exactly is admitted, and an unlimited open time admits
every frame.
A frame whose W(L) exceeds every open time that its class gets waits, and holds its class, until the
list or gate enable changes.

For example, with a cycle of entries of 2,000, 3,000, 2,000 and 5,000 ns in which class 3 is open
in entries 2, 3 and 0 and closed in entry 1, the open time of class 3 at 1,500 ns into entry 2 is
500 + 5,000 + 2,000 = 7,500 ns, which takes in the wrap of the list.

A class of the preemptable MAC needs no guard band while preemption enable is set and the next event
(see Hold and release) is a Set-And-Hold-MAC. The hold then reaches the MAC merge sublayer before the
gate closes, and the sublayer cuts the frame.

The block reads P and Q from a table of the open time that follows each entry, one value per entry
and class, which it fills from the admin list while a list change is pending (see List change). No
search of the list is made while the list runs.

The guard band starts at T(k) of the step, while the first beat is offered four cycles later. With
preemption enable set an express frame can still wait on the wire behind the part of a preemptable
frame that cannot be cut, at most 139 byte times (1,112 ns), and the block does not add this to W(L).
The MACs' own delays also lie outside the block, and the intervals must allow for both.

Hold and release
~~~~~~~~~~~~~~~~

The hold state follows the operations of the entries, brought forward by HOLD_ADVANCE and
RELEASE_ADVANCE (nanoseconds). The next event is the new list's entry 0 at X when a change time X is
known and X is at or before E (or there is no oper list), and otherwise the next entry of the running
list at E, which is known once the running entry started at step k-3 or earlier. Let D be the time
from T(k) to the next event. At the step on T(k), after the step's own action:

1. When the step switched lists, hold is set if the new entry 0 is a Set-And-Hold-MAC and cleared
   otherwise.
2. Otherwise, when the next event is known, is a Set-And-Hold-MAC and ``D <= HOLD_ADVANCE``, hold is
   set.
3. Otherwise, when the next event is known, is a Set-And-Release-MAC and ``D <= RELEASE_ADVANCE``,
   hold is cleared.
4. Otherwise a running Set-And-Hold-MAC entry sets hold and a running Set-And-Release-MAC entry
   clears it.
5. Otherwise hold keeps its value.

The advance looks one entry ahead. When the entry before a Set-And-Hold-MAC is shorter than
HOLD_ADVANCE plus three cycles, hold rises at the third step of that entry, late by the difference.
List writers should make the entry before a Set-And-Hold-MAC at least that long. ``preempt_hold`` in cycle n is the hold state of the step on T(n-3) when there was an oper
list after that step and preemption enable is set in cycle n, and low otherwise. The hold state is
cleared while there is no oper list. While it is high no frame starts on the preemptable MAC. A frame already in
progress there is finished by the block, and the MAC merge sublayer may preempt it.

List change
~~~~~~~~~~~

Software writes the admin entries, ADMIN_BASE_TIME, ADMIN_CYCLE_TIME and ADMIN_LIST_LENGTH, and then
writes 1 to CONFIG_CHANGE. The change is then pending, and CONFIG_CHANGE reads 1, until the switch
or until gate enable is cleared. While it is pending every write to the admin registers and entries
is refused with PSLVERR, so the list that becomes oper is the one that software wrote.

Let the CONFIG_CHANGE write complete in cycle w and let t0 = T(w). With base time B and cycle time C,
the change time is

* X = B when ``B >= t0``;
* otherwise X = B + k x C for the smallest whole k with ``X >= t0``, which is
  ``t0 + (C - r)`` with ``r = (t0 - B) mod C``, or t0 when r is zero.

The block computes r on one shift-and-subtract engine that it shares with the realignment (see
Time steps). A computation takes the engine in a step s and gives its result to the step on
T(s+67). With the engine free, s is w, so X is known to the steps on T(w+67) and later, and
CONFIG_CHANGE_TIME reads X from cycle w+68, the cycle of that step. From the step on T(w) to the
step before the one that knows X no frame starts on either MAC, because X may already be due. Every
list change therefore stops new starts for at least 67 cycles (1,047 ns), and a frame whose window
falls in that time waits for its next window. Software should write CONFIG_CHANGE away from short
windows.

The engine serves one computation at a time:

* a list change that finds a realignment computing waits for it, and takes the engine in the step
  in which the realignment is done, so t0 is T(s) of that step and the stop on starts lasts up to
  133 cycles;
* a realignment that finds a list change computing waits for it in the same way, with its gates
  closed, and uses T(s) of the step in which it takes the engine;
* when both ask in the same step, the list change takes the engine first;
* a switch ends a realignment that waits or computes;
* clearing gate enable stops a computation on the engine and frees it.

While the change is pending the block also fills the open-time table of the new list (see Guard
band), which is done before X can be known. The running list keeps
running until the step that switches, which cuts its running entry and cycle at X. When X is already
past at the switch, the new list catches up as described for steps.

A CONFIG_CHANGE write of 1 fails with PSLVERR and changes nothing when gate enable is clear, when a
change is pending, or when ADMIN_LIST_LENGTH or ADMIN_CYCLE_TIME is zero. A write of 0 does nothing.

At the switch the whole admin table is copied to the oper entries, and ADMIN_BASE_TIME,
ADMIN_CYCLE_TIME and ADMIN_LIST_LENGTH to the oper registers. After a switch in the step on T(k),
CONFIG_CHANGE reads 0 for a read set up in cycle k + 2, and from then on the oper registers hold
the new list and admin writes are taken.

Time steps
~~~~~~~~~~

time_ns may jump at any time. Entry ends are absolute times, so a step backwards that stays within
the running entry changes nothing, and the entry ends when time_ns passes its end again. A step
forwards makes the schedule catch up at one entry per three steps.

The block realigns in two cases: when T(k) is before the start of the running entry (rule 3 of
Schedule), and when a new cycle would already be over when it starts (rule 2). The realignment
takes the engine in step s (s = k when the engine is free, see List change) and computes the start F
of the cycle that holds ``T(s) + 1,024 ns``, the largest ``OPER_BASE_TIME + j x OPER_CYCLE_TIME`` at
or before it for any whole j, negative values included. The lattice of cycles therefore runs on
before OPER_BASE_TIME, and a step to before the base time is handled as any other. The 1,024 ns lead
is a little less than the 67 cycles of the computation, so entry 0 of cycle F is due, but not long
past, when the realignment is done, and a short cycle cannot send the block into a new realignment
at every restart.

The realignment is done at the step on T(s+67), where entry 0 of the cycle at F starts. Until then no gate is open, later steps
of time_ns are not looked at, and the running entry's operation still counts for the hold. From
entry 0 the schedule catches up to the entry that is due at one entry per three steps. A switch
during a realignment ends it. A step back before F, seen after the realignment is done, starts a new
one.

The time a step takes to settle does not grow with the step. With L = OPER_LIST_LENGTH, within
``136 + 6 x L`` cycles of a step of any size, backwards or forwards, the running entry is the one
that holds time_ns, as long as time_ns then runs on normally and every entry lasts at least three
cycles. The bound adds up a catch-up to the end of the running cycle (3 x L), a wait for the engine
(66), the computation (67), a catch-up from entry 0 (3 x L) and the three cycles to the ports.

A change time X is an absolute time and does not move with a step. A step back while a change is
pending delays the switch until time_ns reaches X again, while the running list goes on as above. A
step forwards to X or later switches at the next step once X is known.

Wrong lengths
~~~~~~~~~~~~~

The block sends a frame as its beats say. The tuser length only decides the guard band. A frame
whose byte count (the tkeep bits set over its beats) differs from its tuser length is counted in
LENGTH_MISMATCH of its class when its tlast beat is taken. A length of 0 is taken as a 60-byte frame
by W(L), and a length over 2,048 gives the longer W(L).

Registers
---------

APB access works as on the traffic manager (see APB), with one wait state. Unused bits read as zero
and ignore writes. Entries exist for ``i < LIST_DEPTH`` and counters for ``c < NUM_CLASSES``. Any
other address is unmapped.

===================== ============== ====== ============================================= =============
name                  address        access fields                                        reset
===================== ============== ====== ============================================= =============
ID                    0x0000         RO     32'h4D4C_5401                                 32'h4D4C_5401
BUILD                 0x0004         RO     [7:0] NUM_CLASSES, [15:8] LIST_DEPTH          build
CONTROL               0x0008         RW     [0] gate enable, [1] preemption enable        0
FRAME_PREEMPTION      0x000C         RW     [NUM_CLASSES-1:0] class is preemptable        0
HOLD_ADVANCE          0x0010         RW     [31:0] ns                                     0
RELEASE_ADVANCE       0x0014         RW     [31:0] ns                                     0
CONFIG_CHANGE         0x0018         RW     [0] write 1 to start, reads 1 while pending   0
STATUS                0x001C         RO     [0] oper list valid, [15:8] running entry,    0
                                            [16] ``preempt_hold``
ADMIN_BASE_TIME       0x0020, 0x0024 RW     low word, high word                           0
ADMIN_CYCLE_TIME      0x0028         RW     [31:0] ns                                     0
ADMIN_LIST_LENGTH     0x002C         RW     [7:0] entries, 0 to LIST_DEPTH                0
OPER_BASE_TIME        0x0030, 0x0034 RO     low word, high word                           0
OPER_CYCLE_TIME       0x0038         RO     [31:0] ns                                     0
OPER_LIST_LENGTH      0x003C         RO     [7:0] entries                                 0
CONFIG_CHANGE_TIME    0x0040, 0x0044 RO     low word, high word of X                      0
ADMIN_GATES[i]        0x0400 + 8i    RW     [7:0] gate states, [9:8] operation            0
ADMIN_INTERVAL[i]     0x0404 + 8i    RW     [31:0] ns                                     0
OPER_GATES[i]         0x0800 + 8i    RO     as ADMIN_GATES                                0
OPER_INTERVAL[i]      0x0804 + 8i    RO     as ADMIN_INTERVAL                             0
TX_FRAMES[c]          0x1000 + 16c   RWC    [31:0] frames whose tlast beat was sent       0
GUARD_BAND_WAITS[c]   0x1004 + 16c   RWC    [31:0] frames held back by the guard band     0
LENGTH_MISMATCH[c]    0x1008 + 16c   RWC    [31:0] frames whose length differed           0
===================== ============== ====== ============================================= =============

Gate-state bits at and above NUM_CLASSES read as zero. An ADMIN_LIST_LENGTH write whose 32-bit
value is above LIST_DEPTH (0x10A, for example) stores LIST_DEPTH. A read of STATUS set up in cycle S
shows oper list valid and the running entry as the step on T(S - 2) left them, and ``preempt_hold``
of cycle S. STATUS bits 15:8 read 0 without an oper list. The RWC counters behave as the traffic
manager's statistics.

* TX_FRAMES[c] counts class c frames whose tlast beat was taken by a MAC.
* GUARD_BAND_WAITS[c] counts a frame once, in the first cycle in which it is offered with no frame of
  its class in progress, its gate open and the guard band refusing it.
* LENGTH_MISMATCH[c] is described under Wrong lengths.

The C header ``include/mlw_tas_regs.h`` carries these offsets and fields.

Reset
-----

``rst_n`` follows the reset rules of the traffic manager (see Reset). Until the third rising edge of
``clk`` after ``rst_n`` rises, s_axis_tready, both m_axis tvalid, PREADY and ``preempt_hold`` are
low. Reset ends every frame in progress, clears both lists, every register and every counter, and
leaves no oper list. In the first cycle after reset a frame offered on a class can start (every gate
is open), and an APB transfer whose setup phase is in that cycle is served. Sources and MACs must be
reset with the block.

Frame replication and elimination engine
========================================

The frame replication and elimination engine (``mlw_frer``) is a separate block for IEEE 802.1CB
streams. It sits between MAC clients and a bridge, for example in front of the traffic manager's
ingress ports. It has NUM_PORTS stream pairs, and a frame taken on slave port p always leaves on
master port p. Replication is left to the bridge's multicast. The block numbers the frames of a
stream (sequence generation) and removes duplicates (sequence recovery). Stream identification is
done upstream, and tuser carries the stream handle. Frames carry no FCS on these ports.

============ ========= =========== ====== ===============================
build        NUM_PORTS NUM_STREAMS USER_W top
============ ========= =========== ====== ===============================
V16          16        32          19     ``mlw_frer_v16``
small        2         4           1      ``mlw_frer`` with its parameters
============ ========= =========== ====== ===============================

NUM_STREAMS is a power of two and STREAM_W is log2(NUM_STREAMS). USER_W is the width of the user
bits carried through, which matches the tuser of the traffic manager's V16 build.

Ports
-----

====================== ====== ================================ ====================================
port                   dir    width                            meaning
====================== ====== ================================ ====================================
clk                    in     1                                core clock, 64 MHz
rst_n                  in     1                                asynchronous reset, active low
s_axis_tvalid          in     NUM_PORTS                        input beat valid
s_axis_tready          out    NUM_PORTS                        input beat accepted
s_axis_tdata           in     NUM_PORTS x 64                   input data, byte 0 in bits 7:0
s_axis_tkeep           in     NUM_PORTS x 8                    input byte enables
s_axis_tlast           in     NUM_PORTS                        last beat of a frame
s_axis_tuser           in     NUM_PORTS x (USER_W+1+STREAM_W)  ``{user, stream_valid, stream}``
m_axis_tvalid          out    NUM_PORTS                        output beat valid
m_axis_tready          in     NUM_PORTS                        output beat accepted
m_axis_tdata           out    NUM_PORTS x 64                   output data, byte 0 in bits 7:0
m_axis_tkeep           out    NUM_PORTS x 8                    output byte enables
m_axis_tlast           out    NUM_PORTS                        last beat of a frame
m_axis_tuser           out    NUM_PORTS x (USER_W+1+STREAM_W)  tuser of the frame's first beat
psel                   in     1                                APB select
penable                in     1                                APB enable
pwrite                 in     1                                APB write
paddr                  in     16                               APB byte address
pwdata                 in     32                               APB write data
prdata                 out    32                               APB read data
pready                 out    1                                APB ready
pslverr                out    1                                APB error
====================== ====== ================================ ====================================

Beats and frames follow the traffic manager's rules. A beat moves when tvalid and tready are both
high at a rising edge of ``clk``, byte 0 of a beat is in bits 7:0, every beat but the last has
tkeep all ones, and the last beat has tkeep of the form ``2^n - 1``. There is no length limit. The
block does not check the sources, and a frame that breaks these rules leaves in an undefined form
without upsetting later frames.

s_axis_tuser is sampled on the first beat. Its low STREAM_W bits are the stream handle, the next
bit (stream_valid) says that the frame belongs to a stream, and the USER_W bits above are carried
through. m_axis_tuser holds the sampled value on every beat of the frame that leaves. tdata bytes
outside tkeep are undefined on the output.

R-TAG
-----

The R-TAG takes six bytes from its offset R, which is 12, directly after the source address, or
16 when the frame has a VLAN tag:

* bytes R and R + 1 are the EtherType 0xF1C1 (0xF1 in byte R),
* bytes R + 2 and R + 3 are reserved, sent as zero and ignored on receive,
* bytes R + 4 and R + 5 are the sequence number, most significant byte first.

A frame has a VLAN tag when it is at least 14 bytes long and bytes 12 and 13 hold the TPID 0x8100
or 0x88A8 (0x81 or 0x88 in byte 12). Only one tag is looked at. A frame carries an R-TAG when it is
at least R + 6 bytes long (18, or 22 with a VLAN tag) and bytes R and R + 1 are 0xF1 and 0xC1.

Functions
---------

Each stream has a function in its STREAM_CONTROL register. Frames with stream_valid low pass
unchanged whatever the stream bits say, and count nowhere.

======== =================== ==============================================================
function name                frame that leaves
======== =================== ==============================================================
0        pass                the frame unchanged
1        generate            the frame with an R-TAG holding GEN_SEQ inserted at byte R
2        recover             the frame unchanged if recovery passes it, nothing otherwise
3        recover and strip   as recover, with the 6 R-TAG bytes removed from a passing frame
======== =================== ==============================================================

Generate grows a frame by 6 bytes. Output bytes below R are the input bytes, bytes R to R + 5
are the new R-TAG (0xF1, 0xC1, 0x00, 0x00, GEN_SEQ[15:8], GEN_SEQ[7:0]) and byte j from R + 6 on
is input byte j - 6. GEN_SEQ then advances by one modulo 65,536 and GENERATED counts the frame. A
frame shorter than R bytes (12, or 16 with a VLAN tag) passes unchanged under generate, takes no
number and is not counted. An R-TAG already in the frame is not looked at.

Recover and strip shortens a passing frame by 6 bytes. Output bytes below R are the input bytes,
and output byte j from R on is input byte j + 6.

Under recover and recover and strip, a frame without an R-TAG is counted in TAGLESS and leaves
the recovery state alone. It is discarded, unless the stream's take tagless bit is set, in which
case it passes unchanged. A frame with an R-TAG goes to the stream's recovery
algorithm with its sequence number ``seq``.

Sequence recovery
-----------------

Each stream keeps RecovSeqNum (16 bits), TakeAny, a history vector of 32 bits and a timer. Bit i of
the history says that sequence number RecovSeqNum - i was seen. The history length L (2 to 32)
comes from STREAM_CONTROL, and history bits L and above are always zero. A recovery reset sets
TakeAny, clears the history and sets RecovSeqNum to 65,535. Every passing frame restarts the timer.

Each outcome below adds one to the counter named beside it, and LOST can take more than one.
delta is ``seq - RecovSeqNum`` modulo 65,536, read as a signed 16-bit number (-32,768 to 32,767).

Vector recovery (algorithm 0):

======================================== ========= ===============================================
case, in order of test                   frame     state and counters
======================================== ========= ===============================================
TakeAny set                              passes    RecovSeqNum = seq, history = 1 (bit 0 only),
                                                   TakeAny cleared, PASSED
\|delta\| >= L                           discarded ROGUE
delta <= 0 and history bit -delta set    discarded DISCARDED
delta <= 0 and history bit -delta clear  passes    history bit -delta set, PASSED, OUT_OF_ORDER
delta > 0                                passes    LOST += lost count, history shifted up by
                                                   delta and cut to L bits, bit 0 set,
                                                   RecovSeqNum = seq, PASSED, OUT_OF_ORDER when
                                                   delta is not 1
======================================== ========= ===============================================

The lost count of a frame with delta > 0 is the number of zero bits among history bits L - delta
to L - 1 before the shift, which are the bits shifted out. This is the count of IEEE 802.1CB's
vector recovery algorithm (frerCpsSeqRcvyLostPackets), which adds one for every zero bit that
leaves the history. A number is therefore counted when its position leaves the history with a zero
bit, which means that it did not pass since the last recovery reset (a reset by timeout, a restart
by a STREAM_CONTROL write, or block reset) and that its position was not added by a longer
history length. A recovery reset clears the history, so after it LOST also counts numbers that
are not missing:

* the positions older than the first frame after the reset, up to L - 1 of them, which hold zeros
  that stand for no real sequence number,
* every number newer than that first frame that passed before the reset and does not arrive again,
  which happens when the first frame after the reset is a late copy.

We keep the standard's count so that LOST agrees with the managed object that other bridges
report. For example, with L = 4 after a reset, seq 10 then 12 gives LOST 2 (bits 2 and 3 were
zero), and a further 13 gives LOST 1 (bit 3 held nothing), although only 11 is missing. With
L = 3, seq 1, 0 and 3 passed, a timeout reset, then seq 2, 4 and 6 give LOST 2 and then 1, although
every number from 0 to 4 passed once.

Match recovery (algorithm 1) keeps no history:

======================================== ========= ===============================================
case, in order of test                   frame     state and counters
======================================== ========= ===============================================
TakeAny set                              passes    RecovSeqNum = seq, TakeAny cleared, PASSED
delta = 0                                discarded DISCARDED
any other delta                          passes    RecovSeqNum = seq, PASSED, OUT_OF_ORDER when
                                                   delta is not 1
======================================== ========= ===============================================

Reset timeout
~~~~~~~~~~~~~

STREAM_CONTROL gives a timeout T in ticks of 1,024 cycles, and T = 0 turns it off. Tick cycles are
the cycles numbered 1,023 modulo 1,024, counting the first cycle after reset as cycle 0. A frame
that passes in decision cycle d (see below) loads the stream's timer with T, and so does every
STREAM_CONTROL write, with the T written. In each tick cycle,
every stream with TakeAny clear and T not zero counts its timer down by one. When the timer reaches
zero, the stream takes a recovery reset at the end of that tick cycle and RESETS counts once. The
timer does not run again until a frame passes, so a long silence counts once.

The reset is therefore taken at the end of the T-th tick cycle after d, which is between
1,024 (T - 1) + 1 and 1,024 T cycles after d. A frame decided in that tick cycle is decided on the
state before the reset. If it passes, the timer is reloaded and no reset is taken. If it is
discarded, the reset follows its update. Frames decided on a tagless or discarded outcome do not
reload the timer.

Recovery rules
~~~~~~~~~~~~~~

The rules above fix every decision. The following consequences hold for a stream whose member
streams deliver copies with loss, duplication and reordering, as long as no copy arrives 32,768
or more numbers away from RecovSeqNum. Software and tests may rely on them.

* Between two recovery resets, vector recovery passes every sequence number at most once. A copy
  older than the history is a rogue, whether or not its number passed.
* The first copy of a number inside the history (RecovSeqNum - L + 1 to RecovSeqNum) always
  passes under vector recovery, and so does the first copy of a number up to L - 1 ahead of it.
  The one exception is a number whose position was added by a STREAM_CONTROL write that
  lengthened the history. Such a position counts as seen, because the stream cannot know whether
  its number passed, and a duplicate that passes is worse than a frame that is lost.
* Match recovery discards a copy only when it repeats RecovSeqNum. A late copy of an older number
  passes again once another number has passed, so match recovery suits member streams that keep
  their order.
* A recovery reset forgets what passed. The first frame after it passes on TakeAny even if it is a
  late copy, and newer numbers then pass on delta > 0 even if they passed before the reset.
* LOST counts as the paragraph under the vector recovery table gives. The second kind of number
  counted there, one that passed before the reset, is possible only when the first frame after
  the reset is a late copy.
* A STREAM_CONTROL write that shortens the history drops the positions at and above the new
  length without counting them in LOST.
* Once L or more consecutive numbers are lost on every member stream, every later frame is a
  rogue, because its delta is L or more. Rogues do not reload the timer, so the reset timeout
  restarts the stream T ticks after its last pass. With the timeout off, the stream passes
  nothing more until a STREAM_CONTROL write restarts recovery or the block is reset.
* Numbers wrap from 65,535 to 0 with no special case, because delta is taken modulo 65,536.

Decision timing
---------------

Every frame gets exactly one decision, which reads and updates its stream's state. This includes
frames under pass, frames with stream_valid low and short frames, whose decisions change nothing.
Decisions are made at most one per cycle, in slots. Cycles are numbered from 0, the first cycle
after reset. Port p owns the decision cycles d with ``d mod NUM_PORTS == p``.

A read of a counter other than RESETS (PASSED to TAGLESS and GENERATED) with its setup cycle S
takes the decision slot of cycle S + 1. No frame is decided in that cycle, and the port that owns it
waits for its next cycle. A port loses a slot when a read takes it while the port has a frame ready
(ready means that the frame's own rule below would decide it in that cycle). When the port that owns
S + 1 has a frame ready and lost its previous slot, the read takes the slot of S + 2 instead, and
the port decides in S + 1. A port therefore never loses two slots in a row. Reads of other
registers, erroring reads and writes take no slot.

Let t be the cycle in which the frame's beat 2 (bytes 16 to 23, which hold byte R + 5 with or
without a VLAN tag) was taken, or its last beat if the frame is shorter than 17 bytes. The frame
is decided in the first cycle d of its port with ``d >= t + 2`` that follows the decision of the
port's previous frame and whose slot is not taken by a counter read. Frames of one stream on
several ports are therefore ordered by their decision cycles. A frame leaves only after its
decision, so the frames of one port leave in the order they came.

Changes a decision makes to the stream state are seen by the next decision, in cycle d + 1. The
counter events of a decision are counted at the end of cycle d + 1, and so are those of a timeout
in a tick cycle.

Registers meeting a decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write takes effect at the edge that completes the transfer, the end of cycle w. When w equals the
decision cycle d of a frame of the same stream:

* the decision uses the old GEN_SEQ, STREAM_CONTROL and recovery state,
* after the edge, GEN_SEQ holds the written value (the decision's advance is lost),
* after a STREAM_CONTROL write that restarts recovery (see the register map), the stream has the new
  control value and has taken a recovery reset (the decision's update is lost),
* after any other STREAM_CONTROL write, the stream keeps the decision's update with its history
  refitted to the new length and the timer holds the written T. A timeout due in that cycle is
  taken and counted unless the decision passed a frame of the stream, which wins as in Reset
  timeout,
* the decision's counter events count, as in any other cycle.

A timeout due in the cycle of a STREAM_CONTROL write that restarts recovery counts no reset, whether
or not a decision meets the write.

A clear of a counter at the end of cycle w keeps the events counted at that edge, so it leaves the
events of decisions in cycle w - 1 and later. A read returns the register as it stood in the first
access cycle.

Throughput
----------

Each port takes one beat per cycle and gives one beat per cycle in bursts. A generated frame costs
one cycle on the output in which no input beat moves, because it leaves with one more beat when its
last beat holds more than two bytes. A stripped frame moves the beat that holds byte R (beat 1, or
beat 2 behind a VLAN tag) without an output beat.

Each port has a buffer of NUM_PORTS + 9 beats (25 at V16, 11 in the small build) and a list of 4
frames. s_axis_tready is low only while the buffer is full or, on a first beat, while the list
holds 4 frames. The frame at the head of the buffer is decided within NUM_PORTS + 1 cycles of its
beat 2, plus NUM_PORTS cycles when a counter read takes its slot, and at most one slot of a port
in a row is taken. With m_axis_tready high
and frames of at least 60 bytes arriving at 1 Gb/s (on average one beat every 4.1 cycles, with the
usual 20 bytes of preamble and gap), s_axis_tready stays high. One decision slot every NUM_PORTS cycles takes 4 M
frames per second at 16 ports, which covers 1 Gb/s for frames of 12 bytes or more.

The output stage keeps a beat when m_axis_tready is low. Once a frame has started, tvalid can be
low inside it only while its next input beat has not arrived, and for the one cycle in which a
stripped frame moves the beat that holds byte R. Let T be the cycle in which the frame's last
input beat was taken. Once the frame has started to leave, m_axis_tvalid is high in every cycle
from T + 3 until its tlast beat is taken, except for that one cycle of a stripped frame, so an
output frame stalls for at most two cycles after its input tlast. A frame that has not started by
its decision cycle d has its first beat valid in cycle d + 2 when the frames ahead of it on the port
have left by cycle d. A discarded frame leaves one beat per cycle as its beats arrive. A frame
behind discarded frames has its first beat valid at most three cycles plus one per discarded beat
after the latest of d, the tlast of the frame ahead of the discarded frames and their last input
beat.

APB
---

The APB slave follows the traffic manager's transfer rules. ``paddr[1:0]`` is ignored, PREADY
rises in the second cycle of the access phase (one wait state) and is low in reset, and PSLVERR,
valid with PREADY, is high for an unmapped address and for a write to a read-only register. An
erroring write changes nothing and an erroring read returns zero. Unused bits read as zero and
ignore writes.

Register map
~~~~~~~~~~~~

Stream registers exist for s < NUM_STREAMS at 0x0100 + 0x40 s. Any other address is unmapped.

=================== ================ ====== ======================================== ==============
name                address          access fields                                   reset
=================== ================ ====== ======================================== ==============
ID                  0x0000           RO     32'h4D4C_5702                            32'h4D4C_5702
BUILD               0x0004           RO     [7:0] NUM_PORTS, [15:8] NUM_STREAMS,     build
                                            [23:16] USER_W
STREAM_CONTROL[s]   0x0100 + 0x40 s  RW     [1:0] function, [2] algorithm,           32'h0000_2000
                                            [3] take tagless, [13:8] history length,
                                            [31:16] reset timeout in ticks
GEN_SEQ[s]          0x0104 + 0x40 s  RW     [15:0] next number to generate           0
RECOVERY[s]         0x0108 + 0x40 s  RO     [15:0] RecovSeqNum, [16] TakeAny         32'h0001_FFFF
PASSED[s]           0x010C + 0x40 s  RWC    [31:0] frames passed by recovery         0
DISCARDED[s]        0x0110 + 0x40 s  RWC    [31:0] duplicates discarded              0
OUT_OF_ORDER[s]     0x0114 + 0x40 s  RWC    [31:0] frames passed out of order        0
ROGUE[s]            0x0118 + 0x40 s  RWC    [31:0] rogue frames discarded            0
LOST[s]             0x011C + 0x40 s  RWC    [31:0] sequence numbers counted lost     0
TAGLESS[s]          0x0120 + 0x40 s  RWC    [31:0] frames without an R-TAG           0
RESETS[s]           0x0124 + 0x40 s  RWC    [31:0] recovery resets by timeout        0
GENERATED[s]        0x0128 + 0x40 s  RWC    [31:0] frames given a sequence number    0
=================== ================ ====== ======================================== ==============

The reset value of STREAM_CONTROL is pass, vector recovery, tagless frames discarded, history
length 32 and no timeout. A
history length write of 0 or 1 stores 2, and one above 32 stores 32, so the field reads back 2 to
32, as the standard allows. A
write of STREAM_CONTROL that changes the function or the algorithm restarts recovery: the stream
takes a recovery reset, which does not count in RESETS. Note that the next frame then passes on
TakeAny, so such a write made between the two copies of one frame lets the second copy through as
well. Any other write keeps the recovery state. A shorter history length clears the history bits at
and above it. A longer one sets the bits it adds, unless TakeAny is set, because the old length
would have refused those numbers as rogues. Every write loads the timer with the written timeout
(see Reset timeout).

The counters follow the traffic manager's statistics rule. They count up and stop at their largest
value, a write of any value clears one, and events counted at the edge of the clear are kept.

The C header ``include/mlw_frer_regs.h`` carries these offsets, fields and reset values.

Reset
-----

Reset follows the traffic manager's rule. ``rst_n`` is taken asynchronously and released through a
two-flop synchronizer, and the block is in reset until the third rising edge of ``clk`` after
``rst_n`` rises. s_axis_tready, m_axis_tvalid and PREADY are low until then. Reset drops every frame
in the block, clears the counters, returns every register to its reset value and gives every stream
a recovery reset. The first cycle after reset is cycle 0 of the decision slots and of the tick
count. In it s_axis_tready is high on every port, a beat offered is taken as a first beat, and an
APB transfer whose setup phase is in that cycle is served.
