Cell buffer
===========

The cell buffer (``mlw_cell_buffer``) stores cell data in four single-port banks, keeps the two
copies of the link memory, offers a free cell to the write slot every cycle and takes released
chains back. It has four submodules:

==================== =========================================================================
module               contents
==================== =========================================================================
mlw_bank_allocator   write bank choice, tie pointer, read-bank avoidance request
mlw_free_list        one per bank: fresh counter and free FIFO of returned indices
mlw_ram_fifo         two-port RAM FIFO behind a two-entry flop buffer, one or two pushes a cycle
mlw_reclaim_walker   walk of the head chain through link copy B, one cell a cycle
==================== =========================================================================

A cell id is ``{index, bank}`` with the bank in the two low bits. The memories store only the low
``log2(NUM_CELLS)`` bits of an id, so the small build keeps every memory in flops.

Memories
--------

================== ============== ==== ==================================================
memory             words x bits   type full-size tiling
================== ============== ==== ==================================================
cell data, bank b  1,024 x 512    1P   8 x RM_IHPSG13_1P_1024x64 per bank
link copy A        4,096 x 12     2P   4 x RM_IHPSG13_2P_1024x16
link copy B        4,096 x 12     2P   4 x RM_IHPSG13_2P_1024x16
free FIFO, bank b  1,024 x 10     2P   1 x RM_IHPSG13_2P_1024x16 per bank
chain FIFO         2 x 2,048 x 18 2P   2 x RM_IHPSG13_2P_1024x32 per half
================== ============== ==== ==================================================

The full build uses 32 single-port and 16 two-port macros. The RAM wrappers tile depth in blocks of
1,024 words, with the output mux steered by a block select that is registered with the read. Width
is tiled in 64-bit slices on the single-port macro and in 32-bit slices plus at most one 16-bit
slice on the two-port macros. Port A of a two-port macro writes and port B reads. The DLY inputs
are tied high, the BIST inputs are tied off and the bit masks are all ones. A memory of 4,096 bits
or less is a flop array, also under ``MLW_SYNTHESIS``.

Write slot and reads
--------------------

The allocator answers from flops and from the read request, which also comes from flops:

* A bank is a candidate when its free list has a cell ready and it is not the bank of
  ``egress_buffer_read_cell`` while ``egress_buffer_read_valid`` is high.
* The candidate with the most free cells wins. Ties go round robin from a pointer that moves one
  past the bank of every write (``mlw_rr_arbiter``).
* ``buffer_ingress_ready_s1`` is low when there is no candidate.

The offered index is the bank's fresh counter until that reaches NUM_CELLS/4, and the head of the
bank's free FIFO after that. A bank's free count is NUM_CELLS/4 minus the fresh counter plus its FIFO
entries, all flops.

On ``ingress_buffer_write_s1`` the data goes into the chosen bank. When ``ingress_buffer_link_s1``
is set, both link copies are written with ``link[ingress_buffer_link_cell_s1] = cell``. The bank
address is steered by the read, because the read comes from flops while the write enable arrives
late through the write slot. The two never meet in one bank.

A read in cycle N reads the bank and link copy A. ``buffer_egress_link`` shows the link word in
cycle N+1 and ``buffer_egress_data`` shows the cell data in cycle N+2, and each holds its value
until the next read reaches it. The link word of a frame's last cell is not written for that frame,
so ``buffer_egress_link`` is undefined after a read of a last cell (X in simulation) and must not
be used.

``buffer_egress_avoid_valid`` is registered. It is high in cycle N+1 when, in cycle N, no bank was
a candidate and the read bank had a cell ready, and ``buffer_egress_avoid_bank`` is then that read
bank. The buffer does not see a write that waits, so the request can also come in a cycle in which
no write was waiting. It only comes while every ready free cell sits in one bank.

Read timing
-----------

The macros answer late in the cycle. These are the figures of the slow corner (1.08 V, 125 °C)
from the PDK's Liberty tables, over their full range of input slew and output load:

