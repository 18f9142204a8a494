Mallow-TM microarchitecture
===========================

Frames enter on NUM_PORTS AXI4-Stream slaves and are packed into 64-byte cells by the ingress
assembler. One cell per cycle passes the write slot, where the admission engine decides it and the
cell buffer gives it a cell id in a bank that the reader is not using. A completed frame goes to the
replicator, which appends one copy per cycle to the queue manager. Each egress port chooses frames
from its own NUM_CLASSES queues, the reader fetches their cells one per cycle, and a serializer turns
them back into 64-bit beats. Released copies pass a release pipeline in the queue manager, and a
frame whose last copy is released goes back to the cell buffer as one chain.

.. code-block:: text

    s_axis[P] -> INGRESS -cell-> CELL BUFFER (4 banks, link RAM A/B, free FIFOs, chain FIFO)
                   |  ^                ^ write       | read data, link -> EGRESS -> m_axis[P]
                   v  | write/drop     |             |                     ^ egress_pause[P]
                 ADMISSION ------------+             |        dequeue      |
                   |   pushout                       |   +-----------------+
                   v                                 |   v        release
                 REPLICATOR --append--> QUEUE MANAGER <---------------------
                                        (lists, entries, records, release pipeline)
    APB -> CSR (configuration, status, statistics) -> every unit

Sizes
-----

Every unit takes NUM_PORTS, NUM_CLASSES and NUM_CELLS as parameters. Identifiers and counts are
carried at full-size widths from the shared package, so a smaller build uses the low values of the
same fields.

========================== ======= ======= =======
parameter                  V16     V8      small
========================== ======= ======= =======
NUM_PORTS                  16      8       4
NUM_CLASSES                8       8       2
NUM_QUEUES                 128     64      8
NUM_CELLS (and entries)    4,096   4,096   32
victim selection           Max     tree    Max
========================== ======= ======= =======

A cell id is ``{index, bank}`` with the bank in the two low bits, so ids run densely from 0 to
NUM_CELLS-1. A frame id is the id of the frame's first cell. Queue ``q`` is port ``q / NUM_CLASSES``
and class ``q % NUM_CLASSES``, and the top class is the protected class.

Memories
--------

All memories sit behind ``mlw_sram_1p`` and ``mlw_sram_2p``. A read returns data in the cycle after
the read enable and holds it until the next read. The behavioral model returns X for a word that has
not been written since power-up and, in the two-port wrapper, for a read of the address written in
the same cycle, so a missing forward shows up in simulation. Under ``MLW_SYNTHESIS`` the wrappers
tile the IHP SG13G2 macros.

================= =================== ====== ============================ =====================
memory            size                type   written by                   read by
================= =================== ====== ============================ =====================
cell data         4 x 1,024 x 512     1P     write slot                   reader
link copy A       4,096 x 12          2P     write slot                   reader
link copy B       4,096 x 12          2P     write slot                   reclaim walker
bank free FIFO    4 x 1,024 x 10      2P     reclaim walker               allocator
chain FIFO        4,096 x 18          2P     release pipeline, drops      reclaim walker
frame record      4,096 x 36          2P     frame completion             release pipeline
release count     1,024 x 16          2P     release pipeline             release pipeline
entry copy D, P   4,096 x 43 each     2P     append                       dequeue, pushout
entry free list   2,048 x 24          2P     removal ports                append
================= =================== ====== ============================ =====================

Unit interfaces
---------------

Signals between units are named ``source_destination_meaning``. State that several units read is
named ``unit_meaning``. Suffix ``_s1`` marks the write slot. All records are packed structs of the
shared package.

Write slot
~~~~~~~~~~

The write slot has two register stages. The ingress arbiter grants one ready cell per cycle into
the look-ahead stage (``ingress_admission_valid_s0`` and ``ingress_admission_cell_s0``). The cell
moves into the slot (``ingress_admission_valid_s1`` and ``ingress_admission_cell_s1``) at the edge
where the slot is empty or fires, which the ingress signals with ``ingress_admission_advance_s0``. A
port never has more than one cell in the two stages, and a cell stays unchanged in each stage until
it moves on or fires.

