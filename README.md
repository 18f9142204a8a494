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

## Features

- 16 (or 8) AXI4-Stream 64-bit slave ports with `{class, destination bitmap}` on tuser, two staging
  cells per port and a round-robin write slot that takes one cell per cycle.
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
  free, a second pool for queue entries, tail drop that never cuts an admitted frame, and
  quasi-pushout of whole frames when the shared pool falls below its headroom. The protected class
  (class 7) is never a victim and no queue is pushed below its reserve.
- Egress with strict priority for the protected class, deficit round robin for the others, a pause
  input per port, two cells of prefetch per port and a 64-bit serializer.
- APB registers for limits, reserves, quanta and the pushout enable, live status (free cells, free
  entries, held cells and entries, Max), and per-queue drop, pushout and watermark counters and
  per-port frame and error counters. `include/mlw_tm_regs.h` is the software view.

The documents in `doc/` are the interface specification, which is complete enough to verify from,
the microarchitecture with its unit notes, the design review, the top-level verification and the
formal verification.

## Using it

The tools are those of the IHP SG13G2 open flow: Verilator 5.052, slang, Yosys 0.69 with
read_slang, SymbiYosys and OpenROAD-flow-scripts with `$FLOW_HOME` and `$PDK_ROOT` set.

| command | what it does |
|---|---|
| `make lint elab test formal mutants` | the checks that CI runs (`.ci/run`) |
| `make lint` | Verilator `-Wall` and slang on the V16, V8 and small builds |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test (`make test TEST=<name>` or `DIR=<folder>` for one) |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the 30 planted RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make synth` | OpenROAD-flow-scripts synthesis of V16 and V8 with timing at the slow and fast corners |

RTL file lists are `rtl/mlw_tm_v16.f`, `rtl/mlw_tm_v8.f` and `rtl/mlw_tm_small.f`. Define
`MLW_SYNTHESIS` to map the RAM wrappers onto the SG13G2 SRAM macros.

## Measured results

Every figure was measured by the make target named beside it, on the RTL of this repository.

| figure | result | target | measured by |
|---|---|---|---|
| Use case 1, V16: 300,000 cycles of line-rate unicast, 64 to 2,000 bytes | no loss, no underrun, order kept; 0.489 cell writes per cycle, 0.971 Gb/s per port | no loss, no underrun, order kept | `make test TEST=v16_uc1_line_rate` |
| Use case 1, V8 | no loss, no underrun, order kept | same | `make test TEST=v8_uc1_line_rate` |
| Egress tlast to next first beat, next frame queued (V16) | mean 10.7, max 23 cycles | covered by the eight-beat sink (43 cycles) | `make test TEST=v16_uc1_line_rate` |
| Deep cut-through sinks (256 beats) | no underrun | no underrun | `make test TEST=v16_cut_through` |
| Use case 2, V16: frame loss against exact pushout | 0.1691 against 0.1689 (0.1%) | within 10% | `make test TEST=v16_hot_spot` |
| Use case 2, V16: mean victim length over longest length | 0.999 over 857 pushouts | 0.9 | `make test TEST=v16_hot_spot` |
| Use case 2, V8: loss against exact pushout, victim ratio | 0.1872 against 0.1861 (0.6%), 1.000 | within 10%, 0.9 | `make test TEST=v8_hot_spot` |
| Use case 2 with a quarter multicast, V16 and V8: copy loss against exact pushout | +2.3% and +1.1%, victim ratio 0.994 | within 10%, 0.9 | `make test TEST=v16_hot_spot_multicast` |
| Use case 3, V16: protected-class loss, latency after E | 0 of 87 lost; at most 10 ready cycles | no loss; 64 cycles | `make test TEST=v16_isolation` |
| Use case 3, V16: pushouts below a reserve | none of 940 (smallest margin 26 cells) | none | `make test TEST=v16_isolation` |
| Use case 3, V8 | 0 of 40 lost; at most 14 ready cycles; none of 392 below a reserve | as V16 | `make test TEST=v8_isolation` |
| Use case 4, V16: queue appends under broadcast overload | 1.000 per cycle (64.0 M/s) | 64 M/s | `make test TEST=v16_uc4_broadcast_rate` |
| Use case 4, V8 | 0.580 per cycle (37.2 M/s) | 64 M/s | `make test TEST=v8_uc4_broadcast_rate` |
| Proofs at 4 ports, 2 classes, 32 cells (and the 64-way tree) | 10 of 10 pass; conservation and the Max staleness bound unbounded, ownership to depth 12 (cells) and 7 (entries) | pass | `make formal` |
| Planted RTL faults (deliberate test bugs) | 28 of 30 killed, 2 waived with reasons | all killed, at most two waived | `make mutants` |
| Synthesis and timing at full size | not finished, see the known issues | 64 MHz at the slow corner | `make synth` |

The design review lists every fault found in the plan, the specification and integration, with the
test that covers it.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with
its reason. Failing tests stay in the suite and are listed in `dv/known_failures.txt`, so they run
and report on every `make test` without failing it.

- `v16_small_victims` fails: with one queue of 1,600 one-cell frames and another of 2,000-byte
  frames, V16 drops maximum frames at later cells while the long queue could still be pushed out.
  The cause is known. A pushout issued while the victim's head is still being read promises a
  maximum frame, which holds the trigger off for two cycles, so back-to-back pushouts of one-cell
  frames run at half rate. V8 passes only because its test offers half the load. The fix is to
  hand the refreshed head from the queue manager to the engine in that cycle.
- `v16_pushout_toggle`, `v16_reserve_rewrite`, `v16_max_paused_reserves` and
  `v8_max_paused_reserves` fail on the reference model's check of the drops. Following the ports,
  the model cannot place a few drops that the block made (three to twelve per test), and we have
  not yet decided whether the model or the design is wrong. Their own checks pass: no pushout while
  disabled, no queue below its reserve, and no protected-class loss with Max paused.
- Use case 4 is missed on V8: 0.58 queue appends per cycle (37.2 M/s) under broadcast overload
  against 64 M/s (`v8_uc4_broadcast_rate`). V16 reaches one per cycle. The cause is known. The
  broadcasts of eight ports arrive in bursts of up to 64 copies, and an entry headroom H_e of
  2 x NUM_PORTS stops the pushouts before a burst has room. With H_e raised to NUM_PORTS x NUM_PORTS
  the test reached one append per cycle in a trial, but the change is not yet made or tested on
  V16.
- `v8_paused_two_copy` fails: 11 copies lost where exact pushout loses 8.
- Synthesis and timing at full size have no figure yet. A flat `make synth` of V16 was still in
  technology mapping after more than ninety minutes, and a hierarchical run of V8
  (SYNTH_HIERARCHICAL=1) spent over twenty-five minutes mapping the admission engine alone, so no cell
  count, area or slack exists. `make pnr` and the gate-level check of the netlist are not built.
- `.ci/run` took 47 minutes on the 8-core machine while other builds shared it, against the half
  hour that the checks aim at. Most of it is Verilator compiling the testbenches and the mutants.
- The coverage target (line and branch coverage and the test plan's cover points) is not built.
- Cell and entry ownership are proved only to a bounded depth (12 and 7 cycles). Cell
  conservation across the whole block is checked in simulation on every cycle, not proved.
- Free records carry no mark of a pushout, so an egress release of a frame of the same size can
  retire a pushout's promised cells early and let one extra pushout through.
- In tail-drop mode, raising a reserve while frames are in flight can cut them. In the small build
  a maximum frame is the whole buffer, so tail-drop mode admits only exempt frames there.
- Mutants M006 and M008 survive and are waived, each with its reason in the table.
- When every port turns over in the same cycle, the time from tlast to the next first beat can
  exceed 24 cycles (25 seen in the egress unit test on one seed). The eight-beat sink covers 43.
- The egress unit tests do not catch two deficit round robin faults, a missing deficit reset of an
  emptied class and `<` in place of `<=` in the deficit compare.
- Counter saturation is tested on a 4-bit build of the statistics submodule, not on the 32-bit
  counters behind the bus.
- The read data of the SRAM macros passes a 4:1 bank mux and reaches the egress about 8 ns into the
  cycle at the slow corner, by the macro datasheet figures. This is not yet timed.
- An ingress port can put a cell into the write slot at most every second cycle. Only frames of one
  beat fill cells that fast.
- The chain FIFO holds NUM_CELLS chains, which takes three more two-port macros than planned,
  because fewer entries can overflow.
- Near a full buffer the reference model follows most admission decisions that fall inside its
  timing margin instead of checking them. The counters and status registers are checked exactly.
