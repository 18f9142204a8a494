# Mallow-TM

Mallow-TM is a shared-buffer traffic manager for 1 Gb/s Ethernet, written in SystemVerilog for one
64 MHz clock on IHP SG13G2. Frames arrive on AXI4-Stream ports, are stored as 64-byte cells in a
4,096-cell (256 KiB) buffer of four single-port SRAM banks, wait as frame copies in one of
NUM_PORTS x 8 queues and leave on AXI4-Stream ports. Admission keeps per-queue reserves and, when
the shared pool runs short, discards whole frames from the longest queue by quasi-pushout. A
multicast frame is stored once and freed when its last copy has been sent or pushed out.

```
 s_axis[P] -> INGRESS ASSEMBLER -cell-> CELL BUFFER (4 banks, link RAM, free lists, walker)
                 |  ^ write/drop            ^ write          | data, link -> EGRESS -> m_axis[P]
                 v  |                       |                |  (strict priority + DRR,  ^ pause[P]
               ADMISSION AND PUSHOUT -------+                |   prefetch, serializer)
                 |  pushout of Max                           |        | dequeue, release
                 v                                           v        v
               REPLICATOR -append-> QUEUE MANAGER (lists, entries, frame records, releases)
 APB -> REGISTERS AND STATISTICS -> every unit
```

## Builds

| top | ports | classes | queues | cells | victim selection |
|---|---|---|---|---|---|
| `mlw_tm_v16` | 16 | 8 | 128 | 4,096 | quasi-longest queue (Max, runner-up and scan) |
| `mlw_tm_v8` | 8 | 8 | 64 | 4,096 | exact, two-stage pipelined 64-way maximum tree |
| `mlw_tm` (small) | 4 | 2 | 8 | 32 | quasi-longest queue, for proofs and quick tests |

Two further blocks ship beside the traffic manager, each usable on its own:

| top | size | job |
|---|---|---|
| `mlw_frer_v16` | 16 ports, 32 streams | IEEE 802.1CB sequence generation and sequence recovery in front of a bridge's ports |
| `mlw_tas` | 8 classes, 64 list entries | IEEE 802.1Q scheduled-traffic egress for one port, with express and preemptable MAC outputs |

## Features

- 16 (or 8) AXI4-Stream 64-bit slave ports with `{class, destination bitmap}` on tuser, two staging
  cells per port and a round-robin write slot that takes one cell per cycle. The slot has two
  register stages: the ingress grants the next cell one cycle ahead, and the admission engine
  decides from registered state with log-depth ranking and selection.
- Ingress errors (empty destination bitmap, frames over 2,048 bytes, bad tkeep) drop the frame
  whole and are counted per port and kind.
- Four banks of 1,024 cells with bank-conflict-free allocation against the reader, per-bank free
  lists with fresh counters (no initialization walk), released frames spliced onto a chain FIFO
  in O(1) and returned by a reclaim walker at one cell per cycle.
- 128 (or 64) queues of frame copies with separate append, dequeue and pushout ports, each one
  operation per cycle, checked against forwarded queue state in the cycle of the update.
- Multicast by reference count, one queue append per cycle, with a separate replicator FIFO for the
  protected class.
- Admission with per-class queue limits, per-queue reserves charged per cell until the cells are
  free, held cells and entries kept as running totals, a second pool for queue entries, tail drop
  that keeps every frame admitted while pushout stays disabled, across RESERVE writes, and
  quasi-pushout of whole frames when the shared pool falls below its headroom. The protected class
  (class 7) is never a victim and no queue is pushed below its reserve.
- Egress with strict priority for the protected class, deficit round robin for the others, a pause
  input per port, two cells of prefetch per port and a 64-bit serializer. Late refills and the
  starts of ports that have waited share the top level of the read order, served oldest first.
- APB registers for limits, reserves, quanta and the pushout enable, live status (free cells, free
  entries, held cells and entries, Max), and per-queue drop, pushout and watermark counters and
  per-port frame and error counters. `include/mlw_tm_regs.h` is the software view.
- Frame replication and elimination engine (`mlw_frer_v16`): per stream handle from tuser, R-TAG
  insertion with the next sequence number, or vector or match sequence recovery with history
  lengths 2 to 32, a reset timeout and optional R-TAG removal, an R-TAG after one VLAN tag,
  decisions in one time slot per port, and per-stream counters. Each port's beats wait in a buffer
  sized from the decision latency, and the per-stream counters sit in a RAM behind a
  read-modify-write pipeline with forwarding. Sequence recovery is model-checked with Murphi.
  `include/mlw_frer_regs.h`.
