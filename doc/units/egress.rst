Egress scheduler and reader
===========================

The egress unit turns queued frame copies back into AXI4-Stream frames. Every port has its own
scheduler, cell cursor, two-cell prefetch buffer and 64-bit serializer (``mlw_egress_port``). Two
arbiters are shared by all ports: one sends one dequeue request per cycle to the queue manager,
and one picks the one cell that the buffer reads per cycle. Both are ``mlw_rr_arbiter`` instances
with their outputs registered.

Per-port state
--------------

================ =========================================================================
state            contents
================ =========================================================================
port state       ``PORT_CHOOSE``, ``PORT_WAIT`` (dequeue in flight) or ``PORT_SEND``
scheduler        DRR turn, one 17-bit deficit per lower class, the pending choice
cursor           frame id, cells left to read, next cell id and whether it is known,
                 first-two-cells count
prefetch         two 512-bit cells, slot pointers, held cells, held plus in-flight cells
serializer       beats left, beat index, started flag, last-beat tkeep, line-rate pace,
                 output beat register
================ =========================================================================

A port in ``PORT_CHOOSE`` requests whenever it has a choice and ``egress_pause`` is low. It also
requests in the cycle its tlast beat is accepted, so the next dequeue goes out one cycle sooner. A
granted request moves it to ``PORT_WAIT``. A done answer loads the cursor and the serializer and
moves it to ``PORT_SEND``, and a cancelled answer returns it to ``PORT_CHOOSE``, where it chooses
again from the current queue state. A port matches an answer by the queue it asked for, because it
has only one request in flight and every queue belongs to one port.

Choice
------

The protected class (class NUM_CLASSES-1) wins whenever its queue holds a frame. The lower classes
share the port by deficit round robin:

* when the class holding the turn has a frame and the head frame's bytes are within its deficit,
  that frame is chosen;
* otherwise the turn passes to the next class that holds a frame, searching round from the class
  after the turn to the turn class itself, and that class's deficit grows by its quantum;
* a done dequeue sets the chosen class's deficit to the deficit after the frame and makes it the
  turn, and a cancelled one changes nothing;
* a class whose queue holds no frame has its deficit cleared in every cycle.

Because every quantum is at least 2,048 bytes, a class that gets the turn always fits its head
frame, so a choice never takes more than one cycle. The deficit stays below 2,048 plus the largest
quantum, which fits in 17 bits.

A class that holds a frame but whose ``queue_head_valid`` is low (its head is being refreshed
after a removal) is still the choice, and the port waits a cycle rather than passing its turn, so
the shares stay exact. The same holds for the protected class, so a lower-class frame is never
committed while a protected frame is queued.

Dequeue arbiter
---------------

The arbiter grants one requesting port per cycle, protected-class requests first, round robin
with the pointer one past the winner. The grant is registered onto
``egress_queue_dequeue_valid``, ``_queue`` and ``_entry``, and the answer comes back in the next
cycle. A port never has two requests in flight.

Read-slot arbiter
-----------------

The decision for the read in cycle N is made in cycle N-1 and presented from flops on
``egress_buffer_read_valid`` and ``egress_buffer_read_cell``. A port is a candidate when it knows
its next cell id, has cells left, holds fewer than two cells counting reads in flight, and its next
cell is not in the bank named by ``buffer_egress_avoid_*`` in that cycle. The first cell id is the
frame id from the dequeue answer, which makes the port a candidate in the answer cycle itself. Each
later id is the link word returned with the previous cell, which is registered, so one port reads
at most one cell every three cycles.

The candidates are served in three levels that share one round-robin pointer:

#. late refills (see below);
#. the first two cells of a frame, whatever the class;
#. every other refill.

One ``mlw_rr_arbiter`` does this. Its urgent input carries the late refills when there are any and
the first-two-cells requests otherwise.

The first two levels keep the choice-to-first-beat latency short, and the late level keeps a frame
that has started from running dry. A refill is late when the beats the port has fetched for the
frame lead a line-rate pace by fewer than LATE_MARGIN beats. The pace starts at eight beats (the
sink FIFO) on the frame's first beat and grows by exactly 125/512 beats per cycle, which is
1 Gb/s at 64 MHz. LATE_MARGIN is ``(NUM_PORTS + 5) / 4 + 1`` beats (6 for 16 ports), enough
line-rate time for one turn of the round robin plus the four-cycle read path. A port whose sink
takes beats faster than line rate stays ahead of the pace, so its refills stay in the lowest
level.

We added the late level because the first unit runs showed the two-level order was not enough. When
all 16 ports start frames together, 30 first-cell reads can sit ahead of a refill. The refill of a
frame's third cell then misses the eight-beat sink by a few cycles, and tvalid drops inside the
frame.

Prefetch and serializer
-----------------------

