Ingress cell assembler
======================

The ingress (``mlw_ingress``) holds one ``mlw_ingress_port`` per AXI4-Stream slave and the write
slot that all ports share. A port packs beats into 64-byte staging cells and checks every frame for
the ingress errors. The slot takes one staged cell per cycle in round robin, presents it to the
admission engine and the cell buffer, and keeps the per-port frame state that turns written cells
into links, frame records and replicator hand-offs.

Port
----

Each port has two staging cells, used as a two-entry FIFO. The write pointer names the cell being
filled and the read pointer the head cell, which is the one offered to the slot. A beat is written
into the write cell at its beat position, byte 0 in bits 7:0. The cell is marked full at the edge
that takes its eighth beat or tlast, and the write pointer moves on. Its header carries first, last,
the class and destination map sampled on the first beat of the frame, and the fill in bytes.

======================== ======================================================================
state                    meaning
======================== ======================================================================
``entry_full[1:0]``      the staging cell holds a complete cell
``entry_cell[1:0]``      cell header (``slot_cell_t``)
``entry_data[1:0]``      8 x 64 bits, not reset
``write_pointer``        cell being filled
``read_pointer``         head cell
``beat_index``           next beat position in the write cell
``in_slot``              the head cell is in the write slot
``running``              low in reset and for one cycle after it
``expect_first``         the next beat starts a frame
``discard``              beats are thrown away up to tlast
``frame_errored``        the frame in progress already had an error
``frame_beats``          beats of the frame so far, stops at 256
``frame_class``,         tuser of the first beat
``frame_destinations``
======================== ======================================================================

tready is ``running & ~entry_full[write_pointer]``, so it is low only while both staging cells are
full, and it comes straight from flops. ``running`` is reset with the unit and set by the first
clock edge after reset. With the two synchronizer flops of the top, tready therefore rises after the
third edge following the release of ``rst_n``, and a beat offered in the first cycle after reset is
taken as a first beat. A staging cell that leaves the slot is free at the same edge, so tready is
high again in the next cycle.

The head cell requests the slot while it is full and not already in the slot. The request comes from
flops, so it does not depend on the stream inputs or on the slot answers.

Write slot
----------

The slot is a three-stage pipeline.

========= ===================================================================================
stage     work
========= ===================================================================================
grant     ``mlw_rr_arbiter`` over the port requests, pointer one past the winner
s0        look-ahead register: the granted port's cell header and a one-hot port select
s1        slot register: the cell of s0, its header and port select, decided and written
========= ===================================================================================

The s0 register takes the s1 cell's place when the slot is empty or fires
(``ingress_admission_advance_s0``), and the grant is registered into s0 when s0 is empty or
advances. A new cell can therefore enter each stage at the edge where the previous one leaves, and
the slot passes one cell per cycle. The admission engine registers its own look-ahead values of the
s0 cell on the same advance.

``in_slot`` of a port is set at its grant and cleared when its cell fires in s1, so a port has at
most one cell in s0 and s1 together. The port that fires has ``in_slot`` set in that cycle and so
cannot be granted at the same edge. A port's cells therefore enter s0 at most every third cycle,
and at least three ports with ready cells are needed to fill every slot cycle. A port that takes
a beat in every cycle fills a full cell every eighth cycle, so the slot still serves it more than
twice as fast as it fills cells.

In s1 the answers of the admission engine and the cell buffer are combinational inputs.

* ``fire = valid & (drop | (write & ready))``. A cell waiting for ready stays in the slot unchanged.
* ``ingress_buffer_write_s1 = fire & write``. The 512-bit data is an AND-OR select of the head
  staging cells by the registered one-hot port, so the wide path starts at flops.
* The slot port's head cell leaves its staging FIFO at the fire edge.

Note that ``fire`` depends on the admission decision in the same cycle and enables the s0 and
s1 registers, the arbiter pointer and the port staging flags. This is the only path from another
unit's combinational answer into ingress flops.

Frame state
~~~~~~~~~~~

The slot keeps, per port, the state of the frame whose cells are passing it. It is read and written
only for the slot port.

============== =========================================================================
field          meaning
============== =========================================================================
``head``       frame id, the cell id of the first written cell
``tail``       the last written cell
``cells``      cells written so far, 0 when no frame is open
``bytes``      sum of the fills of the written cells
============== =========================================================================

On each fire the slot drives the following, all in the cycle of the fire.

============================== ==================================================================
event                          outputs
============================== ==================================================================
written cell, not first        ``link[tail] = cell`` (``ingress_buffer_link_s1``)
written last cell              frame record ``{tail = cell, cells, planned, charge}`` at the frame
                               id, and the hand-off ``{frame id, cells, bytes, multicast, class,
                               copies}``. ``planned`` is the number of bits in
                               ``admission_ingress_copies_s1``, and multicast is planned above 1