* In the look-ahead stage the admission engine registers what depends only on the cell and on the
  frame in flight on its port: the class decode, the destination mask, the port's frame state and
  the rests formed from it. Only the cell itself changes its port's frame state, so these values
  are still exact when the cell is decided, however long it waits.
* In the slot the admission engine answers combinationally from its look-ahead registers and its
  own registered state. Exactly one of ``admission_ingress_write_s1`` and ``admission_ingress_drop_s1`` is high while the
  slot is valid. An abort cell (``error`` set) always gets drop. ``admission_ingress_copies_s1`` is
  the frame's accepted copy mask, the same for every cell of the frame, and is valid with write.
  ``admission_ingress_charge_s1`` is the frame's reserve charge and is valid with write on the last
  cell.
* The cell buffer answers combinationally with ``buffer_ingress_ready_s1`` and the cell id it would
  give, ``buffer_ingress_cell_s1``. Neither depends on the write request.
* The slot fires when ``valid & (drop | (write & ready))``. The ingress drives
  ``ingress_admission_fire_s1`` and ``ingress_buffer_write_s1 = fire & write``. A cell that is to be
  written but finds ready low waits in the slot, and no unit changes state for it.
* On a written cell the buffer stores the data in that cell and, when the cell is not the first of
  its frame, writes ``link[ingress_buffer_link_cell_s1] = cell`` to both link copies.
* On a dropped frame whose earlier cells were written, the ingress sends them as one chain
  (``ingress_buffer_chain_valid_s1``) in the same cycle, and the port discards to tlast.
* On a written last cell the ingress writes the frame record
  ``{tail, cells, planned copies, charge}`` (``ingress_queue_record_*``) and hands
  ``{frame id, cells, bytes, multicast, class, copies}`` to the replicator, both in the same cycle.

Appends
~~~~~~~

The replicator drives at most one append per cycle (``replicator_queue_append_*``), and the queue
manager always takes it. The admission engine watches the same signals to move a copy's cells from
pending to the queue length in the same cycle. When a frame's last copy is appended the replicator
returns its FIFO slot (``replicator_admission_release_valid``, with the FIFO it came from).

Dequeue and pushout
~~~~~~~~~~~~~~~~~~~

Both are request and response ports. A request is presented from the requester's flops, checked by
the queue manager in the same cycle against the queue state as updated by that cycle's other
operations, and answered from flops in the next cycle with ``done`` (removed) or not (cancelled) and
the removed copy's description.

* A dequeue carries the queue and the head entry the egress port expects. It is done when the queue
  is not empty and its head is that entry.
* A pushout carries only the queue and is accepted while ``queue_admission_pushout_ready`` is high.
  A pushout presented while ready is low is answered as cancelled.
  It removes the queue's current head when the queue is not empty, is not a protected-class queue,
  was not dequeued in the same cycle, and keeps ``length - head cells >= reserve``. Pushouts on one
  queue may follow each other every cycle.
* A removed copy frees its entry. A pushed-out copy is released into the release pipeline.

Queue state
~~~~~~~~~~~

``queue_frames``, ``queue_length``, ``queue_head`` and ``queue_head_valid`` are registered and show
every update of the previous clock edge. ``queue_head_valid[q]`` is high exactly when queue q holds
a copy, in the cycle after a removal as well, because the queue manager keeps each head's successor
in flops and moves it into the head at the removal. ``queue_free_entries`` counts entries that are
neither in a queue nor allocated.

Cell reads
~~~~~~~~~~

The egress decides in cycle N-1 which cell is read in cycle N and presents it from flops
(``egress_buffer_read_valid``, ``egress_buffer_read_cell``). The allocator treats that cell's bank as
busy in cycle N. The cell's link word appears on ``buffer_egress_link`` in cycle N+1 only, and its
data on ``buffer_egress_data`` in cycle N+2 only, from a register after the bank mux. When the buffer could offer no cell in cycle N because every
ready free cell was in the read bank, it raises ``buffer_egress_avoid_valid`` with that bank in
cycle N+1, and the egress must not choose a cell of that bank in that cycle. The link word read
with a frame's last cell is undefined and is never used.

Releases and chains
~~~~~~~~~~~~~~~~~~~

