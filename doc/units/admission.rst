Admission and pushout engine
============================

The admission engine decides every cell in the write slot, keeps the accounting that those
decisions need, and drives the pushout port of the queue manager. It is ``mlw_admission`` with
five submodules:

==================== =====================================================================
module               contents
==================== =====================================================================
mlw_admission        per-port and per-queue state, queue keys, slot decision, statistics
mlw_held_sum         two-stage sum of unused reserve, used twice (cells and entries)
mlw_pushout_engine   pushout trigger, request flops, promised cells
mlw_max_tracker      V16 Max, runner-up and scan
mlw_max_tree         V8 two-stage maximum tree, built from ``mlw_max_select``
==================== =====================================================================

State
-----

Per ingress port we keep the frame in flight: an active flag, its class, the accepted copy mask,
whether it is within reserve, whether it is exempt, its charge queue, the cells charged so far and
the cells written so far. A port's entry is written at its first cell and cleared by the last cell
or a drop.

Per queue we keep four counters in flops:

* ``pending`` counts cells written of frames that carry an accepted copy for the queue and are not
  yet appended. It rises by one per written cell and falls by the frame's cells at the append, or
  by the written cells when the frame is dropped.
* ``pending_frames`` counts accepted copies not yet appended (at most 32, so six bits).
* ``used`` counts cells charged to the queue's reserve. It rises on each charged cell and falls by
  the charge of the free record, or by the port's charged cells when the frame is dropped.
* ``reserved_rest`` is the reserve still owed to exempt frames in flight charged to the queue,
  ``32 - written`` for each of them. It rises by 31 at an exempt first cell that is not also the
  last, falls by one on each later cell of such a frame, and loses the frame's whole rest at its
  last cell or at a drop.

One more running total, ``shared_rest``, holds the rest of every frame in flight that is not
exempt. For such a frame the rest is ``32 - written + charged``, the part of its maximum frame it has
not yet taken from shared free. It changes on the same events as ``reserved_rest``.

Two more counters cover the pools outside the queues: the total of ``pending_frames``, which is
subtracted from ``queue_free_entries`` to give free entries, and one replicator slot count per
FIFO (protected class and the others), taken at an accepted first cell and returned at a drop or on
``replicator_admission_release_valid``. Every counter changes only on the events above, and the
slot events only when ``ingress_admission_fire_s1`` is high.

Slot decision
-------------

The decision is combinational from the slot cell, our flops and the registered state of the queue
manager, cell buffer and registers. At a first cell each destination port selects its queue of the
frame's class and is refused when ``len + pending`` is at the class limit or the replicator FIFO is
full. The remaining candidates are ranked by port. A candidate is accepted when its rank is below
the free entries and, when it is outside its entry reserve, its rank among the outside candidates is
below the shared entries. The frame is within reserve when every accepted queue has
``used < reserve``, and its charge queue is the lowest accepted queue.

A first cell within reserve is exempt when its charge queue has
``used + reserved_rest + 32 <= reserve``. The exempt flag is decided in both modes and kept for the
whole frame, so the running totals do not depend on when the pushout enable changes.

The first cell is then decided as follows:

* within reserve, and pushout enabled or exempt: written and charged when free is above zero;
* pushout disabled otherwise: written when ``shared_free >= 32 + shared_rest``, and charged when
  the frame is within reserve;
* pushout enabled and outside reserve: written when shared free is above zero and either above H or
  ``key[Max] > 0``.

A later cell is charged and written while the charge queue is below its reserve and free is above
zero, and is otherwise written while shared free is above zero. Error cells are dropped, release the
port's frame and raise no drop statistic.

In tail-drop mode shared free always covers ``shared_rest`` plus what frames that are not exempt
have charged into reserve owed to exempt frames, so no admitted frame is cut. This is why the rest of
a frame that is not exempt keeps its charged cells: a frame within reserve but not exempt is still
charged while ``used < reserve``, and those cells may be the ones an exempt frame on the same queue
was counting on. Taking ``32 - written`` alone fails in this case (V16, reserve 32, every frame 32
cells). Frame A is exempt and frame B follows on the same queue. B is admitted at shared free 48
and both write 16 cells, which uses up the reserve. Frame C then passes ``48 >= 32 + (32 - 16)``,
but A, B and C still need 16, 16 and 32 shared cells.

