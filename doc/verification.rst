Mallow-TM top-level verification
================================

The top-level testbench drives the shipped tops (``mlw_tm_v16``, ``mlw_tm_v8``) and the small build
(``mlw_tm`` with 4 ports, 2 classes and 32 cells) only through their ports. Its expected values
come from the interface specification, through a frame-level reference model and a scoreboard, and
never from the design. The testbench was written without reading the RTL bodies.

Structure
---------

One harness, ``mlw_tb_harness``, holds everything but the design. A thin top per build
(``mlw_tb_v16``, ``mlw_tb_v8``, ``mlw_tb_small``) connects it to the design by name. Plain
SystemVerilog classes in ``mlw_tb_pkg`` carry the frames, the traffic generator and the scoreboard,
and the reference model lives in ``mlw_ref_model_pkg``.

The port models are instantiated in one module, ``mlw_tb_ports``, which every harness (main,
pushout, multicast and small-build units) places once. It holds the 64 MHz clock, the cycle count
and the reset-edge count, the per-port MACs, monitors and stream checkers, the APB master and its checker, and the APB access tasks (read, write with the
event log entry, reads and writes that fail on PSLVERR, and the sampled status read for the model).
A fix to any of them is made there. With the port module in place, ``make test`` was run on
``dv/tb/small``, ``v16``, ``v8``, ``multicast_v16``, ``multicast_v8``, ``pushout_v16`` and
``pushout_v8``. Every test passed except the seven of the known-issues list, which failed as before.

============================ ==========================================================================
module or class              role
============================ ==========================================================================
``mlw_tb_ports``             the port models below and the APB access tasks, one per harness
``mlw_ingress_mac``          one per port. A 1 Gb/s MAC receive side with a receive FIFO, feeding the
                             ingress stream and driving tuser as the lookup would
``mlw_ingress_monitor``      one per port. Rebuilds frames from accepted beats, classifies ingress
                             errors and reports cells and frames to the scoreboard
``mlw_egress_mac``           one per port. Transmit FIFO drained at 1 Gb/s, or a plain random sink
``mlw_egress_monitor``       one per port. Identifies each frame by its header and checks every beat
``mlw_axis_checker``         one per stream. AXI4-Stream rules, quiet outputs in reset, keep form
``mlw_apb_master``           APB transfers, each checked for exactly one wait state
``mlw_apb_checker``          APB rules and PREADY low in reset and in the setup phase
``mlw_traffic``              frame sizes, classes, destinations, load and directed frames
``mlw_scoreboard``           frame table, per-queue order, counts since reset, event log, figures
``mlw_ref_model``            admission, accounting, pushout and Max tracking at frame level
============================ ==========================================================================

The pause driver and the watchdog are processes in the harness. All testbench processes sample on
the rising edge and drive with nonblocking assignments, so the design sees every testbench change
one cycle later, as it would see a flop.

Ingress MAC
~~~~~~~~~~~

The wire runs at 125 bytes per 64 cycles (1 Gb/s at 64 MHz), so a beat takes 4.096 cycles on
average. Every frame is preceded by 8 bytes of preamble and followed by 12 bytes of inter-frame
gap, plus an idle gap when the load is below 100%. A beat is written to the receive FIFO when its
last byte has arrived, and tvalid is high while the FIFO holds a beat. The FIFO holds 16 beats
(128 bytes). A beat that arrives at a full FIFO would be lost in a real MAC, so the test fails.
An unpaced mode offers one beat per cycle instead, and is used for the first frames after a reset.

Each frame starts with an 8-byte header: source port, the marker ``A5``, the length and a 32-bit
sequence number. Every later byte is a hash of port, sequence number and byte offset. tuser carries
``{class, destination bitmap}`` on the first beat and random bits on later beats, which the design
must ignore. Ingress errors are made by a zero destination bitmap, a length above 2,048 bytes or a
tkeep replaced on a chosen beat.

Egress MAC
~~~~~~~~~~

============ ==================== =================================================================
mode         FIFO                 tready
============ ==================== =================================================================
MAC          8 beats              high while the FIFO has room, and randomly low as an option
MAC, deep    256 beats            high while the FIFO has room
plain        none                 random, with a set probability, no drain model
============ ==================== =================================================================

Both MAC modes start transmitting when the first beat of a frame is in the FIFO and drain 125
bytes per 64 cycles with preamble and gap. An empty FIFO while a frame is on the wire is an
underrun and fails the test. Extra backpressure is applied only while at least two beats are left
in the FIFO, so the sink itself can never cause an underrun. In MAC mode the sink also fails the
test if tvalid is low inside a frame in a cycle where tready is high.

Reset
~~~~~

The port module counts the block as in reset while ``rst_n`` is low and until the third rising edge
after it rises. The checkers require s_axis_tready, m_axis_tvalid and PREADY low in those cycles.
The MACs are reset with the block. Because random initial state can hide the first falling edge of
an internal reset, the in-reset checks start one clock edge after the first reset is asserted.

Reference model
---------------

The model follows the admission rules of the specification frame by frame. It keeps ``free``,
``len``, ``frames``, ``pending``, ``pending frames``, ``used``, held cells and entries, keys, the
copy mask, the charge queue and the within-reserve and exempt state of every frame, and it charges
cells to the reserve cell by cell. Copies of a frame are ranked by destination port for entries.

A frame's cells are freed together once its last copy has been pushed out or read. A port holds two
cells of a copy ahead of its output, so the model takes the read of the last cell to come when the
port has sent all but the last two cells.

The headroom H is 32 cells (8 in the small build). The entry headroom H_e is 2 x NUM_PORTS entries,
and for 43 cycles after a first cell had a copy refused for lack of an entry it is 45 - NUM_PORTS
where that is larger, each capped at NUM_CELLS / 4. Only V8 sees the raised value (37 in place of
16).

Exemption is decided at every first cell, in both modes. A frame within reserve is exempt when its
charge queue's room is at least 32 cells and free covers 32 cells, the rest of every frame in flight
and the shortfall. For a frame that is not exempt the rest includes the cells it has charged.

In tail-drop mode a frame within reserve that is not exempt is charged only while its charge queue's
room is above zero as well as used below reserve, at its first cell and at later cells alike. It
therefore leaves the cells owed to the exempt frames in flight in held, and its other cells follow
the rules for cells that are not charged. The room of this check is moved by the reserve-room
margin, as that of exemption is.

A tail-drop frame is one whose first cell was decided in tail-drop mode and for which pushout has
not been enabled since. The model counts the CONTROL writes that set the pushout enable, each view
counting the writes it applies, and a frame keeps the count of its first cell. In tail-drop mode a
later cell of an exempt tail-drop frame that is not charged is written while free is above zero,
and any other uncharged later cell takes the raise rule below. While an exempt frame that is not a
tail-drop frame is in flight, the tail-drop check of a first cell also counts the rest of every
exempt frame in flight. When the strict and the lenient views differ on a frame's exemption or on
the mode of its first cell, its later cells take the free rule in the lenient view only, and the
strict view counts the exempt rests whenever such a frame may be in flight.

A RESERVE write in tail-drop mode keeps what the frames in flight were admitted with:

* the written queue's shortfall is set to the owed cells of its exempt frames in flight that the
  new reserve no longer covers. After that it only falls, to the same expression, whenever the
  queue's used or owed cells change. The shortfalls of different queues add up, and first cells
  that take the tail-drop check, and the free-cell condition of exemption, need the sum;
* the written queue's raise moves by the change of ``max(reserve - used, owed, 0)`` from the old
  reserve to the new one, which is the change of held plus the change of the shortfall. A lowering
  that moves owed cells into the shortfall therefore leaves them in the raise. The raise never
  falls below zero and stays at 8,191 once it gets there. A later cell that is not charged and
  does not take the free rule above is written while free is above held less the sum of the
  raises;
* a change of the queue's used or owed cells in the cycle of the write settles both the shortfall
  and the raise again, with used and owed as they are after that cycle;
* the raises and shortfalls return to zero once every frame in flight at any such write has
  ended. A write in pushout mode sets the written queue's shortfall to zero and leaves the raises
  as they are.

The model lowers a shortfall in the cycle of the change, where the block's first cells see it from
the third cycle after. The tail reservation margin below covers the difference.

The model is fed by an event log that the monitors write in cycle order:

* an ingress cell, when its eighth beat or tlast is accepted, or the beat that shows an error;
* an egress first beat, each completed egress cell and each egress tlast;
* APB writes to CONTROL, CLASS_LIMIT and RESERVE, and APB reads of FREE_CELLS, HELD_CELLS,
  FREE_ENTRIES, HELD_ENTRIES and MAX_QUEUE taken while the block is quiet;
* reset.

The ports see a cell a few cycles before the write slot takes it, and see it leave a few cycles
after the reader frees it. Every admission decision is therefore evaluated three times: with the
model's own state, and with free cells, queue lengths, used cells, free entries and the tail-drop
reservation moved by their margins in the strict and in the lenient direction.

================= ========================================= =================================
quantity          margin                                    V16, V8, small
================= ========================================= =================================
free cells        3 x NUM_PORTS + 8                         56, 32, 20
tail reservation  2 x 32 + 2 x NUM_PORTS                    96, 80, 72
queue length      largest test frame in cells + 8           40, 40, 16
free entries      2 x NUM_PORTS                             32, 16, 8
shared entries    the free-entry margin, and in the strict  68, 36, 20
                  view 2 x NUM_PORTS + 4 more
used cells        4                                         4
reserve room      4 + 32                                    36
================= ========================================= =================================

The extra shared-entry margin is the specification's: the block's shared-entry check may see
shared entries up to 2 x NUM_PORTS + 4 below their value and never above it. The other margins
cover the time from a port event to the decision or the free in the block, which the specification
does not bound, and were set from measurement. The queue-length margin comes from the longest frame
that the harness sends, errored frames included, so it is 40 cells in the small build's soak tests.

When the strict and the lenient views agree on the outcome, the decision is certain and the design
must match it. A first cell that no view writes is dropped whole, so it is certain even where the
views differ on its copy mask.
Otherwise the model follows what the egress ports showed: a copy that left was accepted, and a
frame of which no copy left was dropped at the first open decision. Any mismatch is reported as a
finding:

* a copy leaves that the model does not hold (the model refused it for certain);
* a copy the model holds never leaves (the model accepted it for certain);
* a status register read while the block is quiet differs from the model.

Pushout is followed in the same way. While shared free cells or entries are within their margins of
the headroom, a queued copy that never left and heads a queue that can be a victim is taken as
pushed out. The model takes one such copy per cycle, from the queue with the largest key, and stops
as soon as the pool is above the margin again, as the block removes one copy per cycle while its
trigger holds. The block's entry trigger sees shared entries as the shared-entry check of a first
cell does, so at rest it removes while shared entries are at most H_e + 4, and it can see them up to
2 x NUM_PORTS + 4 below their value. The entry side of the trigger is therefore widened by that lag
on top of the free-entry margin. When the model runs its own pushouts (use case 2), it removes while
shared entries are at most H_e + 4. Cycles in which the trigger did not hold give no removals to
later events. The pools are taken here less the cells of frames that the model dropped at open
decisions and one entry for each of their destinations, because the block may still hold them and
its trigger then holds longer. A port dequeues its next frame when it accepts the tlast of its
current frame, or at once when it is idle, and the model holds that frame until its first beat
shows. So while a port is between frames, a head copy that is the next frame the port starts is
passed over, and the copy behind it is taken instead when the queue is still a victim without the
head. The pushout harness logs every pushout of the block instead, and there the model removes a
copy in the cycle of each pushout (see Pushout and isolation tests).

In the pushout harness every copy that the block stores and that never leaves is pushed out, so
the pushouts of a queue still to come in the log bound how many of its copies that never left the
block can still hold. At an open decision on such a copy the model admits it while its queue has a
logged pushout to spare, counting the copies it already holds or has arriving that never left, and
drops it otherwise, in either mode. A later cell of such a frame is written at an open decision on
the same terms. The block may still have refused or cut such a frame, so its cells count as free in
the lenient view until the model frees them. The other harnesses log no pushouts and keep the rule
above.

A frame that never left and that the model dropped at an open decision may still be written by
the block until its last cell, and the block may then hold it until a pushout. Its cells, and an
entry for each of its destinations, therefore count against the free pools in the strict view
until a pushout of its queue finds no other copy for the model to remove, or until a frame of the
same queue that ended more than ``4 x NUM_PORTS + 32`` cycles after it is sent. Pushout takes the
head, so a stored frame is gone by then.

The pushout harness logs the block's pushouts. Queues are first in, first out, so a frame that
never left can have been stored only if a pushout of one of its queues was logged after its last
cell and before the first beat of a copy of that queue whose frame ended more than the same margin
later. Before the replay the model finds the frames for which such a pushout exists. A frame
refused at an open first cell in tail-drop mode that has none wrote no cell, because the block
never cuts a frame it admitted in that mode, so its cells do not count against free.

A cell reaches the write slot some cycles after the port shows it, so a RESERVE or CONTROL write
logged up to ``4 x NUM_PORTS + 32`` cycles after the cell may already apply to its decision. The
model then also evaluates the decision with each such write, and the writes before it in that
window, applied as the block applies them: the new reserve, and in tail-drop mode the raise and the
shortfall, or the new pushout enable. Each of these views is taken with both margins, and the
decision is certain only when all of them agree. A frame on the written queue is therefore judged
on its own reserve, old or new, and never on the larger reserve for held and the smaller for its
charge.

The slot serves ready cells in an order that the specification leaves free, so cells of other
frames for a queue may be written before or after a first cell. The class-limit check therefore
moves ``len + pending`` together by the queue-length margin.

Victim selection runs in two modes on the same event order. The exact mode takes a queue of the
largest key. The quasi mode keeps Max by one comparison on each append and removal, and a scan of
one queue per cycle keeps the runner-up. Far from the pushout region the scan has long settled, so
the quasi mode uses the exact maximum there to save run time. The model records every pushout and
the ratio of the victim's length to the longest queue when it runs on its own decisions, which is
how use case 2 will compare V16 with exact pushout. The current tests follow the ports, so they check
that every pushout seen was allowed, but not which queue was chosen. The replicator FIFO limit is not
modelled, because unicast traffic never fills it.

Scoreboard rules
----------------

Every generated frame is entered in a table under its source port and sequence number. The ingress
monitor marks it received at tlast, with the error kind it saw. The egress monitor identifies each
copy from its first beat and fails the test when:

* the header names no frame, a frame with an ingress error, or a frame taken before the last reset;
* the port is not in the frame's destination bitmap, or the copy was already sent to that port;
* tdata differs under tkeep, tkeep is not all ones before the last beat, or tlast or the last
  tkeep do not match the frame length;
* within a queue, a copy leaves after a later frame of its own source, or after a frame from another
  source whose tlast went in more than ``4 x NUM_PORTS + 32`` cycles later;
* with the next frame queued for more than that margin, the next first beat comes more than 43
  cycles after the previous tlast, which is what eight beats of FIFO with preamble and gap cover
  (line-rate tests only). Gaps above 24 cycles are counted and printed.

A copy that has not left when the test ends counts as dropped. The test then reads every
DROP_COUNT and PUSHOUT_COUNT, and their sum for a queue must equal the copies of that queue that
never left. RX_FRAMES, TX_FRAMES and the three error counters of every port must equal the
monitors' counts since the last reset, FREE_CELLS and FREE_ENTRIES must read NUM_CELLS, and HELD
and MAX_QUEUE go to the model. Tests that expect no loss fail on any dropped copy and on any
admission decision that came within the margins.

Tests
-----

Each test line in ``dv/tb/<build>/tests.txt`` gives the test's name and its plusargs. ``+TEST``
selects the test, ``+SEED`` fixes the testbench's own random generators, and ``+CYCLES``
overrides the traffic time. The test runner adds ``+verilator+rand+reset+2`` and a fixed
``+verilator+seed`` for the random initial state. Every test runs from random initial state with assertions on,
has a watchdog, and ends with exactly one line ``RESULT <name> PASS`` or
``RESULT <name> FAIL <reason>`` followed by ``$fatal``.

======================= ====================================================================================
test                    what it checks
======================= ====================================================================================
uc1_line_rate           Use case 1. 300,000 cycles, every port unicast at line rate to a fixed derangement,
                        random sizes 64 to 2,000 bytes and random classes, eight-beat MAC sinks. No loss,
                        no underrun, no tvalid gap inside a frame, order kept, frame gaps within 43 cycles
cut_through             60,000 cycles of the same traffic into 256-beat sinks that start at the first beat.
                        No underrun, no loss
backpressure_pause      60,000 cycles of random unicast at 40% load. Even ports are MAC sinks with 30%
                        extra backpressure, odd ports plain sinks ready 60% of cycles, and every port sees
                        random pause. No loss, order kept, no frame cut by pause