The egress releases a copy when it reads the copy's last cell (``egress_queue_release_*``, at most
one per cycle, always taken). The release pipeline frees a frame when its last planned copy is
released. It sends ``{head, tail, cells}`` to the buffer's chain FIFO and, in the same cycle, the
frame record to the admission engine (``queue_admission_free_*``), which returns the frame's reserve
charge. The chain FIFO takes one chain from the release pipeline and one from the write slot in a
cycle. ``buffer_queue_chain_pause`` asks the queue manager to hold its pushout port while the chain
FIFO is nearly full.

``buffer_free_cells`` counts cells in the bank free FIFOs, the fresh counters, the chain FIFO and
the walker. It is registered and falls by one at the edge of each write.

Unit notes
----------

Each unit has its own engineering notes, with its pipeline, state and latencies: "Ingress cell
assembler", "Cell buffer", "Queue manager", "Multicast replicator", "Admission and pushout engine",
"Egress scheduler and reader" and "Registers and statistics". The proofs are described in "Mallow-TM
formal verification" and the testbench in "Mallow-TM top-level verification".

Headroom
~~~~~~~~

The cell headroom H must cover the cells that can be written between a pushout decision and the
cycle in which its promise is counted, about ten cycles in this pipeline, as the admission engine's
notes derive. We keep H at 32 cells, one maximum frame, or NUM_CELLS / 4 where that is smaller. The
entry headroom H_e is 2 x NUM_PORTS, raised to 45 - NUM_PORTS for one frame period after a copy is
refused for want of an entry, so broadcast bursts on every port find room. The admission engine's
notes derive both values. The look-ahead stage lies before the decision, which
is still made in the cycle the cell is written, so it adds no cycle to either derivation.

Size
~~~~

The table gives each unit's size before layout. The first two columns count generic Yosys gates
before technology mapping (``make synth-gates``) on the RTL before the successor flops, the packed
release counts, the shortened slot path and the egress refill pacing. The V8 column gives SG13G2
cells after hierarchical synthesis with the area script (``make synth SYNTH_VARIANTS=v8``) on the
RTL before the slot register stage of the admission engine and the per-queue raise. Making the held sums and reserve terms incremental had taken the V16 admission engine
from 211,960 to 149,592 generic gates.

=============== ================== =================== ==========================
unit            V16 gates / flops  small gates / flops V8 cells / flops / buffers
=============== ================== =================== ==========================
admission       149,592 / 6,544    17,093 / 846        213,931 / 4,088 / 96,997
queue manager   106,087 / 14,995   14,848 / 5,253      169,073 / 9,432 / 84,188
registers       81,167 / 14,539    9,629 / 1,565       74,356 / 7,449 / 12,549
egress          77,624 / 21,651    14,578 / 5,029      77,850 / 11,110 / 5,644
ingress         56,992 / 18,870    13,912 / 4,744      45,739 / 9,453 / 4,105
cell buffer     6,649 / 957        40,797 / 19,950     9,693 / 957 / 701
replicator      3,781 / 1,699      3,521 / 1,672       8,805 / 1,682 / 786
whole block     481,894 / 79,257   114,380 / 39,061    599,450 / 44,173 / 204,970
=============== ================== =================== ==========================

The V8 block also holds 75 SRAM macros (24.51 mm2 in all). Its synthesis took 56 minutes on a
machine loaded about eight times over, about half an hour of it in ABC's mapping of the admission
engine. The packed release counts take one macro where the earlier count RAM took four, so the block
held 78 before. In the small build each data bank is exactly 4,096 bits, which the RAM wrapper keeps
in flops, so cell data takes most of its flops. ABC's buffer pass builds chains rather than trees on
wide fan-outs, so the buffer counts overstate what layout will keep.

V16 has no column. Its block, on the RTL before the slot register stage, finished synthesis after
about three hours on a loaded machine, nearly two and a half of them in ABC's mapping of the
admission engine, with 1,218,940 cells, 83,529 flops and 75 macros (31.50 mm2). With the slot
register stage and before the look-ahead stage, the admission engine alone at V16 size had 489,780
cells and 9,785 flops (``make synth SYNTH_VARIANTS=admission_v16``). The V8 block of this RTL has
607,145 cells and 45,613 flops (25.25 mm2, ``make synth SYNTH_VARIANTS=v8``).

