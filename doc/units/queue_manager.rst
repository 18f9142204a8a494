Queue manager
=============

The queue manager (``mlw_queue_manager``) keeps NUM_QUEUES singly linked lists of entries, one entry
per frame copy, and frees a frame's cells once its last copy has been released. It is built from
three blocks:

* ``mlw_queue_state``: the per-queue flops, the append, dequeue and pushout ports, and entry RAM
  copies D and P;
* ``mlw_entry_pool``: the entry free list;
* ``mlw_release_pipeline``: the frame record RAM, the release-count RAM and the release FIFO.

Queue state
-----------

Every queue has these flops. DRR, the victim check and the port checks read nothing else.

===================== ================ =========================================================
flop                  type             meaning
===================== ================ =========================================================
``head_q``            ``entry_desc_t`` head entry and its frame description
``head_valid_q``      1 bit            the queue holds at least one copy
``second_q``          ``entry_desc_t`` the head's successor, meaningful with two or more copies
``queue_tail``        ``entry_id_t``   last entry, the one whose RAM word the next append writes
``queue_frames``      ``count_t``      copies in the list
``queue_length``      ``count_t``      sum of the copies' cells
===================== ================ =========================================================

``queue_head`` is ``head_q`` and ``queue_head_valid`` is ``head_valid_q``, so both come straight
from flops. ``queue_head_valid`` is high exactly when the queue holds a copy, in the cycle after a
removal as well. A removal moves the successor into ``head_q``, so the new head is ready at the next
edge without an entry RAM read, and the RAM only refills ``second_q``.

We keep the successor because the head feeds the admission keys, Max, the write-slot decision, the
pushout estimate and the egress choice. Taken from the entry RAM read data, the new head would
start these paths about 7.4 ns into the cycle at the slow corner, after the macro's clock-to-q, and
they would need about 16 ns against the 15.625 ns clock. The successor costs one ``entry_desc_t``
of flops per queue, which is 5,504 flops at V16 (128 queues) and 2,752 at V8, each with its load
multiplexer.

Entry RAM words
---------------

The two copies are ``mlw_sram_2p`` instances of NUM_CELLS words of ``entry_desc_t`` (43 bits). The
word of entry e describes e's successor in full: the successor's entry id and its
``frame_desc_t``. An append of entry n to a queue that stays non-empty writes
``word[tail] = {n, frame}`` to both copies. An append to an empty queue writes no word and loads
``head_q``, and an append that makes the second copy also loads ``second_q``.

A removal from a queue of three or more copies reads ``word[second]``, from copy D for a dequeue
and from copy P for a pushout, and the data is the new successor. With two copies there is nothing
to read, and the successor is either gone or is the copy appended in the same cycle.

Operations in one cycle
-----------------------

Requests are checked in the cycle they are presented and answered from flops in the next cycle.
The three ports act on one queue in a fixed order:

1. The dequeue sees the queue as it is at the start of the cycle. It is done when the queue holds
   a copy and the head entry equals the requested entry.
2. The pushout sees the same state. It is accepted only while ``queue_admission_pushout_ready`` is
   high and is done when the queue holds a copy, is not a protected-class queue, keeps
   ``length - head cells >= csr_reserve[q]``, and was not dequeued in this cycle. A dequeue request
   that is cancelled does not block the pushout.
3. The append goes to the tail of the queue as the removals leave it. When the removal takes the
   last copy, the appended copy becomes the head and the tail at once.

Every presented request gets a response in the next cycle, a pushout presented while ready is low
included (it is cancelled). The response carries the queue and, when done, the removed copy's
``frame_desc_t``.

The head used by a request is ``head_q``. Two registered tags, one per removal port, name the queue
whose successor is on the read data of copy D or copy P in this cycle, and ``second_q`` loads it at
the next edge. A second removal from that queue in this cycle takes the read data as its new head
and as its own read address. This path runs from the RAM output into ``head_q`` and into a read
address, and reaches no output. It covers dequeue after pushout, pushout after dequeue
and removals in consecutive cycles on one queue. The tags of the two ports never name one queue,
because the dequeue wins a queue that both ports hit in one cycle.

Frames and length are updated per port rather than per queue: one adder for the append queue
(including a removal on the same queue), one for the dequeue queue and one for the pushout queue.

