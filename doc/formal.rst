Mallow-TM formal verification
=============================

We prove the invariants that simulation finds hardest to break on purpose: exclusive ownership of
cells and queue entries, conservation of cells and entries, progress of the reclaim walker, and the
staleness bound of the Max tracker. Each proof has a harness in ``formal/`` that instantiates one
unit, or the whole block, at a small size, drives its inputs freely under the rules below, and
states the properties as immediate assertions, assumptions and covers, because the Yosys
SystemVerilog front end takes no sequence operators. The same properties are written as concurrent assertions in bound checkers, so
the Verilator unit and top-level tests check them on every run.

Sizes follow the small build (4 ports, 2 classes, 8 queues, 32 cells and entries), except for the
maximum tree, which is proved at the V8 size of 64 queues, and one cell buffer run at 8 cells that
reaches cell reuse within its depth.

Proofs
------

An unbounded proof is a k-induction with smtbmc, of depth 4 for the Max proofs and 3 for the
others. A bounded proof (BMC) checks every trace of the stated number of cycles from reset, so a
depth of 12 is the reset cycle and 11 cycles of traffic. A cover run passes when every cover is
reached within its depth. Assertions are not checked in a cover run. The run times of the unit
proofs were taken from one ``make formal`` on a shared 8-core machine under heavy load from other
builds, with all proofs in parallel.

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
``mlw_tm_depth15``           top level, small cell conservation and no cell in two places  abc bmc3        15         pass   209
                             build            across the block (see Block level)
``mlw_tm_cover``             top level, small cell write, append, pushout, read, last read smtbmc yices    cover, 15  pass   173
                             build            of a frame, released chain (covers)
============================ ================ ============================================ =============== ========== ====== ========

The unit proofs took 373 s together. Run one at a time on the same machine, the bounded cell buffer
runs took about 100 s each, the tracker 30 s and the tree 46 s. The block-level rows come from
``make formal PROOF=mlw_tm_depth15`` and ``make formal PROOF=mlw_tm_cover``, run one after the
other on a machine loaded about three times over, and give the wall time. Both proofs gained a step
when the write slot gained its look-ahead stage. At depth 14 they had taken 107 s and 84 s in a
``make formal JOBS=2`` that passed all twelve proofs in 480 s, and that full run has not been
repeated at depth 15.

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

Block level
-----------

The block proof takes ``mlw_tm`` as built for the small build, with every unit in it, and drives
its ports. Beat data is tied to zero and ``m_axis_tdata`` and ``prdata`` are left open, so the
staging data, the data banks, the serializer data and the statistics counters fall out of the
model. Nothing else is cut or abstracted, and the data path has no property of its own here.
Reset is low in the first cycle only, and the block leaves it after the third edge as specified.

The ports are free inputs under these rules:

* a beat offered while ``s_axis_tready`` is low stays offered, with tkeep, tlast and tuser
  unchanged, until it is taken. Otherwise tvalid, tkeep, tlast and tuser are free, so frames of
  every class, multicast frames and keep and destination errors are included. A length error
  needs more beats than the depth allows;
* ``m_axis_tready`` and ``egress_pause`` are free;
* an APB setup phase is followed by an access phase that holds psel, penable, paddr, pwrite and
  pwdata until pready;
* a write to RESERVE or CLASS_LIMIT carries at most NUM_CELLS (32) in its field. Every other
  access is free, writes to CONTROL and QUANTUM included.

The harness follows every cell write, link and released chain in a shadow. Every cell in use
carries the id of its frame, and each frame id has a state (open or complete), a size and a last
cell. The places of the requirements are defined from the shadow and the signals of the block:

=============== ================================================== =========================================
place           cells                                              signals that own them
=============== ================================================== =========================================
free            in no frame: bank free lists, walker, chain FIFO   ``buffer_free_cells``, the offered cell
                                                                   ``buffer_ingress_cell_s1``, the returned
                                                                   cell ``walker_free_cell``
assembling      of the frame open on an ingress port               ``frame_cells``, ``frame_head`` and
                                                                   ``frame_tail`` of each ingress port, the
                                                                   written cell and its link
queued          of a complete frame that no egress port reads,     ``queue_head``, ``queue_buffer_chain``
                wherever its copies wait (replicator, queue or
                release pipeline)
egressing       of a frame that an egress port reads, from the     ``cells_left`` and ``frame_id`` of each
                dequeue answer until its last cell is read         egress port, ``egress_buffer_read_cell``
=============== ================================================== =========================================

A multicast frame is one owner however many copies it has, because its cells are shared by
reference count. The properties are:

* conservation: ``buffer_free_cells`` equals the number of cells that are in no frame, and every
  cell in use belongs to an open or a complete frame. The four places are disjoint by definition,
  so free, assembling, queued and egressing cells sum to NUM_CELLS;
* the offered cell is in range and in no frame, and the walker returns only cells in no frame;
* a first cell is written only on a port with no open frame, and any other cell links behind the
  last cell of the open frame of its own port;
* the frame count, head and tail that the ingress keeps for each port match the open frame, and two
  ports never have the same open frame;
* every valid queue head names a complete frame with its recorded number of cells;
* an egress port that is reading holds a complete frame, and every cell read is in use and belongs
  to the frame named with the read;
* a dropped partial chain is exactly the open frame of the slot's port, a released chain is exactly
  a complete frame (head, size and tail), and the two chains of one cycle name different frames.

The proof is a BMC of depth 15, the reset cycle and 14 cycles after it. The first cell is written
in step 7, after its cycle in the slot's look-ahead stage, so a trace can carry a frame from
ingress to release, but not on to the walker or to a dropped partial frame. The cover run
``mlw_tm_cover`` shows the events reached within the depth: a cell write in step 7, a queue append
in step 9, a pushout in step 11, a cell read and the last read of a frame in step 13, and a released
chain in step 14. With a fault planted in a copy of the release pipeline, which names one cell too
many in every released chain, the proof fails ``a_queue_chain`` in step 14.

The depth is set by the CI time limit. Each step costs about as much as all the steps before it,
and about half of the process time goes to building the bit-level model. At depth 14, abc bmc3
took 84 s of process time, smtbmc with bitwuzla about 100 s, and smtbmc with yices and btormc
more. Under the heavy load described above, one bitwuzla run of depth 14 passed in 315 s and two
others ran out of time in the last step, so the proof uses abc bmc3. Depth 15 had passed with
bitwuzla in 682 s (222 s of process time), which is over ``FORMAL_TIMEOUT``, and passes with abc
bmc3 in 209 s under load. Depth 16 has not been run.

The proof is not inductive. An induction step starts from any state that satisfies the
assertions, and the shadow says nothing about the state the block keeps in its RAMs. To close, it
would need lemmas that the free FIFOs and the chain FIFO hold exactly the cells in no frame, that
the link copies chain every frame in write order, that every entry of the entry RAMs and the
replicator FIFOs names a complete frame, and that the release counts equal the copies still
outstanding. We did not write them. A k-induction of depth 3 with the same harness fails its
step on ``a_free_count`` and ``a_read_owned`` from such unreachable states.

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
* The block proof is bounded at 15 cycles, which reach neither the walker returning a released
  cell nor a partial chain dropped by the ingress, so the checks on both hold vacuously there.
  Only queue heads and the frames in the egress readers are checked against the shadow. Entries
  behind a head and frames waiting in the replicator are not. Longer traces are left to
  simulation, where the same properties run at every size.

Simulation counterparts
-----------------------

Each property is also a concurrent assertion in a checker bound to its unit. The checkers keep
their own shadows and hold at every size. The cell buffer checker finds the cells of a released
chain by walking the links the testbench wrote, and checks the return bound of NUM_CELLS + 1 cycles
on the last cell of every chain. The block checker keeps running totals of the places instead of
counting cells every cycle, so it stays cheap at 4,096 cells.

====================================== ======================= ==================================
checker                                bound to                unit tests that list it
====================================== ======================= ==================================
``mlw_cell_buffer_properties``         ``mlw_cell_buffer``     cell buffer
``mlw_max_tracker_properties``         ``mlw_max_tracker``     admission (V16 and small builds)
``mlw_max_tree_properties``            ``mlw_max_tree``        admission (V8 build)
``mlw_queue_manager_properties``       ``mlw_queue_manager``   queue manager
``mlw_tm_ownership_checker``           ``mlw_tm``              none, every top-level test instead
====================================== ======================= ==================================

The checkers guard every check that spans two cycles with a flag cleared by reset, because a reset
pulse between two clock edges leaves ``rst_n`` high at both and ``disable iff`` does not see it.

Running
-------

``make formal`` runs every ``.sby`` file in ``formal/`` in parallel and prints one line per proof.
A proof passes only when sby reports PASS within ``FORMAL_TIMEOUT`` (540 s). A FAIL, an ERROR, an
UNKNOWN, a time-out or a missing status fails the target. ``make formal PROOF=mlw_max_tree`` runs
one proof. The sby work folders and logs are written to ``build/formal``.