=============================== ===================== ============================
cell                            arc                   delay
=============================== ===================== ============================
RM_IHPSG13_1P_1024x64           clock to read data    7.16 to 7.58 ns
RM_IHPSG13_2P_1024x16           clock to read data    7.10 to 7.51 ns
RM_IHPSG13_2P_1024x32           clock to read data    7.30 to 7.71 ns
sg13g2_mux4_1                   data to output        0.22 ns unloaded, 1.55 ns at 0.3 pF
sg13g2_buf_8                    input to output       0.08 ns unloaded, 1.40 ns at 0.3 pF
=============================== ===================== ============================

We register the output of the bank mux (``buffer_egress_data``) beside the macros. Without the
register, the 512 data bits leave the mux about 8 ns into the 15.625 ns cycle. Each bit then has to
reach 32 flops, the two prefetch slots of each of the 16 egress ports, which is 16,384 loads spread
across the egress. A buffer stage costs about 0.5 ns at the slow corner, and a tree over several
millimetres of macro array and port logic needs six to eight of them. That leaves about 2 ns of
slack before placement on the widest group of paths in the block, and the wires of a real floorplan
can take all of it. With the register, the macro cycle holds the access, the bank mux and a setup
(about 9 ns), and the spread to the ports gets a cycle of its own. The cost is 512 flops. The egress
takes the extra cycle back by loading a frame's first beat in the cycle its second cell arrives, so
the time from a port's choice to its first beat is unchanged.

The link word is not registered. It has 12 bits with 16 loads, the next-cell register of each port,
and we estimate its path at about 11 ns. The other path that starts at a RAM output is the walker
loop (link copy B, its depth mux, the walker's address mux and the read address setup of link copy
B), at about 9 ns. These are estimates from the Liberty figures before placement. ``make synth``
has not yet timed them.

Free lists
----------

Released cells pass two levels on their way back:

* The chain FIFO takes each released frame or partial frame as one ``{head, cells}`` entry. The
  link memory is not touched, because the frame's own links already chain its cells. The tail is
  not stored since the walker does not need it.
* The walker returns the chain's cells one a cycle, each to the free FIFO of its own bank.

Reset clears the fresh counters, pointers and counts only. No RAM is initialized, and a write can
be taken in the first cycle after reset. ``buffer_free_cells`` is a register that falls by one at
each write and rises by the cells of every chain that enters, two chains in one cycle included.

Every FIFO here is an ``mlw_ram_fifo``. Its entries sit, oldest first, in a two-entry flop buffer
(the head and one spare), in the RAM output register and in the RAM. A push goes straight into the
flop buffer while the RAM and its output register are empty, so a cell returned to a short free
list is offered in the next cycle. Otherwise the entry is written to the RAM, read as soon as the
output register is free, and moved into the flop buffer when there is room. This sustains one pop a
cycle. The chain FIFO takes two pushes a cycle (queue manager first, then write slot) in two RAMs,
because consecutive positions alternate between them.

Reclaim walker
--------------

The walker takes the head chain when it is idle, or in the cycle in which it returns the last cell
of the previous chain, so chains follow each other without a gap. For every cell but the last it
reads link copy B at that cell. In the next cycle the RAM output is the next cell, and it is used
directly as the next read address and as the cell to return. This one-cycle loop is what lets the
walker return one cell every cycle.

For a chain of k cells that enters an empty chain FIFO in cycle t, with the walker idle:

=============================================== ==================
event                                           cycle
=============================================== ==================
chain at the FIFO head and taken by the walker  t+1
cells returned to their free lists              t+2 to t+k+1
first cell ready, when its free list was empty  t+3
=============================================== ==================

Chain FIFO depth
----------------

The chain FIFO holds NUM_CELLS entries. Chains hold disjoint sets of cells and every chain holds at
least one, so the FIFO never holds more chains than the buffer has cells, and it cannot overflow
whatever the traffic. The checker asserts the bound. At full size this costs three more
RM_IHPSG13_2P_1024x32 macros than a 1,024-entry FIFO would.