RESERVE writes are outside this guarantee. A raised reserve takes shared cells that frames in flight
were counting on, and a lowered one takes reserve from exempt frames.

The tail-drop check is a compare of shared free with a registered total, and the exempt test is a
per-queue compare of registered values selected by the charge queue, so no sum over ports is formed
in the slot cycle. The longest path is expected to be the copy ranking, the charge queue selection
and the exempt test feeding the write decision. It has not yet been through synthesis.

Held sums and their lag
-----------------------

``mlw_held_sum`` computes ``max(0, reserve - consumed)`` per queue in its first stage and adds it in
groups of 16 into flops. The second stage adds the groups into the output flop. HELD_CELLS therefore
shows ``sum max(0, reserve - used)`` of two cycles earlier, and HELD_ENTRIES the same sum over
``frames + pending_frames``. A RESERVE write whose register changes at the end of the APB access
appears in both from the third cycle after the access.

The decisions must never see held below its true value, so we add what the lag hides:

* cells: the sum plus the reserve cells given back (free-record charges and dropped charges) in
  each of the last two cycles;
* entries: the sum plus the accepted copies dropped in each of the last two cycles, plus four
  entries for the dequeue and pushout removals of those two cycles, which we do not see directly.

A charged cell lowers held by exactly one, because it is charged only while ``used < reserve``. We
subtract the cells charged in each of the last two cycles from the cell bound, which makes it exact
while RESERVE is unchanged. A bound that is too high would be safe for first cells but could cut a
frame in flight when shared free is down to its last cells. Increases of ``pending_frames`` only make
the lagged entry sum larger than the truth, so they need no correction. Shared free is ``free``
minus the cell bound, and shared entries are free entries minus the entry bound, both taken as zero
when negative.

The held sums read zero for the first two cycles after reset, so the slot decisions take shared free
and shared entries as zero in those cycles. The pushout trigger sees the values unchanged.

Headroom
--------

H must cover the cells written between the cycle a shortage is seen and the cycle the pushed-out
cells count as free. The trigger is evaluated in cycle x from registered free, the request is
presented from flops in x+1 and removed at that edge, and the free record follows ``L_free`` cycles
after the removal, where ``L_free`` is the queue manager's release latency with an empty release
FIFO. ``buffer_free_cells`` shows the cells one cycle after the record. Up to one cell is written per
cycle, so with ``D_release`` cycles of waiting in the release FIFO before the pushout port pauses:

``H >= L_free + D_release + 3``

The promise count makes one pushout per shortage enough, because the cells it will free are counted
from the cycle of the request. With a release latency of about four cycles and a release FIFO of
four, H = 32 has a margin of about 20 cells. The small build uses ``min(32, NUM_CELLS / 4)``, 8
cells, because 32 would be its whole buffer and no frame outside a reserve could ever be admitted.

H_e covers the entries promised before a pushout's entry is back in ``queue_free_entries``. A
shortage seen in cycle x gives a removal at the end of x+1 and a free entry counted from x+2, and
two first cells (x and x+1) can promise up to NUM_PORTS entries each, so H_e = 2 x NUM_PORTS (32,
16 and 8). A pushout frees one entry per cycle, so under broadcast overload the headroom only starts
the pushouts earlier. The per-copy ranking is what keeps the entry pool from going negative.

Pushout loop
------------

The trigger is computed each cycle and registered with Max into the request flops:

``enable && key[Max] > 0 && (shared_free + promised <= H || shared_entries + issued <= H_e)``

where ``promised`` already includes the request accepted in the current cycle. The registered
request is presented gated by the current pushout enable, so clearing the enable stops requests from
the next cycle. A request decided on a queue that an earlier pushout has just emptied or made
ineligible is cancelled by the queue manager, which re-checks every request.

