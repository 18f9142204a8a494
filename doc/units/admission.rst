Admission and pushout engine
============================

The admission engine decides every cell in the write slot, keeps the accounting that those
decisions need, and drives the pushout port of the queue manager. It is ``mlw_admission`` with
ten submodules:

============================ =============================================================
module                       contents
============================ =============================================================
mlw_admission                used and owed of the changed queues, entry demand, status
mlw_admission_held           held cells and the cell pool tests of the slot
mlw_admission_victim         queue keys and the Max of either build
mlw_admission_slot           slot decision, frame in flight per port, rests of frames in
                             flight, tail-drop need, replicator slots, drop statistics
mlw_admission_queues         registered slot outcome, per-queue counters, queue tests
mlw_admission_entries        promised entries, held entries, free and shared entry levels
mlw_admission_reserve_write  guard, raises and shortfalls of RESERVE writes in tail-drop
                             mode, the write registered for one cycle
mlw_pushout_engine           pushout trigger, request flops, promised cells
mlw_max_tracker              V16 Max, runner-up and scan
mlw_max_tree                 V8 two-stage maximum tree, built from ``mlw_max_select``
============================ =============================================================

The held cells and held entries are running totals. Each queue forms its six slot tests from
flops in every cycle, and the slot selects the tests of the cell's class on every port.

State
-----

Per ingress port we keep the frame in flight: an active flag, its class, the accepted copy mask,
whether it is within reserve, whether it is exempt, its charge queue, the cells charged so far and
the cells written so far. A port's entry is written at its first cell and cleared by the last cell
or a drop. Beside it each port has one flop, ``tail_mode_q``, set by a first cell written while the
pushout enable is low and cleared for every port in any cycle in which the enable is high. It is
kept outside the frame state because ``prepared_q`` copies that state before the decision, and a
clear in between would leave the copy stale.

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

The per-queue registers see a slot one cycle late, and the count that the decisions read adds the
registered slot outcome to them (see Slot timing).

One more running total, ``shared_rest``, holds the rest of every frame in flight that is not
exempt. For such a frame the rest is ``32 - written + charged``, the part of its maximum frame it has
not yet taken from shared free. It changes on the same events as ``reserved_rest``.

Two running totals hold the unused reserves, ``held_cells`` and ``held_entries`` (see Held totals),
and further registers hold what RESERVE writes in tail-drop mode leave behind: a guard mask of
ports, and the raise and the shortfall of each queue with their totals (see RESERVE writes).

Two more counters cover the pools outside the queues: the total of ``pending_frames``, which is
subtracted from ``queue_free_entries`` to give free entries, and one replicator slot count per
FIFO (protected class and the others), taken at an accepted first cell and returned at a drop or on
``replicator_admission_release_valid``. Every counter changes only on the events above, and the
slot events only when ``ingress_admission_fire_s1`` is high.

Slot decision
-------------

The decision is combinational from the slot cell, our flops and the registered state of the queue
manager, cell buffer and registers. Every queue forms six tests in parallel:

* at the class limit, ``len + pending >= CLASS_LIMIT``;
* inside its entry reserve, ``frames + pending_frames < reserve``, and at or below it;
* reserve open, ``used < reserve``;
* room for a maximum frame, ``used + reserved_rest + 32 <= reserve``;
* room above zero, ``used + reserved_rest < reserve``, from the same sum.

The slot reads one column of queues, the queue of the cell's class on each port, by selecting these
bits with the decoded class. A later cell carries its frame's class, so its charge queue is in the
column too, and the checker asserts this.

At a first cell each destination port selects its queue of the frame's class and is refused when
``len + pending`` is at the class limit or the replicator FIFO is full. The remaining candidates are ranked by port. A candidate is accepted when its rank is below
the free entries and, when it is outside its entry reserve, its rank among the outside candidates is
below the shared entries. The frame is within reserve when every accepted queue has
``used < reserve``, and its charge queue is the lowest accepted queue.

A first cell within reserve is exempt when its charge queue has ``used + reserved_rest + 32 <=
reserve`` and free is at least ``32 + owed_total + shared_rest + shortfall``, where ``owed_total``
is a running total of ``reserved_rest`` over the queues. The exempt flag is decided in both modes
and kept for the whole frame, so the running totals do not depend on when the pushout enable
changes.

The first cell is then decided as follows:

* within reserve, and pushout enabled or exempt: written and charged when free is above zero;
* pushout disabled otherwise: written when ``shared_free >= 32 + shared_rest + shortfall``, plus
  ``owed_total`` while an exempt frame whose port has ``tail_mode_q`` clear is in flight, and
  charged when the frame is within reserve and the room of its charge queue is above zero;
* pushout enabled and outside reserve: written when shared free is above zero and either above H or
  ``key[Max] > 0``.

A later cell is decided as follows:

* a cell of a frame within reserve is charged and written while the charge queue is below its
  reserve and free is above zero. In tail-drop mode a frame that is not exempt also needs the room
  of its charge queue above zero;
* otherwise a cell of an exempt frame is written while free is above zero, provided its port's
  ``tail_mode_q`` is set and pushout is disabled;