Slot path at V8
~~~~~~~~~~~~~~~

Before the slot path was shortened, the admission engine synthesized alone at V8 size (``make
synth SYNTH_VARIANTS=admission_v8``, area script) missed setup by 9.280 ns at the slow corner. Its
worst path starts at the class field of the
slot cell (``ingress_admission_cell_s1``), selects each port's column of counters, adds and compares
them, ranks the copies and ends in the update of ``used_q``. Along it we count:

* 70 logic gates, which take 9.49 ns. One of them is the inverter that drives the class bit to 2,892
  loads, which alone takes 3.17 ns.
* 89 buffers and delay cells, which take 11.05 ns. ABC's area script puts a buffer after nearly every
  gate on this path. The engine's own module holds 79,625 buffers and 2,006 delay cells among its
  156,245 cells.
* The 3.906 ns input delay of the SDC.

Yosys maps every adder and comparator to a Brent-Kung prefix network before ABC, and the area
script keeps that structure, so none of them is a ripple chain. Another prefix architecture would
save a fraction of a nanosecond per adder, far less than the miss.

The delay-driven script does better on this engine. With ``make synth SYNTH_VARIANTS=admission_v8
ABC_AREA=0`` the engine has 134,770 cells (1.719 mm2, against 169,508 cells and 1.995 mm2), and
the worst setup slack is -5.166 ns at the slow corner and +3.206 ns at the fast one. Its worst path
runs from the same class field into ``write_owed_d1_q`` through 47 gates (9.49 ns) and 51 buffers
(6.94 ns). Synthesis took 45 minutes on a loaded machine.

The two passes described in the admission engine's notes brought the area-script figure of the
RTL before the slot register stage to -5.246 ns, with the worst path now from the free-entry count into the pending-frame
total. The delay-driven script has not been run on it. The register stage between the slot decision
and the counter updates that follow it has since been added, as the admission engine's notes
describe. With it the engine alone gives +0.346 ns setup slack at the slow corner and
+4.567 ns at the fast one (``make synth SYNTH_VARIANTS=admission_v8``), timed after high-fanout
buffering by gain.

The whole V8 block of this RTL, with the slot register stage and the look-ahead stage, meets setup
at both corners (``make synth SYNTH_VARIANTS=v8``). Its slack is +0.537 ns at the slow corner (from
``outcome_released`` of the admission engine's queue counters to ``change_q`` of its RESERVE
write) and +9.019 ns at the fast one. Its hold misses are those of the table below. Before the
look-ahead stage, the admission engine alone at V16 size missed by 2.944 ns at the slow corner,
from ``accepted_d1_q`` of the entry pool to the ``admission_ingress_charge_s1`` output.

The whole V8 block of the RTL before the slot register stage (``make synth SYNTH_VARIANTS=v8``)
gives these slacks:

=========== ========== ============================================================================
corner      slack (ns) worst path
=========== ========== ============================================================================
slow setup  -1.949     ``held_entries_d1_q`` to ``total_pending_frames_q`` in the entry pool
fast setup  +8.102     ``pwdata`` to ``held_cells_q`` of the admission engine
slow hold   -0.600     ``release_frame_r1`` to the release-count macro of the queue manager
fast hold   -0.295     the same path
=========== ========== ============================================================================

The netlist is timed after its high-fanout nets are buffered by gain. The repair by load location
that ``syn/timing.tcl`` used before has no locations to work with, and it left a 507-load and a
279-load net unbuffered on the slot path, which alone took 13.6 ns of the -11.578 ns it reported
(from the class field of ``ingress_admission_cell_s1`` to the same pending-frame total). The hold
misses are at macro inputs fed straight from flops, which layout repairs (see Layout).

Layout
~~~~~~

The whole block is far past what routes in an hour, so ``make pnr`` lays it out unit by unit with the
stock OpenROAD flow, from ``syn/config.mk`` and ``syn/constraints.sdc``. Every unit is timed at
15.625 ns with the port delays of the SDC (3.906 ns maximum and 0.5 ns minimum on every input and
output). A unit passes when every net is routed, the router reports no DRC violation, and no setup
or hold slack is negative at the slow or fast corner. The reset synchronizer is not laid out on its
own.

