Mallow-TM design review
=======================

The plan was read by reviewers who had no part in it and had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. A second reading of
the plan and the requirements added six more cases, writing the specification found four, and
building and testing the units found four more. The later changes to the read path, the queue heads,
the free records and the admission engine were read the same way, by a reviewer who had only the
requirements, the plan and the changed documents, and that reading found six more. The plans of
the frame replication and elimination engine and the scheduled-traffic egress were read the same
way, and that reading found nineteen more (rows 36 to 54). Building the scheduled-traffic egress's
open-time table and shared remainder engine found three more (rows 55 to 57). The replication engine's move of
its beats and counters behind the RAM wrappers added five rows (58 to 62), worked through while the
change was planned and not yet read by a reviewer who had no part in it. The two-stage write slot was read by a reviewer
who had only the requirements, the plan and the changed documents, and that reading found three
more (rows 63 to 65). Tests written from the specification after landing, and a reading of the
specification against the block, found six more (rows 66 to 71). The rule that every removed copy
promises its frame's cells was read by a reviewer who had only the requirements, the plan and the
changed documents, and that reading found five more (rows 72 to 76). The tail-drop rules across
RESERVE cuts gained eight more (rows 77 to 84), from a test, two readings of the mend by reviewers who
had no part in it, and a reading of the entry trigger. Each
row gives the failing case, its severity, the fix now in the design (or the reason for none) and the
test or run that covers it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A queue holds one frame and is Max. A dequeue that waited in the arbiter and a pushout both
       act on the state they saw. The second removes from an empty queue, frees the entry and chain
       twice and wraps len. Pipelined pushouts on one queue, each seeing the old len, push it below
       its reserve.
     - data corruption
     - Every removal is checked in the cycle the queue manager updates the queue, against forwarded
       state. A dequeue carries the head entry it expects. A pushout names only the queue and
       removes the current head if it is still eligible. A failing request is cancelled back to its
       source, and a dequeue wins over a pushout of the same queue in the same cycle.
     - v16_same_cycle_removal, v8_same_cycle_removal, unit tests qm_small_directed and qm_full_directed, the queue manager's checker, proof mlw_queue_manager_local
   * - 2
     - Broadcast 64-byte frames at line rate use up all entries while only about 300 cells are in
       use. No admission check fires and the replicator drops a protected-class copy that is within
       its reserve.
     - requirement missed
     - Entries are a second admission pool with free, promised and held entries and a headroom
       H_e. An entry shortage raises pushout demand. The replicator never drops, and an empty pool
       there is an assertion.
     - v16_broadcast_protected, the replicator's checker
   * - 3
     - Use case 4 needs one append per cycle, so pushouts must remove about 0.6 copies per cycle
       beside the egress dequeues. One removal port with two cycles per removal on a queue gives
       less than that in total.
     - target missed
     - Separate dequeue and pushout ports on two copies of the entry RAM, whose word describes the
       successor entry in full, so removals run back to back on one queue. The entry free list
       takes two frees a cycle.
     - v16_uc4_fanout_rate, qm_full_pool
   * - 4
     - At fan-out 2 and full load the single write port of the frame record needs 1.1 writes per
       cycle. The release backlog grows without bound and cells never return.
     - hang or cell leak
     - Completion writes the frame record, which only it writes. The release pipeline alone writes
       a release-count RAM, and a flop vector marks a new frame's count as zero. Releases that meet
       wait in a short FIFO that holds the pushout port, never the reader.
     - v16_fanout2_overload, v16_fanout16_overload, the block's conservation checker, qm_full_directed
   * - 5
     - A port commits a 2,048-byte class-0 frame while its current frame still has a cell to send.
       A protected-class frame arriving a cycle later waits for both, longer than its bound.
     - requirement missed
     - A port chooses its next frame only when the last beat of its current frame is accepted, and
       the choice-to-first-beat latency is kept short. The eight-beat sink that line rate assumes is
       specified.
     - v16_uc1_line_rate, v8_uc1_line_rate, v16_isolation, v8_isolation, egress_priority
   * - 6
     - Max's head frame is larger than its excess over reserve, so Max cannot be pushed out.
       Frames are still accepted on the strength of pushout, and they drain the cells held for
       protected-class reserves.
     - requirement missed
     - Max is tracked on key, the excess a pushout can really remove. Acceptance on the strength of
       pushout needs key[Max] above zero, and a cell outside reserve is written only while shared
       free is above zero, so held cells serve only frames within reserve.
     - v16_max_paused_reserves and v8_max_paused_reserves (their own checks pass, the model's drop check fails, see the known issues), unit tests write_rule and pushout on three builds
   * - 7
     - Admission looked at len only at the first cell. With pushout off, fifteen ports start
       maximum frames just above the headroom, use up the held protected-class cells and are then
       cut. Sixteen ports starting frames into one queue overshoot its reserve and limit.
     - requirement missed
     - pending counts the written cells of frames still arriving for each accepted copy, every cell
       is decided in the write slot, and the pushout enable is read on every cell. Tail-drop mode
       covers the frames in flight (see row 14).
     - v16_tail_drop, v8_tail_drop, v16_reserve_rewrite, v16_pushout_toggle, unit tests tail_drop, tail_drop_reserve, tail_drop_full and reserve_rewrite
   * - 8
     - Two paused ports hold many two-copy multicast frames and one of their queues is Max. Each
       pushout removes a copy that frees nothing, and Max stays there until the scan comes round, so
       far more copies are lost than exact pushout would lose.
     - requirement missed
     - Pushout is driven by a level that counts only cells really promised. A removal from Max
       compares against a runner-up kept by the scan, so Max moves at once. A removed copy that
       was not the last promises its cells only until its release is counted (row 67).
     - v16_paused_two_copy, v16_small_victims, v8_small_victims, unit tests max on three builds

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 9
     - Cut-through MACs with deep FIFOs take beats as fast as they are offered. Fifteen ports start
       protected-class frames while port 15 is in mid-frame, and read priority for the protected
       class starves port 15 until its MAC runs empty.
     - requirement missed
     - The read-slot arbiter favours only the first two cells of a frame. Later cells are served
       round robin, so every port in mid-frame gets at least one read in NUM_PORTS and is delivered
       above 1 Gb/s. A deep cut-through sink is among the testbench models.
     - v16_cut_through, v8_cut_through, egress_line_rate
   * - 10
     - Broadcast overload of lower classes fills the one replicator FIFO. A protected-class frame
       within its reserve finds no slot, or waits hundreds of cycles for its append.
     - requirement missed
     - The protected class has its own replicator FIFO and slot promises. It is served first and
       may be appended between two copies of another frame.
     - small_replicator_protected, v16_broadcast_protected
   * - 11
     - All queues hold a frame at their reserve. Protected-class frames are dequeued, so held rises
       at once while free rises only as the cells are read. New protected-class frames within
       reserve then find no cell.
     - requirement missed
     - A cell is charged to at most one queue's reserve, from its write until it is free again, and
       held is computed from those charges. len still drives victim selection.
     - Unit tests reserve and random on three builds
   * - 12
     - The block alone is reset while a MAC is in mid-frame on either side. The egress MAC joins two
       frames, and an ingress source that resumes in mid-frame has its fragment taken as a frame.
     - specification gap
     - The specification states that the MAC client logic on both sides is reset with the block and
       restarts at a frame boundary. The block cannot tell a resumed fragment from a frame.
     - v16_reset_traffic, v8_reset_traffic, v16_reset_multicast
   * - 13
     - All queues have a reserve of eight and the ports are paused. Class-0 broadcasts use every
       shared entry while few cells are used. The entry trigger compares all free entries with H_e
       and never fires, so the longest queues keep their excess.
     - requirement missed
     - The entry trigger uses shared entries, as the entry check of a first cell sees them, plus the
       entries promised by pushouts in flight.
     - Unit tests pushout on three builds
   * - 14
     - With pushout off, a protected-class frame with unused reserve is refused because shared free
       does not cover every frame in flight. With no frame in flight, a maximum frame is admitted on
       eleven shared cells and then cut.
     - requirement missed
     - A frame whose charge queue has room in its reserve for a maximum frame is exempt. Any other
       new frame needs shared free to cover a maximum frame for itself and the rest of one for every
       frame in flight that is not exempt.
     - Unit tests tail_drop_reserve and tail_drop_full, v16_tail_drop

Specification
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 15
     - A pushout that carries the head entry it expects cannot follow another pushout of the same
       queue in the next cycle, because the engine learns the successor only from the entry RAM read
       inside the queue manager. Pushouts on Max would run at half rate.
     - target missed
     - A pushout names only the queue. The queue manager removes the head it holds at that cycle,
       with forwarding, and answers with what it removed.
     - qm_full_directed, proof mlw_queue_manager_cover, v16_own_queue
   * - 16
     - The plan asked that tvalid stay high from the first beat to tlast while tready is high. A
       sink faster than line rate on every port asks for about two cells a cycle and no reader can
       keep that promise.
     - specification gap
     - The promise holds for sinks that take at most eight beats ahead of a 1 Gb/s drain. Deeper
       sinks are promised a delivery rate of at least 1 Gb/s, which keeps them from running empty.
     - v16_cut_through, v8_cut_through
   * - 17
     - Frames that are complete but still wait in the replicator were counted in neither len nor
       pending, so a queue's reserve and limit ignored them.
     - requirement missed
     - pending counts a copy's cells until the copy is appended, in the same cycle as len takes
       them.
     - Unit tests random on three builds
   * - 18
     - With a two-flop reset synchronizer the block cannot accept a beat in the cycle in which
       rst_n rises, so "the first cycle after reset" was undefined.
     - specification gap
     - The block leaves reset at the third rising edge after rst_n rises, and the cycle after that
       edge is the first cycle after reset.
     - v16_reset_traffic, v8_reset_traffic, csr_first_access on three builds

Integration
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 19
     - The chain FIFO was planned at 1,024 chains. Sixty-four pushouts of 32-cell frames give the
       walker 2,048 cycles of work while egress releases of one-cell frames keep arriving at one a
       cycle, so the FIFO overflows and cells are lost.
     - cell leak
     - The chain FIFO holds NUM_CELLS chains, as many as there can be frames, and an assertion
       checks that it never overflows.
     - cell_buffer_burst, the buffer's checker
   * - 20
     - In tail-drop mode a frame within reserve was admitted with no room check. Two such frames
       sharing a reserve, or a reserve smaller than the frame, let an admitted frame be cut.
     - requirement missed
     - Every first cell is checked in tail-drop mode, and exemption needs room for a maximum frame
       in the charge queue after the frames already in flight there.
     - Unit tests tail_drop_reserve and tail_drop_full, the admission checker's no-cut assertion
   * - 21
     - A queue's key fell to zero in each cycle in which its new head was still being read after
       a removal, so Max moved to a shorter queue between two pushouts of the longest one.
     - requirement missed
     - During the refresh the head counts as a maximum frame in the key.
     - v8_small_victims, v16_small_victims
   * - 22
     - The protected-class bound was counted from the frame's last ingress beat. A port that was
       idle then could start a lower-class frame a few cycles later, before the protected frame
       was enqueued, and the bound was missed by the length of that frame.
     - specification gap
     - The bound counts from the enqueue, so a frame the port chose before it is already in
       transmission. At the ports the window was first set at 32 cycles after the last ingress
       beat and later replaced (row 29).
     - v16_isolation, v8_isolation

Review of the later changes
---------------------------

The reviewer also worked these cases through and found no fault in them: a lone port's nine cycles
from tlast to first beat with the registered read data, an aligned turnover of 16 ports with
two-cell frames, the late-refill margin for the five-cycle read path, the chain FIFO depth, an append
to a queue emptied in the same cycle with the bypassed head, the order of marked frees, and held
cells under a free, a RESERVE write and a charge on one queue in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - Tail-drop mode, one exempt class-7 frame in flight on queue q with 31 cells owed. Software
       writes RESERVE[q] = 10 ten times, three cycles apart. Each write adds a shortfall of 22, so
       new frames must find 220 cells where 22 are owed, and every new frame is refused while the
       writes go on.
     - requirement missed
     - Each queue keeps its own shortfall, and a RESERVE write replaces its queue's value. The
       total is a running sum that the admission checker compares with the per-queue values.
     - Unit test reserve_cut_repeat (V16 and V8), v16_reserve_cut_repeat, v8_reserve_cut_repeat
   * - 24
     - Tail-drop mode, free 560 and held 512. A RESERVE write on an idle queue raises held to 612.
       Under the first RESERVE-write rule exemption needed free to cover held, so every in-reserve
       class-7 frame was refused while other ports stayed paused.
     - requirement missed
     - Exemption needs free to cover 32 cells, the rest owed to exempt frames in flight, the rest of
       the other frames in flight and the shortfall, kept as running totals.
     - Unit tests reserve_raise and reserve_cut, the admission checker's total assertions
   * - 25
     - Sixteen ports turn over in one cycle with frames of three cells or more. Late refills of the
       first ports take the read slot ahead of the second cells of the last ports, whose first
       beats come 48 to 50 cycles after tlast against the 43 that the eight-beat sink covers.
     - requirement at risk (line rate at the turnover)
     - Each port keeps a lower bound of the work its sink still holds, and a new frame's refill
       deadlines start once that work has drained. Without protected-class arrivals the last port
       now starts 37 to 40 cycles after tlast. With them the gap still exceeds 43 (row 30).
     - egress_turnover, egress_turnover_mixed, v16_turnover_all
   * - 26
     - A pushout empties the head of Max. In the next cycle the bypassed head comes from the entry
       RAM (about 7.4 ns) and passes through the key, key[Max] and the write decision, about 16 ns
       by the Liberty figures.
     - timing risk
     - Every queue keeps its head's successor in flops, so a removal moves the successor into the
       head and the RAM only refills the successor. The head outputs come from flops.
     - make synth SYNTH_VARIANTS=queue_manager, v16_small_victims, the queue manager checker's
       successor assertion
   * - 27
     - The queue manager's notes said only a marked free retires a promise, while the admission notes
       still let any unicast free of the same size retire it, so the two units were specified
       differently and one extra pushout could pass.
     - specification gap
     - The admission notes now retire a promise only on a marked unicast free, and the queue
       manager's checker asserts that the free belongs to the oldest done pushout.
     - v16_release_during_pushout, v8_release_during_pushout, unit tests qm_small_mark and
       qm_full_mark
   * - 28
     - The microarchitecture, the specification's meeting table and the egress and admission notes
       still described a head that is not valid after a removal, three read-slot levels, data in
       cycle N+1 and H_e of 2 x NUM_PORTS. The reference model still follows the older admission
       rules.
     - specification gap
     - The documents were brought in line, and the reference model now follows the three newer
       admission rules.
     - v16_tail_drop_reserves, v8_tail_drop_reserves

Review of the pipelined heads, the shortfall per queue and the turnover pacing
-------------------------------------------------------------------------------

The reviewer worked these cases through and found no fault in them: removals from one queue in
consecutive cycles while its successor is refilled, a dequeue and a pushout of one queue in one
cycle, releases of frames whose counts share a RAM word one to three cycles apart, a RESERVE write
in the cycle in which a frame charged to that queue ends, and the sink-work bound under a paused or
deep sink.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 29
     - V16. Every port turns over in cycle X with a class-0 frame of 2,048 bytes queued. A
       protected frame for port 5 has its last beat at X-1 and is appended at X+3, after port 5
       was granted the class-0 frame at X. That frame may start up to 43 cycles after X, later
       than T + 32, so E was X and the protected frame had to wait for all 2,048 bytes.
     - specification gap
     - The frame the port chose before the append is the one in transmission. At the ports the
       append comes at most A cycles after T, and E counts every frame the port chose by T + A
       (row 70).
     - v16_turnover_all, v16_turnover_protected_half, v16_isolation
   * - 30
     - V16. Sixteen ports turn over together, which takes 32 first-cell reads against 38 read
       slots. Eight ports with empty sinks start short protected frames two cycles later, and
       their refills and second starts put 8 to 16 reads ahead of the last port, whose first beat
       comes 44 to 51 cycles after tlast against the 43-cycle bound.
     - requirement missed (line rate at the turnover)
     - The starts of a port that has waited 12 cycles join late refills at the top of the read
       order, which is served oldest first, and a port whose first start is read queues again
       behind every read already waiting. The last port starts within 37 to 40 cycles of tlast,
       and a late refill is read within NUM_PORTS - 1 decisions plus the forced-bank decisions
       that no older read of another bank takes (egress notes, The late refill bound).
     - egress_turnover_protected, egress_read_order, egress_worst_window,
       v16_turnover_late_protected, v16_turnover_protected
   * - 31
     - A 65-byte frame ends with a one-byte beat, so the eight-beat sink holds 77 bytes of work at
       tlast, 39.4 cycles. A gap of 40 to 43 cycles passes the bound, although the MAC runs idle.
     - minor
     - The specification states the idle time. A bound taken from the sink's remaining work is
       not made.
     - Not covered; listed in the known issues
   * - 32
     - Tail-drop mode. RESERVE[q] is cut from 64 to 10 under an exempt frame that still owes 31
       cells, which leaves a shortfall of 22. Writes to an idle queue while another port is busy
       keep the guard set, so the 22 cells stay withheld after the frame has ended.
     - minor
     - After every cycle that changes the rest owed or the used count of q, its shortfall is
       recomputed from the new counts and kept where that is smaller, so it falls as the owed cells
       are written and is zero once q owes nothing.
     - Unit test reserve_cut_stale (V16 and V8), v16_reserve_cut_stale, v8_reserve_cut_stale
   * - 33
     - The RESERVE-write subsection said that rewriting the same value changes the shortfall only
       by the change in the rest owed, which is false when the used count changed too.
     - specification gap
     - The sentence is restated: a rewrite sets the shortfall of q anew from the rest owed and the
       used count as they are after that write.
     - reserve_cut_repeat
   * - 34
     - RESERVE[q] is raised from 0 to 64 within the model's window of a first cell to q, with
       shared free at 20. The model's strict view takes the larger reserve and admits the frame,
       its lenient view the smaller and refuses it, so near a write the model checks nothing on
       that queue's own frames.
     - minor (verification)
     - A RESERVE write just after a cell gives the model one more view, in which the new reserve,
       raise and shortfall hold together, so the written queue's own frames are judged on their
       own reserve.
     - v16_reserve_rewrite, v16_reserve_cut_repeat
   * - 35
     - Tail-drop mode. Writes of 0, 20, 0 and 20 to an idle queue added the raise of each write,
       so the raise reached 40 while held had risen by 20.
     - minor
     - The raise is kept per queue. A write moves its queue's raise by the change of held that it
       causes, clamped at zero, so the raise never falls below the net rise since any earlier
       write of the guarded period.
     - Unit test reserve_raise_repeat (V16 and V8)

Review of the frame replication and elimination engine and the scheduled-traffic egress
----------------------------------------------------------------------------------------

The plan of the two new blocks was read by a reviewer who had no part in it and had only the
requirements and the plan, which was the two new sections of the interface
specification and the unit notes of both blocks. The texts of IEEE 802.1CB, IEEE 802.1Q and
IEEE 802.3br were not at hand, so the rows cite them from the reviewer's own reading, and their
clause numbers were not checked against the texts. The reviewer worked these cases through and
found no fault in them:

* a frame and its duplicate decided in consecutive cycles on two ports, and two frames of one port
  ready for the same slot,
* the sequence number wrap from 65,535 to 0, and a delta of -32,768, which is a rogue,
* an R-TAG in a frame shorter than 18 bytes, which counts as tagless,
* an APB write and a reset timeout in the cycle of a decision, apart from the three-way meeting of
  row 43,
* one-beat frames on both blocks,
* list intervals that sum past or short of the cycle time, a base time in the past, a wrong length
  in tuser and a gate that closes one cycle after a frame becomes eligible.

The reviewer also recomputed the budgets, and they hold:

* One decision slot per port every NUM_PORTS cycles gives 4 M decisions per second per port at
  16 ports, against 1.49 M frames per second of 60-byte frames at 1 Gb/s.
* A frame is decided at most NUM_PORTS + 1 cycles after its beat 2, so the 32-beat buffer covers a
  burst at one beat per cycle.
* The 32-bit counters stop at their largest value, and LOST adds at most 31 per decision.
* W(L) = (max(L, 60) + 24) x 8 ns agrees with IEEE 802.3 (a 64-byte minimum frame with its FCS,
  8 bytes of preamble and start delimiter and a 12-byte gap at 8 ns per byte). It is 16,576 ns for
  2,048 bytes.
* The change time needs only r = (t0 - B) mod C, which 64 shift-and-subtract steps of 33 bits give
  in about 1.05 us, and X = t0 + C - r needs no multiplier.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 36
     - A stream at history length 1, which a write of 0 or 1 gave. Seq 10 passes on TakeAny, seq 11
       has delta 1, which is not below L, so it is a rogue, and so is every later frame until a
       timeout reset.
     - requirement missed
     - The history length is 2 to 32, as IEEE 802.1CB gives for frerSeqRcvyHistoryLength, and a
       write of 0 or 1 stores 2.
     - Unit tests frer_registers (writes of 0, 1, 2, 33 and 63) and frer_vector (L = 2)
   * - 37
     - A VLAN-tagged stream, whose R-TAG follows the 802.1Q tag at bytes 16 to 21. Bytes 12 and 13
       are not 0xF1C1, so both copies of every frame pass as tagless and every duplicate is
       delivered.
     - requirement missed
     - One tag with TPID 0x8100 or 0x88A8 in bytes 12 and 13 moves the R-TAG to bytes 16 to 21,
       where generate inserts it and strip removes it. Every frame is decided after its beat 2, as
       before.
     - Unit tests frer_lanes (tagged frames of 1 to 80 bytes), frer_two_ports (tagged and untagged
       copies), frer_backpressure
   * - 38
     - Two copies of a tagless frame of a recovering stream both pass, and software cannot have them
       discarded, which IEEE 802.1CB does by default (frerSeqRcvyTakeNoSequence false).
     - requirement missed
     - A take-tagless bit in STREAM_CONTROL, clear after reset. While it is clear a tagless frame of
       a recovering stream is discarded. TAGLESS counts it either way.
     - Unit tests frer_tagless (bit set and clear), frer_registers
   * - 39
     - A STREAM_CONTROL write that changes only the timeout, made between the two copies of one
       frame, reset recovery, so the second copy passed on TakeAny.
     - minor
     - Only a write that changes the function or the algorithm restarts recovery. Any other write
       keeps the state and refits the history to the written length.
     - Unit test frer_vector (a timeout-only write and a shorter length between two copies)
   * - 40
     - After a recovery reset at L = 32 a stream with no loss counts 31 lost frames, because the
       bits older than its first frame leave the history as zeros.
     - minor
     - None. The rule follows the shift of the sequence history in IEEE 802.1CB, and the
       specification states which numbers LOST counts after a recovery reset. Up to L - 1 are
       positions older than the first frame, and a late first frame adds the newer numbers that
       passed before the reset.
     - Unit test frer_vector (the example of L = 4)
   * - 41
     - The timeout of a stream whose timer was loaded with 0 is set to 5 by a write that keeps the
       state, and the stream falls silent. Counting down from 0 was not defined, and the RTL took the
       reset at the next tick.
     - specification gap
     - Every STREAM_CONTROL write loads the timer with the written timeout, so the silence is
       reported T ticks after the write.
     - Unit test frer_timeout (a timeout written to a running stream)
   * - 42
     - L = 4, path skew of five frames, L raised to 32 by a write that keeps the state. The slow
       copy of seq 95, delivered long before by the fast path, finds history bit 5 clear and passes
       again.
     - minor
     - A longer history length sets the bits it adds, because the old length would have refused
       those numbers as rogues. A shorter one clears the bits above it.
     - Unit test frer_vector (late copies 95 and 96 discarded)
   * - 43
     - A frame of a stream passes, a STREAM_CONTROL write that keeps the state completes and the
       stream's timer runs out, all in one cycle. The specification lets the pass win, while the
       unit note's order of priority takes the timeout reset.
     - specification gap
     - The unit note now gives the specification's order, in which a pass of the stream in the tick
       cycle means the timer is not due.
     - Unit test frer_timeout (a pass, a timeout-only write and a due timer in one tick cycle)
   * - 44
     - The next entry of the old list is a Set-And-Hold-MAC that a list change cuts, and the new
       list has no hold operation. Hold rises before the change and no entry of the new list clears
       it, so no preemptable frame starts again.
     - hang
     - At the switch the hold state comes from entry 0 of the new list, and while a known change
       time is at or before the end of the running entry the hold look-ahead uses that entry.
     - Unit test tas_hold_at_switch
   * - 45
     - time_ns steps back by 10 s. Entry ends are absolute times, so the running entry, which may
       close class 7 or every gate, is held for 10 s.
     - hang
     - A step to before the start of the running entry realigns as a forward step does, with the
       same 67-cycle computation (see rows 52 to 54).
     - Unit tests tas_step_back_realign and tas_step_sizes
   * - 46
     - Preemption enabled, classes 2 and 3 preemptable and open in neighbouring entries. A maximum
       class-3 frame started 1 us before its gate closed needed no guard band and ran 15.6 us into
       the class-2 window, because no express frame or hold came to cut it.
     - requirement missed
     - A preemptable class skips the guard band only when its next event is a Set-And-Hold-MAC.
     - open
   * - 47
     - The guard band counted from the step. With preemption disabled an express frame waits on the
       wire behind a maximum preemptable frame and ends up to 15.6 us after its gate closed. A MAC
       with a transmit FIFO becomes free early, and the next frame is admitted while the link is
       still busy.
     - requirement missed
     - Each link keeps a busy time, the wire time still owed by its started frames, and the guard
       band needs W(L) plus that time. With preemption disabled the two MACs are one link with at
       most one start per cycle. The part of a preemptable frame that cannot be cut, at most 139
       byte times, is a stated bound.
     - open
   * - 48
     - Class 0 is open in three neighbouring entries of 5 us. A 1,500-byte frame (W = 12,192 ns) is
       never sent, because each entry end counts as a gate close, while IEEE 802.1Q 8.6.8.4 checks
       against the next gate-close event of the queue.
     - requirement missed
     - The open time runs on across every following entry in which the gate stays open, through
       the cycle end and into a known list change. A table of the open time after each entry and
       class is filled from the frozen admin list in the 64 cycles after CONFIG_CHANGE.
     - Unit tests tas_open_across_entries and tas_open_across_change, top-level test
       tas_across_entries
   * - 49
     - While the schedule catches up after a forward time step, or on an entry shorter than three
       cycles, entries already over opened their gates for three cycles. A frame that needs no
       guard band could start although its gate was closed in the entry really due.
     - minor
     - A gate counts as open only while the time is before the end of the running entry. The entry's
       hold operation still applies.
     - open
   * - 50
     - HOLD_ADVANCE is 1,200 ns and the entry before a Set-And-Hold-MAC entry lasts 500 ns. The hold
       looks only one entry ahead and comes about 750 ns late, so class 7 starts late.
     - minor
     - None. The specification states the one-entry look-ahead and the lateness, and asks that the
       entry before a Set-And-Hold-MAC last at least HOLD_ADVANCE plus three cycles.
     - not covered
   * - 51
     - A CONFIG_CHANGE write stops both MACs for 67 cycles while the change time is computed. A
       class-7 frame waiting for a 1 us window opening 100 ns after the write misses it and waits a
       whole cycle.
     - minor
     - None. The specification states the 67-cycle stop and asks software to write CONFIG_CHANGE
       away from short windows.
     - not covered
   * - 52
     - time_ns steps forward by 250 us into the class-7 window of a 100 us cycle. The realignment
       keeps the stale entry (classes 0 to 6 open) until the next cycle start S*, 90 us later, so
       classes 0 to 6 send through the class-7 window.
     - minor
     - A realignment starts entry 0 of the cycle that holds the time, and the entries catch up from
       there. No gate opens while it waits or computes, and an entry already over opens none.
     - Unit tests tas_step_back_realign and tas_time_steps
   * - 53
     - Two backward steps of 10 s within one cycle time. The held entry belongs to no cycle, so the
       second step starts no new realignment, and the schedule holds until S*, now 10 s ahead.
     - hang
     - A realignment ends with entry 0 of the cycle at F running, so a later step back before F,
       which is before the running entry's start, starts a new realignment.
     - Unit test tas_step_sizes
   * - 54
     - The list has run for 5 s from a base time set 2 s after its change, and time_ns steps back
       by 10 s, to 3 s before OPER_BASE_TIME. The realignment holds the running entry with its gates
       open until OPER_BASE_TIME, 3 s later.
     - hang
     - The lattice of cycles runs on below the base time. Before it the engine takes the remainder
       of the reversed difference, so the realignment lands on a cycle before OPER_BASE_TIME and
       nothing waits for the base time.
     - Unit test tas_step_sizes
   * - 55
     - An express frame starts on an idle link in cycle n, and a preemptable frame on the shared
       link is judged in cycle n+1. The block had already taken cycle n's fall of the busy time off
       the new frame, so the second frame was admitted with 15.625 ns less busy time than the
       reference model counts, and overran the gate by up to 5 ns.
     - specification gap
     - The specification says that the busy time in a start cycle has fallen for every earlier cycle
       and not for that cycle. The block now lets the busy time fall before it adds the cycle's
       starts.
     - Unit test tas_busy_time, top-level tests tas_busy_time and tas_double_step_back, and the
       checker's busy-time assertion
   * - 56
     - One remainder engine serves the change time and the realignment. A step back ten cycles
       after a CONFIG_CHANGE write finds it busy, and a second engine for the realignment alone
       costs another 64-bit shifter and 33-bit subtractor.
     - minor
     - One shared engine. A request that finds it busy waits for the computation to end, a change
       goes first when both ask in one step, and a known change time is kept in its own registers.
       The specification states the order and the longer stop on starts (up to 133 cycles).
     - Unit test tas_engine_arbitration and the checker's engine assertions
   * - 57
     - The cycle time is 1 us. After a realignment to the cycle that held the time of its request,
       entry 0's cycle was already over when it started 67 cycles later, so every restart realigned
       again and no gate ever opened.
     - hang
     - A realignment aims at the cycle that holds its start time plus 1,024 ns, a little less than
       the 67 cycles it takes, and starts entry 0 of that cycle at once.
     - Unit test tas_step_sizes (its 1 us cycle)

Beat and counter RAMs of the replication engine
-----------------------------------------------

The move of the engine's beat buffers and counters behind the RAM wrappers changed its
architecture. The cases below were worked through while the change was planned. No reviewer who
had no part in the plan has read this part yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 58
     - Decisions of one stream in cycles d and d + 1 on two ports. The counter word of the second is
       read before the first writes its word back, so one of the two PASSED or DISCARDED counts is
       lost.
     - data corruption (statistics)
     - The counter word register takes the word written in the same cycle, or the last write one
       cycle earlier, when the stream matches.
     - Unit test frer_collisions (both bypasses counted and hit)
   * - 59
     - A counter read whose setup cycle falls on a select stage that reads the counter RAM for a
       decision. The RAM has one read port, and decisions in every cycle could starve a read that
       waits for a free cycle.
     - hang
     - The read takes the RAM port and the select stage grants nothing, so the cycle after the setup
       cycle has no decision. The specification states the lost slot. Reads every NUM_PORTS cycles
       would then take every slot of one port, so a port that lost its last slot is granted and
       reads its counter word late, and the next slot is taken instead.
     - Unit test frer_collisions (reads checked exactly under traffic, reads every NUM_PORTS
       cycles)
   * - 60
     - A counter clear in the cycle in which the event stage writes the word of another stream. The
       RAM has one write port, so the clear has no port.
     - data corruption (statistics)
     - A clear sets a flag that makes the counter read as zero and that the next event of the stream
       applies. A clear of the stream being written is merged into that write.
     - Unit test frer_collisions (merged and flagged clears counted and hit)
   * - 61
     - The counter RAM holds no defined value after reset, and no port clears it.
     - data corruption (statistics)
     - Reset sets every cleared flag, so every RAM counter reads as zero until its stream's first
       event writes it.
     - Unit tests frer_reset, frer_registers
   * - 62
     - The 32-beat flop buffers were sized without reference to the decision latency, at about
       37,000 flops at V16.
     - area
     - The beat RAM holds NUM_PORTS + 8 beats, from the decision latency and the extra beat of an
       insert. At 24 x 73 bits a port stays below the wrapper's flop limit.
     - Unit test frer_backpressure (paced source never sees tready low)

Review of the two-stage write slot
----------------------------------

The plan to decide each cell one cycle after a look-ahead stage was read by a reviewer who had no
part in it and had only the requirements, the plan and the documents it changed. The reviewer worked
these cases through and found no fault in them:

* back-to-back first cells from two ports for one queue one cell below its class limit,
* a RESERVE write that completes while a first cell waits in the look-ahead stage, and one that
  completes in the cycle of its decision,
* one free entry and a broadcast first cell, with and without a copy accepted by the slot just
  before,
* a reset with cells of different ports in both stages,
* H and H_e derived again with the look-ahead cycle.

We added a unit test for each of the first four cases (``slot_limit``, ``slot_reserve``,
``slot_entries`` and ``slot_reset`` in each build), and they pass. The faults the reviewer showed
are below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 63
     - The specification said that every admission rule is taken on the state of the decision
       cycle. In V16 a protected-class first cell for queue 7 is accepted inside its entry reserve
       in cycle x-1, and a class-0 first cell for queue 16, outside its entry reserve, is decided in
       x with one shared entry left. The engine tests its rank plus the copy of x-1 against held
       entries of two cycles earlier, sees no shared entry and refuses.
     - medium
     - The specification now limits that rule to the cell pool, the queue counts and the replicator
       FIFOs. It states that the shared-entry check takes held entries of two cycles before the
       decision, adds back the copies dropped in the two slots before it and four entries for the
       removals, and so sees shared entries up to 2 x NUM_PORTS + 4 low and never high.
     - Unit tests slot_entries and refusal of each build, whose cycle model has the same lag
   * - 64
     - The new Pushout paragraph left out three rules of the engine. A multicast copy whose frame
       lost a copy to a recent pushout holds the frame's cells against the trigger for three
       cycles, so with shared free 30, H 32 and such a copy at the head of Max, no removal is
       requested where the paragraph asks for one. A request on a queue with no head promises 32
       cells until its answer, and no request is made while the promise FIFO has fewer than two
       places.
     - medium
     - The Pushout section of the specification stated the three rules. Row 67 replaced the
       first of them.
     - Unit tests pushout of each build, whose cycle model checks every request
   * - 65
     - A = 3 x NUM_PORTS + 6 counted the look-ahead cycle twice. The earlier cell's look-ahead cycle
       overlaps the grants of other ports, so the last cell is decided by T + 2 x NUM_PORTS + 2,
       one cycle later than with one slot stage. The larger A would let a frame that the port starts
       one cycle later count as already in transmission.
     - low
     - A is 3 x NUM_PORTS + 5.
     - Top-level tests v16_turnover_all, v16_turnover_protected, v16_turnover_protected_half and
       v16_turnover_late_protected, which take A as 3 x NUM_PORTS + 5 and pass

Faults found after landing
--------------------------

Each test named below was written from the specification and failed on the RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 66
     - Tail-drop mode. A frame's first cell is written and its source then pauses while no other
       cell passes the write slot. A RESERVE raise that completes in the pause does not see the
       frame as in flight, because the slot's look-ahead copy of the port still describes it
       before the frame. The raise is cleared, the later cells are judged on free above held
       alone, and the frame is cut.
     - requirement missed (admitted frames kept whole)
     - In a cycle without a slot decision the frame in flight on the slot port is read from the
       port's own frame state.
     - v16_first_cell_raise, v8_first_cell_raise, unit tests reserve_raise_held (V16, V8)
   * - 67
     - Pushout mode, every egress port paused. Queue 8 holds the last remaining copy of a 28-cell
       multicast frame at its head and two 32-cell frames behind it, and shared free is H + 1. A
       20-cell arrival starts a pushout of the head, which promises nothing because its frame was
       stored for two copies. The next request is decided before the head's cells reach free and
       removes a 32-cell frame as well. Exact pushout removes one frame.
     - requirement missed (use case 2)
     - Every removed copy promises its frame's cells from its request. The promise waits with its
       frame id until the release pipeline counts that pushout's release and is then retired,
       because the cells are free or the copy was not the last. A copy whose frame already has an
       uncounted promise takes that promise over instead.
     - v16_last_copy_promise, v8_last_copy_promise, unit tests last_copy (V16, V8, small)
   * - 68
     - Scheduled-traffic egress. Class 7, open in every entry, starts five one-beat frames with
       tuser 4,095 back to back, so B reaches 164,619 ns. B saturated at 131,071 ns, so a class 0
       frame started about 2,000 cycles early and overran its gate's close.
     - requirement missed (guard band)
     - B is kept in 67 bits and stops at 2^64 ns less one eighth, which frames with their own
       lengths cannot reach in 13.9 years. The specification gives the cap.
     - tas_busy_time_long, unit test tas_long_busy_time
   * - 69
     - Scheduled-traffic egress. A read of TX_FRAMES set up in the cycle of a frame's tlast already
       counted the frame, and a clear completing in that cycle lost it. GUARD_BAND_WAITS and
       LENGTH_MISMATCH took the same path.
     - low
     - Events pass one register stage before the counters, as in the traffic manager's statistics.
     - tas_counter_timing (top level and unit)
   * - 70
     - Specification, protected-class window. V16 port 5 sends an 800-byte frame with a one-beat
       frame and a 2,048-byte frame queued behind it. A six-cell protected frame has its tlast
       three cycles before the 800-byte frame's. The one-beat frame ends before the append and the
       port chooses the 2,048-byte frame. E counted only the one-beat frame, so the bound asked for
       a first beat that the block cannot give, while the requirement, counted from the enqueue,
       is met.
     - specification error
     - E is the tlast of the last frame other than the protected one that the port chose in cycle
       T + A or earlier. The testbench's window follows every such frame.
     - v16_turnover_all, v8_turnover_all, v16_isolation, v8_isolation
   * - 71
     - Specification, scheduled-traffic egress. The step on T(k) was said to see the register
       writes completed in cycle k or earlier, but the hold already uses a HOLD_ADVANCE or
       RELEASE_ADVANCE write that completes in cycle k + 1, so preempt_hold moves one cycle sooner
       than the rule gave.
     - specification error
     - The rule now includes an advance write completed in cycle k + 1, and the reference model
       follows it.
     - tas_fragment_hold, which rewrites HOLD_ADVANCE while the list runs

Review of the pushout promise of every removed copy
---------------------------------------------------

The reviewer worked these cases through the changed Pushout rules and found no fault in them: a
unicast removal with an idle release pipeline, a last copy removed after the other copy was
counted, an egress release of the other copy in the cycle of the removal and in each of the three
cycles after it, a cancelled removal, a takeover whose older promise is counted in the answer cycle
or later, three or more copies removed back to back, reuse of a frame id, the promise FIFO under a
chain pause, pushout disabled in mid-flight, reset in mid-operation, the paused two-copy case of
row 8 and use case 4. The faults the reviewer showed are below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 72
     - Only the cell trigger runs, and Max's head is a 32-cell frame with f copies, all still
       queued. Each removal promises 32 cells, which lifts the level above H until its release is
       counted, so the next copy is requested about five cycles later and the frame is freed after
       about 5f cycles. At one written cell per cycle shared free reaches zero first for f of 8 or
       more, and cells outside a reserve are then refused while Max is still eligible.
     - requirement missed (pushout when the pool is full)
     - None yet. The suggested fix leaves out of the trigger's level the live promise of the frame
       at the head of Max, so the copies of one frame go one per cycle. Listed in the known issues.
     - Not covered
   * - 73
     - The Pushout rules did not say whether a removal counted in the cycle of a request on
       another copy of its frame still matches, kept the older promise up to its count cycle
       although a takeover clears it, and did not cover the answer cycle of a cancelled request on
       another copy, where the cells are promised twice.
     - specification gap
     - The Pushout rules now give the outcome of each meeting, including the two cases where the
       cells count twice in one decision.
     - Unit tests pushout and last_copy of each build, whose cycle model checks every request
   * - 74
     - A mark without a free retires the oldest promise, but no assertion ties it to that
       promise's frame. A lost mark would leave up to 32 cells promised for ever.
     - verification gap
     - None in the design. The queue manager's unit bench checks one mark per done pushout in
       removal order, and the admission checker asserts a live promise for every mark. Listed in
       the known issues.
     - qm_small_random and the other queue manager unit tests
   * - 75
     - A removed frame charged to its queue's reserve raises held by its charge when it is freed,
       so shared free gains less than the promised cells. Six charged maximum frames at the head
       of Max each promise 32 cells and gain nothing. This held for unicast copies before and now
       holds for multicast copies too.
     - low
     - None. Listed in the known issues.
     - Not covered
   * - 76
     - No removal is requested while 15 or 16 removed copies wait, but the release FIFO and the
       pipeline stages allow about seven uncounted removals, so the limit is never reached.
     - low
     - None. The rule stays as a bound.
     - Not covered


Review of tail drop across RESERVE cuts
---------------------------------------

A tail-drop test written from the specification found that an exempt frame was cut when a RESERVE
write lowered its charge queue below its rest while free was below held (row 77). The mend was read
twice by reviewers who had no part in it and had the requirements, the specification and the RTL,
and who worked each case through a unit testbench of the admission engine. The first reading found rows 78 to 80 and
the second rows 81 to 83. A reading of the entry trigger against the block found row 84. The
reviewer found no fault in these cases: several exempt frames on one queue and on different queues
with free below held, repeated raises and lowerings of one queue with frames in flight, two writes
to one queue in consecutive cycles, a free record in the cycle of a write, and a first cell decided
in the cycle of a write.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 77
     - Tail-drop mode, V16, every port paused. RESERVE of an idle queue is 4,000, so held (4,512)
       is above free (4,096). A 2,048-byte frame for queue (2, 0), whose RESERVE is 64, is admitted
       exempt and its source stops after three cells. A write of 0 to that RESERVE completes in the
       stop. The frame's later cells could no longer be charged and were written only while free
       was above held less the raise, so the fourth cell was dropped and the frame cut. A write of
       10 cut it at its eleventh cell.
     - requirement missed
     - A later cell of an exempt tail-drop frame that is not charged is written while free is above
       zero. The exemption counted free for the whole rest of the frame, and held or the shortfall
       keeps it counted.
     - exempt_reserve_cut (V16, V8, writes of 0 and 10), unit tests reserve_cut_held_0 and
       reserve_cut_held_10
   * - 78
     - Tail drop, free 120, held 80. An exempt frame E owes 29 cells of the 40-cell reserve of
       (2, 0). A frame within that reserve but not exempt charges all its 32 cells there, so when it
       ends the reserve covers 5 of E's cells and neither held nor the shortfall counts the other
       24. A frame admitted next on shared free and E then take the cells another exempt frame was
       owed, and that frame is cut.
     - requirement missed
     - In tail-drop mode a frame that is not exempt is charged only while its charge queue's room
       is above zero, so it never takes reserve that an exempt frame is owed. The later frame is
       then refused at its first cell.
     - owed_room (V16, V8), unit test reserve_owed_kept
   * - 79
     - Tail drop. A frame N relies on the raise of (2, 0), 40. An exempt frame E is admitted on that
       raised reserve and charges three cells, and the reserve is then written 0. Held fell by 37
       and so did the raise, while E still writes its 29 owed cells from free, out of N's share, so
       N is cut.
     - requirement missed
     - The raise of q moves by the change of held plus the change of the shortfall of q, that is
       of ``max(reserve - used, owed, 0)``, so the owed cells stay in the raise.
     - lowered_raise (V16, V8), unit tests reserve_raise_lowered, reserve_raise_lowered_32 and
       reserve_raise_lowered_twice
   * - 80
     - An exempt frame in flight, pushout enabled, the reserve of its queue written 0 in pushout
       mode (shortfall cleared, no raise) and pushout disabled again. The frame then wrote its owed
       cells from free, where no check counted them, and an exempt frame admitted later was cut.
     - requirement missed
     - Only a tail-drop frame (first cell decided in tail-drop mode, pushout not enabled since)
       writes its uncharged cells from free. Other exempt frames follow the raise rule.
     - pushout_interlude (V16, V8), unit test reserve_pushout_write
   * - 81
     - As row 80, or with a frame that is not exempt charging the owed reserve while pushout is
       enabled. The exempt frame, no longer a tail-drop frame, takes its owed cells from shared
       free under the raise rule, and a frame admitted afterwards in tail-drop mode on that shared
       free is cut.
     - requirement missed
     - While an exempt frame that is not a tail-drop frame is in flight, the tail-drop check of a
       first cell also counts the rest of every exempt frame in flight. The promise of no cut is
       stated for tail-drop frames.
     - pushout_interlude (V16, V8), whose frame on shared free is now refused, unit tests
       reserve_loose_order and reserve_loose_charge
   * - 82
     - As row 79, with the lowering completing in the decision cycle of a cell charged to the same
       queue. The held change was taken with used before that cell and the shortfall with used
       after it, so the raise came out one cell short and N's last cell was dropped.
     - requirement missed
     - Both parts of the raise's move are taken with used and owed after the cycle of the write,
       one cycle later from registers. The slot sees the new raise from the cycle after the write.
     - Unit tests reserve_lowered_in_slot and reserve_lowered_at_first
   * - 83
     - The specification said tail drop admits only exempt frames in the small build. With every
       reserve at zero a frame that is not exempt is admitted on an empty buffer.
     - specification error
     - In the small build tail drop admits a frame only while no other frame is in flight.
     - Not covered
   * - 84
     - The Pushout rules stated the entry trigger on shared entries, while the engine compares the
       shared entries that the first cell's check sees, four below their value at rest. With
       shared entries at H_e + 4 and shared free above H the engine removes a copy that the rules
       did not allow.
     - specification error
     - The Pushout rules say that the trigger sees shared entries as the first cell's check does,
       so at rest it starts removals while shared entries are at most H_e + 4. The reference
       model's trigger and its follow checks take the same view.
     - Unit tests pushout of each build, whose cycle model takes the same view