* any other cell, in either mode, is written while ``free + raise > held_cells``, which is shared
  free above zero when no raise is kept.

Error cells are dropped, release the port's frame and raise no drop statistic.

In tail-drop mode a frame that is not exempt never takes reserve that an exempt frame in flight is
owed, because it charges only while the room of its queue is above zero, at its first cell and at
its later cells. Its uncharged cells come from shared free or, for later cells, from the raise, and
shared free always covers ``shared_rest``, so no tail-drop frame is cut. A first cell selects the
room bit with ``charge_select``, as the exemption does, and a later cell selects it by its charge
queue next to the open bit. In pushout mode such a frame is still charged while ``used < reserve``.

We call a frame whose first cell was decided in tail-drop mode, and which has not seen the pushout
enable high since, a tail-drop frame. Its port has ``tail_mode_q`` set, and no tail-drop frame is
cut.

An exempt frame stops being charged when a RESERVE write lowers its charge queue to the cells it
has charged or below. Its exemption counted free for its whole rest, and while pushout stays
disabled new first cells keep counting that rest through ``owed_total``, ``shared_rest`` and the
shortfall. It therefore takes its uncharged cells from free and needs no shared free, which is zero
whenever free is below ``held_cells``.

An exempt frame that is not a tail-drop frame takes its uncharged cells by the raise rule like any
other frame. Its rest may then be in neither ``held_cells`` nor the shortfall, because a write in
pushout mode clears the shortfall and a frame that is not exempt charges without the room test in
pushout mode. Such a rest would come out of the shared free that a later tail-drop frame was
admitted on. While any such frame is in flight (``loose_any``), the tail-drop check therefore adds
``owed_total``, the rests of every exempt frame in flight. This counts the rests of the exempt
tail-drop frames twice, which only refuses more, and it ends with the last of those frames.

The tail-drop check is a compare of shared free with registered totals, and the exempt test is a
compare of registered values in the column selected by the charge queue, so no sum over ports is
formed in the slot cycle.

Slot stages
-----------

A cell spends at least one cycle in the ingress look-ahead stage (s0) before it is decided in the
slot (s1). The ingress fires the slot on the decision in the same cycle, so the s1 logic must fit in
one cycle together with the ingress fire and the cell buffer's write.

========== ===================================================================================
stage      work
========== ===================================================================================
s0         class decode, destination mask, the frame in flight on the cell's port and its rests,
           registered in ``prepared_q`` when the cell advances into s1
s1         column select of the queue tests, candidates, ranks, entry levels with the copies of
           the slot just before, lowest accepted port, write, drop and charge
========== ===================================================================================

The queue tests, the pools and the entry levels are read in s1 from registers of the decision cycle,
so every decision is the one that a single-stage slot would make on the same state. Only the time
from the grant to the decision grows, by one cycle. ``prepared_q`` holds only values that depend on
the cell and on its port's frame state. A port has at most one cell in s0 and s1, and its previous
cell fired at least one edge before the grant, so the port's frame state is final when s0 is
registered and is changed by nothing but the cell itself while it waits in s1.

Once the cell has fired, ``prepared_q`` and the slot port keep their values until the next cell
advances, and ``prepared_q`` then describes the port as it was before that cell. In a cycle in
which the slot does not fire, the frame in flight on the slot port is therefore read from its own
entry in ``frame_q``. The guard of RESERVE writes is the only logic that reads it in such a cycle.
This is a NUM_PORTS-to-1 select of one flop bit by the registered slot port. It meets the slot
decision only at the multiplexer that the fire already selects, so it adds nothing to the slot path.

We do not select the class column in s0. A column selected there would miss the slot decided in the
same cycle and the appends, removals, free records and register writes of that cycle. Correcting
each of the five tests for a written and for a dropped previous cell would need three versions of
every test bit and of both ranks, while the select in s1 is two gate levels behind the registered
one-hot class.

The s1 logic holds no chain along the ports:

* The rank of port p among the candidates, and among the candidates outside their entry reserve,
  is the number of such candidates on lower ports. Both are parallel prefix sums of
  log2(NUM_PORTS) adder levels of at most five bits.
* The entry pool register holds the promised entries without the copies accepted by the slot just
  before (``accepted_d1_q``), which are at most NUM_PORTS. Their count ``k`` is a balanced adder
  tree. Level ``l`` of the free entries compares ``queue_free_entries`` with the registered promised
  entries less the released copies plus ``l``, for ``l`` up to 2 x NUM_PORTS - 1, and the shared
  levels do the same with the held-entry bound added. A copy of rank ``r`` is within the free
  entries when level ``r + k`` is set, so the previous slot's copies meet a five-bit adder and a
  multiplexer rather than a wide sum and 16 compares. This is the bounded correction of one entry
  per accepted copy.
* The lowest accepted port is ``accepted & ~below``, where ``below`` is the OR of the accepted bits
  on lower ports, formed in log2(NUM_PORTS) levels.
