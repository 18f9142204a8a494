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
start wait       cycles since the last tlast or the choice, due flag
scheduler        DRR turn, one 17-bit deficit per lower class, the pending choice
cursor           frame id, cells left to read, next cell id and whether it is known,
                 first-two-cells count
prefetch         two 512-bit cells, slot pointers, held cells, held plus in-flight cells
serializer       beats left, beat index, started flag, last-beat tkeep and byte count,
                 line-rate pace, sink work and the part of it ahead of the frame, output
                 beat register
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

A queue that holds a frame always shows a valid head, also in the cycle after a removal, because
the queue manager moves the head's successor from flops into the head. A class with a frame is therefore
always a candidate, and a lower-class frame is never committed while a protected frame is queued.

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
later id is the link word of the previous cell. It arrives in the cycle after the read and is
registered in the port, so one port reads at most one cell every three cycles. The cell data comes
one cycle after the link word, from the buffer's read register.

We call the first two cells of a frame its starts and its later cells its refills. The
candidates are served in four levels:

#. the top level: late refills (see below) and the starts of a port that has waited at least
   DUE_WAIT (12) cycles, served oldest first;
#. the starts of a protected-class frame;
#. the starts of any other frame;
#. every other refill.

The three lower levels share one ``mlw_rr_arbiter``. Its urgent input carries the protected starts
when there are any and every start otherwise, so it serves the highest lower level that has a
request, round robin from its pointer. The pointer moves only when a lower level wins the slot.

The top level keeps an age order instead of a pointer. A port takes a place in it
(``top_member``) in the first decision in which its read belongs to the top level, also when the
forced bank holds the read back, and keeps it until that read is granted. ``top_older`` is a matrix
of NUM_PORTS x (NUM_PORTS - 1) flops, in which bit [i][j] is set while port i holds the older place.
A port that arrives is younger than every member, and ports that arrive in the same decision are
ordered by index. The grant goes to the requesting port that no other requesting port is older
than, which is one AND-OR term per port. When the granted read is the first of a frame's two starts
(``read_pair``), the port takes a new place behind every other port, including those arriving in
that decision, and keeps it while the link word of the first start comes back
(``start_pending``). Any other grant gives the place up. A port therefore goes ahead of a waiting
read at most once: after its grant it is either gone or behind.

A port's wait (``start_wait``) counts from the cycle after its tlast beat is accepted, or from the
first cycle in which an idle, unpaused port has a choice, up to the load of the next first beat. It
stops at DUE_WAIT. The due flag is registered from the count, so it runs one cycle behind it and
adds only an AND gate to the read-slot path. A port has therefore waited N cycles in the decision
of cycle C when it was waiting in each of the N cycles before C. A port in ``PORT_CHOOSE`` that is
paused or has nothing to choose is not waiting, and its count restarts from zero. A cancelled
dequeue keeps the count while the port still has a choice.

A refill is late when the beats the port has fetched for the frame lead a line-rate pace by fewer
than LATE_MARGIN beats. Fetched beats are eight for every cell read of the frame granted so far.
The pace is set to eight beats (the sink FIFO) by the dequeue answer. From the cycle in which the
first beat shows on the stream, it grows by exactly 125/512 beats per cycle, which is 1 Gb/s at
64 MHz, and only the whole beats count in the compare. A refill cannot be late before the first
beat shows. A port whose sink takes beats faster than line rate stays ahead of the pace, so its
refills stay in the lowest level. LATE_MARGIN is ``(2 x NUM_PORTS + 5) / 4 + 1`` beats, capped at
6:

======== =========== =========== ====== ====== ====================
build    LATE_MARGIN decisions D P - 1  spare  worst case on paper
======== =========== =========== ====== ====== ====================
V16      6           18          15     3      31
V8       6           18          7      11     15
small    4           10          3      7      7
======== =========== =========== ====== ====== ====================

The late refill bound
~~~~~~~~~~~~~~~~~~~~~

