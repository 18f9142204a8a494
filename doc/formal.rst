Mallow-TM formal verification
=============================

We prove the invariants that simulation finds hardest to break on purpose: exclusive ownership of
cells and queue entries, conservation of cells and entries, progress of the reclaim walker, and the
staleness bound of the Max tracker. Each proof has a harness in ``formal/`` that instantiates one
unit at a small size, drives its inputs freely under the rules below, and states the properties as
immediate assertions, assumptions and covers, because the Yosys SystemVerilog front end takes no
sequence operators. The same properties are written as concurrent assertions in bound checkers, so
the Verilator unit tests check them on every run.

Sizes follow the small build (4 ports, 2 classes, 8 queues, 32 cells and entries), except for the
maximum tree, which is proved at the V8 size of 64 queues, and one cell buffer run at 8 cells that
reaches cell reuse within its depth.

Proofs
------

An unbounded proof is a k-induction with smtbmc, of depth 4 for the Max proofs and 3 for the
others. A bounded proof (BMC) checks every trace of the stated number of cycles from reset, so a
depth of 12 is the reset cycle and 11 cycles of traffic. A cover run passes when every cover is
reached within its depth, and it checks the assertions along the way. The run times were taken from one
``make formal`` on a shared 8-core machine under heavy load from other builds, with all proofs in
parallel.

============================ ================ ============================================ =============== ========== ====== ========
proof                        unit, size       properties                                   engine          depth      result time (s)
============================ ================ ============================================ =============== ========== ====== ========
``mlw_max_tracker``          tracker, 8       staleness bound, Max among the compared      smtbmc yices,   unbounded  pass   130
                             queues           queues, scan pointer in range                k-induction
``mlw_max_tracker_tight``    tracker, 8       Max still wrong after NUM_QUEUES - 1 stable  smtbmc yices    cover, 12  pass   6
                             queues           cycles (cover)
``mlw_max_tree``             tree, 64 queues  exact maximum of the keys two cycles back,   smtbmc yices,   unbounded  pass   191
                                              lowest index on ties, settled maximum        k-induction
``mlw_cell_buffer_local``    cell buffer, 32  conservation, no write in the read bank,     smtbmc yices,   unbounded  pass   14
                             cells            walker busy while work waits, chain FIFO     k-induction
                                              head valid while not empty
``mlw_cell_buffer``          cell buffer, 32  offered cell never owned, walker returns     abc bmc3        12         pass   373
                             cells            only released cells, no link copy B
                                              collision, FIFO bounds, and the unbounded
                                              ones
``mlw_cell_buffer_small``    cell buffer, 8   as ``mlw_cell_buffer``                       abc bmc3        12         pass   355
                             cells
``mlw_cell_buffer_reuse``    cell buffer, 8   a cell taken from a free FIFO, a chain       smtbmc yices    cover, 12  pass   15
                             cells            through the chain FIFO RAM (covers)
``mlw_queue_manager_local``  queue manager, 8 frame counts match, no removal from an empty smtbmc yices,   unbounded  pass   24
                             queues, 32       queue, no pushout of the protected class,    k-induction
                             entries          entry conservation
``mlw_queue_manager``        queue manager, 8 appended entry not queued, removed entry     abc bmc3        7          pass   96
                             queues, 32       queued in that queue, two removals take two
                             entries          entries, and the unbounded ones
``mlw_queue_manager_cover``  queue manager, 8 both ports removing in one cycle,            smtbmc yices    cover, 10  pass   14
                             queues, 32       back-to-back pushouts on one queue, append
                             entries          to a queue emptied in the same cycle
                                              (covers)
============================ ================ ============================================ =============== ========== ====== ========

The whole run took 373 s. Run one at a time on the same machine, the bounded cell buffer runs took
about 100 s each, the tracker 30 s and the tree 46 s.

Max tracker
-----------

Every key, append and removal is a free input, so the proof covers any queue state the admission
engine can present. ``stable_cycles`` counts the earlier cycles, up to NUM_QUEUES, in which the
tracker compared and every key already had its present value. The properties are:

* once ``stable_cycles`` reaches NUM_QUEUES, the key of Max is at least every key. Counted from
  the first cycle with the new keys, Max is therefore a true heaviest queue NUM_QUEUES cycles after
  the last change;
* the key of Max is at least the key, in the previous cycle, of each candidate compared in that
  cycle (Max, runner-up, scan queue, the removal and the delayed append), and Max is one of them.

The induction closes with a lemma that is asserted as well: every queue the scan visited within the
last ``stable_cycles`` cycles has a key no larger than that of Max. The cover shows that the bound
is exact, because Max can still be wrong after NUM_QUEUES - 1 stable cycles.

Maximum tree
------------