* The cell pool needs no correction in s1. ``buffer_free_cells`` is registered by the cell buffer at
  the edge of every write, so it already counts the cell written by the slot just before.

The decision is registered as the slot outcome (``outcome_q``): the written, first, dropped
and charged flags, the copy mask and class, the charge queue before and after the slot, and the
port's written and charged cells and rests.

* Each per-queue register (``pending_q``, ``pending_frames_q``, ``used_q`` and
  ``reserved_rest_q``) holds its count without the last slot. The count that the decisions read
  (``pending``, ``pending_frames``, ``used`` and ``reserved_rest``) adds the queue's step from
  ``outcome_q``, which is formed from flops early in the cycle. The register then takes that count
  less the append or free record of the current cycle.
* ``held_cells`` is registered three times, for no slot event, a drop and a charge, and
  ``outcome_q`` selects one.
* The entry pool registers the copy mask of a written first cell and counts it in the next cycle,
  as described under Slot stages. Its register holds the promised entries without that mask and
  without the copies of a dropped frame, which are counted in the next cycle too.

Every count that a decision reads therefore equals, in every cycle, the count the engine kept
before this stage, so no decision changes and the checker's full sums are checked against the same
values. The slot decision now drives only ``outcome_q``, its port's frame state, the replicator slot
counts, the RESERVE-write registers and three running totals (``shared_rest``, ``owed_total`` and
the tail-drop need), each through a select of values summed ahead.

The decision itself is kept short as follows:

* The class limit, entry reserve, open and room tests are formed for every queue before the class
  is known, so the class decode selects single bits and no adder follows it. This costs one adder
  and one compare per test and queue, which selecting the counters first had saved.
* The class limit and entry reserve tests compare a sum of two counts with a third. A carry-save
  layer folds the three into two, so each of these tests is one carry chain and not an adder
  followed by a comparator.
* Each queue also forms ``key > 0`` as one bit, and the slot selects the bit of Max. The zero test
  of the selected key is then out of the slot path.
* Ranks and the entry levels are formed as described under Slot stages.
* The cell pool is tested the same way. ``buffer_free_cells`` is compared with ``held_cells``,
  ``held_cells + H``, ``held_cells + need`` and ``held_cells - raise``. The tail-drop compare equals
  ``shared_free >= need`` because the need is never below a maximum frame.
* The charge queue of a first cell is kept as a one-hot port (``charge_select``) for both room
  tests.
  Only the ingress output and the registered state take its encoded form.
* The guard keeps the slot port's bit apart, so the test for an empty guard, which clears the raise
  and the shortfalls, is one gate behind the decision.
* The tail-drop need, ``32 + shared_rest + shortfall``, is kept in the register ``tail_need_q``. Its
  next value is summed ahead for each outcome of ``shared_rest`` and for a cleared and a kept
  shortfall. In the cycle after a RESERVE write the register holds the need without the written
  queue's old shortfall, and only that queue's new shortfall is added to it.
* ``loose_any`` is an OR over the ports of registered bits, and ``owed_total`` is a register, so
  the extra term of the tail-drop check adds one input to the sum of flops ahead of the compare.

The engine alone at V8 size gives the figures below. Its inputs and outputs carry a quarter of the
clock period as external delay, so the write decision must be ready about 11.5 ns into the cycle.
The new figures were taken before the entry pool and the RESERVE-write logic moved into their own
modules.

========================== ============================= ============================= ============================= =============================
figure                     before                        after                         registered need               slot register stage
========================== ============================= ============================= ============================= =============================
cells                      169,508                       195,931                       219,640                       213,322
setup slack, slow corner   -9.280 ns                     -6.708 ns                     -5.246 ns                     +0.346 ns
setup slack, fast corner   +0.448 ns                     +2.050 ns                     +2.531 ns                     +4.567 ns
hold slack, slow and fast  +0.188 ns, +0.023 ns          +0.188 ns, +0.023 ns          +0.188 ns, +0.023 ns          +0.188 ns, +0.023 ns
worst setup path, slow     ``ingress_admission_cell_s1`` ``write_queue_d1_q`` to       ``queue_free_entries`` to     ``ingress_admission_cell_s1``
                           class bits to ``used_q``      ``admission_csr_drop_copies`` ``total_pending_frames_q``    to ``held_released_q``
========================== ============================= ============================= ============================= =============================

All figures come from ``make synth SYNTH_VARIANTS=admission_v8`` and are taken before layout. In
the "after" column the worst path started at the registered RESERVE write. Its queue selected that
queue's shortfall through a NUM_QUEUES-to-1 multiplexer, whose decode net (449 loads) was left
unbuffered and took 6.2 ns alone, and the shortfall then passed two adders into the tail-drop need.
We now select the old shortfall in the cycle of the write and keep the tail-drop need in its own
register, as described above.

With the registered need the worst path starts at the free entries from the queue manager
(``queue_free_entries``) and ends at the pending-frame total of the entry pool, which the slot
decision then still updated through a count of the accepted copies and an adder.