=============== ================================= ================= =======
unit            parameters                        die               macros
=============== ================================= ================= =======
admission       4 ports, 2 classes, 32 cells      40% utilization   0
registers       4 ports, 2 classes, 32 cells      40% utilization   0
egress          4 ports, 2 classes                40% utilization   0
ingress         4 ports, 2 classes, 32 cells      40% utilization   0
replicator      4 ports, 2 classes                40% utilization   0
queue manager   4 ports, 2 classes, 1,024 cells   2,400 x 2,000 um  7
cell buffer     4,096 cells                       4,500 x 6,140 um  48
=============== ================================= ================= =======

The queue manager keeps 1,024 cells, so that its entry, record and stash RAMs are macros as at full
size. The cell buffer is laid out at full size, because at 32 cells its banks become 18,000 flops.

Floorplan notes:

* Every SG13G2 SRAM macro has all its signal pins on its bottom edge and blocks Metal1 to Metal4,
  so the pins of two facing macro rows must leave through the channel between them. The macro halo
  keeps cells out of that channel. It is 40 um on the queue manager (80 um channels). On a
  1,900 x 1,500 um die with a 20 um halo the queue manager overflowed in global routing. On
  2,400 x 2,000 um with a 40 um halo its global routing ends without overflow.
* The cell buffer's macros are placed by ``syn/cell_buffer_macros.tcl``, not by the macro placer.
  Each data bit is read through a 4:1 mux of the four banks, and the macro placer grouped the eight
  macros of each bank, so one mux took its inputs from macros up to 8.6 mm apart. On that 5,600 x
  5,600 um die 178 endpoints failed setup after clock tree synthesis, the worst by 4.766 ns, and
  repair stopped at -2.670 ns with the read-data flops (``buffer_egress_data``) worst. The macro
  read takes 7.37 ns at the slow corner, which leaves too little of the cycle for such wires. The
  four banks of each slice now form one column, and facing rows share a 350 um channel. The link,
  free-list and chain macros sit in two facing rows between the two halves of the data array, each
  RAM as a 2 x 2 block of facing macros. From the left edge the blocks are link copy A, the free
  lists, link copy B and the chain FIFO, so the walker's path from link copy B to the free lists
  stays short.
* The link word (``buffer_egress_link``) leaves the cell buffer in the cycle of the macro read. Its
  path holds the clock insertion delay at link copy A, the macro access (7.24 to 7.35 ns at the slow
  corner), the block mux and the wire to the pin, against the 11.47 ns that the output delay and
  the clock uncertainty leave. ``syn/cell_buffer_pins.tcl`` therefore places the pins of the read
  port, the link output, the allocator answer, the link write and the clock on the left edge, in
  the channel in front of link copy A (y from 2,900 to 3,230 um). With freely placed pins the clock
  entered at the lower right corner, the insertion delay at the macros was 3.9 to 4.3 ns, and the
  link outputs failed by 1.536 ns after repair. The read-bank-to-write-cell path
  (``egress_buffer_read_cell`` to ``buffer_ingress_cell_s1``) also crossed the die twice and failed
  by 0.23 ns before clock tree synthesis. With the clock at the middle of the left edge, a trial
  clock tree on the same placement gave about 1.1 ns less insertion delay.
* ``syn/cell_buffer_rows.tcl`` cuts the rows 40 um beside and 20 um above and below each macro,
  and a hard placement blockage keeps cells out of the 100 um in front of each pin edge, so the
  middle 150 um of every channel holds cells. The 200 um gaps where two macros turn their backs to
  each other hold rows too. Clock tree synthesis puts the leaf buffer of the four banks of a column
  at their centroid, which lies in such a gap. With rows cut 100 um above and below every macro,
  detailed placement could reach no row from there and the run stopped after clock tree synthesis.