No word is read in the cycle it is written, and no word is read before it is written. A removal
reads ``word[second]`` only while a third copy exists, so that word already holds the third copy. The
append writes ``word[tail]``, and the tail is the successor only in a two-copy queue, which is not
read.

Release pipeline
----------------

Egress releases and pushed-out copies pass one pipeline at one release per cycle.

========== ========================================================================================
stage      work
========== ========================================================================================
select     an egress release goes in at once. Otherwise the head of the pushout release FIFO goes
           in, unless ``buffer_queue_chain_pause`` is high. The frame record and the count word of
           the frame are read.
update     released = the frame's slot of the forwarded word, else of the RAM word when that word
           has been written since reset, else 0. When released + 1 = planned the frame is freed
           and its slot is set back to 0. Otherwise released + 1 is written to the slot.
output     ``queue_buffer_chain`` = {frame id, record tail, record cells},
           ``queue_admission_free_record`` = the record, all registered and valid together, and
           ``queue_admission_pushout_counted`` for every counted pushout release
========== ========================================================================================

``queue_admission_pushout_counted`` is high for one cycle for every pushout release that the
pipeline counts, whether or not it frees the frame. With ``queue_admission_free_valid`` that release
freed the frame. Because pushout releases pass the pipeline in the order they were done, the marks
arrive in the order of the done pushout responses, and the pushout engine retires its oldest
promise on each.

* An egress release in cycle T frees its frame (when it is the last copy) on the chain output in
  cycle T+2. A pushout done in cycle T enters the FIFO at the end of T and frees its frame no
  earlier than T+3.
* A release in the count word written in the previous cycle takes the word from a register of that
  write, because its RAM read met the write. Releases of one frame on consecutive cycles and in
  one cycle (one from each source) are therefore all counted, and the frame is freed once.
* A frame freed by its first release, every unicast frame among them, writes no count.

The release-count RAM holds four frames per word, one 4-bit slot each, with the slot chosen by the
bank bits of the frame id. A stored count is always below planned, which is at most 16, so four
bits are enough. At full size this is 1,024 words of 16 bits, exactly one 2P macro. Every frame's
slot is zero from its completion to its first release, because the last release of the previous
frame with that id set it back to zero. A word that has not been written since reset is not
trusted, and a flop per word (``word_written``, NUM_CELLS/4 bits, cleared by reset) marks the words
the pipeline has written. The first write of a word clears its other three slots, which is correct
because none of their frames has been released yet. The count RAM therefore needs no
initialization, and frame completion never writes it.

This replaces a NUM_CELLS-bit zero flag per frame id, set at completion and cleared at the first
release, whose decoders and read mux took about 40,000 cells at V8, and a count RAM of 4,096 words
of 5 bits on four macros.

The pushout release FIFO is an ``mlw_fifo`` of 4 frame ids. Pushout releases wait in it for a cycle
with no egress release and no chain pause, because egress releases are never held.
``queue_admission_pushout_ready`` is high while the FIFO has a free slot and
``buffer_queue_chain_pause`` is low. The FIFO takes the pushout in the cycle it is decided, so one
free slot is enough and it never overflows. After the pause rises, at most two chains from releases
already in the pipeline and the chains of egress releases still reach the chain FIFO.

Entry pool
----------

The pool hands out one entry per cycle and takes back up to two (dequeue and pushout).

* After reset a fresh counter hands out entries 0 to NUM_CELLS-1 that have never been used, so
  there is no initialization walk.
* Freed entries go onto a stack of 8 spare entries in flops. An allocation takes the top spare, or
  the fresh counter when the stack is empty. A freed entry can be allocated in the next cycle.
* The stash is an ``mlw_sram_2p`` of NUM_CELLS/2 words, each holding two entry ids, used as a
  ring. When the stack holds 6 or more entries, the two below the top are written to the stash in
  one word. When the stack holds 2 or fewer (counting a read in flight as two) and the stash is not
  empty, one word is read and both ids are pushed onto the stack in the next cycle.

With these levels the stack never holds more than 8 entries and is never empty while the stash
holds a word, so an allocation always finds an entry in flops when ``queue_free_entries`` is not
zero. ``queue_free_entries`` is a counter, NUM_CELLS at reset, that rises with each free and falls
with each append.

Size and timing
---------------

The unit is synthesized on its own at 4 ports, 2 classes and 1,024 cells, so that its entry, record
and stash RAMs land on macros as they do at full size. At this size the count RAM is 256 words of 16
bits, exactly 4,096 bits, which the RAM wrapper keeps in flops, so about 4,100 of the flops below
are count words that take one macro at full size.