The last column is the RTL with the registered slot outcome, the pool compares against
thresholds summed from flops, the carry-save tests and the one-bit Max key, before the look-ahead
stage. Its netlist was timed after the timing script started to buffer high-fanout nets by gain,
where the earlier columns kept nets that the old repair by load location had left unbuffered. Part
of the gain is therefore the script's, not the RTL's. The worst path then ran from the class field
of the slot cell to the held-cell candidate of a released frame. The RTL with the look-ahead stage
has not been synthesized yet.

Held totals
-----------

``held_cells`` is the sum over all queues of ``max(0, reserve - used)`` in the current cycle. Each
cycle it is changed by the delta of the events of that cycle, applied in a fixed order so that each
delta is taken on the values the previous one left:

#. the free record gives back its charge to one queue;
#. a RESERVE write changes one queue's reserve (``csr_admission_reserve_valid``, with the queue and
   the new value, from the register block in the cycle before the register changes);
#. the slot charges one cell, or a drop gives back the cells the port's frame had charged.

The free record, the write and a drop each need ``used`` and ``reserve`` of their queue through a
NUM_QUEUES-to-1 multiplexer. A drop takes the charge queue from the port's frame state, so its
multiplexer does not wait for the class. A charge is made only below the reserve, so it lowers the
total by exactly one unless a write to the same queue in the same cycle leaves ``used`` at or above
the new value. The total is formed and registered for no slot event, for a drop and for a charge,
and the registered slot outcome selects one of the three in the next cycle. Shared free is
``free - held_cells``, taken as zero when negative, and is exact in every cycle, including the first
after reset.

``held_entries`` is the sum of ``max(0, reserve - frames - pending_frames)``. The queue manager
changes ``frames`` at a removal and reports it one cycle later, in its dequeue and pushout
responses, so this total runs one cycle behind and applies the events of the previous cycle, in the
order slot, removals, RESERVE write. The slot's part is registered in the slot cycle: an accepted
copy takes one from the total when its queue was below its entry reserve, and a dropped copy gives
one back when its queue was at or below it. Each removal gives one back when the removed queue,
after the removal, is below its reserve as it was before any write of the previous cycle. The two
removals of one cycle are on different queues, because a dequeue wins a queue that both ports
remove from. An append moves a copy from ``pending_frames`` to ``frames`` and leaves the total
unchanged. The two removal queues and the written queue each need ``frames`` and
``pending_frames`` through a NUM_QUEUES-to-1 multiplexer.

HELD_CELLS shows ``held_cells`` of two cycles earlier and HELD_ENTRIES ``held_entries`` of one cycle
earlier, so both registers show the sums of two cycles earlier, as before. The entry decisions use
the same two-cycle value plus the copies dropped in the last two cycles and four entries for the
removals of those cycles, which we see late.

The checker computes both full sums every cycle from the engine's counters, the queue state and
RESERVE, and asserts that ``held_cells`` equals the sum of the same cycle and ``held_entries`` the
sum of the cycle before. Both totals and the status registers reset to NUM_PORTS times the
protected-class RESERVE reset value, which is the sum with every queue empty.

RESERVE writes
--------------

A write in tail-drop mode must not cut a frame already admitted. The engine keeps:

* the guard, a mask of ports whose frame was in flight at a write in tail-drop mode. A bit is set
  at such a write for every port with a frame in flight after the cycle, including one whose first
  cell was written in it, and clears when that frame ends. When the guard is empty the raises and
  the shortfalls are zero;
* the raise of each queue in ``queue_raise_q`` and their sum in ``raise_q``. A write moves the
  raise of its queue by ``cover(new) - cover(old)``, where ``cover(r) = max(r - used, owed, 0)``
  with ``used`` and ``reserved_rest`` as they are after the write's cycle. That is the change of
  ``held_cells`` plus the change of the queue's shortfall. The raise is clamped at zero and stays
  at 8,191 once it gets there. A lowering that moves owed cells into the shortfall thus leaves them
  in the raise, because the exempt frames still write them from free. The uncharged later cells
  that Slot decision does not send to free use the raise, so a frame in flight still finds the
  shared cells it was admitted on;
* the shortfall, ``max(0, owed - max(0, reserve - used))``, where owed is ``reserved_rest``. Each
  queue keeps its own value in ``queue_shortfall_q``, and the sum over the queues is kept as the
  running total ``shortfall_q``. It is added to the tail-drop need and to the exempt test, so new
  frames leave those cells to the exempt frames that were owed them. Those frames write the cells
  uncharged, from free.

A raise kept per queue follows the net change of held over the writes to that queue. Adding every
increase, as we first did, turned writes of 0, 20, 0 and 20 into a raise of 40 while held had risen
by 20. Taking only the last write's increase fails the other way, because writes of 10 and then 20
from zero would leave 10 where held rose by 20. The clamped sum is the largest net rise since any
earlier write, so every frame in flight finds at least what the writes since its admission took.
A queue's raise that reaches all ones stays there until the guard clears, which keeps the total
within ``HELD_W`` bits (128 x 8,191 is below 2^20).