A refill turns late in the decision in which the whole pace reaches ``fetched - LATE_MARGIN + 1``.
Its fraction has then passed the whole beat by less than 125/512, so a line-rate sink can ask for
beat ``fetched + 1`` no sooner than ``(LATE_MARGIN - 125/512) x 4.096`` cycles later, 23.6 cycles
at a margin of 6. The read path takes 5 of them. A refill granted within D decisions of turning
late (column D above) therefore arrives before the sink can ask for it, and tvalid stays high.

A refill is already a candidate when it turns late. With the sink of the specification a slot
frees while the port still leads the pace by at least 6.29 beats: at a frame's third cell the
sink took the first eight beats at one a cycle and the pace had grown for seven cycles, and later
refills lead by eight or more. So no refill is late before it can be read.

The reads that go ahead of a late refill X are counted as follows:

* every port that held an older place when X took its own, at most P - 1 reads, because each of
  them is served once and then leaves or queues behind X;
* a younger port only in a decision in which X is held back by the forced bank, one read per such
  decision;
* no read of the lower levels while X can be read.

The writer forces a bank in the decision after it read that bank with every ready free cell in it.
So the forced bank holds X back only in a decision that follows a read of X's own bank. If a read
of another bank older than X is waiting in that decision, it takes the slot and is already counted
among the P - 1. X is therefore granted within P - 1 + A decisions, where A counts the forced
decisions in which no older read of another bank waits. The margin leaves room for A up to the
spare column.

The worst window we test has half the ports in mid-frame with a refill late in the forced bank,
and the other half with starts at the top level in other banks. At most P/2 - 1 older refills read
X's bank, so at most P/2 decisions are forced, and each of them is taken by an older start or
counted in A. X waits at most P - 1 + 1 decisions, 16 at 16 ports
against D = 18, 8 against 18 at 8 ports and 4 against 10 at 4 ports. ``egress_worst_window``
drives this case.

On paper the worst is every older read in X's own bank with every ready free cell there, where
each older read is followed by a forced decision, so X waits up to 2P - 1 decisions (last column).
The margins of V8 and the small build cover it. V16 does not: covering 31 decisions needs a margin
of 9 to 10 beats, and with 8 beats the refills flagged late took the read slot from starts at a
common turnover, so ``egress_read_order`` reached 44 and 45 cycles from tlast on six of its ten
runs. At 16 ports the guarantee therefore holds while A stays at 3 or below. That needs three
forced decisions in one refill's window with every ready free cell in one bank and no older read
of another bank waiting, which only a buffer filled to its last bank allows.

The order also holds the turnover bound. A start of a port that has waited 12 cycles joins the
top level with its age, so starts are served roughly in the order the ports turned over, and a
start that joined before a refill turned late goes first. Once a port's first start is read, its
second start queues behind the reads that were already waiting, refills included, so a port that
turns over cannot put both starts ahead of a waiting refill. The cost is that the last port of a
common turnover can wait for a few late refills between its two starts. Over the ten runs of
``egress_read_order`` the gap stayed within 43 cycles, counted as in Egress streams of the
specification.

The pace of a new frame does not grow until the sink has had time to send what it already held
when the frame was dequeued. Each port keeps a lower bound of that work (``sink_work``) in units of
1/512 beat time:

* every accepted beat adds its bytes (64 units per byte), and a tlast beat adds another 20 bytes
  for the preamble and inter-frame gap;
* 125 units drain in every cycle in which the count is above zero, which is the fastest a 1 Gb/s
  MAC can send;
* the count saturates at 32 beats.

The dequeue answer copies the count, less that cycle's drain, into ``older_work``, which drains at
the same rate, and the
pace stands still while ``older_work`` is above zero. A MAC that drains at 1 Gb/s and keeps the
20-byte gap cannot need the new frame's beats sooner than this pace says, and a slower or fuller one
needs them later, so the late flag stays safe for any such sink. The model needs no signal from the
sink beyond tready.

We added the late level because the first unit runs showed the two-level order was not enough. When
all 16 ports start frames together, 30 first-cell reads can sit ahead of a refill. The refill of a
frame's third cell then misses the eight-beat sink by a few cycles, and tvalid drops inside the
frame.