ingress_errors          On every port: zero destination, 2,049, 2,056 and 3,000 bytes, a last tkeep of
                        ``00``, ``05``, ``80`` and ``FE``, tkeep ``0F``, ``00`` and ``7F`` on beats without
                        tlast, and two faults on one beat, each between good frames (8 to 2,048 bytes).
                        Error counters, RX_FRAMES, no drop counted, clear on write
tail_drop               CONTROL clears pushout, every egress port is paused, and all ports send random
                        unicast at line rate until the buffer is full. Status registers at full against the
                        model, then the drain, DROP_COUNT against the missing copies
reset_traffic           Line-rate traffic, a reset asserted between edges in mid-traffic, then a beat on
                        every ingress port, an idle egress with tready high and an APB read of ID, all in
                        the first cycle after reset. Everything sent after the reset must arrive
apb_registers           Reset value of every register, PSLVERR and zero data for 19 unmapped addresses,
                        writes to read-only registers, field widths, the QUANTUM floor, RESERVE seen in
                        HELD_CELLS and HELD_ENTRIES, ``paddr[1:0]`` ignored, clear on write. Then
                        back-to-back transfers, ending with a HELD_CELLS read whose data phase is the third
                        cycle after a RESERVE write
random (small build)    30,000 cycles of random unicast, 64 to 512 bytes, 60% load, extra backpressure on
                        odd ports. Loss is expected and is checked against the counters and the model
full_buffer_reads       RESERVE[0] set to the whole buffer, then 30,000 cycles in which every port sends
(small build)           64 to 256-byte frames of class 0 to port 0 at line rate, into a plain sink ready
                        half the cycles. Loss is expected and is checked as in ``random``, and at least
                        one copy must be dropped
======================= ====================================================================================

The V16 and V8 lists run the first seven tests, and the small list runs ``random``,
``apb_registers`` and ``full_buffer_reads``. A test's name in the list is the build followed by the test (for example
``v16_uc1_line_rate``), and every figure line names the make target that runs it. ``+APB_TRACE``
prints every APB cycle.

In ordinary traffic pushout keeps H shared cells free and the allocator spreads the free cells over
the banks, so a write never finds the read bank and exactly one other bank with a free cell. We
reach that case with ``full_buffer_reads``. Because queue 0 is never above its reserve, no pushout
starts and the buffer runs down to its last few free cells while port 0 keeps reading. The cover
point ``cover_write_avoids_read_bank`` was hit 15 times by this test at seed 23 (``make coverage``,
small folder).

Figures
-------

Lines that start with ``FIGURE`` carry the measured figures. The traffic tests print:

* copies sent and their bytes;
* cell write slots and cell read slots used per cycle, counted at the ingress and egress ports;
* the mean egress rate per port;
* the egress gap from tlast to the next first beat when the next frame was already queued (the
  time from the port's choice to its first beat), and how many such gaps exceed 24 cycles;
* the time from ingress tlast to the egress first beat, for frames that found their port idle and
  for all frames;
* the peak fill of the ingress receive FIFOs and the egress transmit FIFOs, and the longest ingress
  tready stall under tvalid.

tail_drop and random also print the copies dropped, the status at full, and how many admission
decisions came within the margins. reset_traffic prints the cycle of the reset and the copies in
flight.

Running
-------

The tests are built with Verilator from the repository root, for example for V16::

   verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 \
     -f dv/tb/v16/files.f --Mdir <build>/v16 --build-jobs 8
   <build>/v16/Vmlw_tb_v16 +TEST=uc1_line_rate +SEED=1 +verilator+rand+reset+2 +verilator+seed+1

Lint of the testbench uses ``verilator --lint-only -Wall``. Verilator reports class members as
unused signals and classes outside their own file, and both warnings are left in place for the
packages.

Every port turning over at once
-------------------------------

When several egress ports take their tlast in the same cycle, each needs a dequeue and two cell
reads before its next first beat, and the block makes one of each per cycle. The interface
specification (Egress streams) puts the last of k such ports at about 2k + 5 cycles and states that
the next first beat comes at most 43 cycles after tlast. ``turnover_all`` in the main harness
makes every port turn over in one cycle with frames of 3 to 32 cells queued behind, and checks the
gaps, the sink rules and the protected-class latency bound of the specification (Scheduling). The
V16 and V8 lists run it besides the seven tests of the table above.

Each round runs as follows:

* The sinks hold tready low. Every source sends one lead frame to its own egress port, all of one
  length, followed by one to three frames of 129 to 2,048 bytes (3 to 32 cells) with classes 0 to
  6. The round waits until every port shows the first beat of its lead and ingress has been idle
  for ``4 x NUM_PORTS + 52`` cycles, so every frame is queued.
* tready rises on every port in the same cycle, and the sinks add no backpressure of their own. The
  leads therefore take their tlast in one cycle, which the test checks. That cycle is the turnover.
* Port ``round % NUM_PORTS`` also gets a protected-class frame of 64 to 512 bytes from an idle
  source, sent at one beat per cycle. At random it is queued before the turnover, sent so that its
  tlast falls near the turnover, or sent 0 to 40 cycles after the turnover.

The sinks change every NUM_PORTS rounds, so every port takes the protected frame once with each
kind:

============ ==========================================================================================
sinks        lead frames
============ ==========================================================================================
eight-beat   Eight-beat MAC sinks on every port. Leads of 64 to 2,048 bytes, which end together because
             every sink drains at the same pace
deep         256-beat MAC sinks on every port, which take beats as fast as the block offers them.
             One-cell leads (57 to 64 bytes), which the block holds whole before tready rises
mixed        Each port eight-beat or 256-beat at random, with one-cell leads
============ ==========================================================================================

A run has 3 x NUM_PORTS rounds. The test fails when:

* at an eight-beat sink, a first beat comes more than 43 cycles after the port's previous tlast while
  a frame that was in before the turnover is still queued, at the turnover or later in the round;
* a protected-class frame has more than 64 ready cycles from E to its first beat. T and E are those
  of the specification, with the append bound A = 3 x NUM_PORTS + 5. The test cannot see when a
  port chooses, so it takes a frame as chosen by T + A when it is the frame being sent at T, or
  when it starts within 43 cycles of the tlast of such a frame that came by T + A;
* a protected-class frame queued before the turnover is not the next frame of its port;
* a sink sees tvalid low inside a frame while tready is high (eight-beat), or runs empty inside a
  frame (either kind);
* a copy is lost, a counter differs from the monitors, or the model disagrees, as in the other
  tests.

The 43-cycle bound is checked at eight-beat ports only. The gaps at 256-beat ports are printed
without a limit, because such a sink has more than eight beats in hand.

Plusargs widen the test. ``+ROUNDS`` sets the number of rounds. ``+PROTECTED_PORTS=n`` gives n ports
a protected frame in each round, spread evenly from port ``round % NUM_PORTS``, and all n are sent
together. ``+PROTECTED_PACED`` sends the protected frames at 1 Gb/s instead. ``+NAME`` replaces the
test name in the RESULT line, so that a seed or an option of a test can have a list line of its own.

Every round prints a line with the gap of its slowest port and, for each protected frame, T, E, the
first beat and the ready cycles between E and the first beat.

Results
~~~~~~~

The first table was measured before the egress paced its refills behind the work already in the
sink, and with the earlier window of the specification, under which a frame counted as already in
transmission only when its first beat came by T + 32. The list lines were run with ``make test
DIR=dv/tb/v16`` and ``DIR=dv/tb/v8``. The other runs used
builds of the same test with ``+SEED``, ``+PROTECTED_PORTS`` and ``+PROTECTED_PACED`` on the command
line.
The slowest port column gives the longest gap from the turnover to a port's next first beat, in
cycles, with eight-beat, deep and mixed sinks in that order. The protected column gives the most
ready cycles from E to a protected first beat.

======================================== ========== ============ ========== ============= ========
run                                      seeds      slowest      gaps       protected     result
                                                    port         over 43    ready cycles
======================================== ========== ============ ========== ============= ========
V16, one protected frame                 15         43, 40, 40   0          21            pass
V16, one protected frame                 41 to 52   47, 40, 40   3          20            seed 45
                                                                                          fails
V16, four protected frames               61, 63, 64 48, 42, 41   7          20            63, 64
                                                                                          fail
V16, eight protected frames              62         51, 45, 45   20         180           fails
V16, sixteen protected frames            61         37, 37, 37   0          266           fails
V16, eight protected frames at 1 Gb/s    62, 71     47, 64, 45   44         241           both fail
V8, one protected frame                  16         21, 21, 21   0          9             pass
V8, one protected frame                  31 to 40   22, 21, 21   0          13            pass
V8, two protected frames                 63 to 65   21, 21, 21   0          13            pass
V8, four protected frames                62, 66, 67 21, 21, 21   0          17            pass
V8, eight protected frames               62, 68     21, 21, 21   0          22            pass
======================================== ========== ============ ========== ============= ========

Findings:

* With one protected frame the slowest V16 port started 37 to 40 cycles after the turnover in most
  rounds, as the estimate of the specification says. When the protected frame arrived within a few
  cycles of the turnover, the slowest port took 43 cycles (seed 15), which is the limit, and 47
  (seed 45), which is past it, so line rate is lost at that port.
* More protected frames at the turnover made the gaps longer (48 cycles with four, 51 with eight).
* With eight or sixteen protected frames, a port sent a frame of another class ahead of a protected
  frame that had already arrived, and the bound of 64 ready cycles from E was broken (180, 241 and
  266 ready cycles). In the eight-frame cases E was T, because the other frame's first beat came
  later than T + 32. With sixteen frames sent at one beat per cycle the write slot is
  oversubscribed, so there the protected frame may have been enqueued later than T + 32, which the
  specification does not allow for.
* Both failures also appeared with the protected frames sent at 1 Gb/s, so they do not need a
  burst source.
* V8 stayed at 21 or 22 cycles, as the estimate says, with up to eight protected frames.
* No sink saw tvalid low inside a frame while ready, and no sink ran empty inside a frame.

``v16_turnover_late_protected`` (seed 45), ``v16_turnover_protected`` (four frames, seed 63) and
``v16_turnover_protected_half`` (eight frames, seed 62) keep these seeds in the V16 list.

With the refill pacing and the present window, all three pass, as does ``v16_turnover_all``
(``make test DIR=dv/tb/v16``):

================================= ============= ========== =============
list line                         slowest port  gaps       protected
                                                over 43    ready cycles
================================= ============= ========== =============
v16_turnover_all                  38            0          10
v16_turnover_late_protected       38            0          13
v16_turnover_protected            40            0          16
v16_turnover_protected_half       38            0          21
================================= ============= ========== =============

The other rows of the first table were run again on this RTL from the same V16 build:

======================================== ========== ============ ========== ============= ========
run                                      seeds      slowest      gaps       protected     result
                                                    port         over 43    ready cycles
======================================== ========== ============ ========== ============= ========
V16, one protected frame                 41 to 52   38           0          15            pass
V16, four protected frames               61, 64     40           0          16            pass
V16, eight protected frames at 1 Gb/s    62, 71     44 (deep)    0          28            pass
V16, sixteen protected frames            61         37           0          43            pass
======================================== ========== ============ ========== ============= ========

The 44-cycle gap was at a 256-beat sink, where no limit applies. The V8 rows were not run again.

Write slot rate
~~~~~~~~~~~~~~~

``slot_rate`` (V16 and V8) checks that the write slot takes one cell in every cycle when every
port has cells ready. Every ingress port sends one-beat frames (8 bytes, one cell each) back to back
to a rotating unicast destination, NUM_CELLS / 2 cells in all, while every egress port is paused.
Nothing is read, so no bank is taken from the writer and every cell the slot decides frees one
staging cell, and the tlast beats taken at the ports count the slot's cells. The window opens
4 x NUM_PORTS cycles after the first cell and closes when the first source has no frame left. The
test fails when the ports take fewer cells than the window has cycles, less two for its ends. The
ports are then released, and every frame must arrive, so every cell taken was written.

Egress read slot worst case
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``egress_worst_case`` (V16 and V8) drives at the ports the case in which every port's refill falls
due while every other port's start reads pile up. In each of 36 rounds all sinks are held while the
frames are queued. Even ports get two 2,048-byte frames, odd ports a one-cell lead and two or three
frames of 129 to 1,024 bytes behind it. The even sinks open in one cycle, so their cell boundaries
fall together, and the odd sinks open 66 + k cycles later with k from 0 to 33, which sweeps the odd
turnover over one cell time of the even ports. The eight-beat MAC model fails the test on any cycle
in which tvalid is low inside a frame while it is ready, and on a transmit FIFO that runs empty
inside a frame. Every gap from a tlast to the next first beat with the next frame queued must be
within 43 cycles.

The test does not reach the writer's forced bank. That needs every ready free cell in one bank,
which at the ports only a nearly full buffer gives, and the bank cannot be aimed at the refills
from the ports. The test prints FREE_CELLS before each round.

Measured by ``make test TEST=v16_slot_rate``, ``TEST=v8_slot_rate``,
``TEST=v16_egress_worst_case`` and ``TEST=v8_egress_worst_case``:

============================ ============================== ==============================
figure                       V16                            V8
============================ ============================== ==============================
cells taken per cycle        1.000 (1,668 in 1,668 cycles)  1.000 (1,860 in 1,860 cycles)
fewest in a 64-cycle block   64                             64
odd turnover gap, max        29 cycles (288 turnovers)      17 cycles (144 turnovers)
other queued gaps, max       23 cycles                      14 cycles
gaps above 43 cycles         0                              0
underruns at the MAC         0                              0
FREE_CELLS before a round    3,351 to 3,465                 3,690 to 3,775
============================ ============================== ==============================

Random tests on more seeds
~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the five random tests of the V16 and V8 lists (uc1_line_rate, cut_through,
backpressure_pause, tail_drop and reset_traffic) on ten seeds each besides those of the lists, 101 to
110 on V16 and 201 to 210 on V8, with the seed of the random initial state changed with them. All
100 runs passed. In uc1_line_rate the longest gap from tlast to the next first beat with the next
frame queued was 23 cycles on V16 and 16 on V8, and the lowest mean egress rate was 0.970 and 0.973
Gb/s per port. These seeds are not in the lists.

Pushout and isolation tests
---------------------------

A second harness, ``mlw_pushout_harness``, drives the V16 and V8 tops (``mlw_tb_pushout_v16``,
``mlw_tb_pushout_v8``) for use cases 2 and 3 and for the pushout corner cases. It reuses the MACs,
monitors, checkers, APB master, scoreboard and reference model of the main testbench. Each test
shapes its own stream by handing frames to the ingress MACs as directed frames, a few ahead. A
test can also stop a port's stream after a set number of beats, by holding tvalid low towards the
block and tready low towards the MAC until it lets go. The bound checkers of ``dv/checkers`` are
built in.

Besides the ports, the harness watches nets of the unit contract inside ``mlw_tm``: the dequeue and
pushout requests (``egress_queue_dequeue_valid`` and ``_queue``, ``admission_queue_pushout_valid``
and ``_queue``), their responses (``queue_egress_response_*`` and ``queue_admission_response_*``),
``queue_length`` and ``queue_frames``. At every pushout that is done it checks that:

* the victim is not a protected-class queue;
* the victim's ``queue_length`` after the removal is at least its RESERVE. For six cycles after a
  RESERVE write the lower of the old and new values is used, because decisions may still be in
  flight on the old one;
* no pushout is done from the second cycle after a CONTROL write that clears the pushout enable
  until the enable is written back.

It also records the ratio of the victim's length in the cycle of the request to the longest
non-protected queue in that cycle.

On every cycle no ``queue_length`` or ``queue_frames`` may exceed NUM_CELLS, and a queue never
holds more frames than cells, so a removal from an empty queue shows as soon as a count wraps. When
a dequeue request and a pushout request name the same queue in one cycle, the responses of the next
cycle must show the dequeue done and the pushout cancelled. The one exception is a queue that lost
a copy to a pushout in the five cycles before. The port may then carry a stale head, so its dequeue
may be cancelled and the pushout done, but never both done.

Every test ends like the main tests. After the drain, DROP_COUNT plus PUSHOUT_COUNT of each queue
must equal the copies that never left, PUSHOUT_COUNT must equal the pushouts seen on the response,
RX_FRAMES and TX_FRAMES must match the monitors, and FREE_CELLS and FREE_ENTRIES must read NUM_CELLS.
The model then replays the events in its port-following mode and must allow every loss.

Every pushout that is done is also written to the event log with its queue and cycle. At each one
the model removes the first copy of that queue that never left. It cannot take the head, because
the head in the model may be a copy that the egress port has already dequeued but whose first beat
has not yet reached the port. When the model holds no such copy, the block had stored a frame that
the model dropped at an open decision. That pushout is counted, and it takes the oldest such frame
of the queue out of the strict view.

A pushout needs shared free plus the promised cells at most H, or shared entries plus the promised
entries at most H_e, with shared entries as a first cell's check sees them. The model frees a
pushed-out copy's cells at once, which stands for the promise. A pushout therefore fails the test
when the model's shared free, less the cells of frames it dropped at open decisions, is above H by
more than the free-cell margin and its shared entries are above H_e by more than the entry margin
and the lag of 2 x NUM_PORTS + 4. The Pushout section of the interface specification has the engine
decide in cycle x, on shared free and held of that cycle, whether to request a removal in x+1, and
the harness logs the queue manager's response one cycle after the request. So for 2 cycles after a
RESERVE write the larger of held before and after the write is used. The free-cell margin stays,
because the model frees a copy that leaves at its port events and the specification gives no time
from those events to the free (88 cells in V16, 64 in V8).

The last remaining copy of a frame stored for several copies promises its cells, as a unicast copy
does, so the model frees them at the logged pushout in the same way. The exception is a frame whose
other copy the model still counts as being sent. The block may release that copy only after the
request, so the pushed copy's promise is withdrawn before the other release frees the cells, and for
the next 8 cycles the model leaves the frame's cells out of the shared free that it checks. The specification gives no time from the
release to the free, and 8 cycles is the model's own figure.

FREE_CELLS can be polled from a chosen cycle with ``+STATUS_TRACE_FROM=<cycle>`` in tests that make
no APB access under traffic, and the requests and responses printed with ``+PUSHOUT_TRACE``.

Every test also prints how many admission decisions the model checked exactly, for first cells and
for later cells apart. The others fell within the margins and were followed.

Use case 2 compares the block with the model running its own decisions. A subclass,
``mlw_pushout_model`` in ``mlw_pushout_pkg``, takes the block's arrivals and lets the model's egress
ports send whenever the block's ports send. When the model no longer holds the copy that the block
sent, the head of the same queue (or the port's longest queue) is sent in its place, so both drain
at the same rate. The model is run once with exact and once with quasi victim selection.

Use case 3 checks the latency bound of the interface specification (Scheduling) per protected-class
frame. E is the ingress tlast cycle T, or the tlast cycle of the frame that the egress port was
sending at T, counted from its first beat to its tlast. Only cycles with ``egress_pause`` low and
``m_axis_tready`` high count towards the 64 cycles. A frame is not measured when an earlier
protected-class frame for the same port was still waiting at T.

================================ ===========================================================================
test                             what it checks
================================ ===========================================================================
hot_spot (V16, V8)               Use case 2. 150,000 cycles. Four outputs each get 1.5 times line rate from
                                 on/off sources with geometric bursts of 20 cells on average, classes 0 to 6,
                                 and the other outputs get 20% from the remaining sources. Frame loss within
                                 10% (relative) of the model's exact pushout
isolation (V16, V8)              Use case 3. 120,000 cycles. Every source sends classes 0 to 6 at 85% load to
                                 the even outputs, and four sources add protected-class frames (10% of their
                                 frames, 64 to 512 bytes) for one output each. Classes 0 to 2 of the even
                                 outputs have a RESERVE of 40. No protected-class loss, the latency bound
pushout_toggle (V16)             The isolation traffic without protected frames. CONTROL clears the pushout
                                 enable after 25,000 cycles and sets it 25,000 cycles later. No pushout while
                                 disabled, pushouts before and after
reserve_rewrite (V16)            The hot-spot traffic. From the middle of the run, RESERVE of a random hot
                                 queue is rewritten to 0, 8, 64 or 300 every 20 to 400 cycles
own_queue (V16)                  Every source sends 1,000-byte class 0 frames to a paused output, so the only
                                 victim is the arrivals' own queue. No pushout elsewhere, and each source loses
                                 its oldest frames
small_victims (V16, V8)          1,600 one-cell frames in one paused queue, with a RESERVE of 1,600 on an idle
                                 queue to shrink the pool, then 24 maximum frames into another paused queue.
                                 None of them dropped, and no pushout of another queue
head_in_transmission (V16)       One source queues 110 frames of 1,024 bytes behind a paused output. The
                                 output resumes into a sink ready 2% of cycles, and other sources force
                                 pushouts while the head is sent. The head arrives whole and the frame behind
                                 it is pushed out
same_cycle_removal (V16, V8)     A RESERVE on an idle queue sets shared free to H + 1 with one 8-cell frame
                                 in a paused queue that is Max. A one-cell protected frame (RESERVE 0) then
                                 starts a pushout, and the port is released 0 to 47 cycles after it, swept over
                                 144 trials. At least one dequeue must meet a pushout of the one-frame queue,
                                 and the frame is then sent and not counted as pushed out. Then 25 frames of
                                 two cells sit in a paused queue with a RESERVE of 41 and the idle reserve is
                                 raised 24 cells past H. Exactly four pushouts leave 42 cells, and the length
                                 is never below 41 in any cycle
max_paused_reserves (V16, V8)    Every port paused. Every class 0 to 6 queue gets a RESERVE (28 in V16, 59 in
                                 V8) and is filled to it behind an 8-cell head, plus one 2-cell frame, so
                                 key[Max] reads 0. Every source then sends 24 frames of classes 0 to 6 to random
                                 outputs at line rate, with protected frames of 512 bytes that fill each
                                 protected queue exactly to its reserve. No protected-class loss, and some
                                 copies dropped
hot_spot_multicast (V16, V8)     hot_spot with a quarter of the hot frames sent to 2 to 4 hot outputs, and the
                                 source load cut so each hot output still gets 1.5 times line rate. Copy loss
                                 within 10% (relative) of the model's exact pushout. The model appends all
                                 copies of a frame at once and keeps no replicator FIFO, and the test prints
                                 a note when it had to replace more than a tenth of the departures
release_during_pushout (V16, V8) Two-cell frames, 240 in a paused victim queue and 104 in a paused queue
                                 whose RESERVE covers them all, so that sending one of those leaves shared
                                 free unchanged. Each of 96 trials sets shared free to H + 1, and a one-cell
                                 protected frame (RESERVE 0) takes it to H, which calls for exactly one
                                 pushout of two cells. The reserve queue's port is released for one frame 0
                                 to 31 cycles after the trigger, so in some trials its egress release lands
                                 while the pushout's cells are still promised. Every trial must make exactly
                                 one pushout and leave shared free at H + 2. FREE_CELLS and HELD_CELLS read
                                 after every trial also go to the model with exact pushout on the same
                                 events, which must agree exactly
tail_drop_reserves (V16, V8)     Pushout disabled and every port paused. Raise: maximum frames fill the pool
                                 to shared free 16 x NUM_PORTS + 200, half the sources start a maximum frame
                                 at line rate, the others follow with 1,000 to 1,500-byte frames that take
                                 the pool to its tail-drop limit, and 500 cycles later the RESERVE of an idle
                                 queue is raised by 256. Cut: NUM_PORTS / 4 maximum frames start exempt on a
                                 RESERVE of 8 x NUM_PORTS + 64 with shared free at 40, the reserve is cut to
                                 0 after 200 cycles, and every other source then sends two maximum frames.
                                 No frame of either group may be lost, and the model must find each of them
                                 admitted outside every margin
reserve_cut_repeat (V16, V8)     Pushout disabled and every port paused, shared free at 40. NUM_PORTS / 2
                                 maximum frames start exempt on a RESERVE of 16 x NUM_PORTS + 64, and
                                 200 cycles later that RESERVE is written 0, back, 0, back and 0, 20 cycles
                                 apart. An idle reserve then sets shared free to 35 x NUM_PORTS / 2 +
                                 5 x NUM_PORTS + 104 (464 in V16, 284 in V8), which covers one shortfall
                                 with the model's margins but not the three shortfalls added up. A maximum
                                 frame on another queue is then offered while the exempt frames arrive, and
                                 another after they have ended. No exempt frame may be lost, both probes
                                 must be sent, and the model must find every one of them admitted outside
                                 every margin
reserve_cut_stale (V16, V8)      Pushout disabled and every port paused. 3 x NUM_PORTS / 4 maximum frames
                                 start exempt on a RESERVE of 32 cells each plus 40, NUM_PORTS / 8 maximum
                                 frames on other queues start 150 cycles later, and the RESERVE is cut to 0
                                 60 cycles after that. Once the exempt frames have ended, while the others
                                 still arrive, a maximum frame is offered on a third queue. Shared free
                                 covers it, with the model's margins, but not with the cut's shortfall left
                                 in place. Nothing may be lost, the probe must be sent, and the model must
                                 find every frame admitted outside every margin
reserve_cut_held (V16, V8)       Pushout disabled and every port paused, six rounds. One to three queues
                                 of classes 1 to 5 get a RESERVE of 32 cells per frame charged to them
                                 plus 40 to 72, and NUM_PORTS / 4 to NUM_PORTS / 2 sources each send
                                 one frame of 18 to 32 cells, exempt on those reserves, paced or at one
                                 beat per cycle, some stopped for a while after a few beats. The other
                                 sources send random class 0 frames. An idle reserve takes held above
                                 free by the charge reserves plus 8 to 200, before the frames start or
                                 while they arrive. Each charge queue's RESERVE is then cut to 0 or to
                                 about the cells it has charged, sometimes cut, restored and cut again.
                                 No exempt frame may be lost, no DROP_COUNT of a charge queue may move,
                                 and at least one cut must leave HELD_CELLS above FREE_CELLS with cells
                                 of its frames still to come
protected_turnover (V16, V8)     Plain sinks hold tready low while every port presents a one-cell frame. A
                                 maximum frame is then queued on every port, and a protected frame of 64, 128
                                 or 512 bytes behind it on one port. tready rises on every port in one cycle,
                                 so all ports take their tlast together and choose again. One round per
                                 port. The protected frame must be the port's next frame and meet the
                                 latency bound, with E at that tlast
first_cell_raise (V16, V8)       Pushout disabled, shared free at 64 and no other traffic. A maximum frame
                                 for a paused port stops for 121 cycles after 8 to 248 beats, and 43 cycles
                                 into that stop the RESERVE of an empty queue is raised by 40 to 200. Eight
                                 rounds, four of them stopping with one cell written. FREE_CELLS must read
                                 NUM_CELLS - 32 once the frame has ended, its DROP_COUNT must not move, and
                                 the frame must leave whole
exempt_reserve_cut (V16, V8)     Pushout disabled and every port paused. The RESERVE of queue
                                 (NUM_PORTS - 1, 1) is 4,000, so held stays above free. A maximum class 0
                                 frame from port 1 for port 2 starts exempt on a RESERVE of 64, its source
                                 stops for 120 cycles after three cells, and 100 cycles into the stop that
                                 RESERVE is cut to 0 or to 10 (one list line each). FREE_CELLS must read
                                 NUM_CELLS - 32 once the frame has ended, its DROP_COUNT must not move, and
                                 the frame must leave whole when port 2 is released
owed_room (V16, V8)              Pushout disabled, every port paused and every protected-class RESERVE
                                 0. Class 1 frames fill the buffer to 120 free cells, and queues (2, 0)
                                 and (6, 0) get a RESERVE of 40, so held is 80. Exempt maximum frames
                                 for port 6 and port 2 stop after one and three cells. A maximum frame
                                 for port 2 then finds room 8 on (2, 0) and may charge only 8 cells, a
                                 maximum frame for port 5 is refused at shared free 16, and the exempt
                                 frames finish. The three admitted frames must leave whole
lowered_raise (V16, V8)          Pushout disabled and every port paused. The RESERVE of queue
                                 (NUM_PORTS - 1, 1) leaves shared free at 32. A maximum frame for port
                                 4 stops after 22 cells, RESERVE[2, 0] is raised from 0 to 40, an
                                 exempt maximum frame for port 2 stops after three cells, and the
                                 RESERVE is written back to 0. The raise keeps the 29 owed cells, so
                                 both frames must leave whole
pushout_interlude (V16, V8)      As owed_room, but protected-class frames fill the buffer to 83 free
                                 cells, so key[Max] is 0. An exempt frame for port 2 stops after three
                                 cells, then CONTROL is set, RESERVE[2, 0] written 0 and CONTROL
                                 cleared, so that frame is no longer a tail-drop frame and may be cut.
                                 An exempt frame for port 6 stops after one cell, and a maximum frame
                                 for port 5 is refused at shared free 40, below 32 plus the two exempt
                                 rests. The exempt frame for port 6 must leave whole, and no pushout
                                 may happen
last_copy_promise (V16, V8)      Every port paused. A two-copy frame of 20 to 31 cells heads queue (1, 0)
                                 with two maximum frames behind it, and port 2 has sent the other copy.
                                 Shared free is set to H + 1 and a shorter frame arrives for port 3. Six
                                 rounds, the first with a 28-cell head and a 20-cell arrival. Each must
                                 make exactly one pushout, of the head, and leave shared free at H + 1 less
                                 the arrival plus the head
================================ ===========================================================================

In owed_room, lowered_raise and pushout_interlude every step is followed by a read of FREE_CELLS
and HELD_CELLS, which must show the values that the admission rules give (for example HELD_CELLS
68 in owed_room once the frame within reserve has ended). A frame that the rules keep must leave
whole with its queue's DROP_COUNT unchanged. The buffer is filled with maximum frames from half the
sources, and then with frames from one source until FREE_CELLS reads the target.

``+PUSHOUT_TRACE`` prints every pushout with the victim's length before and after and the longest
queue. first_cell_raise, exempt_reserve_cut, owed_room, lowered_raise, pushout_interlude and
last_copy_promise run with ``+verilator+error+limit+100``, so that a failed bound-checker assertion
is printed and the test still reaches its own check. The test runner fails a run that prints an
error line in any case.

Results
~~~~~~~

The figures below come from ``make test DIR=dv/tb/pushout_v16`` and ``DIR=dv/tb/pushout_v8``, each
test on the seed of its list line.

============================================== ====================== ======================
figure                                         V16                    V8
============================================== ====================== ======================
hot_spot frame loss, block                     0.1691                 0.1872
hot_spot frame loss, model with exact pushout  0.1691                 0.1868
hot_spot loss relative to exact pushout        +0.0%                  +0.2%
mean victim length over longest queue length   0.998 (target 0.9)     1.000
isolation protected-class loss                 0 of 87                0 of 40
isolation ready cycles from E, at most         6 (bound 64)           15
isolation pushouts checked against reserves    945, none below        392, none below
pushout_toggle pushouts before, off, after     47, 1, 210
reserve_rewrite RESERVE writes and pushouts    224 and 488
same_cycle_removal one-frame meetings          3 in 144 trials        3 in 144 trials
same_cycle_removal pushouts above a reserve    4, 4 back to back      4, 4 back to back
max_paused_reserves protected-class loss       0 of 64                0 of 64
hot_spot_multicast copy loss, block            0.0887                 0.1239
hot_spot_multicast copy loss, exact pushout    0.0881                 0.1230
hot_spot_multicast loss relative to exact      +0.7%                  +0.7%
hot_spot_multicast mean victim over longest    0.996                  1.000
release_during_pushout trials, two pushouts    0 of 96                0 of 96
tail_drop_reserves frames cut, raise and cut   0 of 8, 0 of 4         0 of 4, 0 of 2
reserve_cut_repeat exempt frames cut           0 of 8                 0 of 4
reserve_cut_repeat probe in flight, after      sent, sent             sent, sent
reserve_cut_stale probe after the cut          sent                   sent
reserve_cut_held exempt frames cut             0 of 37                0 of 19
reserve_cut_held cuts with held above free     11 of 13               9 of 10
protected_turnover protected first beat        mean 8.2, most 9       mean 8.2, most 9
protected_turnover any port's first beat       most 37                most 21
first_cell_raise rounds with the frame cut     0 of 8                 0 of 8
exempt_reserve_cut frames cut, cuts to 0, 10   0 and 0                0 and 0
owed_room admitted frames whole, port 5 frame  3 of 3, refused        3 of 3, refused
lowered_raise frames whole                     2 of 2                 2 of 2
pushout_interlude port 6, port 5, port 2       sent, refused, sent    sent, refused, sent
last_copy_promise rounds with two pushouts     0 of 6                 0 of 6
============================================== ====================== ======================

The protected_turnover rows count cycles from the tlast that every port takes in the same cycle to
the next first beat, and the bound is 64.

Open findings:

* In the pushout harness the model still follows many first-cell decisions that fall within its
  margins (2,300 of 5,068 in v16_hot_spot and 1,377 of 1,916 in v16_pushout_toggle).
* In exempt_reserve_cut, owed_room and pushout_interlude the exempt frames' room (64 or 40 cells)
  is below the 32 cells that exemption needs plus the model's reserve-room margin of 36, and in
  lowered_raise shared free sits at exactly the 32 cells that a frame needs. The model therefore
  leaves those first cells open and follows the ports, so these tests rest on their own checks of
  FREE_CELLS, HELD_CELLS and DROP_COUNT. With a RESERVE of 100 in place of 64, exempt_reserve_cut
  is decided exactly on all 32 cells.
* reserve_cut_held passes on its list seeds and on seeds 2001 to 2030 on V16, and no exempt frame
  was cut on any seed of either build. On V8 seeds 2008, 2009, 2011 and 2013 fail on the model. In
  a round at one beat per cycle, the first cells of seven sources reach the ports in the same cycle
  with shared free near 150. The model takes them in port order and decides the first one (frame
  1:12 at seed 2013) outside its margins with no frame in flight. The block dropped that frame and
  counted it in DROP_COUNT. The write slot's round robin can put four or more of the other frames
  ahead of it, and shared free is then short of the 32 cells plus their rests that the tail-drop
  check needs. Frames from different ports meet in a free order, so this points at the model's
  tail-reservation margin (80 cells on V8), which covers fewer frames than can go first. The
  block's slot order in those cycles was not traced. Seed 2013 is in the V8 list as
  v8_reserve_cut_held_2013, a known failure.

Resolved findings:

* The model dropped a frame that never left at an open decision, although the block had usually
  stored it and pushed it out. Its pool then ran above the block's, and it counted 634 pushouts in
  v16_hot_spot and 647 in v8_hot_spot made while its shared free was above H by more than the
  free-cell margin. Such frames are now admitted while a logged pushout could have taken them, as
  described under Reference model, and a pushout above that bound fails the test. In
  ``make test DIR=dv/tb/pushout_v16`` no test has such a pushout (v16_hot_spot none of 857). The
  cells of frames admitted on a logged pushout count as free in the lenient view, so the model
  decides fewer cells than before: in v16_pushout_toggle it checked 540 of 1,916 first-cell and
  9,777 of 25,782 later-cell decisions exactly, against 621 of 1,916 and 10,344 of 21,729. V8 has
  not been run with this model.

* pushout_toggle, reserve_rewrite and max_paused_reserves (V16, and max_paused_reserves on V8) used
  to fail on the model's check, and the model was wrong. It took every copy that never left as
  pushed out as soon as the pool came near the headroom, often hundreds of copies in one event,
  while the Pushout section of the interface specification removes one copy per cycle and only
  while shared free plus the promised cells is at most H. In max_paused_reserves on V16 the model
  removed 382 copies in cycle 4,153, while the block's first pushout came in cycle 4,266. Its free
  count then ran ahead of the block's, so it admitted for certain later cells that the block had
  rightly cut when shared free ran out (frame 4:154 and seven more). In reserve_rewrite it placed
  only 2 of the 38 pushouts that the block made in cycles 50,055 to 50,126 after a reserve was
  raised, and then refused for certain eight frames that the block admitted and sent. In
  pushout_toggle it admitted for certain, in the tail-drop phase, frames that the block dropped
  (the first, frame 15:66, at shared free 418). 42 of the block's later pushouts found no copy in
  the model, so the block held frames that the model had dropped at open decisions, and the
  model's free count was high by their cells through the tail-drop phase. The block's pushouts are
  now logged and placed, and such frames are counted in the strict view, as described above.
* tail_drop_reserves failed on V16 and V8 on the model's check, and the model was wrong. The five
  frames it flagged on V16 (frames 0:6, 5:6 and 6:6 of the first group, and 9:6 and 11:6 of the
  load behind them) were admitted at their first cells. The model then dropped each at its first
  cell after the raise of the idle reserve (cycle 3,626 in the log), because it wrote a cell that
  is not charged only while shared free was above zero. These frames were not exempt, so the raise
  rule under Reference model applies to their later cells, and the block was right to send them.
  With the raise in the model the test passes on both builds, and no frame of either group is lost.
* small_victims and release_during_pushout pass on V16 and V8 in these runs.
* reserve_cut_repeat used to fail on V16 and V8 because the block added each cut's shortfall
  again. With the present RTL and the RESERVE-write rule of the specification it passes on V16,
  and on V8 in ``make test DIR=dv/tb/pushout_v8``, where all eleven tests pass.

Multicast tests
---------------

The multicast tests drive V16 and V8 through a harness of their own, ``mlw_multicast_harness``,
built from the same port module (``mlw_tb_ports``) and scoreboard as the main harness. Thin tops
(``mlw_tb_multicast_v16``, ``mlw_tb_multicast_v8``) connect it to the shipped tops, and the tests
are listed in ``dv/tb/multicast_v16`` and ``dv/tb/multicast_v8``. The file lists also take the
bound checkers of the design, so the block's own conservation and protocol assertions run on every
cycle.

Traffic comes from a frame source in ``mlw_multicast_pkg``. It keeps the directed queue of every
active port topped up with frames drawn from that port's profile, so the generic generator stays
stopped. A profile gives the fan-out, the frame length range, the class range, the load and an
optional frame count. The fan-out is one of:

* broadcast to every port;
* a random bitmap with at least two ports;
* a fixed number of distinct random ports;
* a fixed bitmap, which also gives unicast.

Internal nets
~~~~~~~~~~~~~

The tops read four nets of the unit contract inside ``mlw_tm`` and hand them to the harness. They
are only counted and bounded, and never used as expected values.

=================================================== ===================================================
net                                                 use
=================================================== ===================================================
``replicator_queue_append_valid``                   appends per cycle, and the longest run without one
``queue_admission_response_valid`` and ``_done``    pushouts per cycle, and the first pushout
``buffer_free_cells``                               at most NUM_CELLS, and NUM_CELLS after the drain
``queue_free_entries``                              at most NUM_CELLS, and the mean in the rate window
=================================================== ===================================================

Checks
~~~~~~

Every copy that leaves is checked by the egress monitor and the scoreboard as in the main harness:
byte-exact, sent once per destination, and in order within its queue. After the traffic stops and
the ports drain, every test reads DROP_COUNT and PUSHOUT_COUNT of every queue, and their sum must
equal the copies of that queue that never left. RX_FRAMES and TX_FRAMES must equal the monitors'
counts, and FREE_CELLS and FREE_ENTRIES must read NUM_CELLS.

The length of a quiet queue is read by writing its WATERMARK, which loads the current length, and
reading it back.

The reference model does not model the replicator FIFO limit or the time a frame waits for its
appends. Under broadcast overload both decide which copies are refused, so the model's follow mode
would report false findings there. Only ``paused_two_copy`` runs the model, in exact mode on its
own decisions, over the events up to the end of the fill, where neither effect occurs.

Tests
~~~~~

============================ ======================================================================
test                         stimulus and pass rule
============================ ======================================================================
uc4_broadcast_rate           Use case 4. Every port sends broadcast at line rate, classes 0 to 6, 64
                             to 128 bytes (64 bytes in V8, where eight ports offer only about 1.5
                             copies per cycle). Pushout starts only at the pool's headroom, so the
                             window opens 2,000 cycles after the first pushout and lasts 20,000
                             cycles. Appends in the window must be at least 0.99 per cycle (63.4
                             million per second)
uc4_mixed_rate               The same with the odd ports sending random multicast bitmaps (V16
                             only)
pushout_while_sending        A 2,048-byte frame for ports 0 and 1. Port 0 is paused and port 1 is a
                             plain sink ready 1% of cycles. A unicast flood into port 0 class 0
                             fills the pool and pushes port 0's copy out while port 1 sends. Then
                             FREE_CELLS must equal NUM_CELLS less queue 0's length less the
                             frame's 32 cells. Unicast traffic to ports 4 and up then reuses the
                             free cells for 6,000 cycles while more than 16 beats of the frame are
                             still to leave, so a cell freed early would show in its data. Once
                             port 1 has sent it, FREE_CELLS must equal NUM_CELLS less queue 0's
                             length (V16 only, because five flood ports in V8 need longer than
                             the slow sink takes)
broadcast_protected          30,000 cycles. All ports but the last two send broadcast, 64 to 512
                             bytes, classes 0 to 6, at line rate. The last two send
                             protected-class unicast to ports 3 and NUM_PORTS-2 at 30% load. No
                             protected-class copy may be lost, and some copy of the other classes
                             must be
fanout2_overload             40,000 cycles of line rate on every port, 64 to 2,000 bytes, all
                             classes, two random destinations per frame, 20% extra backpressure on
                             a quarter of the sinks
broadcast_overload           The same with broadcast, which is fan-out 16 in V16
paused_two_copy              Ports 0 and 1 are paused. The other ports send 114 two-copy frames of
                             2,048 bytes in class 0, two more than the shared pool holds. The
                             copies lost must be within two of the model's exact pushout on the
                             same events
reset_multicast              Random multicast at line rate, a reset between edges in mid-traffic,
                             then a 64-byte multicast frame on every ingress port, an idle egress
                             with tready high and an APB read of ID, all in the first cycle after
                             reset. Traffic again, and every copy after the reset is delivered or
                             counted
============================ ======================================================================

The list name is the build followed by the test (for example ``v16_uc4_broadcast_rate``).
``+CYCLES`` overrides the traffic time, or the window in the rate tests. Figure lines name the make
target that runs the test.

Results
~~~~~~~

Measured from the lists' seeds by ``make test``, with every bound checker in the build.

============================ ==========================================================================
test                         figures
============================ ==========================================================================
v16_uc4_broadcast_rate       1.000 appends per cycle (64.0 million per second), 0.731 pushouts and
                             0.269 copies sent per cycle, no cycle without an append
v16_uc4_mixed_rate           1.000 appends per cycle, 0.730 pushouts and 0.269 copies sent per cycle
v8_uc4_broadcast_rate        1.000 appends per cycle (64.0 million per second), 0.814 pushouts and
                             0.186 copies sent per cycle, no cycle without an append
v16_pushout_while_sending    FREE_CELLS 576 with 3,488 cells in queue 0 while the frame was in
                             transit, 75 of its 256 beats still to leave after the churn
v16_broadcast_protected      no protected-class copy lost, 36,571 other copies lost
v8_broadcast_protected       no protected-class copy lost, 4,242 other copies lost
v16_fanout2_overload         854 of 2,424 copies lost, five buffer turnovers
v8_fanout2_overload          254 of 1,194 copies lost, 2.5 buffer turnovers
v16_broadcast_overload       14,670 of 19,328 copies lost, five buffer turnovers
v8_broadcast_overload        2,593 of 4,880 copies lost, 2.5 buffer turnovers
v16_paused_two_copy          9 copies lost (4 frames whole and one copy of a fifth), exact pushout 8
v8_paused_two_copy           8 copies lost (4 frames, both copies each), exact pushout also 8
v16_reset_multicast          2,158 copies in flight at the reset, every later copy delivered or
                             counted
v8_reset_multicast           605 copies in flight at the reset, every later copy delivered
============================ ==========================================================================

In the V8 rate test the pushouts and the copies sent add up to the appends, so the removals set
the rate there.

Register and replicator tests
-----------------------------

The register block and the replicator have no testbench of their own. Their cases run at the top
level on the small build, through ``mlw_units_harness`` and its top ``mlw_tb_small_units``, with
the same port module, scoreboard and bound checkers as the other harnesses. The tests are listed in
``dv/tb/small_units``.

Register model
~~~~~~~~~~~~~~

``mlw_register_model_pkg`` is written from the register map and the timing rules of the interface
specification (APB). It keeps the history of every input of the register block, so it knows what a
read with its setup phase in cycle S must return:

* a status register returns its input as it was in cycle S;
* a counter returns the events of the cycles before S, counted from the cycle of its last clear,
  and stops at ``32'hFFFF_FFFF``;
* WATERMARK returns the highest queue length from its last clear up to and including cycle S;
* a configuration register returns its stored value, and a write takes effect at the edge that
  completes the transfer.

The top reads the register block's inputs and configuration outputs inside ``mlw_tm`` and the
harness feeds them to the model cycle by cycle. Every read is checked exactly against the model,
and every write is checked for PSLVERR and for the configuration outputs in the cycle that
completes it and in the cycle after.

====================================================================== ===========================================
nets inside ``mlw_tm``                                                 use
====================================================================== ===========================================
``ingress_csr_frame``, ``egress_csr_frame``, ``ingress_csr_error_*``   port counter events
``admission_csr_drop_valid``, ``_class``, ``_copies``                  drop events
``queue_admission_response_valid``, ``_done``, ``_queue``              pushout events
``buffer_free_cells``, ``queue_free_entries``, ``admission_csr_*``     status registers
``queue_length``                                                       watermarks
``csr_pushout_enable``, ``csr_class_limit``, ``csr_quantum``,          configuration outputs after a write
``csr_reserve``
====================================================================== ===========================================

The nets are checked against the ports as well. After the drain at the end of every test, the
events seen on them since the last reset must equal what the port monitors counted (frames
received, frames sent and each ingress error kind per port), and FREE_CELLS and FREE_ENTRIES must
read NUM_CELLS. The drop and pushout events of each queue must cover the copies of that queue that
never left. They may exceed them only by copies of frames with an ingress error, because copies
refused at such a frame's first cell count as drops.

Replicator monitor
~~~~~~~~~~~~~~~~~~

``mlw_replicator_monitor`` watches the hand-off from ingress (``ingress_replicator_valid_s1`` and
``_frame_s1``), the appends (``replicator_queue_append_*``) and the slot returns
(``replicator_admission_release_*``). It keeps a FIFO of pending frames per class group and checks
every append against the head frame: the lowest remaining destination port, the class, the frame
description and the slot return with the last copy. It fails a test when a frame handed over two or
more cycles earlier waits in a cycle without an append, when a protected-class frame waits behind
another class, when a FIFO would hold more than 16 frames, and when a hand-off has an empty or
out-of-range copy mask, or a multicast mark that does not match the copy count. It runs in every
test of the folder.

Counter saturation
~~~~~~~~~~~~~~~~~~

A 32-bit counter cannot be filled by traffic, so the top loads one behind the bus. The harness
names a counter by its register address, and the top writes the value into that counter's flops in
``mlw_csr_statistics`` half a cycle after a rising edge, while the block is quiet. The model takes
the loaded value as the counter's new base. The test then counts on with events from the ports.

Tests
~~~~~

============================ ======================================================================
test                         stimulus and pass rule
============================ ======================================================================
csr_reset                    Every register at its reset value and the configuration outputs after
                             reset. A random configuration, busy traffic, and then a reset in the
                             access phase of a CONTROL write. The configuration must be back at
                             reset and every register as the model says
csr_read_write               Every RW register written and read back three times in random order,
                             all ones and zeros, QUANTUM at 0, 1, 2,047, 2,048, 2,049, ``FFFF``
                             and ``107FF`` on every class, and ``paddr[1:0]`` ignored on CONTROL
                             and the last RESERVE, all under traffic
csr_errors                   A read of every word address with random low address bits, and a
                             write to every unmapped word and every read-only register, under
                             traffic. Every response against the model, then the whole map
csr_first_access             A read, a write, a counter clear and counter reads, each with its
                             setup phase in the first cycle after a reset, the last two under
                             traffic
csr_statistics               One frame of each kind alone (good, destination, length and keep
                             error), a broadcast refused by every destination in tail-drop mode, a
                             paused queue pushed out, every port at once, then clears while
                             counting under traffic with random pause, and a watermark read while
                             its queue fills, with a write in the middle
csr_saturation               RX_FRAMES, TX_FRAMES, the three error counters, a DROP_COUNT and a
                             PUSHOUT_COUNT loaded at ``FFFFFFFD``, then six events of each from
                             the ports. Each must read ``FFFFFFFF`` and stay there with more
                             events. A clear at the top must read zero, clears at the top under
                             traffic must match the model, and three frames after a clear must
                             read three
csr_header                   Every register of ``include/mlw_tm_regs.h``, through a DPI-C helper
                             that compiles the header: offset, name, access, reset value and field
                             mask against the register map and the block
csr_random                   1,500 random reads and writes, 15% of them to random addresses,
                             under traffic whose mix and pause change at random
replicator_basic             2,000 frames at 30% load, 25% protected, 20% broadcast
replicator_mixed             Two resets under traffic, then 3,000 frames at 60% load, 40%
                             protected, 30% broadcast
replicator_saturated         3,000 frames of 16 to 64 bytes, one beat per cycle, into sinks ready
                             every cycle, 40% broadcast
replicator_protected         3,000 frames at 60% load, half protected, 30% broadcast
replicator_sparse            1,000 frames at 5% load, 30% protected
replicator_reset             Three resets under traffic, then 1,000 frames at 80% load
============================ ======================================================================

The random configuration of csr_errors and csr_random draws every RESERVE from the whole field, so
the reserves can add up to far more than the buffer. Two more tests, csr_errors_bounded and csr_random_bounded, run the same
steps with each RESERVE field kept at or below NUM_CELLS / NUM_QUEUES (4 cells) and the bits above
the field random, so the reserves never add up to more than the buffer.

The busy traffic of the register tests sends 16 to 300-byte frames at line rate from every port,
20% protected, half unicast, a fifth broadcast and the rest random bitmaps, with 10% ingress errors.
The replicator tests send no errored frames, and the other frames are unicast in 40% of cases
(20% in replicator_saturated). Every delivered copy is checked by the scoreboard as in the other
harnesses. The list name is ``small_`` followed by the test (for example
``small_csr_saturation``).

Results
~~~~~~~

``make test DIR=dv/tb/small_units`` runs the sixteen tests, and all of them pass. The figures come
from the lists' seeds.

============================ ======================================================================
test                         figures
============================ ======================================================================
small_csr_statistics         80 drops and 209 pushouts counted, up to 5 counter events in one cycle
small_csr_saturation         7 counters loaded at ``FFFFFFFD`` and taken past the top
small_csr_header             64 registers of the header checked
small_csr_errors_bounded     every word address read and every refused write checked, 8,728 drops
small_replicator_basic       2,000 frames (470 protected), 4,498 appends
small_replicator_mixed       3,071 frames (1,227 protected), 7,171 appends, 2,038 pushouts
small_replicator_saturated   2,232 frames (594 protected), 4,120 appends, 4,348 drops counted
small_replicator_protected   2,971 frames (1,493 protected), 6,962 appends, 58 protected appends
                             between two copies of another frame
small_replicator_sparse      1,000 frames (306 protected), 2,241 appends
small_replicator_reset       1,232 frames after three resets, 2,750 appends
============================ ======================================================================

Findings:

* csr_errors and csr_random stopped on the admission checker's ``a_tail_drop_no_cut`` under the
  first exemption rule, because their random reserves add up to far more than the 32 cells. The
  interface specification now makes exemption need free cells to cover the frames in flight, and
  both pass.
* The register cases now run on the small build only. The V16 and V8 register maps are still read
  and written by v16_apb_registers and v8_apb_registers, but the header check and the exact checks
  of reads under traffic run on the small build alone.
* Events are driven through the ports, so the cases that the unit bench made by setting event
  inputs directly now happen only as traffic makes them. A pushout that the queue manager answers
  as not done was not forced, and an event in the same cycle as a clear is checked whenever it
  occurs but is not arranged.

Soak tests
----------

The soak tests run everything the block does at once, for a long time on fixed seeds, to find
faults that no directed test aims at. A fourth harness, ``mlw_soak_harness``, is placed by one top,
``mlw_tb_soak``, whose ``NUM_PORTS`` parameter picks the build and its design (16 for V16, 8 for V8,
4 for the small build). Each folder's file list sets it with ``-G`` and reads only its own build's
RTL. The tests are listed in ``dv/tb/soak_v16``, ``dv/tb/soak_v8`` and ``dv/tb/soak_small``. The harness uses the
port module, the scoreboard and the reference model of the main harness, and the file lists take
the bound checkers, so every assertion of the design runs. Only the ports are used.

Traffic
~~~~~~~

The harness keeps the directed queue of every ingress port topped up, and the MACs send at 1 Gb/s
with an idle gap set by the port's load (25, 50, 80 or 100%). Each frame is drawn as follows:

* length 1 to 63 bytes (10%), 64 to 256 (35%), 257 to the longest frame (45%) or the longest frame
  (10%), where the longest frame is 2,048 bytes in V16 and V8 and 512 bytes in the small build;
* class 0 to 6 at random, or the protected class with the phase's share (5 to 20%);
* a random unicast port, or with the phase's multicast share (0 to 40%) a random bitmap of at least
  two ports, broadcast in 15% of those;
* with the phase's error share (0 to 6%), one ingress error: a zero bitmap, 2,049 to 2,648 bytes,
  a bad last tkeep (``00``, ``05``, ``80``, ``FE``) or a bad tkeep on an earlier beat (``00``,
  ``0F``, ``7F``, ``FE``). The last two kinds are frames cut after some of their cells were written.

The lowest ports (four in V16, two in V8, one in the small build) are lossless ports. Each has an
eight-beat sink, is never paused, and gets protected-class frames from exactly one source (port
``p + NUM_PORTS / 2``), 64 to 512 bytes (64 bytes in the small build). Its protected queue's
RESERVE is set to 64 cells (4 in the small build) at the start and after every reset, and random
writes leave it alone. Other protected frames go to the other ports.

Each of the other ports keeps one sink for the whole run, drawn at the start: a plain sink (half of
them), an eight-beat sink or a 256-beat sink. A sink never changes mode, because a MAC that changed
mode inside a frame would lose its place in the frame. Eight-beat and 256-beat sinks, those of the
lossless ports included, take 20% extra backpressure in about half the phases. The plain sinks are ready on 30 to 100% of cycles and stall
together for 16 to 1,500 cycles at random, so tready is low for long stretches inside frames.
``egress_pause`` rises on each of these ports at random for 1 to 3,000 cycles.

Phases
~~~~~~

A run has four phases of equal length (``+PHASES`` changes the number, ``+CYCLES`` the total
traffic time, 200,000 cycles by default). Every 10 to 300 cycles of a phase the harness makes one
APB access:

===================== ====== =========================================================================
action                share  what is written or read
===================== ====== =========================================================================
RESERVE               30%    one queue, 0, 8, 16, 32, 64 or 200 cells (0 to 6 in the small build), and
                             in 30% of cases two to five writes to the same queue a few cycles apart.
                             The reserves add up to at most half the buffer
CONTROL               8%     pushout enable toggled (not in calm phases)
CLASS_LIMIT, QUANTUM  10%    a limit of 1/16, 1/4 or all of the buffer for a class 0 to 6, or a
                             quantum of 1,000 to 9,000 bytes
statistics            37%    DROP_COUNT or PUSHOUT_COUNT read, RX_FRAMES or TX_FRAMES read or cleared,
                             WATERMARK read or cleared
status                15%    FREE_CELLS, FREE_ENTRIES and MAX_QUEUE read
===================== ====== =========================================================================

The odd phases are calm: pushout stays enabled, and a RESERVE write keeps or lowers the queue's
value. The even phases toggle CONTROL and raise and lower reserves, and the phase starts in either
mode. In ``soak_tail_drop`` pushout is disabled for the whole run, also after the reset, and every
phase may raise reserves. One phase between the first and the last, drawn at random, has a reset
asserted between edges in mid-traffic, after which the lossless reserves are written again.

Each phase ends at a drain point. The sources stop, pauses are released, the plain sinks become
ready on every cycle, and the harness polls FREE_CELLS and FREE_ENTRIES until both read NUM_CELLS
with no egress tvalid. A drain that takes more than 200,000 cycles fails the test.

Checks
~~~~~~

Under traffic:

* every copy that leaves is checked by the scoreboard as in the main harness (a frame that was sent
  to that port, byte-exact, sent once, in order within its queue);
* the bound checkers of the design and the stream and APB checkers of the port module;
* a DROP_COUNT or PUSHOUT_COUNT never falls between clears, and PUSHOUT_COUNT of a protected-class
  queue is zero;
* RX_FRAMES and TX_FRAMES lie between the frames counted at the port since the clear and before the
  read. An event within 64 cycles of the clear or the read may fall on either side, because the
  specification does not give the counter's delay from the port;
* FREE_CELLS and FREE_ENTRIES are at most NUM_CELLS, and MAX_QUEUE names an existing queue and no
  protected-class queue while its key is above zero;
* no beat moves at any port for 20,000 cycles while a source has a frame, and a cycle watchdog
  bounds the run.

At every drain point:

* FREE_CELLS and FREE_ENTRIES read NUM_CELLS, HELD_CELLS and HELD_ENTRIES the sum of the
  reserves, and the key of MAX_QUEUE zero. These reads also go to the model;
* for every queue, DROP_COUNT plus PUSHOUT_COUNT since their last clear equals the copies that
  never left. A frame whose error showed after its first cell may have had copies refused at that
  cell, which the specification counts, so each such copy may add one;
* the RX_FRAMES and TX_FRAMES rule above, and ERROR_DEST, ERROR_LENGTH and ERROR_KEEP exactly
  against the ingress monitor;
* every protected frame of a lossless stream has been sent, where pushout was enabled from 1,500
  cycles before its last beat came in to 200 cycles after it, no reset came in that time, and no
  RESERVE write raised a reserve from 3,000 cycles before the last beat to 200 after it. In
  tail-drop mode a protected frame needs 32 cells of room on its queue, and a raise at a full buffer
  can hand the cells held for it to another queue, so the rule of the specification does not apply
  there. Frames outside these conditions are counted;
* then a quarter of the queues, drawn at random, have DROP_COUNT, PUSHOUT_COUNT and WATERMARK
  cleared (WATERMARK must read back zero), and a quarter of the ports their error counters.

At the end the model replays the whole event log, including the reset, in its follow mode. A
decision outside its margins must match the block. A copy that a reset cut after its first beat
left the port, so it counts as sent in the fates the model follows.

Results
~~~~~~~

Measured by ``make test DIR=soak_v16``, ``DIR=soak_v8`` and ``DIR=soak_small`` on the lists' seeds.
Each run had four drain points and one reset under traffic. Each list has a ``soak_long`` test on a
new seed (104, 204 and 304) with the default 200,000 cycles of traffic. v16_soak_long took 230 s of
wall time on one core of a heavily loaded machine.

====================== ======== ========== ============== ============ =========== ======
test                   cycles   copies     RESERVE and    lossless     first cells result
                                sent       CONTROL writes checked,     checked
                                                          outside      exactly
====================== ======== ========== ============== ============ =========== ======
v16_soak_a             286,816  9,225      593, 57        30, 45       4,242/4,880 pass
v16_soak_b             280,301  9,490      702, 39        74, 39       4,543/5,180 pass
v16_soak_tail_drop     301,977  10,177     636, 2         0, 109       2,916/5,129 pass
v16_soak_long          298,760  11,249     650, 58        106, 71      4,073/5,524 pass
v8_soak_a              253,017  4,528      709, 53        33, 9        2,753/2,753 pass
v8_soak_b              324,192  5,584      590, 62        34, 9        2,594/2,788 pass
v8_soak_tail_drop      263,147  3,941      629, 2         0, 39        2,381/2,381 pass
v8_soak_long           261,087  3,777      598, 51        41, 28       2,603/2,603 pass
small_soak_a           206,245  2,397      667, 42        23, 27       586/3,435   pass
small_soak_b           206,498  2,074      666, 44        13, 61       384/3,360   pass
small_soak_c           207,370  1,780      624, 48        35, 23       420/3,118   pass
small_soak_long        204,829  2,493      675, 50        13, 55       476/3,976   pass
====================== ======== ========== ============== ============ =========== ======

In v8_soak_a, v8_soak_long and v8_soak_tail_drop no copy was dropped, because their eight ports at
the drawn loads never filled the buffer. Counter windows, drain points and the bound checkers found
no fault of the design on these seeds.

v8_soak_b and v16_soak_long used to fail on the reference model. Both failures were the model's,
from one fault, and both tests now pass. We traced them in a build outside the lists that also
logs FREE_CELLS from the register block's input every 20 cycles as a status read, and prints the
model's free cells beside it.

* v8_soak_b. The first large step between the two came in cycle 34,195. A RESERVE write of 200
  cells to queue 11 took the model's shared free to zero, and in that one cycle the model took as
  pushed out every copy that never left and headed a queue that could be a victim, more than 480
  cells from queues 0 to 14. The block removes one copy per cycle, and only while its trigger
  holds, so it freed those cells over the following thousands of cycles. The model's free count ran
  up to 506 cells above FREE_CELLS. Once the block had pushed out the same copies the model was
  below it, and from cycle 47,348 it refused for certain frames that the block kept (7:87 first).
* v16_soak_long. The same fault. In cycle 14,687 the model's shared free first came within H plus
  its margin (88 cells), and it took 107 copies as pushed out at once, which raised its shared free
  to 427. Its free count then stayed about 320 cells above FREE_CELLS for the rest of the run. In
  cycle 257,539 it admitted broadcast frame 15:338 for certain at a shared free of 370, with
  FREE_CELLS 320 cells lower, and the block dropped or pushed out the copy for queue 19, as its
  counters showed.

The Pushout section of the interface specification has the engine remove one copy per cycle while
the trigger holds, and the model now follows pushouts that way (see Reference model). With that
rule alone, in the tracing build, the model's free count in v8_soak_b stayed within 119 cells of
FREE_CELLS, and the gap was made up of the cells of frames that it dropped at open decisions,
which its strict view already counts.

On the small build the model used to check no first cell exactly. There were two reasons:

* a first cell that every view refused still counted as open when the views differed on its copy
  mask, although the frame is dropped whole either way. In the small build nearly every refusal is
  of that kind, because a 32-cell buffer in tail-drop mode refuses every frame that is not exempt,
  and the queue-length margin (40 cells, from the longest errored frame) is above every class
  limit there. Such a decision is now certain, which gives the figures in the table;
* the margins (20 free cells, 40 cells of queue length, 72 of tail reservation and 8 entries) are
  as large as much of the 32-cell buffer, so a decision that turns on free cells or on a queue
  length is almost never outside them. The specification puts the decision at the earliest in the
  third cycle after the cell's last beat, but bounds the later end only through the round robin of
  the slot and "a few cycles" of waiting for a cell id, so these margins cannot yet be taken from
  it and stay measured.

The model still refuses a first cell for the class limit when another cell for the same queue
reached the ports in the same cycle, although the slot may serve the two in either order. This was
seen on earlier extra seeds of the small build and has not been changed.

A small build in tail-drop mode admits only exempt frames, which need 32 cells of room on the
charge queue, so a tail-drop soak there sends nothing. That variant is run on V16 and V8 only.

More seeds
~~~~~~~~~~

Every soak test of the lists was also run once on three new seeds at full length, each under its
own name (the list name followed by the seed, for example ``v16_soak_a_161``), so that the test
runner's seed of the random initial state follows from the name as for a listed test.

============================ ================ ===========================================
tests                        seeds            result
============================ ================ ===========================================
v16_soak_a                   161, 162, 163    162 and 163 pass, 161 passes since the mend of
                                              the last copy's promise
v16_soak_b                   164, 165, 166    pass
v16_soak_tail_drop           167, 168, 169    pass
v16_soak_long                170, 171, 172    pass
v8_soak_a                    261, 262, 263    pass
v8_soak_b                    264, 265, 266    pass
v8_soak_tail_drop            267, 268, 269    pass
v8_soak_long                 270, 271, 272    pass
small_soak_a                 361, 362, 363    pass
small_soak_b                 364, 365, 366    pass
small_soak_c                 367, 368, 369    pass
small_soak_long              370, 371, 372    pass
============================ ================ ===========================================

``v16_soak_a_161`` is in the V16 list. Before the mend of the last copy's promise it failed at its
second and third drain points, where the model held the copy of frame 12:245 for queue 100 that
the block had removed, with the queue's DROP_COUNT and PUSHOUT_COUNT accounting for it. It passes
since the mend. That the extra pushout of a last copy caused it is likely but was not traced.

Before the model's changes of this build, earlier sweeps ran the small build on seeds 311 to 350
and V16 and V8 on seeds 111 to 158 and 211 to 250, most at 40,000 traffic cycles. Those results
belong to the earlier model and were not repeated.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL of each of the three blocks: the
traffic manager, the replication engine (``mlw_frer_v16``) and the scheduled-traffic egress
(``mlw_tas``). It also checks that the cover points of all three are hit. It builds each test folder
once with ``--coverage-line --coverage-user`` and runs every test of the folder from that build, so
one run gives both the test results, printed as by ``make test``, and the coverage. CI runs it in
place of ``make test``. ``dv/coverage/testbench.vlt`` turns coverage off for everything under
``dv/``, so the testbench, the model and the checkers add no line or branch points. The cover points
of ``mlw_tm_cover`` are counted as user coverage all the same.

Every test writes its own data file. A failing test ends in ``$fatal`` and writes none, so only
passing tests count. ``scripts/coverage_report.py`` merges the files block by block. A block's
files are those its file lists name (``rtl/mlw_tm_v16.f``, ``rtl/mlw_tm_v8.f`` and
``rtl/mlw_tm_small.f`` for the traffic manager, ``rtl/mlw_frer_v16.f`` and ``rtl/mlw_tas.f`` for the
other two), and a test belongs to a block when its data holds a point of a file that only that
block uses. A shared file such as ``mlw_fifo`` is therefore measured in each block from that block's
own tests. One source line appears in several builds, unit benches and parameter sets, under
different instance paths and module names (``mlw_egress_port__L4``), so the script drops both and a
point counts as hit when any copy of it was hit. It then removes the excluded points and takes the
figures from ``verilator_coverage``.

Verilator counts points, not source lines. A line point is placed on each block of statements that
runs as a whole: the body of every process and function, of every ``else if`` arm and of every
``case`` item. The point carries the line range of its block, so one hit point marks all the lines
of that block as run. A branch point is placed on each side of every ``if`` (including an ``if``
without ``else``) and of every ``?:``. Continuous assignments, declarations and the conditions
themselves have no point of their own.

The target passes when, for each block:

* at least 90% of the line points are hit;
* at least 90% of the branch points are hit;
* every cover point is hit at least once.

It fails as well when a test that is not a known failure left no data file, when a passing test left
no log, and when a cover point is missing from the data, which means its checker or counter was not
built in. The figures before the exclusions are printed too. The annotated sources are written to
``<build>/coverage/annotated_<block>``, and the tests that hit each cover point to
``<build>/coverage/cover_points.txt``.

Each block counts its cover points in its own way:

============================ ======================================================================
block                        cover points
============================ ======================================================================
traffic manager              the cover properties of ``mlw_tm_cover``, read from the data files
replication engine           the names passed to ``hit()`` in ``mlw_frer_model_pkg`` and the
                             replication testbench, read from the ``cover <name>`` figures that
                             every passing test prints
scheduled-traffic egress     the counts of the ``cover counts`` figure of ``mlw_tb_tas``, which every
                             passing test prints
============================ ======================================================================

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion, one a line, with the file, a source line (or
``*`` for the whole file) and the reason. A source line is matched by its text, so edits elsewhere in
the file do not move it, and a function header stands for the whole function. An exclusion that no
longer matches anything is printed as a note. The file now excludes:

* the simulation models of the two RAM wrappers, which are not taped out;
* the constant function that sets the protected-queue mask at elaboration;
* the recovery branch of the egress port state machine for its unused encoding;
* the pointer function of ``mlw_fifo``, whose wrap branch Verilator counts after its ``return``, so
  it reads zero although the wrap is taken.

Traffic manager cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mlw_tm_cover`` is bound to ``mlw_tm`` and holds one cover property per corner case. It reads the
top's nets and four internal nets (``u_cell_buffer.bank_ready``,
``u_queue_manager.u_queue_state.append_removed``, ``u_admission.pending_q`` and
``u_admission.u_pushout_engine.cells_short``). A copy counts as being sent from its first accepted
beat to its tlast, and "full" means that the shared free cells, with the cells promised by pushouts,
are at or below the headroom H.

=================================== ==========================================================================
cover point                         event
=================================== ==========================================================================
``cover_head_in_transmission``      a pushout is done on a queue while its port is sending a copy from the
                                    same queue, so the next frame is the victim
``cover_own_queue_victim``          a pushout is done on a queue that a frame still arriving has an accepted
                                    copy for
``cover_pushout_short_of_arrival``  a pushout is done whose frame has fewer cells than a frame still arriving
                                    has already written
``cover_reserve_rewrite_full``      a RESERVE value changes while the buffer is full
``cover_reset_under_traffic``       rst_n is asserted while cells are in use
``cover_first_cycle_beat``          after a reset under traffic, an ingress beat is accepted in the first
                                    cycle after reset
``cover_first_cycle_apb``           after a reset under traffic, an APB transfer starts in the first cycle
                                    after reset
``cover_removals_one_queue``        the dequeue and pushout ports both take a request for one queue in one
                                    cycle
``cover_append_emptied_queue``      an append to a one-frame queue whose frame is removed in the same cycle
``cover_multicast_pushout_sending`` a multicast copy is pushed out while another port is sending a copy of
                                    the same frame
``cover_write_avoids_read_bank``    a cell is written while the read bank has free cells and exactly one
                                    other bank has any
``cover_error_destination``         an ingress frame with an empty destination bitmap
``cover_error_length``              an ingress frame longer than 2,048 bytes
``cover_error_keep``                an ingress frame with a bad tkeep
=================================== ==========================================================================

The figures below come from the ``make coverage`` run of ``.ci/run`` on the 8-core machine for
this build, over the tests that passed (195 of the traffic manager, 40 of the replication engine
and 39 of the scheduled-traffic egress). The failing and the known failing tests wrote no data.

========================== ============================================= ========
figure                     result                                        target
========================== ============================================= ========
traffic manager lines      447 of 447 (100.0%), 99.3% before exclusions  90%
traffic manager branches   659 of 662 (99.5%), 99.4% before exclusions   90%
traffic manager cover      19 of 19 hit (14 of the block, 5 of the APB   all
                           access stage)
replication engine lines   105 of 105 (100.0%)                           90%
replication branches       165 of 166 (99.4%)                            90%
replication cover          41 of 41 hit                                  all
scheduled-traffic lines    162 of 164 (98.8%)                            90%
scheduled-traffic branches 167 of 170 (98.2%), 98.3% before exclusions   90%
scheduled-traffic cover    14 of 14 hit                                  all
========================== ============================================= ========

``timeout_meets_control_write`` (a recovery timeout that the model cancels because the stream's
control register was written in its tick cycle) is reached by ``timeout_control_write``.

The coverage run took 1,344 s of wall time while a niced layout and a niced synthesis shared the
machine. Building the test folders takes most of it. A coverage build of the small top level took 184 s of CPU time
against 165 s for the plain build, so running the tests from the coverage build costs CI about a
tenth more than ``make test`` alone. ``cover_write_avoids_read_bank`` is hit only by
small_full_buffer_reads, because pushout keeps H shared cells free and the allocator spreads the
free cells over the banks in every other test.

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make elab``, ``make formal``, ``make coverage`` and ``make mutants``
in that order. ``make coverage`` gives the test results as well, so every test runs once, from its
coverage build. ``make lint`` also runs ``verible-verilog-format --verify`` on every file in
``rtl/`` and fails on a file that Verible's default settings would change.

Builds and runs
~~~~~~~~~~~~~~~

``scripts/run_tests.py`` verilates and compiles each test folder once and runs every test of the
folder from that build. The machine's jobs (``JOBS``, all cores by default) are handed out through a
GNU make job server. Each Verilator run, each test and each make holds one token, and every make
draws its further compile jobs from the same pipe, so a large build takes up the cores that the tests
leave free and the machine is never oversubscribed. Of the work that waits, the longest goes first.
A build counts with its longest test, because that test can only start when the build is done. The
times come from ``<build>/times.tsv``, which every run writes. Without it a build is estimated from
the size of its sources, so the builds start first, the largest first. Each build prints its wall
time and its CPU seconds.

Three settings shorten the builds without changing what is checked:

* the generated C++ is compiled at ``-O1`` instead of Verilator's ``-Os``;
* every generated file is compiled on its own (``--output-groups 0``) with Verilator's precompiled
  header, so a build spreads over the free jobs and a change recompiles only the files it touches;
* ccache is used whenever it is installed (``.ci/run`` installs it), with its cache in
  ``build/ccache``. The Verilator run-time objects are shared by every folder, and a mutant build
  finds every object of the coverage build that its fault does not change.

The compile level was chosen on the coverage builds of two folders, one job each, while the machine
was shared with other work. CPU seconds are user plus system time.

================================ ================ ================ ================
measurement                      ``-Os``          ``-O1``          ``-O0``
================================ ================ ================ ================
dv/tb/tas build                  420 s, grouped   172 s            143 s
                                 449 s, per file
dv/tb/v16 build                  not finished     416 s            246 s
tas_random_lists_a run           5.3 s            4.7 s            19.5 s
v16_cut_through run              not run          15.3 s           68.6 s
================================ ================ ================ ================

The ``-Os`` build of dv/tb/v16 was stopped after 20 minutes, while still in the first of its files.

Mutants
~~~~~~~

``make mutants`` builds into ``build/mutants/<id>/build/coverage`` with the coverage flags, the
layout and the flags of ``make coverage``, so after a coverage run the baseline builds come from the
cache. Each mutant holds one token while it is built and run, and its make takes further tokens once
fewer mutants than jobs are left. In a trial on dv/unit/egress the coverage build took 174 s, the
baseline build from the cache 19 s, and M003 (build, run and kill) 41 s, with 5 of 78 compiles
missing the cache.

Run time
~~~~~~~~

The last full ``.ci/run`` before these changes took 57 minutes on the 8-core machine: lint 9 s,
elaboration 34 s, proofs 131 s, coverage 2,234 s and mutants 1,038 s. Each build then ran with two
jobs on Verilator's concatenated groups at ``-Os``. With these changes the run for this build took
2,156 s (36 minutes): lint 12 s, elaboration 37 s, proofs 130 s, coverage 1,344 s and mutants
632 s, while a niced layout and a niced synthesis shared the machine. It has not been timed on a
quiet machine. The estimate below adds up CPU seconds and divides them by the cores, so it assumes that the job
server keeps every core busy. The longest single piece, a V16 soak run of about two minutes, is far
shorter than any total.

============================= ==================================================== ============
part                          basis                                                CPU seconds
============================= ==================================================== ============
lint, elaboration, proofs     174 s of wall time in the last full run on 8 cores   about 1,000
coverage builds               7 folders measured (tas 172, v16 416, pushout_v16    about 5,500
                              507, small 247, admission 294, queue_manager 196,
                              unit frer 72), the other 13 fitted on the size of
                              their generated C++, less the shared run-time
                              objects from ccache
coverage runs                 dv/tb/v16 (285 for its 11 tests), dv/tb/tas,         about 2,500
                              dv/tb/frer, small_units and soak_small measured,
                              the other folders estimated from their cycle counts
mutants                       M003 took 67 s of CPU with its baseline from the     about 2,600
                              cache, times 39 rows
total                                                                              about 11,600
============================= ==================================================== ============

That gives about 24 minutes on the 8-core machine and about 97 minutes on two cores.

Scheduled-traffic egress
------------------------

``mlw_tb_tas`` drives the shipped ``mlw_tas`` (8 classes, 64 list entries) only through its ports. It
was written from the Scheduled-traffic egress section of the interface specification and the top's
port list, without reading the RTL bodies. Its expected values come from ``mlw_tas_model_pkg``. The
bound checker ``mlw_tas_checker`` is compiled in.

========================== =========================================================================
module or class            role
========================== =========================================================================
``mlw_tb_tas``             the class sources, the frame table, the cycle checks and the tests
``mlw_tas_model``          registers, list change, schedule steps, hold, guard band and counters
``mlw_tas_list_times``     durations and running order of one list, and the open time after each
                           entry per class
``mlw_tas_time_source``    time_ns, 15 or 16 ns per cycle (125 ns every eight cycles), plus steps
                           now, at a planned cycle or onto a set time
``mlw_tas_mac_merge``      the express and preemptable MACs and the MAC merge sublayer below them
``mlw_axis_checker``       one per class stream and per MAC stream, shared with the traffic manager
``mlw_apb_master``         APB transfers with exactly one wait state, shared with the traffic manager
``mlw_apb_checker``        APB rules and PREADY low in reset, shared with the traffic manager
========================== =========================================================================

Sources and MACs
~~~~~~~~~~~~~~~~

Each class has a source that offers its frames in order, with tvalid held from the first beat to
the last and a random gap between frames in most tests. tuser carries the stated length on the first
beat and other bits, held while the beat waits, on later beats. The payload is the traffic manager's
header and hash with the class in place of the port, so every byte names its frame and offset. A
test can hold a frame back until a chosen cycle.

Each MAC has an eight-beat transmit FIFO and tready high while it has room, or held low up to a
cycle that the test chooses. The wire runs at 125 bytes per 64 cycles and adds preamble, padding to
60 bytes, FCS and gap. The express MAC goes first. Without preemption enable an express frame waits
for a preemptable frame on the wire to end, and the preemptable MAC starts no frame under hold.
With it set, the model of the MAC merge sublayer cuts a preemptable frame for a waiting express
frame or for ``preempt_hold`` at the first byte that the fragment rules allow:

* a fragment ends only after at least 60 data bytes, so it is 64 bytes long with its mCRC;
* at least 60 data bytes of the frame must be left, so the last fragment is 64 bytes long with
  the FCS.

A cut fragment ends with a 4-byte mCRC and the gap, and the rest of the frame resumes with an
8-byte preamble (SMD-C and fragment count) once the express MAC is idle and hold is low. A frame of
119 bytes or less is therefore never cut. The testbench tells the model the length of every frame
that it sees start, and the model fails the test when a frame on the wire ends at another length or
when a FIFO runs empty inside a frame.

Reference model
~~~~~~~~~~~~~~~

The model runs the schedule steps of the specification, one per cycle, on the time_ns of that
cycle: the switch to a pending list at its change time, the advance to the next entry after at
least three steps, the realignment when a new cycle would already be over or time_ns is before the
start of the running entry, and the start of entry 0 of the computed cycle when the realignment is
done. The computed cycle is the one that holds T(s) + 1,024 ns on the lattice of OPER_BASE_TIME and
OPER_CYCLE_TIME, extended below the base time. A gate counts as open only while the time is before
the running entry's end and no realignment waits or computes. The hold follows the five hold rules,
with the next event taken from the new list's entry 0 when a known change time comes first.
Register writes reach the model at the edge that completes them, before the step of that cycle.
HOLD_ADVANCE and RELEASE_ADVANCE writes are the exception. The step on T(k) already sees such a
write when it completes in cycle k + 1, so the testbench gives it to the model in its first access
cycle, before that cycle's step.

The change time and the realignment share one engine. A computation that takes it in step s gives
its result to the step on T(s + 67). A change asks in the step of its CONFIG_CHANGE write and a
realignment in the step that starts it, the change goes first when both ask in one step, and the
one that waits takes the engine in the step in which the other's result is given, with the time of
that step. A switch ends a realignment. From the CONFIG_CHANGE write to the step before the one
that knows the change time, every step leaves the blackout.

When a list is written for a change and when it becomes oper, ``mlw_tas_list_times`` works out the
running order of its entries, their durations and, for each entry and class, the open time that
follows the entry up to the class's next closed entry through the wrap. Each step then gives every
class its open time from T(k): the running list's part, ``(E - T(k))`` plus the table value of the
running entry, or unlimited when the class is open in every entry that runs, and, with a known
change time X at or before that, ``(X - T(k))`` plus the new list's open time from its entry 0. Every test first checks these tables against the worked example of the open
time in the specification.

Each step leaves the gate states, the open time of every class, whether the next event is a known
Set-And-Hold-MAC, the hold state and the running entry with its cycle start. The ports of cycle n
are checked against the step on T(n-3). The model also keeps the busy time of each link in eighths
of a nanosecond, with no upper limit. A start in cycle n is judged with the busy time before the
fall of cycle n, and at the end of the cycle the busy time falls by one clock cycle and then the
starts of the cycle add their W(L). Without preemption enable a start counts on both MACs, because
they share one link.

The model counts TX_FRAMES, GUARD_BAND_WAITS and LENGTH_MISMATCH in the cycle of their event. A
counter read is given the model's value at the start of its setup cycle, before that cycle's
events. A clear that completes in cycle w keeps the events of cycle w.

Checks
~~~~~~

In every cycle after reset:

* for each free MAC, the model picks the highest eligible class from the offered heads, the
  FRAME_PREEMPTION and CONTROL values of the cycle, the link busy time and the step on T(n-3).
  Without preemption enable an express start leaves the preemptable MAC without one. The first beat
  of exactly that frame must be on the MAC in the next cycle, and tvalid must stay low when no class
  is eligible. Gates, the guard band, the exemption from it, the hold, strict priority and the list
  change are therefore all checked to the cycle;
* ``preempt_hold`` equals the model's hold output;
* every class tready equals the tready of the MAC its frame is on, and is low otherwise;
* every beat on a MAC matches its frame in data, tkeep and tlast, so no frame is changed, and the
  frame table fails a frame that leaves twice or never;
* PSLVERR of every write to a writable register matches the model, which refuses admin writes while
  a change is pending and CONFIG_CHANGE writes that the specification refuses;
* every counter read returns the model's value for its setup cycle.

After traffic, gate enable is cleared, every frame must leave, and TX_FRAMES, GUARD_BAND_WAITS and
LENGTH_MISMATCH of every class are read and compared with the model. CONFIG_CHANGE reads 1 while a
change is pending and CONFIG_CHANGE_TIME reads the model's change time from the cycle after the
step that knows it.

The tests of time steps also check the settle bound. Within ``136 + 6 x OPER_LIST_LENGTH`` cycles
of the first cycle whose time holds a step, the model's step three cycles before the bound must run
the entry of the oper list that holds its time, in the cycle that holds it, with no realignment
left, and STATUS bits 15:8 read just after must name that entry. When the list switches after the
step, the bound is counted from the switch, because a switch to a change time already past makes
the new list catch up as after a step.

Tests
~~~~~

========================== ============================================================================
test                       stimulus
========================== ============================================================================
tas_registers              reset values, read-back, RO and unmapped errors, ID and BUILD, and an
                           ADMIN_LIST_LENGTH write of 0x10A, which must read back as LIST_DEPTH
tas_random_lists_a, _b     four rounds of random lists of 2 to 64 entries, cycle times from about 1 us
                           to 700 us, intervals ending short of or past the cycle time, base times in
                           the past and the future, 60 to 160 frames of 1 to 2,048 bytes on all classes
tas_random_preemption_a,   the same with random FRAME_PREEMPTION, preemption enable, HOLD_ADVANCE,
_b                         RELEASE_ADVANCE and a fifth of the entries holding or releasing
tas_list_change            six changes with base times ahead, seven cycles behind and 400 cycles behind,
                           with a frame of every class waiting across each switch
tas_hold_release           a fixed list with hold and release entries, advances of 200 and 100 ns
tas_guard_band_edge        80 class-0 frames, each offered at a random point of a 20 us window with the
                           link idle and its wire time within four bytes of the open time left, on
                           either side of it
tas_across_entries         class 3 open for 3,400 ns across two short entries, the wrap and two more,
                           with frames of 110 to 370 bytes offered at the start of that time that must
                           start at once, then a frame of 351 bytes that must start before a switch
                           into a list that keeps class 3 open
tas_busy_time              48 class-0 frames offered while a class-1 frame is on the wire, sized to
                           within two bytes of the open time left after the busy time, 32 with one
                           shared link and 16 with two links, each checked to start or wait as the
                           busy-time rule gives
tas_guard_band_exemption   600-byte frames on a preemptable and an express class with 3 us of their
                           6 us window left, before a Set-And-Hold-MAC entry, before a plain entry and
                           with preemption enable clear. Only the preemptable frame before the hold
                           may start at once
tas_entry_over             a 20 ns entry for class 7 and steps forward of 0.5 to 4 us, with class 6
                           open in every entry, so only entries already over can hold it back. No
                           class-7 frame may start
tas_time_steps             twenty forward and backward steps of time_ns under a running list
tas_step_sizes             steps of 16 ns, one cycle time and ten cycle times, each forward and back:
                           in the middle of the list, onto the base time and 16 ns either side of it,
                           from the base time, while a change computes its change time, with a known
                           change time ahead, with the CONFIG_CHANGE write in the same step, and a
                           change written while a realignment computes, with short frames kept
                           waiting on every class so every gate opening is checked. Each step must
                           settle
tas_double_step_back       eight pairs of steps back by ten cycle times or more, 20 cycles apart, under a
                           list with a class-7 window, and a class-7 frame offered after each pair must
                           start within ``136 + 6 x OPER_LIST_LENGTH`` cycles plus one cycle time
tas_fragment_hold          preemptable frames of 100 to 500 bytes on classes 0 to 6 up to a hold entry
                           and class-7 express frames, so holds meet fragments before their 60th
                           byte, in the middle and in the last 60 bytes. Each round rewrites
                           HOLD_ADVANCE to 900 or 150 ns while the list runs, so some writes land
                           just as a hold is due and the step before them must use the new value
tas_busy_time_long         five one-beat class-7 frames with tuser 4,095 raise the busy time to about
                           164,600 ns, then a 60-byte class-0 frame with at most 9,000 ns of open time
                           must wait until the busy time has fallen to 8,328 ns
tas_counter_timing         one class-5 event in a chosen cycle t, with a read set up and a clear
                           completing in each cycle from t-3 to t+3, for TX_FRAMES, LENGTH_MISMATCH
                           (a one-beat frame whose tlast waits for the express MAC's tready to rise in
                           t) and GUARD_BAND_WAITS (a 4,000 ns frame first offered in t with less
                           than that left of its window)
tas_length_mismatch        a quarter of the frames with a wrong tuser length
tas_reset_traffic          three resets under traffic, a frame offered and an APB read in the first
                           cycle after each
========================== ============================================================================

Cover points
~~~~~~~~~~~~

The testbench counts these events and prints them with the figures of every test. A test that is
named beside an event fails when the event does not occur. These counts are not among the cover
points that ``make coverage`` reports, which come from the traffic manager's cover module.

=============================== ==============================================================
cover count                     event
=============================== ==============================================================
guard band edge                 a frame with a guard band started with at most 64 ns to spare
                                (tas_guard_band_edge)
preemptable past guard band     a preemptable frame started that would not fit before the close
                                (tas_guard_band_exemption)
guard band wait                 an offered head with its gate open was refused by the guard band
                                (tas_guard_band_exemption)
across entries                  a frame with a guard band started that needs more than the rest
                                of its entry (tas_across_entries)
across the wrap                 the same past the end of the running cycle (tas_across_entries)
across a change                 the same past a known change time (tas_across_entries)
entry over                      an offered head waited while the running entry was already over
                                (tas_entry_over)
hold blocking                   a preemptable head with its gate open waited under hold
                                (tas_hold_release)
blackout                        an offered head waited while a change time was computed
both start                      both MACs started frames in the same cycle
both MACs busy                  express and preemptable frames were on the wire together
length mismatch                 a frame with a wrong tuser length left (tas_length_mismatch)
first-cycle beat                a frame was offered in the first cycle after reset
                                (tas_reset_traffic)
busy time edge                  a frame within two bytes of the busy-time limit started, and one
                                waited (tas_busy_time)
engine waits                    a change waited for a realignment's computation, and a
                                realignment for a change's (tas_step_sizes)
hold meets a fragment           hold rose before the 60th byte of a fragment, and in the last 60
                                bytes of a frame (tas_fragment_hold)
fragment cut                    a fragment was cut for hold, and for an express frame
                                (tas_fragment_hold)
=============================== ==============================================================

Results
~~~~~~~

Measured by ``make test DIR=tb/tas`` on the lists' seeds, with the RTL that counts the guard band
across entries from the open-time table. Every test passes.

========================== =============== =========== ==================================================
test                       frames started  switches,   other figures
                           and delivered   realigns
========================== =============== =========== ==================================================
tas_registers              0               0, 0
tas_random_lists_a         487             4, 0        63 starts across entries, 8 across the wrap
tas_random_lists_b         338             4, 0        14 starts across entries
tas_random_preemption_a    428             4, 0        11 fragments cut for express frames
tas_random_preemption_b    300             4, 0        10 fragments cut for express frames, 127 for hold
tas_list_change            48              6, 0
tas_hold_release           400             1, 0        136 fragments cut for hold
tas_guard_band_edge        80              1, 0        49 starts with at most 64 ns to spare
tas_across_entries         92              5, 0        32 starts across entries, 23 across the wrap,
                                                       2 across a change
tas_busy_time              96              1, 0        23 edge frames started and 25 held back
tas_guard_band_exemption   18              1, 0        3 preemptable starts past the close
tas_entry_over             144             1, 0        181 waits on an entry already over
tas_time_steps             200             1, 13
tas_step_sizes             255             22, 42      51 steps settled within the bound, 3 changes and
                                                       5 realignments waited for the engine
tas_double_step_back       64              1, 16       all eight pairs settled
tas_fragment_hold          259             1, 0        holds met 19 fragments before their 60th byte and
                                                       21 frames in their last 60 bytes, 66 cuts for
                                                       hold and 9 for express frames, express frames
                                                       waited at most 87 byte times
tas_length_mismatch        300             1, 0        64 frames with a wrong length
tas_reset_traffic          600, 597        3, 0        3 frames cut by the resets
========================== =============== =========== ==================================================

An earlier build of the block judged a start with a busy time that had already fallen for the start
cycle, which admitted a frame 5 ns too long in tas_busy_time (seed 58, cycle 691) and in
tas_double_step_back. The block now follows the rule and both tests pass.

Build time
~~~~~~~~~~

Before the changes below, the folder took 157 s of CPU time to build on a lightly loaded machine
and almost six minutes of wall time on a loaded one. Verilator itself took about 3 s (0.2 s to
elaborate and 3 s to convert). Nearly all of the rest was the C++ compile of one file, which held
every test as a single coroutine of 36,125 lines with 769 suspension points, because Verilator
expands each task at every call and the APB transfer task was called from about 40 places. That file took 83 s
alone. The per-cycle code came next at 19 s, because the payload function was expanded at every
call of the unrolled source and MAC loops.

We changed four things in the testbench, with every check kept:

* one process runs the APB transfers, and the tests hand their accesses to it in the same time step,
  so the transfer task is expanded once;
* each test runs in a fork of its own, which Verilator compiles as a separate coroutine;
* the payload of a beat is formed through a static method of a class, which Verilator does not
  expand;
* the scenarios of tas_step_sizes loop over a queue, because Verilator unrolls a loop with constant
  bounds and would repeat the body six times.

We timed the Verilator command of Running with two compile jobs (``-j 2``) and Verilator 5.052.
The two builds on the loaded machine ran one after the other with a load average of about 32 on
the 8-core machine, and the later one also holds six more tests and the open-time table of the
block.

============================================ ================ ================
figure                                       before           after
============================================ ================ ================
largest C++ file, compiled alone             83 s             15 s
build on a lightly loaded machine, wall      117 s            not measured
build on the loaded machine, wall and CPU    345 s and 176 s  174 s and 119 s
============================================ ================ ================

The C++ is now spread over six files of about the same size, so the build scales with the compile
jobs. Of the remaining CPU time, about 10 s goes to the traffic manager's reference model, which
``mlw_tb_pkg`` imports although this testbench does not use it.

Limits
~~~~~~

* STATUS is read only after reset and after the steps of the time-step tests, and the oper registers
  and oper entries are not read back.
* The checks follow the block's own rule for the guard band, W(L) plus the busy time against the
  open time. The wire of the MAC model is not compared with the gate close times, and the
  uncuttable part of a preemptable frame (the sublayer's, not the block's) is only reported, as the
  longest time an express frame waited behind a preemptable fragment.
* The specification does not say how the busy times of the two links combine when preemption
  enable changes with frames in flight. The model counts every start made while it is clear on
  both links. The random tests write CONTROL once per round, with frames possibly in flight, and
  tas_busy_time changes it only with both links idle.
* The specification does not say whether clearing gate enable frees the shared engine from a
  computation in progress. The model frees it, and no test writes CONFIG_CHANGE within 67 cycles
  of clearing gate enable.
* CONFIG_CHANGE is never written while a change is pending, so that refusal is checked only by the
  per-write PSLVERR rule and not forced.

Frame replication and elimination engine
----------------------------------------

The engine has its own top-level testbench, ``mlw_tb_frer`` in ``dv/tb/frer``. It holds the
shipped build ``mlw_frer_v16`` and the small build (``mlw_frer`` with 2 ports, 4 streams and
USER_W 1), each with its own harness ``mlw_frer_harness``. ``+BUILD=v16`` or ``+BUILD=small``
picks the harness that runs, and the other one keeps its block in reset with its clock stopped.
The model and the tests were written from the interface specification's section on the engine and
the top's port list, without reading the RTL bodies. The bound checker
``mlw_frer_checker`` is compiled in.

Each harness places, per port, a source ``mlw_frer_source``, a stream checker ``mlw_axis_checker``
on each side and the traffic manager's ``mlw_egress_mac`` as the sink, and one ``mlw_apb_master``
with its ``mlw_apb_checker``. The sink runs in plain mode, with tready high in a set share of
cycles. The MAC modes are not used, because the engine cuts through and an output frame may wait
for its input beats.

The source sends the frames queued for its port either paced at 1 Gb/s (8 bytes of preamble and
12 of gap around each frame, a beat into a 16-beat receive FIFO when its last byte has arrived) or
in bursts of one beat per cycle with random idle gaps between frames and random bubbles inside
them. tuser carries ``{user, stream_valid, stream}`` on the first beat and noise on the others.

Frame content
~~~~~~~~~~~~~

A frame's bytes are a hash of its stream, sequence number, length and byte offset, so a byte from
another frame or offset shows. A fifth of the frames carry a VLAN tag (TPID 0x8100 or 0x88A8 in
bytes 12 and 13), which moves the R-TAG offset R from 12 to 16. Bytes R and R + 1 are 0x08, 0x00
unless the frame carries an R-TAG. An R-TAG has random reserved bytes, which the block must ignore. A talker's frame of a redundant
stream is copied onto the ports of its group. Each copy can be lost, sent twice or moved by a
random jitter of a few sequence numbers, and some copies are moved by 40 numbers, past the longest
history. Half of the streams start within a few hundred numbers below 65,535, so their numbers
wrap. Tagless frames are too short, carry another EtherType, have only 0xF1 in byte R, or are
shorter than R + 6 bytes with 0xF1, 0xC1 in bytes R and R + 1. A third of the recovering streams
take tagless frames, and the others discard them.

Reference model
~~~~~~~~~~~~~~~

``mlw_frer_model_pkg`` keeps, per stream, STREAM_CONTROL, GEN_SEQ, TakeAny, RecovSeqNum, the
32-bit history, the timeout timer and the eight counters. A STREAM_CONTROL write that changes the
function or the algorithm restarts recovery. Any other write refits the history to the new length,
setting the added bits unless TakeAny is set, and every write loads the timer. The harness feeds it cycle by cycle,
with cycle 0 the first cycle after reset, in the order that the specification gives:

1. a read takes the registers as they stand at the start of its first access cycle;
2. counter clears that complete in the cycle;
3. counter events made in the cycle before, which are counted at this edge and so survive a clear;
4. the beats taken, with the cycle t in which a frame's beat 2 (or its last beat) was taken;
5. the decisions whose slot is this cycle, where a frame's slot is the first cycle of its port at
   or after t + 2 that follows the port's previous decision. A read of a counter other than
   RESETS, seen in its setup cycle S, takes the slot of S + 1, and the frames waiting on the port
   that owned it move to that port's later slots. When that port has a frame due in S + 1 and lost
   its previous slot to a read, the read takes the slot of S + 2 instead;
6. the timeout tick, in cycles numbered 1,023 modulo 1,024, which skips a stream that passed a
   frame in this cycle and counts no reset for a stream whose recovery a STREAM_CONTROL write
   restarts now;
7. the STREAM_CONTROL and GEN_SEQ writes that complete in the cycle.

A decision follows the vector or match rule of the specification, and the lost count is the number
of zero history bits shifted past the history length. A generate decision takes GEN_SEQ only for
frames of R bytes or more. The expected output of a frame is built from its input bytes and the
decision once its input is complete. A reset of the block resets the model and drops every frame
that has not left.

What is checked
~~~~~~~~~~~~~~~

* Every frame that leaves a port is the next one the model passed on that port. Its length, every
  byte inside tkeep and its tuser on every beat must match. A frame that the model discarded or has
  not decided yet fails at its tlast.
* Every frame that the model passed must leave. The test ends by draining the block, and a frame
  still owed fails the test.
* The stream checkers check tvalid and the payload held under backpressure, the tkeep form on the
  output, and tready, tvalid and PREADY low in reset.
* Once a frame has started to leave, tvalid is high in every cycle from T + 3 to its tlast, where
  T is the cycle of its input tlast, but for one cycle of a stripped frame.
* In ``stall_bound`` only, a frame decided in cycle d must have its first beat valid in d + 2 when
  the frames ahead of it on the port have left by d. A discarded frame leaves without being seen
  at the ports, so a frame right behind a discarded one is not checked. An earlier form of the
  specification promised a start within two cycles of the decision for frames decided after T.
  While that check ran in every test, 18 of the 28 failed on it, always with the frame still
  waiting at decision + 3.
* s_axis_tready is high on every port in the first cycle after reset.
* Every APB read is compared with the model, data and PSLVERR, and every write's PSLVERR as well.
  Each test ends with a read of every register of every stream.
* The line-rate test allows no cycle of tready low under tvalid, as the specification's throughput
  rule gives for paced frames of 60 bytes or more with the sink always ready.
* A test fails if one of the cover points it lists was not hit. Every test prints the count of
  each cover point it hit.

Tests
~~~~~

The tests run on both builds except where a column is empty. Seeds are fixed in
``dv/tb/frer/tests.txt``.

=========================== ============================================================ ======================================
test                        stimulus                                                     cover points required
=========================== ============================================================ ======================================
``redundant_pairs``         every stream on a pair of ports, vector and match, recover   take_any, vlan_recovered,
                            and strip, history 8 to 32, 10% loss, 5% duplicates,         duplicate_vector, duplicate_match,
                            jitter of 6 numbers, sinks ready 70%                         late_pass, jump, lost, wrap,
                                                                                         match_out_of_order,
                                                                                         strip_fewer_beats, strip_same_beats,
                                                                                         output_backpressure
``redundant_triples``       three ports per stream (V16 only), history writes of 0 to    rogue_ahead, rogue_behind,
                            12, 15% loss, 10% duplicates, 3% of copies 40 numbers        history_two, wrap, duplicate_match
                            late, frames to 1,518 bytes, sinks ready 60%
``burst_full_rate``         frames of 1 to 64 bytes back to back, sinks always ready     duplicate_vector, strip_fewer_beats
``line_rate``               paced 1 Gb/s sources, 60 to 1,518 bytes, recover, strip,     insert_extra_beat, insert_same_beats,
                            generate and match, no tready stall allowed                  duplicate_vector, strip_fewer_beats
``line_rate_short``         as line_rate with frames of 60 to 66 bytes, the shortest     as line_rate
                            that the throughput rule covers (V16 only)
``slow_sinks``              redundant pairs with sinks ready 15% and 3% of frames of     jumbo, output_backpressure,
                            9,000 to 9,216 bytes                                         input_stall
``generate``                generate streams on two ports each, 1 to 48 bytes, GEN_SEQ   generate_short, generate_wrap,
                            written near 65,535, pass streams and frames with            vlan_generated, insert_extra_beat,
                            stream_valid low, some carrying an R-TAG                     insert_same_beats, pass_function,
                                                                                         stream_not_valid, output_backpressure
``tagless``                 as redundant_pairs with 35% tagless frames of 1 to 200       tagless_short_with_type,
                            bytes                                                        tagless_discarded, tagless_taken,
                                                                                         duplicate_vector
``reset_timeout``           60 rounds of bursts, timeouts of 1 to 3 ticks, silences      timeout, decision_in_timeout_tick,
                            around the tick that takes the reset, old numbers resent,    take_any, duplicate_vector
                            then a passing and a duplicate frame aimed at that tick
``apb_registers``           reset values, unmapped holes, writes to ID, BUILD and
                            RECOVERY, field widths and the history limits, paddr[1:0],
                            counter clears after traffic, back-to-back transfers
``reset_traffic``           six resets under traffic, each followed by a beat on every   first_cycle_beat, first_cycle_transfer,
                            port and an APB read in the first cycle                      reset_cuts_frame
``control_writes``          300 register accesses under traffic, a quarter of them       control_write_meets_decision,
                            aimed so that a STREAM_CONTROL or GEN_SEQ write completes    sequence_write_meets_decision,
                            in a decision cycle of its stream or a clear meets the       clear_meets_event
                            counting of a decision's event. Aimed STREAM_CONTROL
                            writes either flip the algorithm or change only the
                            history length
``lost_after_reset``        the LOST counterexample of the recovery model and the        timeout, take_any, lost, late_pass
                            specification's example, each LOST checked against a value
                            worked out by hand, and a restart between two copies of
                            one number
``counter_reads``           200 reads aimed at the setup cycle before a waiting frame's  read_takes_slot, read_delays_decision,
                            slot, half of them of RAM counters, the rest of RESETS,      read_leaves_slot
                            other registers and holes, with generate streams on two
                            ports each
``stall_bound``             sinks always ready, sources with 35% bubbles inside frames,  strip_fewer_beats, strip_same_beats,
                            frames of 1 to 160 bytes under every function                insert_extra_beat, insert_same_beats,
                                                                                         vlan_recovered
``timeout_control_write``   a restarting STREAM_CONTROL write landing one cycle before,  timeout_meets_control_write,
                            in or one cycle after the tick cycle that takes a two-tick   timeout, take_any
                            timeout, then the written three-tick timeout after a pass
=========================== ============================================================ ======================================

The cover points are counted by the model and the harness:

============================== =======================================================================
cover point                    event
============================== =======================================================================
take_any                       a frame passes on TakeAny
duplicate_vector               vector recovery discards a frame whose history bit is set
duplicate_match                match recovery discards a frame equal to RecovSeqNum
late_pass                      vector recovery passes a frame with delta of zero or less
jump                           vector recovery passes a frame with delta above 1
lost                           a passing frame shifts out at least one zero history bit
wrap                           a vector decision whose delta crosses the 65,535 to 0 boundary
match_out_of_order             match recovery passes a frame with delta other than 1
rogue_ahead, rogue_behind      a rogue frame with positive or negative delta
history_two                    a vector decision with history length 2, the shortest
vlan_recovered                 a frame with a VLAN tag goes to recovery
vlan_generated                 a frame with a VLAN tag is given an R-TAG at byte 16
tagless_discarded              a tagless frame of a recovering stream is discarded
tagless_taken                  a tagless frame passes on a stream with take tagless set
control_write_refits_history   a STREAM_CONTROL write changes only the history length of a stream
                               whose TakeAny is clear
strip_fewer_beats              a stripped frame that leaves with one beat fewer
strip_same_beats               a stripped frame that keeps its beat count
insert_extra_beat              a generated frame that leaves with one more beat
insert_same_beats              a generated frame that keeps its beat count
generate_short                 a frame shorter than 12 bytes under generate
generate_wrap                  a frame generated with GEN_SEQ at 65,535
pass_function                  a frame of a stream under pass
stream_not_valid               a frame with stream_valid low
tagless_short_with_type        a tagless frame shorter than R + 6 bytes with 0xF1, 0xC1 in bytes R and
                               R + 1
timeout                        a stream takes a recovery reset by timeout
decision_in_timeout_tick       a stream is decided in the tick cycle in which its timer would expire
control_write_meets_decision   a STREAM_CONTROL write that restarts recovery completes in a decision
                               cycle of its stream
sequence_write_meets_decision  a GEN_SEQ write completes in a decision cycle of its stream
clear_meets_event              a counter clear completes at the edge that counts an event of it
read_takes_slot                a counter read takes a decision slot
read_delays_decision           a counter read takes the slot of a frame that was due in it
read_leaves_slot               a read of RESETS, another register or a hole has its setup cycle just
                               before a frame's slot, which the frame keeps
read_skips_slot                a read passes over the slot of a port that lost its previous slot and
                               takes the slot after it
output_backpressure            m_axis_tvalid high with m_axis_tready low
input_stall                    s_axis_tvalid high with s_axis_tready low
first_cycle_beat               a first beat taken in the first cycle after reset
first_cycle_transfer           an APB transfer whose setup phase is the first cycle after reset
reset_cuts_frame               a reset while a frame is arriving or leaving
jumbo                          a frame longer than 2,048 bytes leaves
============================== =======================================================================

The aimed cases do not rely on chance. A register write is started two cycles before the slot of a
frame that is waiting for its decision, or of a frame whose beat 2 is on the bus with tready high,
so that it completes in that slot. A clear is started one cycle later, so that it completes at the
edge that counts the decision's events. For the tick case the stream's last pass is known, so the
tick that would take its timeout is known too, and a 24-byte frame queued five cycles before that
tick is decided in it. The tick cycles (1,023 modulo 1,024) belong to the last port at both sizes.

Model checking
~~~~~~~~~~~~~~

Sequence recovery is the engine's main job, so it is model-checked with rumur from two Murphi
models in ``dv/murphi``. ``make model`` installs rumur when it is missing, turns each model into
a C checker with two threads, compiles it with ``cc -O2 -mcx16`` and runs it. A model fails on any
error, on a state space that is not explored in full, and on a run of more than 300 s. The target
is not part of CI.

``frer_recovery`` is the model of the messages. One talker numbers its frames and sends a copy of
each on two member streams. A copy can be lost, overtaken by any other copy in flight, and
duplicated (one extra copy at a time). Copies older than two frames behind the newest are dropped,
and the talker waits while RecovSeqNum lags three frames behind it, so delta never wraps
ambiguously. Sequence numbers are 3 bits wide, the smallest width that holds a history of 3, a
copy moved past a history of 2 and the signed delta, so every run wraps many times. Each run
starts from a recovery reset with the vector or the match rule and a history length of 2 or 3,
and may take one STREAM_CONTROL write that either flips the algorithm (a restart) or changes only
the history length. The reset timeout can expire in any state with TakeAny clear. Ghost state
records, for every frame still in flight or in the history, whether it passed since the last
recovery reset and whether its history bit was set by a longer history. The model checks that:

* a number inside the history that passed since the last reset is never passed again, and under
  vector recovery no number passes twice between two resets,
* the first copy of a number inside the history passes, unless a longer history added its
  position, and so does a first copy up to L - 1 ahead of RecovSeqNum,
* match recovery passes every first copy,
* the history holds exactly the numbers that passed since the reset, plus the added positions,
* every zero bit that leaves the history (one count of LOST) stands for a number that did not pass
  since the reset, and every one bit for a number that did,
* RecovSeqNum names the frame that the ghost state says it does,
* from every state the stream can catch up with the talker again (a rumur liveness property).

``frer_decision`` is the decision pipeline cycle by cycle, one rule firing per clock cycle, with
the select, decide and event stages of the unit note, the counter RAM and its cleared flags, the
last-write register, the two bypasses into the counter word register and the one into APB reads,
and the read that takes the decision slot. The RAM read sees the writes up to the end of the cycle
before it, and a read of the word written in the same cycle is undefined. In each cycle the select
stage may grant a frame of either of two streams, an APB transfer may start (a read or a clear of
a counter, or a STREAM_CONTROL write that restarts recovery), and the cycle may be a tick. Stream
0 is observed. Its counters carry values modulo 3 in two fields, PASSED and DISCARDED, and its
decisions follow the match rule on its own recovery state in flops. Stream 1 is only traffic, and
its counter data stays undefined, so a bypass that hands its data to stream 0 is an error. The
model checks that:

* no undefined RAM word or register is used,
* every counter of stream 0, read through its cleared flag, equals the counter that the
  specification's timing gives (events counted at the end of d + 1, a clear keeping the events
  counted at its edge), in every cycle,