========================================= ============================== ==========================================
figure                                    result                         measured by
========================================= ============================== ==========================================
cells, flops, macros (unit alone)         39,910, 5,711, 7 (2.132 mm2)   ``make synth SYNTH_VARIANTS=queue_manager``
setup slack, slow and fast (unit alone)   +5.635 ns and +7.533 ns        ``make synth SYNTH_VARIANTS=queue_manager``
hold slack, slow and fast (unit alone)    -0.640 ns and -0.266 ns        ``make synth SYNTH_VARIANTS=queue_manager``
generic gates, flops, macros (V8)         57,633, 9,432, 27              ``make synth-gates SYNTH_VARIANTS=v8``
release pipeline gates and flops (V8)     4,427 and 1,115                ``make synth-gates SYNTH_VARIANTS=v8``
========================================= ============================== ==========================================

The worst setup path runs from the frame record RAM through the count update into the count words.
The entry RAM read data ends at ``head_q``, ``second_q`` and the read addresses, and every
``queue_head`` output leaves a flop. The hold misses are at SRAM macro inputs before layout and
are left to the layout's hold repair.

Verification
------------

``mlw_queue_manager_checker`` is bound to the unit. It keeps a shadow list per queue from the
appends and removals it sees, and checks every cycle that frames, length, the valid head and the
head's successor (``second_q``, or the read data while it refills) match the list and that ``queue_free_entries`` equals NUM_CELLS minus the copies queued. It also checks
that no removal is made from an empty queue or of an entry other than the head, that no entry is
allocated or freed twice, that no frame is released more often than planned or freed twice, that a
freed frame carries its record, that the release FIFO never overflows, that the pool has an entry
at every append, that dequeue and pushout never remove one queue's head in one cycle, and that
every request is answered in the next cycle. For the free mark it checks that a marked free had a
pushed-out copy, that an unmarked free had a copy sent by the egress, and that every marked unicast
free is the oldest done unicast pushout not yet freed.

The unit testbench (``dv/unit/queue_manager``) plays the ingress, the replicator, the egress, the
admission engine and the chain FIFO. Its list model is written from the interface rules above and
learns entry ids only from ``queue_head``. It checks every response, the queue state of every
queue, the free entries, and every chain and free record (the frame's record, after its last
release, exactly once), all on every cycle. A frame whose copies were all released by the egress
must be freed exactly two cycles after the last release. A frame with a pushed-out copy must be
freed within 7 cycles that have no egress release and no pause. The bench also models the release
FIFO, so it knows which release completes each frame and checks the free mark exactly. Each build
(full, V8, small) has a bench instance, chosen by ``+size``.

================== ================================================================================
test               stimulus
================== ================================================================================
qm_small_random    few queues (3 ports, up to 3 classes), appends, dequeues and pushouts aimed at one
qm_full_random     queue so they meet nearly every cycle, stale and random dequeue entries, unicast
qm_v8_random       and multicast frames, chain pause, reserves changed every 300 cycles, a reset in
                   mid-traffic followed by requests in the first cycle out of reset
qm_small_directed  append as the last copy leaves by dequeue and by pushout, dequeue and pushout on
qm_full_directed   one queue in one cycle, pushouts every cycle past the queue's end and down to its
                   reserve, stale dequeues, two frees in a cycle, a multicast frame released by egress
                   and pushout in six orders, one release per cycle sustained
qm_small_pool      every entry allocated, then two removals a cycle to empty, twice, which drives
qm_full_pool       the stash both ways
qm_small_mark      unicast pushouts every cycle while the egress releases frames of the same size
qm_full_mark       every cycle, so the pushed-out frames wait in the release FIFO and unmarked frees
                   of the same size pass them, in four rounds of 2, 3, 4 and 1 cells
================== ================================================================================

The random tests fail unless the run reaches each meeting a minimum number of times: dequeue
beating a pushout, append as the last copy leaves, stale dequeues, back-to-back removals and
pushouts, two frees in a cycle, each pushout cancel reason, multicast frames freed by egress and by
pushout, releases of one frame in one cycle and on consecutive cycles, and marked unicast and
multicast frees. The mark tests fail unless at least 20 marked unicast frees and 8 unmarked frees
of the same size as the oldest outstanding pushout are seen.