* The latency balancer of clock tree synthesis delays the whole macro clock tree by a chain of
  buffers, to match the insertion delay of the register tree. In the cell buffer that chain held
  six buffers and about 0.8 ns, and it only costs the link read slack, because the link ends at a
  port timed against the ideal clock. ``syn/cell_buffer_cts.tcl`` removes the chain right after
  clock tree synthesis, and the repair that follows times the flop-to-macro and macro-to-flop paths
  on the tree as it is then. On the same placement the link's slack before repair went from
  -0.412 ns to -0.117 ns.
* Global placement of the cell buffer runs without its routability mode. Macros cover most of the
  die, so the congestion estimate never reached its target and the retries only cost time.
* The macros get their own grid, with Metal5 stripes across their Metal4 supply straps taken up to
  the TopMetal1 stripes of the core grid. VDD! and VDDARRAY! both join VDD.
* Setup is repaired to a margin of 0.2 ns and hold to 0.2 ns. Hold repair adds 578 (admission
  engine) to 6,357 (egress) buffers per unit. The 0.5 ns minimum input delay is shorter than the
  clock tree's insertion delay of about 0.9 ns, so every path from an input to a flop needs them.

No unit has a passing ``make pnr`` result on the present RTL. The runs described here were made
with ``FLOW_CORES=2``, several at a time, on an 8-core machine whose load average stood between 10
and 29, and each was stopped by the 2-hour limit of ``make pnr`` or by us in detailed routing. The
table gives the last stage each reached and the worst slow-corner setup slack the flow reported
there, from estimated parasitics. Hold closed at clock tree synthesis and global routing in every
run. The replicator passed on an earlier RTL (9,748 cells, 0.147 mm2, 51% utilization, no DRC
violation, every net routed, setup +8.093 and +10.160 ns, hold +0.286 and +0.194 ns at the slow and
fast corners), and its present RTL was not laid out. The registers were not laid out on this RTL.

=============== ================================================ ================================
unit            last stage reached                               worst setup slack, slow corner
=============== ================================================ ================================
admission       pin access of detailed routing (2-hour limit)    -0.71 ns after global route
ingress         routed without violations after 1 h 52 min,      +3.29 ns after global route
                then antenna repair's second route
egress          detailed route iteration 3, about 6,400          +0.38 ns after global route
                violations
queue manager   detailed route iteration 1, 24,892 violations    +0.33 ns after global route
cell buffer     routed without violations, then antenna          -0.150 ns after global route
                repair's second route (2-hour limit)
=============== ================================================ ================================

The admission engine's miss is its through path from the slot inputs to
``admission_ingress_charge_s1``, which has only the 7.6 ns that the two port delays and the clock
uncertainty leave. The slot answers in the cycle of the cell, as the specification requires, so
this path stays in the unit and must be shortened in the RTL.

We saw where the time goes in the ingress and egress runs:

* Synthesis to clock tree took 8.5 minutes (ingress) and 10.6 minutes (egress).
* Pin access runs twice, once in global routing and again in detailed routing, and uses about one
  core. Each run took 12 to 26 minutes, while the global route itself took 12 seconds.
* Iteration 0 of detailed routing took 33 (ingress) and 36 (egress) CPU minutes and left 18,607
  and 20,449 violations, nearly all Metal2 spacing and shorts. On the ingress, iterations 1 to 4
  took 31, 30, 21 and 1 CPU minutes and left 8,532, 7,343, 438 and 0 violations. Antenna checking
  then found 14 violations, and the repair starts another detailed route with its own pin access.
* Global routing puts almost every wire on Metal2 and Metal3. Metal4 and Metal5 carry under 1% of
  their capacity, so the Metal2 tracks that also serve pin access are the crowded ones.

The egress's worst path after global routing runs from the ``queue_egress_response_queue`` input
through the port's response match and the read-slot arbiter to a port's ``cells_left`` register.
Hold repair placed five delay cells on it, which cost 3.3 ns at the slow corner, because the same
inputs also reach flops through short paths.

In the queue manager, clock tree synthesis finds hold misses of up to 2.126 ns at the data inputs of
the frame record and entry macros, and hold repair closes them, so the hold misses that synthesis
reports at macro inputs are repaired in layout.