* every APB counter read returns the counter as it stood in its first access cycle,
* TakeAny follows the same-cycle rules (a restart wins over a timeout, a passing decision wins
  over a timeout), each written separately from the pipeline's own priority logic,
* RESETS counts every timeout that the specification counts, once,
* the pipeline never deadlocks (rumur's deadlock check).

To see that the checks bite, we applied nine faults by hand to copies of ``frer_decision``: each
of the two bypasses into the counter word removed, the bypass into APB reads removed, the clear no
longer merged into an event of its stream, the stream compare of the last-write bypass removed, a
read no longer taking the slot, the cleared flags not reset by a write, and a timeout winning over
a restart or over a pass. Each gave an error. ``frer_recovery`` reported the mismatch at once when a late pass no longer set its history
bit.

================ ========= =========== =========== ============ ==============
model            states    rules fired checker run with build   make target
================ ========= =========== =========== ============ ==============
frer_recovery    158,976   1,730,880   151 s       218 s        ``make model``
frer_decision    123,930   1,314,387   110 s       224 s        ``make model``
================ ========= =========== =========== ============ ==============

These times were measured with two threads while the shared machine had a load average near 30.
On a quiet machine the same checkers ran in 17 s and 19 s. The 300 s limit applies to the checker
run.

What the models leave out
^^^^^^^^^^^^^^^^^^^^^^^^^

The recovery model was cut down to stay within five minutes on a loaded machine. Its first form
let copies fall three frames behind, which gave 1,169,600 states and took up to 142 s alone and
more than 300 s while the machine was busy. It leaves out:

* reordering past a history of 3 (copies fall at most two frames behind, which is past a
  history of 2 only),
* more than one STREAM_CONTROL write per run, writes of the timeout alone, and writes that change
  the function,
* histories longer than 3, and the 16-bit width (the rules use no bit that the width changes),
* tagless frames, pass and generate, and every counter but LOST,
* the timer itself. A timeout may expire at any time, which covers every value of T.

The decision model leaves out:

* the vector rule and the history (the recovery model has them), GEN_SEQ, and STREAM_CONTROL
  writes that keep the recovery state,
* five of the seven RAM counter fields, counter saturation and clears of RESETS,
* ports and slot ownership. A frame may be granted in any cycle that no read takes, so the order
  of ports and the rule that no port loses two slots in a row are checked in the top-level tests
  only.

Findings
^^^^^^^^

* The first form of the recovery model also checked the specification's statement that LOST reads
  at most L - 1 above the numbers really missing after a recovery reset. It gave a counterexample
  in which the first frame after a timeout is a late copy, and LOST then also counts numbers that
  passed before the timeout. The specification now states the exact count with this example, the
  model checks that count instead, and ``lost_after_reset`` replays the counterexample.
* A STREAM_CONTROL write that lengthens the history sets the added bits, so a first copy of a
  number in an added position is discarded. We decided this is the intended rule and wrote it into
  "Recovery rules", and the model exempts those positions.
* The decision model found no error in the pipeline as the unit note plans it.
* By reasoning, not by the models: under the first slot rule, a read of a RAM counter every
  NUM_PORTS cycles (or a multiple of it) took the slot of the same port each time, so that port's
  frames waited for as long as the reads went on. rumur's liveness property cannot show this,
  because it asks only that some path reaches the goal. The specification now passes such a read
  on to the next slot, so no port loses two slots in a row, and the top-level model follows that
  rule. The decision model has no slot ownership and does not check it.

Not covered
~~~~~~~~~~~

* Counter saturation at 2^32 - 1 is not reached in simulation.
* No APB transfer is cut by a reset. The resets fall between transfers, and a transfer starts in
  the first cycle after each one.
* Sources always keep the beat rules, so the rule that a broken frame does not upset later ones is
  not tested.
* The claims about the per-port buffer (NUM_PORTS + 9 beats, 4 frames, a decision within
  NUM_PORTS + 1 cycles of beat 2 plus NUM_PORTS for each read that takes the slot) are not checked
  directly. The tests check only their effect at the ports: no stall at line rate,
  exact decision cycles and no loss.

Results
~~~~~~~

On the RTL with the beat and counter RAMs and the shared APB stage, we ran ``make test
DIR=dv/tb/frer`` on the engine's final slot rule (a read passes over the slot of a port that lost
its previous one) and its start rule (first beat valid in d + 2). All 28 tests passed, including
the output stall bound of T + 3 in every test, the start rule in ``stall_bound`` and the slot rule
for counter reads in ``counter_reads`` and ``control_writes``. On the RTL before those two rules,
with the older start check in every test, 18 of the 28 tests failed on that check.