The old raise is registered in the write's cycle as ``raise_old_q``. Both covers are formed in the
next cycle from the registered ``used`` and ``reserved_rest`` of the written queue, which the
shortfall needs anyway, and the sum is clamped there and written into ``queue_raise_q`` at the end
of that cycle. Taking the held change in the write's cycle instead saw ``used`` before a cell that
the slot charged to the same queue in that cycle, one too low, so a lowering came out one cell
short. Meanwhile ``raise_q`` holds the total without the written queue, and the slot sees
``raise_q`` plus the finished value, so the raise still counts from the cycle after the write. A
write to the same queue in that cycle takes the finished value as its old raise. The forward puts
two covers, a three-input sum and the clamp ahead of the raise compare of later cells in that
cycle. This path starts at flops and does not meet the path from ``csr_class_limit`` to the charge
output. It has not been synthesized yet.

A write sets the shortfall of its queue. ``used`` and ``reserved_rest`` of the written queue change
with the slot of the same cycle, so we register them after the cycle's events together with the
new value, and the shortfall is formed in the next cycle. The first cell decided in that cycle sees
``shortfall_q`` with the old value of the written queue taken out and the new one added.

The old value is selected in the cycle of the write and registered as ``write_old_shortfall_d1_q``.
Three cases of that cycle are forwarded:

* a write to the same queue in the cycle before gives its new shortfall, which reaches
  ``queue_shortfall_q`` only at the end of the cycle;
* a lowered value of that queue, which also lands at the end of the cycle;
* an empty guard gives zero, because every shortfall is cleared at the end of the cycle.

Between writes the shortfall of a queue falls as its owed cells are written. A free record and the
slot frame change ``used`` or ``reserved_rest`` of at most two queues per cycle, the free record's
charge queue and the slot frame's charge queue, and a free record on the slot frame's queue is
folded into the slot's values. A first cell can only raise the expression on its charge queue, so
it needs no lane of its own, but a first cell charged to the free record's queue is counted in that
lane. Each lane runs in three steps:

#. the queue, its reserve and its ``used`` and ``reserved_rest`` after the cycle are registered in
   ``change_q``;
#. the shortfall is recomputed from those values, and the smaller of it and the present value is
   registered in ``lowered_q`` with the amount it falls by. A lowered value or a clear that lands
   on the queue at the end of this cycle is forwarded;
#. ``queue_shortfall_q`` takes the lowered value, and the running total and the tail-drop need
   take off the amount.

Every step starts from flops, so nothing is added to the slot path. First cells see a lowered value
from the third cycle after the change. A change in the cycle of a write to the same queue, or one
whose step 3 would land with that write's new value, is dropped, because the write sets the
shortfall from later values. An empty guard clears both stages.

A write in pushout mode sets no raise and clears the shortfall of its queue at the end of its cycle,
with the old value taken out of the total and the tail-drop need as for a tail-drop write. Only a
write can raise the reserve, so after this every shortfall stays at or below its expression. A lane
that fires on a free record or a cell that changes neither count therefore lowers nothing, and the
lanes need not check that a count really changed.

A raise at a full buffer can leave free below ``held_cells``. The reserves are then not backed by
free cells, and exempt frames on different queues could compete for the same free cells. So a frame
is exempt only while free covers a maximum frame, the rests of all frames in flight and the
shortfall. Every written cell lowers free and some frame's remaining need by one each, so the cover
holds for the frames in flight until they end. Without RESERVE writes it follows from the room test
and ``free >= held + shared_rest``, so it changes nothing there. We first tested ``free >= held``
instead, but that refuses an in-reserve protected-class frame whenever a raise on another queue
leaves held above free, although its own reserve is untouched.

The shortfall needs no saturation, because no queue holds more than the rests of NUM_PORTS
frames.

Headroom
--------

H must cover the cells written between the cycle a shortage is seen and the cycle the pushed-out
cells count as free. The trigger is evaluated in cycle x from registered free, the request is
presented from flops in x+1 and removed at that edge, and the free record follows ``L_free`` cycles
after the removal, where ``L_free`` is the queue manager's release latency with an empty release
FIFO. ``buffer_free_cells`` shows the cells one cycle after the record. A cell is decided in s1 on
the shared free of that cycle and written at the same edge, and the slot writes at most one cell per
cycle. The look-ahead cycle of s0 comes before the decision and reads no pool, so it adds no cell to
this window. With ``D_release`` cycles of waiting in the release FIFO before the pushout port
pauses:

``H >= L_free + D_release + 3``

The promise count makes one pushout per shortage enough, because the cells it will free are counted
from the cycle of the request. With a release latency of about four cycles and a release FIFO of
four, H = 32 has a margin of about 20 cells. The small build uses ``min(32, NUM_CELLS / 4)``, 8
cells, because 32 would be its whole buffer and no frame outside a reserve could ever be admitted.

H_e covers two needs. The first is the entries promised before a pushout's entry is back in
``queue_free_entries``. A shortage seen in cycle x gives a removal at the end of x+1 and a free entry
counted from x+2. The first cells decided in s1 in cycles x and x+1 can promise up to NUM_PORTS
entries each, and the first of them is counted in the entry levels of the next cycle through ``k``.
A first cell waiting in s0 promises nothing, so this needs 2 x NUM_PORTS as before.