We added the sink work because the late level alone cost line rate when many ports turned over
together. The pace used to start at the first beat as if the sink were empty, so the third-cell
refill of a port that started early was flagged late about 12 cycles after its first beat. Behind
a full sink that refill is not needed until about 70 cycles after the first beat. These refills
took the read slot from the ports still waiting for their first cells, and in ``egress_turnover``
the last of them reached its first beat 44 to 49 cycles after its tlast.

Prefetch and serializer
-----------------------

Returned cells are written into the port's two prefetch slots in order. The serializer loads one
beat per cycle into a registered output beat whenever the beat register is empty or being taken.
The first beat of a frame waits until two cells are held, or one when the frame has one cell. It is
loaded in the cycle in which the second cell arrives, so it appears as soon as both are held.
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
avoided bank, the dequeue answer for a first cell, the choice of level, the age compare of the top
level or a 16-way two-level round robin below it, then a one-hot mux into the read flops) and the choice (queue state, deficit compare, class
search, 16-way round robin, ``m_axis_tready`` for the tlast bypass). Neither goes through a RAM. The
link word is registered before it is used, which costs one cycle per cell but keeps the link RAM
output off the arbiter path. The cell data arrives from a register in the buffer and only loads the
prefetch slots.

The unit alone at 4 ports and 2 classes was synthesized and timed before layout with
``make synth SYNTH_VARIANTS=egress`` (28,811 cells, 5,049 flops, 0.450 mm2), with the earlier
six-level order. The wait levels of that order moved none of the worst paths. Before them the unit
had 29,026 cells, and its slow setup slack was 6.158 ns. The age order of the top level has not
been synthesized. It adds NUM_PORTS x (NUM_PORTS - 1) flops (12 at 4 ports, 240 at 16) and one
AND-OR term per port in front of the grant mux. The 16-port build has not been timed on its own.

=========== ============ ===================================================================
corner      worst slack  path
=========== ============ ===================================================================
slow setup  +6.166 ns    ``queue_egress_response_queue`` to ``fetched_beats`` of port 0
slow hold   +0.256 ns    ``egress_buffer_read_valid`` to ``return_valid``
fast setup  +7.475 ns    ``m_axis_tready`` to ``egress_csr_frame``
fast hold   +0.051 ns    ``egress_buffer_read_valid`` to ``return_valid``
=========== ============ ===================================================================

Measured latency
----------------

The unit testbench runs every scenario on the V16 (16/8), V8 (8/8) and small (4/2) builds side by
side. Choice-to-first-beat runs from the cycle the dequeue arbiter grants the port to the cycle its
first beat has tvalid high. Tlast-to-first-beat is measured only when the next frame was already
queued and the port was not paused, and after a cancelled dequeue it counts from the cycle after
the cancelled answer. The table gives V16 figures of the unit simulator that
``make test DIR=dv/unit/egress`` builds, run with ``+verilator+seed+1`` and up, over the seeds in
the last column. The mean is the mean of the per-seed means.

===================================== ========================== ====== ====== ========
measurement                           test                       mean   max    seeds
===================================== ========================== ====== ====== ========
choice to first beat                  egress_line_rate           9.5    20     1 to 3
tlast to next first beat              egress_line_rate           9.5    20     1 to 3
tlast to next first beat              egress_burst               17.0   21     1 to 5
tlast to next first beat              egress_turnover            25.3   37     1 to 5
tlast to next first beat              egress_turnover_mixed      16.6   40     1 to 5
tlast to next first beat              egress_turnover_protected  16.0   41     1 to 10
protected frame, E to first beat      egress_priority            n/a    10     1 to 3
protected frame, E to first beat      egress_line_rate           n/a    16     1 to 3
protected frame, E to first beat      egress_turnover            n/a    22     1 to 5
protected frame, E to first beat      egress_turnover_protected  n/a    28     1 to 10
===================================== ========================== ====== ====== ========

Without contention, a frame of two or more cells reaches its first beat 9 cycles after the tlast
of the previous frame. The path is choice and grant in the tlast cycle, then the dequeue, the
answer with the first read decision, the read, the link return, the second read decision, the
read, the link return, the data return with the load of the first beat, and the output beat. E is
the later of the cycle the queue shows the frame and the tlast of the frame then in transmission.
The unit figure leaves out the ingress and replicator cycles that come before the append.