The run before the RAM change is described below. We ran ``make test DIR=tb/frer`` on the RTL of the engine's revised specification (VLAN tags, take
tagless, history 2 to 32). All 22 tests passed. In the run before it, every test passed its model
checks, and the two ``redundant_pairs`` tests failed only on tagless cover points asked of them by
mistake, since that test sends no tagless frames. The figures below are from that earlier run on
the same RTL. On the RTL before the revision,
seeds 11 to 16 of the ten tests then in the list ran on both builds. Of those 108 runs, 107 passed.
``v16_reset_traffic`` on seed 13 missed one first beat in the first cycle after a reset, which we
took for three source bubbles in a row, so bubbles are off in ``reset_traffic`` and that seed then
passed.

=========================== ======== ====== ========= ======== ======== ===============
test                        frames   left   discarded cut by   timeouts longest tready
                            in                        reset             stall (cycles)
=========================== ======== ====== ========= ======== ======== ===============
v16_redundant_pairs         18,160   11,153 7,007     0        0        32
v16_redundant_triples       21,529   8,893  12,636    0        0        40
v16_burst_full_rate         18,180   11,163 7,017     0        0        19
v16_line_rate               6,417    4,597  1,820     0        0        0
v16_line_rate_short         8,044    5,746  2,298     0        0        0
v16_slow_sinks              3,601    2,265  1,336     0        0        140
v16_generate                5,760    5,760  0         0        0        43
v16_tagless                 12,115   6,250  5,865     0        0        34
v16_reset_timeout           8,500    4,136  4,364     0        554      21
v16_apb_registers           2,352    1,124  1,228     0        0        23
v16_reset_traffic           9,838    6,405  3,302     252      0        27
v16_control_writes          9,264    7,068  2,196     0        138      28
small_redundant_pairs       2,268    1,356  912       0        0        20
small_burst_full_rate       2,275    1,364  911       0        0        4
small_line_rate             801      571    230       0        0        0
small_slow_sinks            449      280    169       0        0        114
small_generate              720      720    0         0        0        16
small_tagless               1,517    734    783       0        0        0
small_reset_timeout         1,055    523    532       0        77       0
small_apb_registers         250      134    116       0        0        0
small_reset_traffic         1,246    723    519       22       0        11
small_control_writes        1,172    963    209       0        7        0
=========================== ======== ====== ========= ======== ======== ===============

A discarded frame is a duplicate, a rogue or a tagless frame that its stream does not take. Each
test takes at most 11 s of simulation on a loaded machine, and the test folder takes about 10 to
12 minutes to build because it holds both builds.