We keep this depth instead of a smaller FIFO that pauses releases when it fills, because only
pushout releases can be paused:

* an egress release never waits, so the reader is never stalled,
* a partial chain from a frame dropped in the write slot has its cells written already and nowhere
  else to go.

Together these two bring up to two cells a cycle, and the walker returns one. Take single-cell
frames leaving at one a cycle into sinks faster than line rate, which the specification allows,
while frames of 31 cells are cut at their last cell in the write slot. Chains then arrive about
twice as fast as the walker retires them, because the walker spends half its cycles inside the long
partial chains. The chain count rises for as long as there are cells to release, and the cell count
is the only bound we can give it. A smaller FIFO would therefore have to stall a source that must
not wait. We did not run the use cases with a smaller FIFO, since this case rules it out whatever
they show.

``buffer_queue_chain_pause`` is high while the FIFO holds NUM_CELLS - 16 chains or more (4,080 at
full size), or half its depth in builds of fewer than 64 cells (16 in the small build). It is a
comparator on the registered count, and the release pipeline holds pushout releases while it is
high. Overflow does not depend on it. By the bound above it can only rise when nearly every cell
sits in the FIFO as a single-cell chain, so normal traffic at full size never sees it.

Forwarding
----------

No RAM of the unit is read and written at one address in one cycle, so there are no forwarding
paths:

* Link copy A is read at a cell of a complete frame that the egress reads, and written at the
  previous cell of a frame still being written. These are cells of different frames.
* Link copy B is read at a cell of a released chain, and written at a cell owned by a frame being
  written. No cell is both.
* A FIFO RAM is read only at entries written in an earlier cycle, so the read position differs from
  the write positions unless the RAM were full, which its depth excludes.

The bound checkers assert each case, and the behavioral RAM models return X where it would happen.

Verification
------------

The bound checkers are ``mlw_cell_buffer_checker`` and ``mlw_ram_fifo_checker`` (on each of the
five FIFOs). They check:

* no cell is handed out while owned, and the walker returns only owned cells, walks the links
  written for the chain and ends at its tail,
* the write never goes to the read bank, at most one bank is written and one read per cycle, and
  the write comes only with ready,
* the allocation rule, including the round-robin tie, and the avoid request against the previous
  cycle,
* ``buffer_free_cells`` equals the free lists plus the chain FIFO plus the walker,
* FIFO order and data, no pop from an empty FIFO, no RAM overflow, and no read of a link word that
  was never written.

The unit testbench in ``dv/unit/cell_buffer`` builds both sizes and selects one with ``+cells``.
Its model tracks the owner, data and link of every cell, the free count and the free cells of each
bank. It checks every offered cell against ownership and the read bank, every read against the
link written (in the cycle after the read) and the data written (one cycle later), and
``buffer_free_cells`` every cycle. Once every released cell has had
time to return (the cells released plus 8 cycles), it also checks ready, the chosen bank and the
avoid request exactly. Each test ends by releasing everything, refilling all NUM_CELLS cells with
no reads, and checking that the buffer is full after exactly NUM_CELLS writes.

============== ============================================================================
test           traffic
============== ============================================================================
random         frames of random size and copies on 16 inputs (4 in the small build),
               random reads, releases, pushouts and drops, fill phases, reset under traffic
               with a write in the first cycle after it
rate           one write and one read every cycle for 20,000 cycles, half full (4,096) or a
               quarter full (32)
scarce         full buffer, one or two cells freed in chosen banks, reads aimed at the bank
               with the free cell: the write must get through within three cycles
burst          single-cell chains from the queue manager and the write slot in the same cycle
============== ============================================================================

All eight tests (four at each size) pass on seeds 1 to 5 and 11. The same tests also pass with
``MLW_SYNTHESIS`` defined and the PDK's functional macro models compiled in, which exercises the
macro tiling. In the rate test both sizes sustain one write and one read in every cycle of the
window. Held half full, the small build misses one or two writes in 20,000 cycles, because about half of
its 16 free cells are still in the chain FIFO or the walker at that rate. That is why its rate test
runs a quarter full.