A port needs its dequeue and two reads before its first beat, and the queue manager takes one
dequeue per cycle and the buffer one read per cycle. If k ports turn over in the same cycle, the
last of them needs about 2k + 5 cycles, 37 for 16 ports. No read order can beat that. The gap stays
inside what the eight-beat sink covers (8 beats plus the preamble and gap, about 43 cycles), so
line rate still holds. Forced-bank cycles are not allowed for in that count. Each one that holds a
start back costs its port a slot, and ``egress_worst_window`` keeps the forced bank off the first
16 cycles after its releases for that reason.

``egress_burst`` gives every port the same two-cell frames with a sink that is always ready, so
all ports turn over within a few cycles of each other. ``egress_turnover`` and
``egress_turnover_mixed`` hold every port at its tlast beat until all ports show one, then let all
of them take it in the same cycle. A protected-class frame is queued on one port before each
release. In alternate rounds the held MAC models stop at seven beats, which is where a line-rate
sink stands at a turnover, or drain empty, which makes the sink take the next frame's first eight
beats at once. ``egress_turnover`` sends 384-byte frames only, so the ports stay in step after a
release and turn over again within a few cycles of each other. ``egress_turnover_protected`` adds
a short protected-class frame (64 to 512 bytes) for half the ports two cycles after each release.

In the drained rounds every port that has started wants its third cell soon after its first beat,
and those refills turn late while the last ports still wait for their starts. With late refills on
top of the order the last ports waited 44 to 46 cycles, and with a round robin that mixed late
refills and waiting starts 44 to 46 in ``egress_read_order``, because a port's second start went
round the whole ring again behind the refills. The age order lets the starts that joined the top
level first go first, and a second start waits only for the reads that were already there. Over
the seeds above the slowest port took 37 to 41 cycles and no run showed an underrun or tvalid low
inside a frame. Over the same seeds V8 waits at most 22 cycles in the turnover tests and the small
build 15.

With a partial last beat an eight-beat sink holds 39 to 43 cycles of work at tlast, so only a gap
over 39 cycles can leave the MAC idle between frames. Gaps of 40 and 41 cycles came up in
``egress_turnover_mixed`` and ``egress_turnover_protected``, so the MAC could have been idle for
up to two cycles there. The order of the read slot does not bound the gap below 43 cycles, and no
test checks the tighter figure.

We tried two other orders among the first two cells of frames: second cells ahead of first cells,
which finishes ports one after the other, and first cells ahead of second cells. On the design
before the read data register, both raised the worst gap of ``egress_burst`` on its own seed (27
and 28 cycles, against 21 with the plain round robin), so the round robin stays within each level.
The protected level does help the protected class. Over seeds 1 to 10 of ``egress_priority`` its
worst latency after E went from 14 to 11 cycles when it was added.

Tests
-----

========================== ====================================================================
test                       what it covers
========================== ====================================================================
egress_smoke               short frames (1 to 300 bytes), ready sinks, protected frames at a rate
egress_random              random sinks, pause, pushouts and cancelled dequeues, avoided bank,
                           head refresh bubbles, multicast, frames of 1 to 2,048 bytes
egress_drr                 all lower classes backlogged with different quanta; the shares of any
                           two classes differ by at most three rounds (bytes over quantum)
egress_drr_rule            quanta of 2,048 to 3,072 bytes, frames mostly multiples of 512 bytes,
                           lower-class backlogs switched on and off; every choice and the bytes
                           per class against the DRR reference model
egress_priority            protected frames into backlogged ports; no lower class chosen over an
                           eligible protected frame, protected latency within 64 cycles of E,
                           tlast to next first beat within 43 cycles (what the eight-beat sink
                           covers)
egress_line_rate           eight-beat MAC sinks at 1 Gb/s; tvalid never low inside a frame while
                           tready is high, no underrun, tlast to next first beat within 24 cycles