dropped cell, cells written    partial chain ``{head, tail, cells}``
============================== ==================================================================

``cells`` returns to zero at a written last cell and at any drop.

Latency
~~~~~~~

Let the last beat of a frame be taken in cycle T. The last cell requests the slot in T+1, can be in
s0 in T+2 and in s1 in T+3. When the port wins the arbitration at once and the buffer is ready, the
frame record and the hand-off are driven in T+3. A port waits at most NUM_PORTS-1 other cells for
its grant, and each of them can wait in s1 for ready. The statistics pulses come one cycle after
the beat that decides them.

Drops and errors
----------------

When the slot answers drop for a cell that is not the last of its frame, the port clears the other
staging cell, whether it is complete or still being filled, because it holds the same frame. Unless
tlast has already been taken, the port then discards beats up to and including tlast.

The errors are checked on every taken beat until the frame has one, also while the frame is being
discarded after a drop. On one beat the destination error is checked first, then length, then keep.

=============== ========================================================================
kind            shows on
=============== ========================================================================
destination     the first beat, with a destination map of zero
length          a beat with any tkeep bit set after 256 beats of the frame, which is the
                beat that carries byte 2,049. A beat with tkeep zero carries no byte.
keep            a tkeep of zero, a tkeep not of the form ``2^n - 1``, or a tkeep other than
                all ones on a beat without tlast
=============== ========================================================================

Before the error every beat of the frame had tkeep all ones, so 256 beats are exactly 2,048 bytes.
The error is counted once, on ``ingress_csr_error_<kind>``, and the port discards to tlast. An
errored frame never gives a ``ingress_csr_frame`` pulse. Every other frame gives one when its tlast
is taken, whether it was admitted or not. What else happens depends on how far the frame got.

* No cell of the frame has entered the slot. The port drops the frame locally: the cell being
  filled is cleared, and so is a complete first cell that waits in staging. The admission engine
  never sees the frame. A head cell granted in the cycle of the error counts as entered.
* A cell of the frame has entered the slot. The cell being filled becomes an abort cell
  (``error`` and ``last`` set, ``first`` clear, the frame's class and destinations, fill zero) and
  is presented through the slot like any cell. The admission engine answers drop, which unwinds the
  frame, and the slot releases the written cells as a partial chain.
* The frame is already being discarded after a drop. Only the count is made.

Verification
------------

``mlw_ingress_port_checker`` and ``mlw_ingress_checker`` are bound to the port and to the unit. They
check tready low in reset and tied to the staging state, the source rule that a beat is held until
it is taken, that a port never has a second cell granted while one is in s0 or s1, that the s0 cell
stays stable until it advances and reaches s1 unchanged, that the slot cell and its data stay
stable until they fire, that fire, write and link follow the slot answers,
exactly one frame record and one hand-off per written last cell, a partial chain for every dropped
cell after written cells, and the admission contract (exactly one of write and drop, drop for an
abort cell).

The unit testbench (``dv/unit/ingress``) drives every port with random frames of 1 to 2,300 bytes,
with random idle beats, random tuser on later beats and the three kinds of error. An admission
model answers each new slot cell once, refuses copies or drops later cells at set rates, and turns a
waiting write into a drop when its cell pool is empty. A buffer model hands out cell ids from a
pool with a set ready rate. Each slot cell is matched against the frame it must come from, and its
header and data are compared with the frame as sent. Links are followed from the frame id to the
tail, records, hand-offs and partial chains are compared with the cells written, and at the end
every cell must be back in the pool and every statistics pulse accounted for.

======================== =====================================================================
test                     stimulus
======================== =====================================================================
ingress_mixed            errors, drops, refusals, buffer ready 50%, two resets under traffic
ingress_basic            no errors or drops, idle beats, buffer always ready
ingress_backpressure     back-to-back beats, buffer ready 30%
ingress_admission_drops  refused first cells and dropped later cells
ingress_errors           40% errored frames with drops
ingress_error_stress     60% errored frames, back-to-back beats, buffer ready 40%
ingress_rate             all ports back to back with frames up to 512 bytes, the slot must take
                         a cell in at least 97% of the cycles in which every port has frames to
                         send (scaled by NUM_PORTS / 8 below eight ports)
ingress_reset            four resets under traffic, tready checked across each release
ingress_one_beat         all ports back to back with frames of one beat, every cell a first and
                         last cell, the slot must take a cell in at least 97% of the cycles in
                         which every port has frames to send
======================== =====================================================================

The testbench builds at every size with ``-G``. All tests pass at V16, V8 and the small size.