Returned cells are written into the port's two prefetch slots in order. The serializer loads one
beat per cycle into a registered output beat whenever the beat register is empty or being taken.
The first beat of a frame waits until two cells are held, or one when the frame has one cell.
Every beat but the last has tkeep all ones. The last beat is the beat where the frame's byte count
runs out, and its tkeep is ``2^n - 1`` from the low three bits of the byte count (all ones for a
multiple of eight). A slot is freed when its last beat is loaded, which is one cycle before that
beat can be accepted.

``egress_csr_frame[p]`` is the acceptance of the tlast beat. It is combinational from tready.

Releases
--------

When the read-slot arbiter grants the last cell of a copy, ``egress_queue_release_valid`` and the
frame id are registered with the read, so the release is in the same cycle as the read of the last
cell. At most one read, and therefore at most one release, happens per cycle.

Timing
------

The deepest paths are the read-slot decision (prefetch count, next-cell bank compared with the
avoided bank, the dequeue answer for a first cell, a 16-way two-level round robin, then a one-hot
mux into the read flops) and the choice (queue state, deficit compare, class search, 16-way round
robin, ``m_axis_tready`` for the tlast bypass). Neither goes through a RAM. The link word is
registered before it is used, which costs one cycle per cell but keeps the link RAM output off the
arbiter path.

Measured latency
----------------

The unit testbench runs every scenario on the V16 (16/8), V8 (8/8) and small (4/2) builds side by
side. Choice-to-first-beat runs from the cycle the dequeue arbiter grants the port to the cycle its
first beat has tvalid high. Tlast-to-first-beat is measured only when the next frame was already
queued and the port was not paused. The table gives V16 figures from seeds 1 to 10 unless marked.

===================================== ================= ========== =========
measurement                           test              mean       max
===================================== ================= ========== =========
choice to first beat, small build     egress_line_rate  8.5        12
choice to first beat                  egress_line_rate  9.3        28
tlast to next first beat              egress_line_rate  9.4        23
tlast to next first beat              egress_burst      17.0       25
protected frame, E to first beat      egress_priority   n/a        14
protected frame, E to first beat      egress_line_rate  n/a        19
===================================== ================= ========== =========

Without contention, a frame of two or more cells reaches its first beat 9 cycles after the tlast
of the previous frame. The path is choice and grant in the tlast cycle, then the dequeue, the
answer, the first read decision, the read, the data and link return, the second read decision, the
read, the return, one cycle to note the held cell, and the output beat. E is the later of the
cycle the queue shows the frame and the tlast of the frame then in transmission. The unit figure
leaves out the ingress and replicator cycles that come before the append.

``egress_burst`` gives every port the same two-cell frames with a sink that is always ready, so
all ports turn over within a few cycles of each other. The 24-cycle figure of the interface
specification (Egress streams) is then exceeded by one cycle in seed 6, and the test fails there.
This is a limit of the interfaces, not of a queue. A port needs its dequeue and two reads before
its first beat, and the queue manager takes one dequeue per cycle and the buffer one read per
cycle. If k ports turn over in the same cycle, the last of them needs about 2k + 5 cycles. The
gap stays inside what the eight-beat sink covers (8 beats plus the preamble and gap, about 43
cycles), so line rate still holds.

Tests
-----

======================= ====================================================================
test                    what it covers
======================= ====================================================================
egress_smoke            short frames (1 to 300 bytes), ready sinks, protected frames at a rate
egress_random           random sinks, pause, pushouts and cancelled dequeues, avoided bank,
                        head refresh bubbles, multicast, frames of 1 to 2,048 bytes
egress_drr              all lower classes backlogged with different quanta; the shares of any
                        two classes differ by at most three rounds (bytes over quantum)
egress_priority         protected frames into backlogged ports; no lower class chosen over an
                        eligible protected frame, protected latency within 64 cycles of E
egress_line_rate        eight-beat MAC sinks at 1 Gb/s; tvalid never low inside a frame while
                        tready is high, no underrun, tlast to next first beat within 24 cycles
egress_pause            frequent pause toggles, heavy pushouts and cancellations
egress_reset            three resets under traffic, with traffic again from the first cycle
egress_burst            synchronized turnover of all ports, tlast to next first beat within 24
======================= ====================================================================

Every test checks frames byte for byte against the dequeue answers of its port, frame order per
queue, releases against the reads of the behavioral buffer, that every cell is free after the
drain, and that every appended copy was sent or pushed out. The bound checker runs in all of them.

Two one-line faults survive the present tests. Clearing the deficit of an empty class is not
observed, because no test empties a class with a deficit left and then compares the shares. A
deficit compare of ``<`` instead of ``<=`` is not observed either, because it only matters when a
frame's bytes equal the deficit exactly.