egress_pause               frequent pause toggles, heavy pushouts and cancellations
egress_reset               three resets under traffic, with traffic again from the first cycle
egress_burst               synchronized turnover of all ports, tlast to next first beat within 24
egress_turnover            every port takes its tlast beat in the same cycle behind 384-byte
                           frames, with MAC sinks and a queued protected frame; every gap within
                           43 cycles, the protected frame within 64 cycles of E, no underrun
egress_turnover_mixed      as egress_turnover with frames of 129 to 2,048 bytes
egress_turnover_protected  as egress_turnover_mixed, and half the ports get a protected frame
                           of 64 to 512 bytes two cycles after each release
egress_read_order          as egress_turnover_protected with frames of at most 1,024 bytes, 20%
                           cancelled dequeues and avoided banks, 80,000 cycles; every read-slot
                           grant against the order model, no top-level read passed more often
                           than the late refill bound allows, gaps within 43 cycles counted from
                           the later of the tlast and the cycle after the last cancelled answer;
                           at 16 ports the late and due levels and both start levels must win,
                           late refills and due starts must meet, and each lower level must lose
                           to a higher one, at least 20 times each. It runs under ten names
                           (egress_read_order, egress_read_order_2 to _10), each with its own
                           seed
egress_sink_pace           MAC sinks, frames of 1,537 to 2,048 bytes in even classes and of 65 to
                           320 bytes in odd ones, so ports alternate long and short frames; every
                           grant against the order model, whose late flag follows the pace and
                           sink work, no underrun, gaps within 43 cycles, at least 20 late wins
                           and 20 refills passed over on every build
egress_late_margin         2,048-byte protected frames on port 0 and two-cell frames elsewhere,
                           with windows of at least 80 cycles in which every lower-class dequeue
                           is cancelled and which close at a chosen beat of port 0's cell; every
                           grant against the order model, no underrun, tvalid high inside frames
egress_worst_window        even ports send 1,024 to 2,048-byte frames whose cells all sit in
                           bank 0, odd ports 129 to 512-byte frames in the other banks; at every
                           common turnover the odd ports' dequeues are cancelled for 5 to 33
                           cycles, a step per round, so their starts reach the top level at
                           every phase of the even ports' refills, and from 16 cycles after the
                           release every read of bank 0 forces bank 0 in the next cycle, as the
                           writer does when every ready free cell is there; no underrun, tvalid
                           high inside frames, every grant against the order model, and at 16
                           ports at least 20 decisions with a quarter of the ports' late refills
                           and a quarter's due starts waiting and a late refill held back by the
                           forced bank; gaps within 43 cycles, counted for the odd ports from
                           the cycle after their last cancelled answer
========================== ====================================================================

Every test checks frames byte for byte against the dequeue answers of its port, frame order per
queue, releases against the reads of the behavioral buffer, that every cell is free after the
drain, and that every appended copy was sent or pushed out. Both bound checkers run in all of them,
``mlw_egress_checker`` on the unit's internal rules and ``mlw_egress_stream_checker`` on tvalid at
the ports.

``mlw_egress_stream_checker`` is bound to ``mlw_egress`` through ``dv/checkers/checkers.f``, so it
also runs in every top-level test of the traffic manager. It follows each port's sink from the
beats it takes. The work of the sink is every byte taken plus 20 bytes after each tlast, draining at
1 Gb/s. From a frame's first beat the sink may hold eight beats of that frame and one more for
every beat time after the work ahead of the frame has drained. While a sink keeps within one beat
of that allowance and falls no more than nine beats behind it, the checker asserts that tvalid is
high in every cycle of the frame in which tready is high and the sink may take another beat within
the allowance. A sink that takes more (a deep sink) or falls further behind (one whose own MAC
would run dry) is not checked for the rest of that frame. The one beat allows a MAC that starts
sending a beat in the cycle it takes it from idle, as the MAC models of the testbenches do, and the
nine beats a MAC that spends a whole beat time on a partial last beat. At 16 ports a gap of up to
13 cycles is allowed within 40 cycles of a forced bank, as the specification allows, and counted.
At the end of a run the checker prints how many frames it followed to tlast.