The second is use case 4. At line rate a port ends a 64-byte frame every 43 cycles (84 bytes on the
wire at 1 Gb/s are 672 ns), and under broadcast overload the ports can end their frames together, so
up to NUM_PORTS first cells reach the slot in consecutive cycles and each asks for NUM_PORTS entries.
The two slot stages still pass one cell per cycle, so the burst is as long as before.
Between bursts the pushouts stop once shared entries are above H_e, so a burst finds about H_e
shared entries, and the pushouts it starts give back NUM_PORTS - 2 more while it lasts. A copy
outside its entry reserve is refused once the shared entries are used up. To append one copy per
cycle, the copies accepted in one burst must last until the next:

``H_e + NUM_PORTS - 2 >= 43``

The burst term matters only while broadcast copies are refused for want of entries. A RESERVE
value holds cells and entries alike, so a large reserve that leaves few shared cells also leaves
few shared entries. With a fixed H_e of 37, 64 or 256 the entry trigger then started pushouts that
only the cell trigger should have started (``v8_same_cycle_removal`` failed with 37 and 64, and
``v16_same_cycle_removal`` with 256). H_e is therefore 2 x NUM_PORTS, and it rises to
45 - NUM_PORTS for 43 cycles after a first cell had a copy refused for lack of an entry. Both are
capped at NUM_CELLS / 4 as H is, which gives 32 entries in V16 (the burst term is smaller there),
16 or 37 in V8, and 8 in the small build. The pushout engine keeps one headroom parameter, the
larger value, and outside that window we add the difference to the shared entries it sees. With the
earlier fixed H_e = 2 x NUM_PORTS the bound allows V8 about 22 copies per burst against 43, and V8
reached 0.58 appends per cycle. The per-copy ranking is still what keeps the entry pool from going
negative.

========================================== ======================== ==========================
figure                                     result                   measured by
========================================== ======================== ==========================
V8 queue appends under broadcast overload  1.000 per cycle          ``make test TEST=v8_uc4_broadcast_rate``
V16 queue appends under broadcast overload 1.000 per cycle          ``make test TEST=v16_uc4_broadcast_rate``
V16 queue appends under mixed overload     1.000 per cycle          ``make test TEST=v16_uc4_mixed_rate``
========================================== ======================== ==========================

Pushout loop
------------

The trigger is computed each cycle and registered with Max into the request flops:

``enable && key[Max] > 0 && (shared_free + promised <= H || shared_entries + issued <= H_e)``

where ``promised`` already includes the request accepted in the current cycle. ``shared_entries``
are the shared entries as the shared-entry check of a first cell sees them. Held entries are taken
as they were two cycles before, with the copies dropped in the two slots before added back and four
entries added for the removals of those cycles. At rest the trigger therefore starts removals while shared
entries are at most H_e + 4. The registered request is presented gated by the current pushout enable, so clearing the enable stops requests from
the next cycle. A request decided on a queue that an earlier pushout has just emptied or made
ineligible is cancelled by the queue manager, which re-checks every request.

A request accepted in cycle t promises the head cells of its queue when the head is valid, unicast
or multicast, and 32 cells when the queue shows no valid head (it was just emptied, and the request
will be cancelled). The response in t+1 replaces that estimate with the real cells of a done copy,
or withdraws it. A done promise waits in a 16-entry FIFO with its frame id until the release
pipeline has counted the copy's release, and no request is issued while fewer than two FIFO places
are free.

The release pipeline raises ``queue_admission_pushout_counted`` for one cycle for every pushout
release it counts. With ``queue_admission_free_valid`` the release freed the frame, and its cells
are in ``buffer_free_cells`` from the next cycle. Without it the copy was not the last one, and the
promise is simply withdrawn. Either way the engine retires its oldest promise, because pushout
releases leave the release pipeline in the order they were done. An egress release never retires a
promise. The queue manager's checker asserts that a marked unicast free belongs to the oldest done
unicast pushout not yet freed, and the queue manager's unit bench checks that the mark rises once
for every done pushout, in the order of the removals. No assertion ties a mark without a free to
its frame, because no frame id goes with it.

Every multicast copy promises its cells because any copy may be the last one left, and the engine
cannot see whether the other copies were sent. Knowing it at issue would take the release count of
the head's frame: a second read port on the count RAM, or a NUM_CELLS-bit flag vector with a read
multiplexer at every head refresh, plus forwarding from the release FIFO. The price of promising
every copy is that a copy that was not the last holds its cells against the cell trigger until its
release is counted. The next copy of the same frame is then requested about five cycles after the
one before, because the decision that sees the withdrawal comes in the cycle after the count. While
the cell trigger alone drives pushouts, a frame with f copies all still queued is therefore freed
only after about 5f cycles, and with many copies shared free can run out first.

