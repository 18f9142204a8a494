Frame replication and elimination engine
========================================

The engine (``mlw_frer``) is a standalone block with NUM_PORTS port pairs, one decision pipeline
shared by every port, and the APB registers. Each port (``mlw_frer_port``) buffers the frame while
its R-TAG is parsed and its decision is made, and its output packer (``mlw_frer_packer``) then sends
the frame unchanged, with an R-TAG inserted or stripped, or not at all. The decision pipeline
(``mlw_frer_decision``) holds the per-stream state, and ``mlw_frer_regs`` holds the counters and the
register map behind the shared APB access stage (``mlw_apb_access``). A two-flop ``mlw_reset_sync``
and a ``running`` flop give the reset rule of the traffic manager.

::

   s_axis[p] -> BEAT RAM (NUM_PORTS + 8 beats) -> head word -----------> PACKER -> m_axis[p]
                   | R-TAG parser -> FRAME LIST (4 frames)       verdict ^
                   v request                                              |
              SELECT (slot port, counter read) -> DECIDE (stream state) --+
                   | counter RAM read        | counter word          | events
                   v                         v                       v
              COUNTER RAM (NUM_STREAMS x 7 x 32) <-- write -- EVENT (add, clears)
   APB -> ACCESS STAGE -> REGISTERS (control, GEN_SEQ writes, counter reads and clears)

Sizing and storage
------------------

The wrappers keep an array of 4,096 bits or less in flops and put a larger one on macros. We sized
each array first and then let the wrapper decide. The two-port wrapper puts an array of at most 64
words on the 64 x 32 two-port macros (``RM_IHPSG13_2P_64x32_c2``), each about a fifth of the
area of a 1,024 x 32 one, so the counter RAM takes seven small macros rather than seven large ones.

==================== ============================== ============ ======================================
array                size at V16                    bits         where
==================== ============================== ============ ======================================
beat buffer          24 beats x 73 bits, per port   1,752        ``mlw_sram_2p`` per port, flops
counters             32 streams x 7 x 32 bits       7,168        ``mlw_sram_2p``, seven 64 x 32 macros
RESETS counters      32 x 32 bits                   1,024        flops (``mlw_stat_counter``)
cleared flags        32 x 7                         224          flops
stream control       32 x 26 bits                   832          flops
GEN_SEQ              32 x 16 bits                   512          flops
recovery state       32 x 49 bits                   1,568        flops
timers               32 x 16 bits                   512          flops
frame list           4 x (header, user, edit)       about 380    flops, per port
==================== ============================== ============ ======================================

Beat buffer depth
~~~~~~~~~~~~~~~~~

The buffer must hold every beat that arrives between a frame's first beat and the first pop of that
frame, because the packer cannot move a beat before the verdict. Take a frame that arrives at one
beat per cycle behind an empty buffer, with beat 2 taken in cycle t:

* beats 0 and 1 were taken in cycles t - 2 and t - 1,
* the decision falls in the first slot of the port from t + 2, so at the latest in t + NUM_PORTS + 1,
* the verdict reaches the frame list one cycle later, and the packer pops the first beat in that
  cycle.

That is NUM_PORTS + 5 beats taken before the first pop (21 at V16). We add one beat for the extra
beat of an insert, which costs the output a cycle, and two of margin, so the RAM depth
(``BEAT_RAM_DEPTH``) is NUM_PORTS + 8 (24 at V16, 10 in the small build). Once a frame has started, input and output both
move one beat a cycle and the level does not grow. Frames shorter than NUM_PORTS beats that arrive
back to back at one beat a cycle outrun the decision slots whatever the depth, and for them
s_axis_tready drops as the specification allows.

The head of the buffer is the RAM's read register. A read is issued when the RAM holds a beat and
the head is empty or popped in the same cycle, so the packer can pop one beat every cycle. A beat
taken in cycle x is written at the end of x, read in x + 1 and can be popped in x + 2. Its output
beat is valid from x + 3, one cycle later than with the flop FIFO used before, and that latency
gives the stall bound of the specification (two cycles after the input tlast). The RAM holds
``BEAT_RAM_DEPTH`` beats and the head one more. s_axis_tready is low while the RAM is full.

Counters
~~~~~~~~

PASSED to GENERATED without RESETS are seven 32-bit counters a stream, kept as one RAM word of
224 bits a stream. A word per stream lets one decision update all of its counters with a single
read and a single write. RESETS stays in flops, because one tick cycle can time out every stream at
once. The cleared flags (one per stream and RAM counter) say that a counter reads as zero whatever
its RAM word holds. Reset sets every flag, so the RAM needs no initialization walk after reset.

Stream state
~~~~~~~~~~~~

Control, GEN_SEQ, recovery state and timers stay in flops. Each array is below the wrapper's limit,
every timer counts down in the tick cycle, and the decide stage reads and writes the recovery state
in one cycle, so no forwarding is needed on it.