The cell buffer row is a run on the present floorplan without the removal of the macro clock's
delay chain. Its worst path is the link output (``buffer_egress_link[11]``). Repair left it at
+0.082 ns after clock tree synthesis, and it fell to -0.150 ns after global routing, with four
endpoints failing. Global routing ended with no overflow on 33,076 instances, detailed routing
reached no violation after its third pass, and antenna checking found 2 violations, whose repair
route was stopped by the 2-hour limit. With the delay chain removed, the same flow reached
+0.268 ns of setup slack and +0.201 ns of hold slack after clock tree synthesis and +0.205 ns and
+0.200 ns after global routing, routed without violations, and was stopped by the 2-hour limit in
its fourth round of antenna repair (191, 12 and 4 violations after the first three).

Layout of the replication engine and the scheduled-traffic egress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two further blocks are laid out whole, each at a reduced size of its own parameters, with the
same flow, SDC and pass rule as the traffic manager's units. A unit-by-unit layout would put a
3.906 ns port delay on both ends of every path between units, where the real block has none, so we
keep each block in one piece and shrink only what repeats. At their shipped sizes the replication
engine has 270,282 cells, 41,709 flops and seven 64-word macros (4.654 mm2, ``make synth
SYNTH_VARIANTS=frer``) and the scheduled-traffic egress has 104,677 cells (``make synth
SYNTH_VARIANTS=tas``). Both are far past what routes in two hours here.

=============== ============= ====================================== =================== ======
variant         top           parameters                             die                 macros
=============== ============= ====================================== =================== ======
frer_reduced    ``mlw_frer``  2 ports, 32 streams, 19 user bits      1,807 x 1,807 um    7
tas_reduced     ``mlw_tas``   2 classes, 64 list entries             1,887 x 1,887 um    2
=============== ============= ====================================== =================== ======

The sizes are chosen so that every storage keeps the form it has at full size:

* The replication engine keeps 32 streams, because its counter RAM (32 words of 224 bits) then
  stays on seven 2P_64x32 macros. At 16 streams the RAM wrapper would keep it in flops. Each port's
  beat buffer is in flops at every port count, so two ports keep the port, parser, packer and the
  slot rotation of the decision pipeline.
* The scheduled-traffic egress keeps 64 list entries, because its open-time table (2 x LIST_DEPTH
  rows) then stays on the 1,024-word macros. At 32 entries the table would move to the 64-word
  macros. Two classes give a 34-bit row, so the table keeps one 2P_1024x32 and one 2P_1024x16
  macro, as the 136-bit row at full size uses both types. The two lists stay in flops.

Both variants pass slang and Verilator ``-Wall`` lint at these parameters. The die comes from the
common 40% utilization, and the macro halo is 40 um, as on the queue manager.

Neither layout has finished. Runs of ``make pnr PNR_VARIANTS=frer_reduced`` and
``PNR_VARIANTS=tas_reduced`` with ``FLOW_CORES=2`` on the loaded machine reached global routing
without overflow and were stopped by the 2-hour limit, or by us, in detailed routing, where the
scheduled-traffic egress left 77,916 violations at 40% of its first pass. There is therefore no
routed netlist, no DRC count and no extracted timing for either block. The table gives the last
figures that the flow reported (after global routing, from its estimated parasitics).

=============================== ================== ==================
figure                          frer_reduced       tas_reduced
=============================== ================== ==================
cells after synthesis           64,803             70,770
instances after global routing  81,109             81,788
hold buffers at CTS             8,655              8,080
global route overflow           0                  0
worst setup slack               +0.19 ns           +0.19 ns
setup and hold violations       0                  0
elapsed to global route         113 min            101 min
CPU time to global route        81 min             70 min
=============================== ================== ==================

Instances include tap cells. The hold buffers are most of the growth after synthesis. After clock
tree synthesis the clock reaches the flops about 1.9 ns after the clock pin, and 7,421 (replication
engine) and 6,806 (egress) endpoints missed hold before repair. Global routing took over an hour in
both runs, 46 minutes of it in pin access for the replication engine, and detailed routing repeats
pin access, which took about 35 minutes in the resumed runs. The run times were measured on 2 cores
of a loaded machine. No run on 8 cores has been made, so we have no measured figure against the
2-hour limit on 8 cores.

Gate-level check
~~~~~~~~~~~~~~~~