Every key is free, and one queue, chosen freely and held for the trace, is watched. Two cycles
after reset, Max is checked against the keys of two cycles back: its key is at least the watched
key, and strictly larger when the watched queue has the lower index. When the keys have not
changed over the last three cycles this is the exact maximum of the present keys. The proof states
the same facts for the group stage one cycle back and for the final select, which keeps the solver
off a 64-way chain of compares.

Cell buffer
-----------

The harness plays the ingress, the egress and the queue manager. It keeps a shadow of the cells it
owns, with the head, size and last cell of every chain it builds, and follows these rules:

* a cell is written only while ``buffer_ingress_ready_s1`` is high, and never in a cycle in which
  the write slot releases a chain;
* a write either starts a chain or links the new cell behind the last cell of an owned chain, up to
  31 cells;
* either port releases only a whole owned chain by its head, with the size and tail the harness
  recorded. Two releases in one cycle name two chains, and a chain is not extended in the cycle it
  is released;
* the reader reads only owned cells, never the cell whose link is written in the same cycle, and
  never a cell of the bank named by ``buffer_egress_avoid_bank``;
* cell data are tied to zero, so the data RAMs drop out, and RAM words never written read as free
  values.

``buffer_queue_chain_pause`` is ignored, so the chain FIFO bounds hold without it (at 8 cells the
pause level has no meaning anyway). Conservation is
stated as ``buffer_free_cells + owned = NUM_CELLS`` with owned counted by the harness as it writes
and releases. Exclusive ownership (the offered cell is never owned, and the walker returns only
released cells) is what makes that count the number of distinct owned cells.

Reclaim progress is proved as two local properties: the chain FIFO shows a valid head whenever it
holds a chain, and the walker returns a cell in every cycle after one in which a chain was waiting
or a walk had cells left. A released cell therefore waits only behind the free cells ahead of it,
and is back in its bank free list within NUM_CELLS + 1 cycles of its release.

The unbounded proof needs four lemmas on the chain FIFO, which are asserted with it: its count
equals the flop buffer, the RAM output and the RAM together, the flop buffer never holds more than
two entries, an empty flop buffer means an empty RAM and RAM output, and a flop buffer of one entry
with no RAM output means an empty RAM.

Queue manager
-------------

The harness plays the replicator, the egress and the pushout engine. Appends, dequeues, pushouts,
reserves and chain pause are free. An append comes only while ``queue_free_entries`` is not zero
and carries 1 to 32 cells. Frame records and egress releases are tied off, so the release pipeline
sees only pushed-out copies. The shadow keeps, for every entry, whether it is queued and in which
queue, and the frame count of every queue.

What the proofs leave out
-------------------------

* The ownership properties of the cell buffer and the queue manager are bounded. At 32 cells, 12
  cycles reach neither a second use of a cell nor a wrap of a free FIFO, because a bank hands out
  all its fresh indices first. The 8-cell run reaches reuse after 7 cycles (see the reuse cover),
  so its last 5 cycles cover cells taken from the free FIFOs. Deeper traces are left to simulation.
* The cell data path is not checked. Data and link words read back by the egress are not
  compared, and the reader's link copy A is not used.
* The release pipeline, the frame records and the reference counts of multicast frames are outside
  the queue manager proofs, and the order of frames within a queue is not checked.
* The Max proofs take the keys as free inputs. That the admission engine computes each key as
  specified is left to the admission unit tests.
* Reset is applied only in the first cycle. Reset under traffic is left to simulation.
* Block-level cell conservation on the small build was not attempted, because the cell buffer
  alone already limits the bounded depth to 12 cycles.

Simulation counterparts
-----------------------

Each property is also a concurrent assertion in a checker bound to its unit. The checkers keep
their own shadows and hold at every size. The cell buffer checker finds the cells of a released
chain by walking the links the testbench wrote, and checks the return bound of NUM_CELLS + 1 cycles
on the last cell of every chain.

====================================== ======================= ==================================
checker                                bound to                unit tests that list it
====================================== ======================= ==================================
``mlw_cell_buffer_properties``         ``mlw_cell_buffer``     cell buffer
``mlw_max_tracker_properties``         ``mlw_max_tracker``     admission (V16 and small builds)
``mlw_max_tree_properties``            ``mlw_max_tree``        admission (V8 build)
``mlw_queue_manager_properties``       ``mlw_queue_manager``   queue manager
====================================== ======================= ==================================

The checkers guard every check that spans two cycles with a flag cleared by reset, because a reset
pulse between two clock edges leaves ``rst_n`` high at both and ``disable iff`` does not see it.

Running
-------

``make formal`` runs every ``.sby`` file in ``formal/`` in parallel and prints one line per proof.
A proof passes only when sby reports PASS within ``FORMAL_TIMEOUT`` (540 s). A FAIL, an ERROR, an
UNKNOWN, a time-out or a missing status fails the target. ``make formal PROOF=mlw_max_tree`` runs
one proof. The sby work folders and logs are written to ``build/formal``.
