Scheduled-traffic egress
========================

``mlw_tas`` is a block of its own. It runs an IEEE 802.1Q gate control list against the bridge
time, decides which class may start a frame on the express and the preemptable MAC, and forwards
the frame as a stream switch. Its units are the schedule (``mlw_tas_schedule``), the shared remainder
engine (``mlw_tas_remainder``), the lists (``mlw_tas_lists``), the open-time table
(``mlw_tas_open_table``), transmission selection (``mlw_tas_transmit``) and the registers
(``mlw_tas_csr``). Everything sits behind one reset
synchronizer on the core clock.

Time handling
-------------

We register ``time_ns`` once (``time_s1``) and make one schedule step per cycle on it. Entry ends,
cycle ends and the change time are absolute 64-bit times, so the step is a set of 64-bit compares
against registers: the running entry's start and end, the next cycle's end and the change time. No
step adds or subtracts on the compare path. A second copy of the time (``time_s2``) lines up with
the state after the step for the open-time subtractions.

A step backwards that stays inside the running entry needs no logic, because the compares simply
stay false. A step back before the running entry's start, or forwards past a whole cycle, starts a
realignment. It asks the shared remainder engine for the cycle that holds the time plus 1,024 ns,
and while it waits or computes every gate reads closed. When the engine is done, entry 0 of that
cycle is loaded straight into the running entry, as at a switch, and the normal advance catches up
from there. The lead keeps entry 0 due but not long past after the 67 cycles, so a short cycle time
does not realign again at the first restart. Below OPER_BASE_TIME the engine takes the remainder of
the distance up to the base time, so the lattice simply runs on backwards and nothing waits for the
base time.

List execution
--------------

The step only ever copies a prepared next entry into the running one. The next entry is prepared
in two registered cycles after every entry start. The first picks its index (the following entry,
or entry 0 when the running entry is the last or ended at the cycle end), reads it from the oper
list, forms its start and cycle end, takes its room to the cycle end (the cycle time for entry 0,
otherwise the running entry's own room) and reads its row of the open-time table. The second
subtracts the interval from the room, which gives both the cut at the cycle end and the new room,
adds the interval or the room to the start, and forms the open time that follows the entry. This is
where the three-step minimum of an entry comes from, and it keeps each 64-bit addition in a cycle
of its own. The same next entry serves the hold look-ahead.

Shared remainder engine
-----------------------

At a list change we need ``r = (t0 - B) mod C``, and a realignment needs the same remainder for the
oper list. One engine (``mlw_tas_remainder``) serves both. It shifts the 64-bit difference into a
33-bit partial remainder one bit per cycle and subtracts C whenever the remainder reaches it, which
is restoring division without the quotient. After 64 cycles it forms the cycle start (the ceiling
for a change, the floor for a realignment), and in the next cycle the first entry's end and the
first cycle end, so the switch or the realignment only loads registers. The results go to separate
registers for the two requesters, so a known change time stays put while the engine later serves a
realignment.

The schedule grants the engine when it is idle or in its last cycle. A pending change that is not
yet computed goes before a realignment, because its switch ends the realignment anyway. A request
that finds the engine busy waits, so either kind can take up to 133 cycles from its request to its
result. The engine is cancelled by a switch or by clearing gate enable.

Guard band
----------

The guard band needs ``W(L) + B <= open time``. We split it over the pipeline:

* stage 2 subtracts ``time_s2`` from the entry end and from the change time in parallel and
  saturates both to 17 bits (131,071 ns, above the largest W of 32,952 ns). Per class it adds the
  open time that follows the entry, and when a known change time comes first it adds the new
  list's first run to the time left to the change instead;
* the registered per-class open times, with the gates, feed stage 3, where each class compares its
  W(L) (a 12-bit add and a shift, from tuser) plus the link busy time with its open time.

The busy time of each link is kept in eighths of a nanosecond, in 67 bits, which gives it the range
of ``time_ns``. It falls by 125 at the end of every cycle and then takes the wire time of the
cycle's starts, so a frame's wire time first falls in the cycle after its start. It measures wire
time in real time and does not follow steps of ``time_ns``. The start decision, the busy update and
the forwarding select all sit in stage 3.

We keep the wide register off the start path in two ways:

* the compare takes the busy time rounded up to nanoseconds and saturated to 18 bits. Every limited
  open time is below 131,071 ns, so the saturated value refuses exactly the frames that the whole
  value refuses;
* the fall and the increment of the upper 47 bits are formed from the register alone. The start's
  wire time is added to the low 20 bits, and their carry selects the upper bits or their increment.

The start path therefore sees only a 20-bit add and a 19-bit compare of the busy time.

Open-time table
---------------

The open time that follows an entry runs on across the following entries while the class stays
open, through the cycle end. We keep it as a table (``mlw_tas_open_table``) with one row per entry
and a 17-bit saturated value per class. Row i holds the sum of the intervals of entries i+1, i+2
and so on while the class stays open, and counts as unlimited from the list's last entry on. A
single backward pass over LIST_DEPTH cycles fills it from the frozen admin list right after
CONFIG_CHANGE is accepted, one row a cycle. Two more cycles give, per class, the first run of the
list (from the cycle start, unlimited when the class never closes inside a cycle) and the open
time after entry 0. The whole fill ends within 66 cycles of the write, before the change time can
be known.

The row's run ignores the cycle end. The next-entry preparation fixes that with the entry's room
``R``. When the run is shorter than R the class closes inside the cycle and the run stands.
Otherwise the class is open to the cycle end and on into the next cycle, so the open time is R plus
the list's first run. An entry cut at the cycle end has no room, and the entries cut from the cycle
never count. No search of the list runs while it is in use.

The table is 2 x LIST_DEPTH rows of NUM_CLASSES x 17 bits in one ``mlw_sram_2p``. The oper list
reads one half while the next list fills the other, and the switch swaps the halves. At the
shipped size that is 17,408 bits, over the 4,096 bits that may stay in flops, so the wrapper maps
it onto five 1,024-word macros, which leaves most of their words unused.

List storage
------------

Both lists sit in flops, 64 entries of 42 bits each. We chose flops over the ``mlw_sram_2p``
wrapper for three reasons. The switch copies the whole admin list into the oper list in one cycle,
which a RAM could only do over LIST_DEPTH cycles while the old list still runs. The next-entry
preparation and the APB read both read the oper list in the same cycle, and the always-open mask is
an AND over every admin entry, neither of which a one-read-port RAM gives. At 5,376 bits in two
arrays each list is also near the size at which the wrapper would map to flops anyway.

Statistics
----------

Each class has its TX_FRAMES, GUARD_BAND_WAITS and LENGTH_MISMATCH counters on the shared
``mlw_stat_counter``. The events pass one register stage (``event_p1``) before the counters, as in
the traffic manager. A read takes its data in the first access cycle, so it shows the events up to
the cycle before its setup. A clear overrides only the event of the cycle before it, and the event
of the clear's own cycle is counted after the clear.

Verification
------------

The directed tests in ``dv/unit/tas`` work out every expected cycle from the specification's rules
and the recorded ``time_ns`` of each cycle (``make test DIR=dv/unit/tas``). The bound checker
``mlw_tas_checker`` asserts the stream handshakes, one frame at a time per MAC, that no start
happens on a closed gate and that a lone start adds its whole wire time to the busy time.