- Scheduled-traffic egress (`mlw_tas`): admin and oper gate control lists with gate, hold and
  release operations, list changes at a base time computed without a divider, a guard band from
  each frame's length and the link's busy time counted across every following entry in which the
  gate stays open (from a per-entry open-time table), strict priority among open gates, express
  and preemptable classes on two MAC outputs with a hold request, and realignment within a fixed
  number of cycles after a time step of any size. `include/mlw_tas_regs.h`.
- One APB access stage (`mlw_apb_access`) and one statistics counter module serve the three
  blocks.

The documents in `doc/` are the interface specification, which is complete enough to verify from,
the microarchitecture with its unit notes, the design review, the top-level verification and the
formal verification. The interface specification and the verification notes have a section for
each of the two further blocks, and `doc/units/frer.rst` and `doc/units/tas.rst` are their unit
notes.

## Using it

The tools are those of the IHP SG13G2 open flow: Verilator 5.052, slang, Yosys 0.69 with
read_slang, SymbiYosys, Icarus Verilog 13 and OpenROAD-flow-scripts with `$FLOW_HOME` and
`$PDK_ROOT` set. The test command is `make coverage`, which runs every test once from a
coverage build and reports the tests, the coverage and the cover points.

| command | what it does |
|---|---|
| `make lint elab formal coverage mutants` | the checks that CI runs (`.ci/run`) |
| `make lint` | Verilator `-Wall` and slang on every build, and Verible's format check on `rtl/` |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test (`make test TEST=<name>` or `DIR=<folder>` for one) |
| `make coverage` | every test from a coverage build, line and branch coverage and the cover points of each of the three blocks |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the planted RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each against its test |
| `make model` | the Murphi models of the replication engine's sequence recovery (outside CI; installs rumur) |
| `make synth` | OpenROAD-flow-scripts synthesis of V16, V8, the replication engine and the scheduled-traffic egress at full size (or `SYNTH_VARIANTS=` one of them, `admission_v16` or `admission_v8`), per unit with the area script, and timing at the slow and fast corners; every variant runs, and any negative setup slack fails |
| `make synth-gates` | generic gates and flops per unit, without technology mapping |
| `make pnr` | layout from `syn/config.mk` and `syn/constraints.sdc` of the traffic manager unit by unit and of the two further blocks whole at reduced size (`frer_reduced`, `tas_reduced`), each variant under a two-hour limit; every variant runs, and an unrouted net, a router DRC violation, a port or endpoint without constraints or a negative slack at either corner fails (`PNR_VARIANTS=` for one) |
| `make gls` | the synthesized small build in Icarus from X: control outputs known after reset, frames delivered, APB answers |
| `make gls-layout` | the same check with the routed netlists of the five units laid out at the small build's size |
| `make gls-frer`, `make gls-tas` | the synthesized replication engine and scheduled-traffic egress at shipped size in Icarus from X, with the test of the Gate-level check in the microarchitecture notes |
| `make gls-frer-layout`, `make gls-tas-layout` | the same tests on the routed netlists of `frer_reduced` and `tas_reduced` (after `make pnr`) |

RTL file lists are `rtl/mlw_tm_v16.f`, `rtl/mlw_tm_v8.f`, `rtl/mlw_tm_small.f`,
`rtl/mlw_frer_v16.f` and `rtl/mlw_tas.f`. Define
`MLW_SYNTHESIS` to map the RAM wrappers onto the SG13G2 SRAM macros.

## Measured results

Every figure was measured by the make target named beside it, on the RTL of this repository,
except the rows marked single-stage slot and the replicator's layout, which were measured on the RTL
before this build gave the write slot its look-ahead stage, moved the replication engine's buffers
and counters to RAM and changed the egress read order and the scheduled-traffic egress.