Of several uncounted removals of one frame only the newest can free it, since their releases are
counted in order. A request on a multicast head whose frame has an uncounted promise, or whose frame
is that of the request answered as done in the same cycle, promises nothing at issue. When it is
done it pushes the frame's cells and clears the cells of the older promises of that frame, which
stay in the FIFO until their releases are counted. A frame's cells are thus promised once, and at
most one live promise of a frame holds cells, so the cleared cells are taken with an OR rather than
an adder. The match costs one 12-bit compare per FIFO slot on the head frame of the request.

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

We keep this for V16 rather than computing only the keys that are compared, or holding keys in
flops. The tracker reads five keys and the engine one (Max). A key needs ``len``, ``reserve``, the
head cells, the head valid flag and a non-empty flag, 34 bits. Computing only the compared keys
moves the NUM_QUEUES-to-1 multiplexers in front of the key arithmetic, so six multiplexers grow from
13 to 34 bits, about 6 x 21 x 127 more two-input multiplexer bits, against the 128 subtract,
compare and select units saved. Keys in flops take 1,664 flops, and their update still needs the
key arithmetic for every queue that an append, removal, head refresh or RESERVE write touches, which
is again a multiplexer per event. Both estimates are larger than the 128 key units. These are gate
estimates, and no synthesis run has compared the three. V8's tree needs every key in any case.

The key path is a subtract and a compare in front of the tracker's multiplexers and compares. The
queue heads come from flops in the queue manager, also in the cycle after a removal, so the path
starts at flops.

Maximum tree (V8)
-----------------

``mlw_max_tree`` registers the maximum of each group of eight keys with its queue index, then the
maximum of the groups. Ties go to the lower queue. Max is the key vector's largest of two cycles
earlier, while MAX_QUEUE's key and the ``key[Max] > 0`` test use the current key of that queue.

Checker
-------