A request accepted in cycle t promises the head cells of its queue when the head is valid and
unicast, nothing for a multicast head, and 32 cells when the head is being refreshed. The response
in t+1 replaces that estimate with the real cells of a done unicast copy, or withdraws it. A done
unicast promise waits in a 16-entry FIFO until its free record arrives, and no request is issued
while fewer than two FIFO places are free.

The free record carries no frame id, so a record retires the oldest promise when it is unicast and
has the same size. Pushout releases leave the release pipeline in order, so a promise never outlives
its own record. An egress release of the same size can retire a promise early, which lets one extra
pushout through. Carrying a pushout flag on the free record would make this exact.

Max tracking (V16)
------------------

``mlw_max_tracker`` keeps Max, the runner-up R and a scan pointer that visits one queue per cycle.
Every cycle it compares, in parallel, the keys of Max, R, the scan queue, the queue appended in the
previous cycle (its length shows the append from then on) and the queue of a done pushout response.
Max moves to a candidate only when its key is strictly larger. R becomes the heaviest candidate that
is not the new Max and keeps its place on ties. Comparing Max with R every cycle covers every
removal from Max, including dequeues, which the engine does not see as events. Because keys only
rise through a move and the scan covers every queue in NUM_QUEUES cycles, Max holds a largest key
within NUM_QUEUES cycles of the last key change.

All keys are computed from flops in every cycle: ``len - reserve`` when the queue is not protected,
its head is valid and ``len - head cells >= reserve``, otherwise zero.

Maximum tree (V8)
-----------------

``mlw_max_tree`` registers the maximum of each group of eight keys with its queue index, then the
maximum of the groups. Ties go to the lower queue. Max is the key vector's largest of two cycles
earlier, while MAX_QUEUE's key and the ``key[Max] > 0`` test use the current key of that queue.

Checker
-------

``mlw_admission_checker`` is bound into every instance. It checks exactly one of write and drop
while the slot is valid and neither otherwise, drop on error cells, both held sums against their
definitions two cycles earlier, bounds that catch a wrap of ``used``, ``pending``,
``pending_frames``, the replicator slots and the promised cells, promised entries never above
``queue_free_entries``, requests only on the previous cycle's Max with a key above zero, never on the
protected class and only while enabled, one response per accepted request, the reported key of Max,
and the staleness bound (V16) or the tree latency (V8). The same bounds catch a wrap of
``shared_rest`` and ``reserved_rest``.

It also checks that tail-drop mode cuts no frame. A frame is tracked from a written first cell while
the pushout enable is low and RESERVE has not changed in that cycle or the two before. Tracking of
every frame stops when the enable rises or a reserve changes. A later cell of a tracked frame
without an error must be written.

Testbench
---------

``dv/unit/admission`` holds one environment per build (V16, V8 and 4 ports, 2 classes, 32 cells),
chosen with ``+build``. Each models the ingress slot, the cell pool, the replicator FIFOs, the queue
lists with head refresh, egress dequeues, the release pipeline and the pushout port, and compares
every output in every cycle with a cycle model written from the specification and these notes.
Each test also requires its target events to have happened. Frame ids are never reused while a
frame holds them, because the id stands for the frame's first cell.

In the small build a maximum frame (32 cells) is the whole buffer, so tail-drop mode admits no frame
and a reserve of one cell never makes a frame exempt. The tail-drop tests there only reach refusals.

================= ==========================================================================
test              target
================= ==========================================================================
refusal           first-cell refusal by class limit, by entries and by replicator slots
reserve           charged cells, charge records, a reserve used up inside a frame
write_rule        first cells refused on shared free, frames cut, enable toggled
tail_drop         tail-drop refusals with no reserves, and no admitted frame cut
tail_drop_reserve tail drop with the protected reserves, and no admitted frame cut
tail_drop_full    tail drop with maximum frames only, half of them protected, and reserve owed to
                  an exempt frame taken by another frame (V16 and V8)
pushout           issue, done and cancelled responses (dequeue meets pushout), retired promises
max               Max moved by append, runner-up and scan, runner-up changes, quiet windows
reserve_rewrite   RESERVE written on the queue appended or dequeued in the same cycle
random            everything at once, with a reset in the middle
================= ==========================================================================