``make gls`` runs the flow's synthesis of the small build in Icarus with the standard cell models of
the PDK. Every flop starts at X, and the test first checks that the outputs show it. Its
testbench (``mlw_tm_gls_tb``) then checks the following:

* s_axis_tready, m_axis_tvalid and PREADY are low while ``rst_n`` is low and up to the third rising
  edge after it rises, and every tready, tvalid, tlast, PREADY and PSLVERR is known in every cycle
  from the first reset on.
* In the first cycle after reset every port takes a beat, and an ID read set up in that cycle is
  served with one wait state.
* A 64-byte class-0 frame from port 0 to port 1, and then a 150-byte protected-class frame from
  port 2 to ports 1 and 3, arrive beat by beat with their tkeep and tlast. Port 3 is ready every
  other cycle and must hold its beat while it waits. No other port sends.
* RX_FRAMES, TX_FRAMES, FREE_CELLS (32) and FREE_ENTRIES (32) read as the two frames leave them,
  and an unmapped read and a write to ID answer PSLVERR.

``make gls-layout`` runs the same test on the laid-out build, the small build with the routed
netlists of the admission engine, registers, egress, ingress and replicator in place of their
synthesized modules. These five are laid out at the small build's size. The queue manager and the
cell buffer are laid out at larger sizes, so they enter as synthesized. ``make gls-layout`` fails
when a routed netlist is missing, so it runs after ``make pnr``.

The replication engine and the scheduled-traffic egress have their own tests, ``make gls-frer``
and ``make gls-tas``, on their synthesized shipped builds, and ``make gls-frer-layout`` and
``make gls-tas-layout`` on their routed netlists at the reduced sizes of their layout variants
(2 ports and 2 classes). The SRAM macros of these blocks run on X-pessimistic models in
``dv/gls/mlw_gls_sram_models.sv``. An unknown enable, address or mask makes the words it may touch
unknown, a read of a word that the other port writes in the same cycle returns X, and a DLY input
that is not 1 or a BIST enable that is not 0 fails the run. Both tests check reset as above, with
``preempt_hold`` among the controls of the scheduled-traffic egress.

* ``mlw_frer_gls_tb`` passes a frame outside any stream in the first cycle after reset, inserts an
  R-TAG under generate with the output ready every other cycle, passes a VLAN-tagged frame under
  recover and strip with its R-TAG removed and discards its duplicate from another port. m_axis_tuser
  must match on every beat. It then reads GENERATED, GEN_SEQ, RECOVERY, PASSED, DISCARDED, TAGLESS
  and STREAM_CONTROL.
* ``mlw_tas_gls_tb`` starts a frame in the first cycle after reset on the express MAC under
  backpressure, one on the preemptable MAC after a FRAME_PREEMPTION write and one with a wrong
  tuser length, and reads TX_FRAMES, GUARD_BAND_WAITS and LENGTH_MISMATCH of every class. It then
  runs a two-entry list from base time 0 in which the express class is open for 6,000 ns of every
  10,000. CONFIG_CHANGE_TIME must be the next cycle start after the CONFIG_CHANGE write, a frame
  of the open class must start inside its window with room for its wire time, and a frame of a
  closed class must wait until gate enable is cleared.

We ran these checks on the RTL of this build, synthesized by the flow with the area script.

========================= ================= ============ =================================================
check                     netlist           Icarus run   result
========================= ================= ============ =================================================
``make gls``              257,119 cells     34 s         pass
``make gls-tas``          104,677 cells,    34 s         pass
                          5 SRAM macros
``make gls-frer``         271,080 cells,    32 s         pass
                          7 SRAM macros
``make gls-layout``       not run           none         no routed netlist of the five units
``make gls-frer-layout``  not run           none         no routed netlist
``make gls-tas-layout``   not run           none         no routed netlist
========================= ================= ============ =================================================

No routed netlist of the five units or of the two reduced blocks had been written when we ran
these, so the layout checks have not run. We ran the tests at the reduced sizes on the synthesized
netlists of the layout variants instead. mlw_tas at 2 classes (70,770 cells, 2 SRAM macros) and
mlw_frer at 2 ports (64,903 cells, 7 SRAM macros) pass.