With LATE_MARGIN set to zero in a copy of the RTL and the unit environment's own tvalid and
underrun checks taken out, ``egress_line_rate`` failed on the stream checker's assertion. Before
the one-beat allowance was added it did not, because every frame after an idle sink was dropped
from the check.

The DRR reference model (``mlw_egress_drr_pkg``) is written from the scheduling rule of the
interface specification and the class order given under Choice above, not from the scheduler's
RTL. It follows each port through the registered dequeue requests and answers and the queue state
of the cycle before. It takes each choice as the rule makes it and keeps its own deficits, which it
clears in every cycle in which a class has no frame. ``egress_drr_rule`` fails on the first choice
that differs and on any class whose bytes differ from the bytes of the frames the rule chose, and
prints each class's share of the port's bytes. It also fails when fewer than 20 choices kept the
turn on a head frame of exactly the deficit, or fewer than 20 classes were refilled after an
emptying cleared a deficit, because those are the cases that a strict compare and a missing clear
get wrong. With each of these two faults applied to a
copy of the scheduler, ``egress_drr_rule`` failed on its own seed, while ``egress_drr`` passed:

* with ``<``, the 8-port build passed the turn from class 0 on a 1,024-byte head with a deficit of
  exactly 1,024 bytes, where the rule sends it,
* without the clear, the 8-port build kept the turn on class 1 with the deficit it had before it
  emptied, where the rule had cleared that deficit and moved on to class 2.

The read-order model (``mlw_egress_order_model``) is written from Read-slot arbiter and from
Prefetch and serializer above, not from the RTL. It follows every port through the dequeue
requests and answers, the reads and link words, the avoided bank, the beats on the stream and the
pause and queue state, and rebuilds from them the candidates of each cycle, their level, the places
of the top level and the pointer of the lower levels. It then names the one port that the order
serves, and the test fails on the first read that differs, or on a read or a missing read where
the model expects the other. It also fails when a read waiting at the top level is passed more
often than the late refill bound allows. The sink work and pace are kept from the accepted beats
exactly as described above, so a refill that the pace does not call late must lose to every start.
``mlw_egress_checker`` asserts the same bound from the unit's own grant in every test, top-level
ones included.

On their own seeds the four tests gave these V16 figures (``make test DIR=dv/unit/egress``). Wins
and losses count the grants of each level and the candidates of each level that lost the slot to a
higher one. Decisions count from the first decision in which a read waits at the top level.

========================== ======= ============================================================
test                       reads   result
========================== ======= ============================================================
egress_read_order          28,150  every grant as the model; wins and losses: late 8,074 and 0,
                                   due 2,490 and 0, protected 1,270 and 42, start 3,955 and
                                   2,992, refill 12,361 and 19,476; late refills and due starts
                                   met 2,324 times; a top-level read waited at most 13
                                   decisions, passed at most 12 times, held back by the forced
                                   bank at most twice; gap at most 43 cycles
egress_sink_pace           23,849  every grant as the model; 15,883 late wins, 461 refills passed
                                   over; no underrun, gap at most 20 cycles
egress_late_margin         14,520  every grant as the model; a top-level read waited at most 10
                                   decisions; no underrun; after up to 14 cancelled dequeues the
                                   first beat came at most 38 cycles after the last cancel
egress_worst_window        35,860  every grant as the model; 27 decisions with four late refills
                                   and four due starts waiting and a late refill held back by
                                   the forced bank; a late refill waited at most 13 decisions
                                   against D = 18, held back at most 6 times; no underrun
========================== ======= ============================================================

The ten runs of ``egress_read_order`` all pass, and so do its runs with ``+verilator+seed+4`` and
``+5``. Before the order changed, seed 4 met the protected level's count 18 times against its
minimum of 20, and seed 5 failed on a port that waited 46 cycles behind seven cancelled dequeues.
The test now runs 80,000 cycles, which gives the protected level 87 and 65 losses on those seeds,
and counts each gap from the cycle after the last cancelled answer, as the specification now says.
Over seeds 1 to 5 of ``egress_worst_window`` a late refill waited at most 14 decisions at 16 ports.
