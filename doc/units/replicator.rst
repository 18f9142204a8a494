Multicast replicator
====================

The replicator (``mlw_replicator``) takes each completed frame from the write slot and appends one
copy per cycle to the queue manager, one for every port in the frame's copy mask. It holds two
``mlw_fifo`` instances of REPLICATOR_DEPTH (16) frames each. Frames of the protected class
(NUM_CLASSES-1) go to the protected FIFO and all others to the second FIFO. An entry is the 50-bit
``replicate_t`` hand-off.

Copy walk
---------

Each FIFO has a served mask with one bit per port, which marks the copies of its head frame that
have been appended. In every cycle in which either FIFO holds a frame, the replicator works on the
protected head if there is one and on the other head otherwise. It takes the remaining copies
(``copies & ~served``), isolates the lowest set bit and appends that copy. The queue is
``port * NUM_CLASSES + class``, and the append carries the frame's ``frame_desc_t`` unchanged. When
the copy is the last one left, the FIFO is popped and its served mask cleared in the same edge, so
the next frame's first copy follows in the next cycle with no bubble.

A protected frame that arrives while another frame is half walked is appended first. The other
frame keeps its served mask and resumes once the protected FIFO is empty. Both FIFOs keep their
order, so the copies of one queue are appended in the order their frames were handed over.

Timing
------

The append and the slot return are registered.

===================================== ===========================================================
signal                                valid in
===================================== ===========================================================
hand-off (``ingress_replicator_*``)   cycle T
head of the FIFO                      T+1, the copy is chosen
first append                          T+2, when no other frame is ahead
``replicator_admission_release_*``    the cycle of the frame's last append, with ``protected``
                                      naming the FIFO the frame came from
===================================== ===========================================================

A frame with k copies is appended in k consecutive cycles when nothing else competes. With the
ingress latency, a unicast frame whose last beat is taken in cycle T and that passes the slot at
once is appended in T+4.

The FIFO is popped one cycle before the release pulse. The admission engine counts a frame against
its FIFO from acceptance until the release, so the FIFO never holds more frames than it has
promised. The replicator has no drop path. A push into a full FIFO is an assertion failure, and so
is a hand-off with an empty copy mask.

Verification
------------

``mlw_replicator_checker`` is bound to the unit. It checks that neither FIFO overflows or is
popped empty, that the walk never repeats or skips a port and never serves a port outside the copy
mask, that an append follows every cycle in which a frame waits, that a waiting protected frame is
appended next, that appended queues exist, and that each slot return comes with the last copy of a
frame and names the right FIFO.

The unit has no testbench of its own. Its cases run at the top level on the small build (see the
register and replicator tests in the top-level verification document), where a monitor on the
hand-off, append and slot-return nets applies the same checks.