Port
----

Every beat taken is written to the beat RAM as ``{data, keep, last}``. A frame takes an entry of the
port's frame list at its first beat, where its tuser is stored. The parser keeps a beat index that
stops at 3 and two flags from bytes 12 and 13 (bytes 4 and 5 of beat 1): the R-TAG EtherType and a
VLAN TPID. When beat 2, or a last beat before it, is taken, the entry gets its header
(stream_valid, room for an R-TAG, R-TAG present, sequence number) and a header-ready flag. The
sequence number is bytes 0 and 1 of beat 2, or bytes 4 and 5 behind a VLAN tag, so both forms are
decided after the same beat. The entry also keeps the VLAN flag and whether the frame ends in beat 2
with 6 bytes, which the packer needs for a 22-byte VLAN frame that it strips. The list is walked by
three pointers in order: the request pointer offers the oldest undecided header to the slot, the
verdict pointer writes the decision back one cycle after the grant, and the read pointer hands the
oldest decided frame to the packer. s_axis_tready is ``running`` and neither a full beat RAM nor,
on a first beat, a full list.

Packer
------

The packer works on the head beat once the head frame is decided. Its output is one register stage
that advances when it is empty or taken, so it keeps a stalled beat. A dropped frame is popped at
one beat per cycle without using the output.

Without a VLAN tag the R-TAG sits at byte 12, which is byte 4 of beat 1, so both edits are fixed
byte shifts with a six-byte carry register:

* insert: beat 1 leaves as its bytes 0 to 3 followed by 0xF1, 0xC1, 0x00, 0x00, and the carry
  takes the sequence number and bytes 4 to 7. Each later beat leaves as the six carried bytes
  followed by its own bytes 0 and 1, and its bytes 2 to 7 are carried.
* strip: beat 1 is held in the carry and sends nothing. Beat 2 leaves as beat 1's bytes 0 to 3 and
  its own bytes 2 to 5. Each later beat leaves as the two carried bytes followed by its bytes 0 to 5.

Behind a VLAN tag the R-TAG starts at beat 2. Insert sends beat 1 whole and loads the carry with
the six R-TAG bytes, and the later beats follow the rule above. Strip sends beat 1 whole, holds
bytes 6 and 7 of beat 2 and sends nothing for it. When beat 2 ends the frame with 6 bytes, beat 1
carries tlast.

When the last input beat has more bytes than fit (more than 2 for insert, more than 6 for strip),
it leaves full and an extra beat of carried bytes follows. That extra cycle is the only one in
which the input side waits on an edit.

Decision pipeline
-----------------

The pipeline has a select stage, a decide stage and an event stage. A slot counter, reset to port 1
and advanced only while ``running``, names the port whose decision falls in the next cycle.

============ ============= ===================================================================
stage        cycle         work
============ ============= ===================================================================
select       d - 1         grant the slot port's request, register its header and stream, and
                           issue the counter RAM read of that stream
decide       d             read control, GEN_SEQ and recovery state from flops, apply the vector
                           or match rule, write the new state at the end of d, send the verdict,
                           and register the counter word with its bypass
event        d + 1         count the lost bits, add every amount to the counter word, merge a
                           clear, write the word back at the end of d + 1
============ ============= ===================================================================

The select stage gives its RAM read to the APB instead when cycle d - 1 is the setup cycle of a read
of a RAM counter. It then grants nothing, cycle d has no decision, and the port that owned it is
served in its next slot. This is the only stall in the pipeline. We chose it over a second copy of
the counter RAM for reads, which would double the macros, and over a variable wait on APB, which
decisions in every cycle could starve.

Reads at a period of NUM_PORTS cycles would take every slot of one port. A flag per port
(``slot_lost_q``) records that its last slot was taken while it had a request. When a read meets
a flagged port with a request, the port is granted anyway, and its decision reads its counter word
late, in the decide stage (``late_read_q``). That read takes the RAM in cycle d, so the select stage
in d grants nothing and the next port loses its slot instead. The next port cannot be flagged then,
because two reads would have had to be set up within two cycles of each other, and an APB transfer
takes three. A late word reaches the event stage on the RAM output, and only the write at the end
of d can have been missed, which the last-write register gives.

The lost count needs a population count over the bits that leave the history. The decide stage
registers the history masked to those bits and the shift, and the event stage counts them.

The vector rule uses a 16-bit delta, its magnitude for the rogue test, one history bit selected by
the negated delta, and a shift of the 32-bit history by delta masked to the history length. No
divider and no search is used.

Counter read-modify-write
~~~~~~~~~~~~~~~~~~~~~~~~~

A RAM read sees every write up to the end of the cycle before it. The read of decision d is issued
in d - 1 and reaches the event stage in d + 1, so it misses the writes at the end of d - 1 and d.
Both are forwarded when the stream matches, the newer first:

* the write at the end of d (event stage of decision d - 1) is taken combinationally into the
  counter word register,
* the write at the end of d - 1 (event stage of decision d - 2) is held in a register of the last
  write and taken from there.

The macros do not forward between their ports, and a read of a word written in the same cycle gives
an undefined value. Both bypasses cover exactly those cases, so an undefined word is never used.

Clears never write the RAM. A counter write in cycle w (the cycle that completes the transfer) meets
the event stage as follows:

* same stream as the event stage in w: the field is taken as zero before the amount is added, so the
  events counted at that edge are kept,
* another stream, or no event: the counter's cleared flag is set at the end of w.

The event stage takes a flagged field as zero, and its write clears the stream's flags, because the
word it writes holds every field correctly. A read of a RAM counter issues the RAM read in its setup
cycle S and takes, in the first access cycle, zero when the flag is set, else the last write when
it was to that stream at the end of S, else the RAM data. That is the counter as it stood in the
first access cycle.

Collisions
~~~~~~~~~~

================================================ ===============================================
collision                                        handling
================================================ ===============================================
decisions of one stream in d and d + 1           bypass from the event stage's write into the
                                                 counter word register in d + 1
decisions of one stream in d and d + 2           bypass from the last-write register
counter clear meeting an event of the same       field taken as zero before the add, events of
stream                                           that edge kept
counter clear meeting an event of another        cleared flag set, applied by the next event of
stream                                           the cleared stream and by reads
counter read setup meeting a select              the read takes the RAM port and the slot
counter read setup meeting a flagged port        the port is granted and reads late in d, the
                                                 next slot is taken
counter read meeting a write of that stream      bypass from the last-write register
STREAM_CONTROL or GEN_SEQ write meeting a        the same-cycle rules of the specification on
decision                                         flops, decision reads the old state
STREAM_CONTROL write meeting a timeout tick      restart wins over the timeout, which then
                                                 counts no reset, otherwise both are taken
timeout meeting a passing decision               the pass wins and reloads the timer
RESETS event meeting a clear                     kept, as for every counter
================================================ ===============================================

In the cycle of a STREAM_CONTROL write the stream's recovery state takes, in order of priority, the
recovery reset of a write that changes the function or the algorithm, the reset of a timeout that
is due, or the decision's update (or the old state) with its history refitted to the written
length. The write also loads the timer with the written timeout. A timeout is never due in a cycle
whose decision passes a frame of the stream.

Timing
------

======================================== ==================================================
event                                    cycle
======================================== ==================================================
beat 2 (or an earlier last beat) taken   t
header ready in the frame list           t + 1
select stage for port p                  first cycle s >= t + 1 with s + 1 = p mod NUM_PORTS
                                         whose slot no counter read takes
decision, state written at its end       d = s + 1
verdict in the frame list                d + 1, the packer can start
first output beat valid                  d + 2 at the earliest
counter events counted                   end of d + 1
======================================== ==================================================

The decide stage is the longest path: a NUM_STREAMS-way read of the stream state, the 16-bit
subtraction, the rogue compare and the 32-bit shift before the state flops. The slot mux, the
population count and the counter adders are each in their own cycle. The counter word register
sits between the RAM output and the adders.

Verification
------------

The directed tests in the unit folder run on 4 ports, 4 streams and USER_W 1 with the bound checker
on. Four ports let a read every four cycles, the shortest APB transfer with an idle cycle, aim at
one port's slots. Expected frames and counters come from the specification's rules, computed in
the testbench, which orders decisions by the slot rule. The lost count there shifts one position at
a time as the standard writes it, unlike the masked population count of the RTL.

====================== =========================================================================
test                   what it covers
====================== =========================================================================
frer_lanes             insert and strip for every length 1 to 80 and 100 to 2,048 bytes, with and
                       without a VLAN tag, pass and stream_valid low
frer_vector            duplicates, out of order, rogues, the wrap at 65,535, the lost count
                       example, history lengths 2 and 32, and STREAM_CONTROL writes that keep
                       the state (timeout only, a shorter and a longer history)
frer_match             match recovery with duplicates and a wrap
frer_timeout           timeouts of 1 and 2 ticks on vector and match streams, a timeout written
                       to a running stream, and a pass, a timeout-only write and a due timer in
                       one tick cycle
frer_tagless           tagless frames and short frames under every function, take tagless set
                       and clear
frer_two_ports         one stream on both ports with and without VLAN tags, every number sent
                       twice
frer_reset             reset under traffic, a beat and an APB read in the first cycle after reset
frer_backpressure      random source gaps and sink stalls, a paced source that must never see
                       tready low, and the output stall bound after tlast
frer_registers         register map, errors, clamps, clears and writes meeting decisions
frer_collisions        every row of the collision table on one stream, with counters read back
====================== =========================================================================
