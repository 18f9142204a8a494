Registers and statistics
========================

The register block (``mlw_csr``) is an APB slave on the core clock. It holds the configuration
that admission and egress read every cycle, shows the status that other units keep, and counts the
statistics events that they report. Configuration sits in flops that drive the ``csr_*`` outputs
directly. The statistics sit in ``mlw_csr_statistics``, also in flops.

Transfer timing
---------------

Every transfer takes three cycles: the setup cycle and two access cycles. We use the wait state to
split the read path into two registered stages, so neither the decode nor the wide read mux shares
a cycle with the other.

============= ================================= ==============================================
cycle         bus                               block
============= ================================= ==============================================
setup         PSEL high, PENABLE low            the address is decoded into a register group
                                                and an index, and the status inputs are
                                                captured, at the closing edge
first access  PENABLE high, PREADY low          the read mux picks the value, and PRDATA and
                                                PSLVERR are registered at the closing edge
second access PREADY high                       a write takes effect at the closing edge
============= ================================= ==============================================

The access stage is ``mlw_apb_access``, which the replication engine and the scheduled-traffic
egress use as well. It holds PREADY, PSLVERR, the write strobe of the second access cycle and the
read data register, and the block around it keeps only its decode and its read mux. The stage's
enable is tied high here. The engine ties it to its ``running`` flop, so no transfer is served
while the engine is in reset. Its assertions and cover points are in the bound checker
``mlw_apb_access_checker``.

PREADY is set by ``psel & penable & ~pready``, so it is high for exactly one cycle, and it is reset
low. A transfer whose setup cycle is the first cycle after reset is served like any other, because
nothing in the path waits for an initialisation. The decode is held from the setup cycle, so the
write enables in the second access cycle come straight from flops. ``pwdata`` is taken live in that
cycle, which APB keeps stable. A transfer cut by reset is forgotten. If the master keeps PSEL and
PENABLE high through the reset, it is answered with PSLVERR and changes nothing.

An unmapped address and a write to a read-only register both give PSLVERR. The error is known at
the end of the first access cycle, and the write enable is never raised for it, so an erroring write
changes nothing. PRDATA is zero for an error and for every write.

The read mux is a 128-way select per per-queue array, then a select among nine groups. From the
index flops to PRDATA that is about ten levels of 2-input muxes plus the index fan-out, well inside
the 15.6 ns cycle.

What a read returns
~~~~~~~~~~~~~~~~~~~

With setup in cycle S:

* status registers (FREE_CELLS to MAX_QUEUE) return the inputs as they were in cycle S;
* WATERMARK returns the highest ``queue_length`` from its last clear (or reset) up to and
  including cycle S;
* counters return the events of the cycles before S, counted from the cycle of their last clear;
* configuration registers return their stored value.

The register model of the top-level register tests is built on these rules and checks every read exactly.

Statistics counters
-------------------

Every counter is 32 bits and stops at ``32'hFFFF_FFFF``. Events are registered once on entry
(``*_p1``), so the event logic of the other units does not reach the counter adders in the same
cycle.

======================= ============== =================================================
counters                incrementers   shared how
======================= ============== =================================================
DROP_COUNT[q]           NUM_PORTS      one per egress port, selected by the drop class
PUSHOUT_COUNT[q]        1              selected by the pushed-out queue
RX, TX and ERROR_*[p]   5 x NUM_PORTS  one per counter (``mlw_stat_counter``)
WATERMARK[q]            none           one 13-bit compare per queue
======================= ============== =================================================

A drop event carries one class and a mask of refused destinations, so each egress port touches at
most one of its own queues in a cycle. We therefore keep one saturating incrementer per port and
select its operand by class, rather than one per queue. The queue manager answers at most one
pushout per cycle, so PUSHOUT_COUNT needs a single incrementer. The per-port counters can all tick
in one cycle and each has its own. A V16 build has 97 incrementers for 336 counters.

Events that meet
~~~~~~~~~~~~~~~~

Different counters never share an incrementer in one cycle, so every event that meets another is
counted. A broadcast frame refused by every destination adds one to NUM_PORTS drop counters in the
same edge. A counter itself sees at most one event per cycle from its source.

A clear and an event meet as follows. The clear lands at the edge that completes the write. The
increment that the same edge would apply belongs to the event of the cycle before, which the clear
rightly removes. The event of the clear's own cycle is still in the event stage and lands one edge
later, on the cleared counter. A WATERMARK write loads the current ``queue_length`` at that edge.

``mlw_stat_counter`` adds an amount and keeps the amount of its clear's cycle, because the
replication engine counts that way. The per-port counters here pass the registered event as the
amount only when no clear lands in the same cycle, which keeps the rule above.

Reset values
------------

Every flop of the block is reset. Configuration resets to the values of the register map:
CLASS_LIMIT to NUM_CELLS, QUANTUM to 2,048, pushout enabled, and RESERVE to
NUM_CELLS / (8 x NUM_PORTS) for protected-class queues and 0 for the others. These give 32 cells in
V16, 64 in V8 and 1 in the small build. A QUANTUM write below 2,048 stores 2,048. Counters and
watermarks reset to zero.

Verification
------------

The unit has no testbench of its own. Its cases run at the top level on the small build (see
the register and replicator tests in the top-level verification document), with a register model
fed from the unit's inputs. Counter saturation is tested there on the 32-bit counters, loaded near
the top through hierarchical names and then driven from the ports.

The bound checker ``mlw_csr_checker`` holds the APB rules (PREADY only in the access phase and one
cycle after the wait state, PSLVERR only with PREADY, the request stable through the transfer,
PREADY low in reset) and checks that no counter or watermark ever falls without a clear. It keeps
the previous counter values in its own flops, because ``$past`` inside a generate loop shares one
history across the loop in Verilator 5.052.