| figure | result | target | measured by |
|---|---|---|---|
| Use case 1, V16: 300,000 cycles of line-rate unicast, 64 to 2,000 bytes | no loss, no underrun, order kept; 0.489 cell reads per cycle, 0.971 Gb/s per port | no loss, no underrun, order kept | `make test TEST=v16_uc1_line_rate` |
| Use case 1, V8 | no loss, no underrun, order kept; 0.973 Gb/s per port | same | `make test TEST=v8_uc1_line_rate` |
| Egress tlast to next first beat, next frame queued (V16) | mean 9.0, max 12 cycles | 43 cycles | `make test TEST=v16_uc1_line_rate` |
| Deep cut-through sinks (256 beats) | no underrun; 0.945 (V16) and 0.960 (V8) Gb/s per port | no underrun | `make test TEST=v16_cut_through` |
| Use case 2, V16: frame loss against exact pushout | 0.1691 against 0.1691 (0.0%) | within 10% | `make test TEST=v16_hot_spot` |
| Use case 2, V16: mean victim length over longest length | 0.998 over 857 pushouts | 0.9 | `make test TEST=v16_hot_spot` |
| Use case 2, V8: loss against exact pushout, victim ratio | 0.1872 against 0.1868 (0.2%), 1.000 | within 10%, 0.9 | `make test TEST=v8_hot_spot` |
| Use case 2 with a quarter multicast, V16 and V8: copy loss against exact pushout | +0.7% and +0.7%, victim ratios 0.996 and 1.000 | within 10%, 0.9 | `make test TEST=v16_hot_spot_multicast` |
| Use case 3, V16: protected-class loss, latency after E | 0 of 87 lost; at most 6 ready cycles | no loss; 64 cycles | `make test TEST=v16_isolation` |
| Use case 3, V16: pushouts below a reserve | none of 945 (smallest margin 26 cells) | none | `make test TEST=v16_isolation` |
| Use case 3, V8 | 0 of 40 lost; at most 15 ready cycles; none of 392 below a reserve | as V16 | `make test TEST=v8_isolation` |
| Protected frame when every port turns over together, V16 and V8 | first beat at most 9 cycles after the common tlast; slowest port 37 (V16) and 21 (V8) | 64 cycles | `make test TEST=v16_protected_turnover` |
| Every port turning over in one cycle, frames of 3 to 32 cells queued, V16 and V8 | slowest port 37 (V16) and 22 (V8) at eight-beat sinks; protected frames at most 9 ready cycles after E (33 with eight protected frames) | 43 cycles; 64 ready cycles | `make test TEST=v16_turnover_all`, `TEST=v8_turnover_all`, `TEST=v16_turnover_protected_half` |
| Use case 4, V16 and V8: queue appends under broadcast overload | 1.000 per cycle (64.0 M/s) on both | 64 M/s | `make test TEST=v16_uc4_broadcast_rate`, `TEST=v8_uc4_broadcast_rate` |
| Paused two-copy case: copies lost against exact pushout | V16 8 against 8, V8 9 against 8 | within two copies | `make test TEST=v16_paused_two_copy` |
| Write slot with every port sending one-beat frames, V16 and V8 | 1.000 cells per cycle (1,669 in 1,669 and 1,861 in 1,861 cycles) | one cell per cycle | `make test TEST=v16_slot_rate`, `TEST=v8_slot_rate` |
| Read slot worst case from the ports (half the ports turning over together, the others with refills due), V16 and V8 | no underrun; turnover gaps at most 29 (V16) and 17 (V8) cycles | no underrun; 43 cycles | `make test TEST=v16_egress_worst_case`, `TEST=v8_egress_worst_case` |
| Line and branch coverage, unit and top-level tests merged, per block | traffic manager 100.0% of 465 lines and 99.6% of 684 branches (99.4% and 99.4% before exclusions); replication engine 100.0% of 105 and 99.4% of 166; scheduled-traffic egress 98.2% of 170 and 98.3% of 172; every exclusion with its reason in `dv/coverage/exclusions.txt` | 90% each | `make coverage` |
| Test plan cover points | 74 of 74 hit: 14 of the traffic manager, 5 of the APB access stage, 41 of the replication engine, 14 of the scheduled-traffic egress | all | `make coverage` |
| Proofs at 4 ports, 2 classes, 32 cells (and the 64-way tree) | 12 of 12 pass; conservation and the Max staleness bound unbounded, ownership to depth 12 (cells) and 7 (entries), block-level cell conservation and ownership to depth 15 | pass | `make formal` |
| Murphi models of the replication engine's sequence recovery (messages, and the decision stage cycle by cycle) | no error; 158,976 and 123,930 states, checked in 13 s and 7 s (about 150 s and 110 s at a load near 30) | no error within five minutes each | `make model` |
| Replication engine output stall after the input tlast, output ready | every frame within the specification's bound (two cycles), and within its start bound after the decision | the specification's bounds | `make test TEST=v16_stall_bound`, `TEST=small_stall_bound` |
| Planted RTL faults (deliberate test bugs) | 37 of 39 killed, 2 waived with reasons (M006 equivalent, M008 with its reason in the table), none survived; M048 to M052 are the latest draw | all killed, at most two waived | `make mutants` |
| V8 synthesis at full size | 607,145 cells, 45,613 flops, 75 SRAM macros, 25.25 mm2; worst setup slack +0.537 ns slow (from `outcome_released` of the admission engine's queue counters to `change_q` of its RESERVE write) and +9.019 ns fast, hold -0.600 ns slow and -0.295 ns fast before layout; synthesis and timing took 18 minutes | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=v8` |
| Admission engine alone at V8 size, single-stage slot | 213,322 cells, 5,147 flops, 2.551 mm2; worst setup slack +0.346 ns slow and +4.567 ns fast, hold +0.188 and +0.023 ns | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=admission_v8` |
| Admission engine alone at V16 size, two-stage write slot | 471,830 cells, 10,013 flops, 4.518 mm2; worst setup slack -2.252 ns slow (from the `csr_class_limit` input to the `admission_ingress_charge_s1` output) and +3.434 ns fast, hold +0.188 and +0.023 ns; -2.944 ns slow with the single-stage slot | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=admission_v16` |
| V16 synthesis at full size, single-stage slot | 1,282,859 cells, 85,561 flops, 75 SRAM macros, 32.27 mm2; worst setup slack -3.611 ns slow and +7.449 ns fast, hold -0.600 ns slow and -0.295 ns fast before layout; synthesis took 72 minutes | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=v16` |
| V16 synthesis at full size | 1,259,548 cells, 86,063 flops, 75 SRAM macros, 31.87 mm2; worst setup slack -0.534 ns slow (from `outcome_released` of the admission engine's queue counters to the write slot's `tail_need_q`) and +8.724 ns fast, hold -0.600 ns slow and -0.295 ns fast before layout | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=v16` |
| Replication engine synthesis at full size (`mlw_frer_v16`) | 270,282 cells, 41,709 flops, 7 SRAM macros, 4.654 mm2; worst setup slack +4.513 ns slow and +9.150 ns fast, hold -0.455 ns slow and -0.233 ns fast before layout | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=frer` |
| Scheduled-traffic egress alone (`mlw_tas`) | 104,677 cells, 9,593 flops, 5 SRAM macros, 2.610 mm2; worst setup slack +2.852 ns slow (from `s_axis_tuser` to the 67-bit busy time) and +7.308 ns fast; hold -0.491 ns slow and -0.249 ns fast before layout, at the open-time table's macro inputs | 64 MHz at the slow corner | `make synth SYNTH_VARIANTS=tas` |
| Layout | no variant passes on this RTL; the last stage and slack of each run are in the Layout notes of the microarchitecture; replicator on an earlier RTL: 9,748 cells, 0.147 mm2, 51% utilization, every net routed, 0 DRC, setup +8.093 and +10.160 ns, hold +0.286 and +0.194 ns (slow and fast) | every net routed, no DRC, no negative slack, each variant within two hours | `make pnr` |
| Gate-level check of the synthesized small build | from X, every control output low through reset and known after it, a beat taken in the first cycle after reset, a one-cell unicast and a 150-byte multicast frame delivered with backpressure, APB reads and errors as specified | known outputs, frames delivered | `make gls` |
| Gate-level checks of the two further blocks, synthesized at shipped size | both pass: the scheduled-traffic egress (frames on both MACs, counters, a two-entry gate list) and the replication engine (generated, recovered and passed frames, a duplicate discarded, counters), each with every control output known after reset | known outputs, frames delivered | `make gls-tas`, `make gls-frer` |
| `.ci/run` on the 8-core machine | lint, elaboration and 12 of 12 proofs pass; 324 tests passed, 0 failed, and one known failure (`v8_reserve_cut_held_2013`); coverage and 74 of 74 cover points as above; 37 of 39 planted faults killed and 2 waived; 473 passed, 0 failed in 25 minutes (lint 6 s, elaboration 21 s, proofs 65 s, coverage 1,047 s, mutants 362 s) in a fresh clone | half an hour | `.ci/run` |

The design review lists every fault found in the plan, the specification and integration, with the
test that covers it.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with
its reason. Failing tests stay in the suite and are listed in `dv/known_failures.txt`, so they run
and report on every test run without failing it.

- `make synth` fails on V16 by 0.534 ns at the slow corner (`make synth SYNTH_VARIANTS=v16`), on a
  path inside the admission engine from `outcome_released` of its queue counters to the write
  slot's tail-drop need register (`tail_need_q`). Alone at V16 size the engine gives -2.252 ns
  (`make synth SYNTH_VARIANTS=admission_v16`), on its through path from the `csr_class_limit`
  input to the `admission_ingress_charge_s1` output, which the unit-alone run times against a
  quarter of the period at each end. A report by unit on that netlist, run by hand, also showed
  misses into `tail_need_q` (-0.878 ns) and the RESERVE write's shortfall register (-0.394 ns).
  V8 meets with +0.537 ns at the slow corner (`make synth SYNTH_VARIANTS=v8`), from the same
  register to the RESERVE write's `change_q`. The replication engine met with +4.513 ns and the
  scheduled-traffic egress with +2.852 ns (`make synth SYNTH_VARIANTS=frer`, `tas`). The V16 run
  took about three and a half hours on a machine loaded about three times over. The admission
  engine is still about 242,000 generic cells at V16 (counted with `syn/unit_gates.tcl` by hand).
- Before layout the V16 and V8 blocks miss hold by up to 0.600 ns at SRAM macro inputs fed straight
  from flops. Layout repairs such misses, as the queue manager's runs show.
- `make pnr` fails. No variant finished on this RTL within the 2-hour limit per variant, so none has
  a routed netlist, DRC count or extracted timing. Every run was made with two or three cores while
  several flows shared an 8-core machine, and none has been made with the default of every core. The
  best figures, all from estimated parasitics at the slow corner: the cell buffer routed without
  violations on its floorplan with pins beside the link RAM, and its antenna repair route was
  stopped by the limit, at -0.150 ns after global routing (with the macro clock's delay chain
  removed, a second run routed without violations at +0.205 ns setup and +0.200 ns hold after global
  routing and was stopped by the limit in its fourth round of antenna repair); the ingress routed without
  violations after 1 hour 52 minutes of detailed routing (+3.29 ns); the egress (+0.38 ns), the
  queue manager (+0.33 ns) and the two further blocks at reduced size (+0.19 ns each) were in
  detailed routing. The admission engine misses at its small layout size too, by 0.71 ns after
  global routing on its through path to `admission_ingress_charge_s1`, which only RTL can shorten.
  The registers and the replicator were not laid out on this RTL. Global routing leaves nearly every
  wire on Metal2 and Metal3, and pin access runs twice and takes 12 to 46 minutes a run on one core,
  which is where most of the time goes. `make gls-layout`, `make gls-frer-layout` and `make
  gls-tas-layout` need routed netlists and have not run.
- At 16 ports a late refill is proven to be read in time only while the writer's forced bank holds
  it back in at most three read decisions. When every ready free cell is in one bank, the
  specification lets tvalid drop for up to 13 cycles inside a frame at 16 ports, which the MAC's
  eight-beat FIFO covers. The egress stream checker allows exactly that case and counts it, and no
  test has met it. `v16_egress_worst_case` and the unit test `egress_worst_window` pass with no
  underrun, but neither can aim the writer's forced bank at the refills from the ports.
- The 43-cycle turnover bound makes no allowance for forced-bank cycles that hold starts back.
  `egress_worst_window` keeps the forced bank off the first 16 cycles after each release for that
  reason. With a partial last beat an eight-beat sink holds 39 to 43 cycles of work at tlast, and
  the unit tests measured gaps of 40 and 41 cycles, so the MAC can idle for up to two cycles.
  Nothing bounds the gap below 43. The age order of the read slot has not been timed.
- `v16_soak_a_161` and `v8_soak_b`, listed as known failures before this build, pass on it
  (`make coverage`). Both had failed on copies that the block removed and the reference model kept,
  which is what the extra pushout of design review row 67 did, but neither failure was traced to
  that cause.
- The reference model's free-cell, queue-length, tail and multicast-free margins are still measured,
  because the specification bounds the time from a cell's last beat to its decision only by the
  round robin and the wait for a cell id. Its pushout-trigger lag (2 cycles), shared-entry lag (2
  x NUM_PORTS + 4) and the entry trigger's view of shared entries come from the specification. On the small build the soak tests check 384 to 586
  first cells of about 3,400 exactly (none before this build's model fixes), and near a full buffer
  the model follows most decisions that fall inside its margins instead of checking them. The
  counters and status registers are checked exactly.
- The soak tests (`dv/tb/soak_v16`, `soak_v8`, `soak_small`) ran three more seeds each at full
  length (161 to 172, 261 to 272 and 361 to 372) on the build before this one, and all passed but
  `v16_soak_a_161`, which passes on this build. A probe run found `v16_soak_a_1202` failing on the
  RTL before this build and with a first form of its tail-drop mend, with FREE_CELLS 31 cells above
  the model at a drain point. It passes on this build and stays in the list, and the cause was not
  traced. The tail-drop soak is left out at the small size, where tail drop admits a frame only
  while no other frame is in flight. The lossless check of the protected class is skipped in tail-
  drop mode and near reserve raises, and the RX_FRAMES and TX_FRAMES counters are compared within a
  64-cycle window, because the specification gives no delay from the port to the counter.
- Every copy that a pushout removes promises its frame's cells until the queue manager counts its
  release, because the engine cannot see whether other copies remain. A copy that was not the last
  therefore holds its cells against the cell trigger until its count, and the next copy of its
  frame is requested about five cycles after it (`v8_paused_two_copy` lost 9 copies against 8 for
  exact pushout). A review of the rule showed that while only the cell pool is short, a frame with
  eight or more copies still queued can take long enough to free that shared free reaches zero and
  cells outside a reserve are refused while Max is still eligible (design review row 72). No test
  covers that case, and the suggested fix, leaving the live promise of the frame at Max's head out
  of the trigger's level, is not built. The promise FIFO's 16 frame-id compares on the issue path
  were synthesized with the admission engine at V16 size, and the engine's paths met there (see the
  timing issue above).
- A removed frame charged to its queue's reserve raises held when it is freed, so its promise
  overstates what shared free gains (design review row 75). A mark of a counted pushout release
  that frees nothing carries no frame id, so no assertion ties it to the promise it retires, and
  only the queue manager's unit bench checks that one mark comes for every done pushout, in order
  (row 74).
- Tail drop is conservative in two places. The rest of a frame that is not exempt still counts
  the cells it charged, although room-bound charging keeps those cells out of the reserve that
  exempt frames are owed. While an exempt frame that has seen pushout enabled is in flight, a
  first cell's tail-drop check counts the rest of every exempt frame, including those already
  covered by held or the shortfall. Both refuse some frames that could have been kept.
- The top-level tests of exempt frames under RESERVE cuts (`exempt_reserve_cut`, `owed_room`,
  `lowered_raise`, `pushout_interlude`) rest mostly on their own reads of FREE_CELLS, HELD_CELLS
  and DROP_COUNT. Their rooms and shared free sit inside the reference model's margins, so the
  model follows the block's first-cell decisions there instead of checking them. The unit tests of
  the same cases are checked cycle by cycle against the unit model.
- `v8_reserve_cut_held_2013` fails and is listed in `dv/known_failures.txt`. Seven first cells
  reach the ports in one cycle, the reference model decides the first by port order as admitted
  for certain, and the block drops it. The write slot's round robin may serve several of the
  others first, which the model's tail-reservation margin does not cover, but the block's order in
  that cycle was not traced. The test's list seed passes on V16 and V8, and a probe over seeds 2001
  to 2030 failed only on V8 seeds 2008, 2009, 2011 and 2013, all in this way, with no exempt frame
  cut (`make test TEST=v8_reserve_cut_held`).
- V8's maximum tree lags the keys by about three cycles, so several pushouts can land on one queue
  before Max moves. The pushout port re-checks each one, so no reserve is broken.
- The register cases run on the small build only. The V16 and V8 register maps are checked by
  `v16_apb_registers` and `v8_apb_registers`, and the C header only on the small build. A pushout
  answered as not done, and an event in the same cycle as a counter clear, are checked when traffic
  produces them but are no longer forced.
- Cell and entry ownership are proved only to a bounded depth (12 and 7 cycles), and block-level
  cell conservation and ownership to 15 cycles. Within 15 cycles the walker returns no cell and no
  partial chain is dropped, so those two checks are vacuous in the block-level proof and run only in
  simulation. Induction does not close without lemmas on the contents of the FIFOs and RAMs. The two
  further blocks have no proofs.
- Mutants M006 and M008 survive and are waived, each with its reason in the table. The rows that
  did not build or whose drawn line was removed have left the table, and later draws added rows
  with new ids (the mutant notes list them). M048 survived its named test and is killed by
  `reserve_cut_free_v16`, a unit test added for it. The draw script's default test for the
  register and statistics unit is the replication engine's testbench, which does not contain that
  unit, so that column is set by hand.
- The admission unit bench takes the first queued RESERVE write in the call made during reset, so
  that write never reaches the block and one protected queue keeps its reset reserve. The bench's
  model follows the same reserve, so no check is wrong, but the stimulus is not the one configured.
- An ingress port can put a cell into the write slot at most every third cycle, so at least three
  ports with ready cells are needed to fill every slot. Only frames of one or two beats fill cells
  that fast.
- The chain FIFO holds NUM_CELLS chains, which takes three more two-port macros than planned. Egress
  releases and partial chains from ingress drops must never wait, and together they can outrun the
  walker, so a smaller FIFO would have to stall one of them.
- The traffic manager's five top-level harnesses still repeat their clock, reset, port set-up and
  checking code, and each of V16 and V8 is built in four test folders. Merging the test cases into
  one harness module made Verilator write one C++ file of about 10 MB that compiled for longer than
  the four builds it replaced, so the merge needs the test groups as classes and is not done.
- In the replication engine, bursty traffic still holds tready low for long stretches (up to 35
  cycles in `v16_generate` and 104 in `v16_slow_sinks`); the specification promises tready only to
  paced frames of 60 bytes or more. Each counter read takes one decision slot. The counter RAM's
  64-word macros are about five times the area of the flops they replace, because most of each macro
  is unused. With the reset timeout off, a stream whose member streams all lose L or more numbers in
  a row stops until a STREAM_CONTROL write or a reset, as the recovery rules state for rogue
  numbers. Match recovery passes a late duplicate again once another number has passed. The start
  bound after a decision is checked in `stall_bound` only. The design review rows on the counter RAM
  (58 to 62) were worked through while the change was planned and have not yet been read by a
  reviewer who had no part in it.
- The Murphi model of the messages lets a copy fall at most two frames behind, so reordering past
  the history is covered at history length 2 only. The decision-stage model leaves out ports and
  slot ownership, GEN_SEQ, writes that keep the recovery state, timer values, five of the seven
  counter fields and saturation. Both take well under the five-minute limit of `make model` on
  a quiet machine, but about 150 s and 110 s at a load near 30.
- In the scheduled-traffic egress a step back of even one cycle to before the running entry's start
  realigns, which closes every gate for about 70 cycles plus the catch-up. Every list change stops
  new starts for at least 67 cycles while the change time is computed, and up to 133 when it waits
  for a realignment on the shared engine. Lists with less than about three cycles per entry cannot
  keep pace. The open-time table is 17,408 bits on five 1,024-word two-port macros, most of whose
  words are unused. Synthesized alone, the egress meets 64 MHz at the slow corner with +2.852 ns,
  its worst path ending in the 67-bit busy time, and misses hold by up to 0.491 ns at the open-time
  table's macro inputs before layout (`make synth SYNTH_VARIANTS=tas`). It has not been laid out.
- The scheduled-traffic egress adds to an express frame's guard band the busy time of frames it
  started, but not the part of a preemptable frame that the MAC merge sublayer cannot cut (up to 139
  byte times), which is stated as a bound, and the hold rises late when the entry before a Set-And-
  Hold-MAC is shorter than HOLD_ADVANCE. The testbench's MAC merge model can in theory hold an
  express frame for about 142 byte times (the tests saw at most 111). The specification's settle
  bound for a time step is stated for a step alone, while the tests count it from the switch when a
  list switches after a step.
- `.ci/run` took 35 minutes on the 8-core machine, past the half hour it aims at, while it shared
  the machine with two layout runs. It has not been run on a two-core machine, which would take
  several times as long.
