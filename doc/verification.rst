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

============================ ==========================================================================
module or class              role
============================ ==========================================================================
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

The harness counts the block as in reset while ``rst_n`` is low and until the third rising edge
after it rises. The checkers require s_axis_tready, m_axis_tvalid and PREADY low in those cycles.
The MACs are reset with the block. Because random initial state can hide the first falling edge of
an internal reset, the in-reset checks start one clock edge after the first reset is asserted.

Reference model
---------------

The model follows the admission rules of the specification frame by frame, with the headroom H of
32 cells (8 in the small build) and H_e of 2 x NUM_PORTS entries. Copies of a frame are ranked by
destination port for entries, and under tail drop a frame within reserve is exempt from the
shared-free check only on its charge queue's room. It keeps ``free``,
``len``, ``frames``, ``pending``, ``pending frames``, ``used``, held cells and entries, keys, the
copy mask, the charge queue and the within-reserve state of every frame, and it charges cells to the
reserve cell by cell. Cells of a copy are released as the egress port reads them, and the cells of
a frame are freed when the last copy has read them.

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
used cells        4                                         4
reserve room      4 + 32                                    36
================= ========================================= =================================

When the strict and the lenient views agree, the decision is certain and the design must match it.
Otherwise the model follows what the egress ports showed: a copy that left was accepted, and a
frame of which no copy left was dropped at the first open decision. Any mismatch is reported as a
finding:

* a copy leaves that the model does not hold (the model refused it for certain);
* a copy the model holds never leaves (the model accepted it for certain);
* a status register read while the block is quiet differs from the model.

Pushout is followed in the same way. While shared free cells or entries are within their margins
of the headroom, a queued copy that never left and heads a queue that can be a victim is taken as
pushed out.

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
======================= ====================================================================================

The V16 and V8 lists run the first seven tests, and the small list runs ``random`` and
``apb_registers``. A test's name in the list is the build followed by the test (for example
``v16_uc1_line_rate``), and every figure line names the make target that runs it. ``+APB_TRACE``
prints every APB cycle.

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