``mlw_admission_checker`` is bound into every instance. It checks exactly one of write and drop
while the slot is valid and neither otherwise, drop on error cells, the running totals
against the full sums (held cells and ``owed_total`` in the same cycle, held entries one cycle
late, the shortfall total against the per-queue shortfalls, and the tail-drop need against
``32 + shared_rest`` plus the per-queue shortfalls with a write's new value), both status registers
against the sums two cycles earlier, that the two removals of one cycle are on different queues, that a
first cell never meets a frame in flight on its port and that a later cell keeps its frame's class,
that the look-ahead values of the slot cell equal its port's frame state and class decode, bounds that catch a wrap of ``used``, ``pending``,
``pending_frames``, the replicator slots and the promised cells, promised entries never above
``queue_free_entries``, requests only on the previous cycle's Max with a key above zero, never on the
protected class and only while enabled, one response per accepted request, the promised cells
against the request awaiting its response plus the promise FIFO (zero when nothing is in flight), a
live promise for every counted pushout release, no frame with cells in two promises, the reported
key of Max, and the staleness bound (V16) or the tree latency (V8). The same bounds catch a wrap of
``shared_rest`` and ``reserved_rest``.

It also checks that tail-drop mode cuts no frame. A frame is tracked from a written first cell while
the pushout enable is low, across RESERVE writes. Tracking of every frame stops when the enable
rises. A later cell of a tracked frame without an error must be written, and ``tail_mode_q`` must
equal the tracking on every port with an open frame. In tail-drop mode a cell charged for a frame
that is not exempt must find ``used + reserved_rest < reserve`` on its charge queue. While an open
exempt frame is not tracked, a first cell written in tail-drop mode without exemption must find
free at least ``held_cells`` plus the tail-drop need plus ``owed_total``, all from the checker's own
sums. ``raise_q`` must equal the sum of ``queue_raise_q``, without the written queue while a
write's raise is being finished, and the finished raise must equal the old raise plus
``cover(new) - cover(old)`` from the registered counts, clamped as above. The testbench also compares the raise with the model's in every cycle, because a raise
that is too large shows at the ports only when it would have to cut a frame. The guard is checked
against the ports with an open frame. After a RESERVE write in tail-drop mode it must hold every
one of them, and it never holds a port whose frame has ended.

Testbench
---------

``dv/unit/admission`` holds one environment per build (V16, V8 and 4 ports, 2 classes, 32 cells),
chosen with ``+build``. Each models the ingress slot with its look-ahead stage, the cell pool, the replicator FIFOs, the queue
lists with head refresh, egress dequeues and their responses, the release pipeline, the pushout port
and RESERVE writes through the write strobe, and compares
every output in every cycle with a cycle model written from the specification and these notes.
Each test also requires its target events to have happened. Frame ids are never reused while a
frame holds them, because the id stands for the frame's first cell. RESERVE starts at its reset
values, and a test that wants other values writes them before any traffic.

In the small build a maximum frame (32 cells) is the whole buffer, so tail-drop mode admits no frame
and a reserve of one cell never makes a frame exempt. The tail-drop tests there only reach refusals.

============================ ==========================================================================
test                         target
============================ ==========================================================================
refusal                      first-cell refusal by class limit, by entries and by replicator slots
reserve                      charged cells, charge records, a reserve used up inside a frame
write_rule                   first cells refused on shared free, frames cut, enable toggled
tail_drop                    tail-drop refusals with no reserves, and no admitted frame cut
tail_drop_reserve            tail drop with the protected reserves, and no admitted frame cut
tail_drop_full               tail drop with maximum frames only, half of them protected, cells within reserve
                             left uncharged because their room is owed to exempt frames, and owed reserve
                             never taken (V16 and V8)
pushout                      issue, done and cancelled responses (dequeue meets pushout), retired promises
max                          Max moved by append, runner-up and scan, runner-up changes, quiet windows
reserve_rewrite              RESERVE written on the queue appended or dequeued in the same cycle
reserve_raise                tail drop near a full buffer, reserves of other classes raised by up to
                             NUM_CELLS / 8 with frames in flight, later cells written from the raise, and no
                             admitted frame cut (V16 and V8)
reserve_cut                  tail drop near a full buffer, protected-class reserves of 64 lowered with
                             exempt frames in flight, first cells refused for the shortfall, exempt frames
                             continued past their cut reserve, and no admitted frame cut (V16 and V8)
reserve_cut_repeat           as reserve_cut, with the last cut queue written again, mostly with the value it
                             holds, while its shortfall is kept (V16 and V8)
reserve_cut_stale            as reserve_cut, with idle queues rewritten with their own value to keep the guard
                             set, shortfalls lowered between writes, and first cells admitted that the
                             shortfall left by the writes alone would refuse (V16 and V8)
reserve_cut_free             as reserve_cut, with every drain taken from a queue that has a shortfall, so
                             free records lower shortfalls while exempt frames of other queues write cells
                             (V16 only, 200,000 cycles)
reserve_cut_held_0           tail drop with an idle reserve of 4,000 (held above free), a maximum frame
                             exempt on a reserve of 64 and held after 1, 3, 12 or 31 cells, that reserve
                             written with 0 during the hold, and every later cell written uncharged from
                             free (V16 and V8)
reserve_cut_held_10          as reserve_cut_held_0, with the reserve written with 10 (V16 and V8)
reserve_raise_repeat         pushout disabled with frames in flight, one queue written 20, 0, 20 and so on,
                             and cells refused that a summed raise would write, with no frame admitted in
                             tail-drop mode cut (V16 and V8)
reserve_raise_held           tail drop with 64 shared cells, maximum frames from one port held after 1, 2
                             or 31 cells while the slot is idle, a raise of 33 to 200 cells on an empty
                             queue written during the hold or in the idle cycle after a last cell, and
                             every later cell written (V16 and V8)
slot_limit                   one-cell frames from every port to one queue at its class limit, and
                             first cells refused for the limit right after an accepted copy of the same
                             queue
slot_entries                 broadcast first cells back to back with few free entries, and copies
                             refused right after the slot just before accepted copies
slot_reserve                 RESERVE written on the charge queue of the first cell being decided
slot_reset                   resets while both slot stages hold cells and the slot port is in mid-frame
last_copy                    two-copy frames on ports 0 and 1 whose other copy is often sent first, at
                             least 20 last copies pushed out and 5 promises taken over by a later copy
reserve_owed_kept            free 120, reserves of 40 on (2, 0) and (6, 0) and none on the protected class.
                             Exempt frames on both are held after 1 and 3 cells, a frame within reserve
                             but not exempt on (2, 0) charges only the 8 cells of room and is written
                             whole, a frame outside reserve is then refused, and both exempt frames end
                             whole (V16 and V8)
reserve_raise_lowered        an empty buffer with 32 shared cells, a frame outside reserve held after 22
                             cells, (2, 0) raised from 0 to 40, an exempt frame on it held after 3 cells,
                             (2, 0) written back to 0, and both frames whole (V16 and V8)
reserve_raise_lowered_32     as reserve_raise_lowered, raised to 32, where the old reserve's unused
                             cells equal the owed cells (V16)
reserve_raise_lowered_twice  as reserve_raise_lowered, lowered to 20 after 3 cells and to 0 after 8,
                             so the second write has a shortfall under both reserves (V16 and V8)
reserve_pushout_write        free 83 and the reserves of reserve_owed_kept, an exempt frame held after 3
                             cells, its reserve written with 0 while pushout is enabled, then in tail-drop
                             mode an exempt frame on (6, 0), which ends whole, and a frame outside reserve,
                             which is refused because the first frame's rest is counted (V16 and V8)
reserve_loose_order          as reserve_pushout_write, with the frame outside reserve started before the
                             first frame sends its rest (V16 and V8)
reserve_loose_charge         free 120, an exempt frame held after 3 cells, a frame within reserve charging
                             all 32 cells on (2, 0) while pushout is enabled and ending whole, then a frame
                             outside reserve refused in tail-drop mode (V16 and V8)
reserve_lowered_in_slot      as reserve_raise_lowered, with the lowering completed in the cycle that
                             decides and charges the exempt frame's third cell, and both frames whole
                             (V16 and V8)
reserve_lowered_at_first     as reserve_lowered_in_slot, at the exempt frame's first cell (V16 and V8)
random                       everything at once, with a reset in the middle
============================ ==========================================================================
