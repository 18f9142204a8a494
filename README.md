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
  free, held cells and entries kept as running totals, a second pool for queue entries, tail drop
  that keeps admitted frames across RESERVE writes, and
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
read_slang, SymbiYosys, Icarus Verilog 13 and OpenROAD-flow-scripts with `$FLOW_HOME` and
`$PDK_ROOT` set. The test command is `make coverage`, which runs every test once from a
coverage build and reports the tests, the coverage and the cover points.

| command | what it does |
|---|---|
| `make lint elab formal coverage mutants` | the checks that CI runs (`.ci/run`) |
| `make lint` | Verilator `-Wall` and slang on the V16, V8 and small builds |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test (`make test TEST=<name>` or `DIR=<folder>` for one) |
| `make coverage` | every test from a coverage build, line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the planted RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each against its test |
| `make synth` | OpenROAD-flow-scripts synthesis of V16 and V8, per unit with the area script, and timing at the slow and fast corners |
| `make synth-gates` | generic gates and flops per unit, without technology mapping |
| `make pnr` | layout of the units one by one from `syn/config.mk` and `syn/constraints.sdc` |
| `make gls` | the synthesized small build in Icarus from X: control outputs known after reset, one frame delivered |

RTL file lists are `rtl/mlw_tm_v16.f`, `rtl/mlw_tm_v8.f` and `rtl/mlw_tm_small.f`. Define
`MLW_SYNTHESIS` to map the RAM wrappers onto the SG13G2 SRAM macros.

## Measured results

Every figure was measured by the make target named beside it, on the RTL of this repository.

| figure | result | target | measured by |
|---|---|---|---|
| Use case 1, V16: 300,000 cycles of line-rate unicast, 64 to 2,000 bytes | no loss, no underrun, order kept; 0.489 cell reads per cycle, 0.971 Gb/s per port | no loss, no underrun, order kept | `make test TEST=v16_uc1_line_rate` |
| Use case 1, V8 | no loss, no underrun, order kept; 0.973 Gb/s per port | same | `make test TEST=v8_uc1_line_rate` |
| Egress tlast to next first beat, next frame queued (V16) | mean 10.7, max 21 cycles | covered by the eight-beat sink (43 cycles) | `make test TEST=v16_uc1_line_rate` |
| Deep cut-through sinks (256 beats) | no underrun; 0.945 (V16) and 0.960 (V8) Gb/s per port | no underrun | `make test TEST=v16_cut_through` |
| Use case 2, V16: frame loss against exact pushout | 0.1691 against 0.1689 (0.1%) | within 10% | `make test TEST=v16_hot_spot` |
| Use case 2, V16: mean victim length over longest length | 0.999 over 857 pushouts | 0.9 | `make test TEST=v16_hot_spot` |
| Use case 2, V8: loss against exact pushout, victim ratio | 0.1872 against 0.1861 (0.6%), 1.000 | within 10%, 0.9 | `make test TEST=v8_hot_spot` |
| Use case 2 with a quarter multicast, V16 and V8: copy loss against exact pushout | +2.6% and 0.0%, victim ratios 0.990 and 0.985 | within 10%, 0.9 | `make test TEST=v16_hot_spot_multicast` |
| Use case 3, V16: protected-class loss, latency after E | 0 of 87 lost; at most 10 ready cycles | no loss; 64 cycles | `make test TEST=v16_isolation` |
| Use case 3, V16: pushouts below a reserve | none of 940 (smallest margin 26 cells) | none | `make test TEST=v16_isolation` |
| Use case 3, V8 | 0 of 40 lost; at most 14 ready cycles; none of 392 below a reserve | as V16 | `make test TEST=v8_isolation` |
| Protected frame when every port turns over together, V16 and V8 | first beat at most 9 cycles after the common tlast; slowest port 40 (V16) and 21 (V8) | 64 cycles | `make test TEST=v16_protected_turnover` |
| Use case 4, V16 and V8: queue appends under broadcast overload | 1.000 per cycle (64.0 M/s) on both | 64 M/s | `make test TEST=v16_uc4_broadcast_rate`, `TEST=v8_uc4_broadcast_rate` |
| Paused two-copy case: copies lost against exact pushout | V16 9 against 8, V8 8 against 8 | within two copies | `make test TEST=v16_paused_two_copy` |
| Line and branch coverage of `rtl/`, unit and top-level tests merged | 100.0% of 395 line points and 99.8% of 516 branch points after 5 exclusions with reasons (99.3% and 99.6% before) | 90% each | `make coverage` |
| Test plan cover points | 14 of 14 hit | all | `make coverage` |
| Proofs at 4 ports, 2 classes, 32 cells (and the 64-way tree) | 12 of 12 pass; conservation and the Max staleness bound unbounded, ownership to depth 12 (cells) and 7 (entries), block-level cell conservation and ownership to depth 14 | pass | `make formal` |
| Planted RTL faults (deliberate test bugs) | 29 of 31 killed, 2 waived with reasons (M006 equivalent) | all killed, at most two waived | `make mutants` |
| V16 size before mapping | 481,894 generic gates, 79,257 flops, 78 SRAM macros | | `make synth-gates` |
| V8 synthesis at full size | 534,835 cells, 43,622 flops, 78 SRAM macros, 24.73 mm2; worst setup slack -17.698 ns slow and +1.181 ns fast, hold -0.744 ns slow and -0.333 ns fast before layout; V16 did not finish | 64 MHz at the slow corner | `make synth` |
| Gate-level check of the small build | from X, every control output known after reset, one frame delivered | known outputs, frame delivered | `make gls` |
| `.ci/run` on the 8-core machine | 204 passed, 0 failed in 34 minutes (formal 2, coverage 13, mutants 18), with niced synthesis runs sharing the machine | half an hour | `.ci/run` |

The design review lists every fault found in the plan, the specification and integration, with the
test that covers it.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with
its reason. Failing tests stay in the suite and are listed in `dv/known_failures.txt`, so they run
and report on every test run without failing it.

- `v16_tail_drop_reserves` and `v8_tail_drop_reserves` fail on the reference model's check. After a
  reserve is raised in tail-drop mode the block sends frames that the model holds no copy of. The
  model does not yet follow the specification's RESERVE-write rules (the raise and the shortfall),
  so it is probably the model that is wrong, but the frames have not been traced. Until they are,
  this counts as possible data corruption. The tests' own checks pass: no admitted frame in flight
  is lost at the raise (0 of 8 in V16) or at the cut (0 of 4), and the admission checker's no-cut
  assertion does not fire.
- Repeated RESERVE writes to one queue in tail-drop mode add the same shortfall again. While a frame
  charged to that queue is in flight, new frames can then be refused for as long as the writes keep
  coming. No admitted frame is cut. Found in review and not yet tested.
- V8 misses 64 MHz at the slow corner by 17.7 ns in the admission engine (`make synth`, after
  high-fanout nets are buffered, before layout). The worst path runs from the class field of the
  write-slot cell through the slot decision into the RESERVE-write shortfall register. The engine
  before its incremental rewrite, timed without that buffering, missed by 2.0 ns from the same start
  point, so the rewrite, which added the RESERVE-write rules of tail-drop mode, made the slot cycle
  deeper. The slot decision and the updates that follow it need a register stage between them.
  Hold misses of up to 0.744 ns at SRAM macro inputs are left to the layout's hold repair. The V16
  synthesis had not finished mapping the admission engine after more than an hour, so V16 has only
  its generic gate count.
- The queue manager shows a queue's new head straight from the entry RAM read data in the cycle
  after a removal (about 7.4 ns into the cycle at the slow corner). That value feeds the admission
  keys, Max, the write-slot decision on key[Max], the pushout trigger and the egress choice, a path
  estimated at about 16 ns against 15.625 ns. It has not been timed. Reading the successor of Max's
  head one cycle ahead would take the RAM out of these paths.
- In the admission engine the per-queue counters (used, pending, pending frames, reserve owed) are
  updated after the copy ranking and the write decision in the same cycle. The V8 synthesis before
  the incremental rewrite failed setup by 2.029 ns on these endpoints. Keys are still computed for
  every queue, because by our estimate that is smaller than a key read port per compare, but no
  synthesis has compared the two.
- `make pnr` has no figure. No unit finished routing here. The queue manager at 4 ports, 2 classes
  and 1,024 cells stopped in global routing with overflow, at -0.033 ns setup after clock-tree
  synthesis, and the admission engine of the small build reached +0.126 ns after clock-tree
  synthesis. The layout report script has never run on a finished layout. The gate-level check
  runs on the synthesized small build, which has not been laid out.
- When 14 or more ports turn over in one cycle with frames of three or more cells, a cycle model of
  the read-slot rules gives 48 to 50 cycles from tlast to the first beat of the last port, past the
  43 cycles that the eight-beat sink covers, because late refills of the earlier ports take the read
  slot. No test shows it yet. `egress_burst` sees 26 and 27 cycles on seeds 1 and 6, past the 24
  budgeted.
- A multicast copy whose frame just lost a copy to one of the last four multicast pushouts counts
  its cells against the cell trigger for three cycles. The three cycles are measured, so they depend
  on the latency of the queue manager and the cell buffer.
- V8's maximum tree lags the keys by about three cycles, so several pushouts can land on one queue
  before Max moves. The pushout port re-checks each one, so no reserve is broken.
- The reference model does not follow three newer admission rules (the raise of H_e after an entry
  refusal, the RESERVE-write raise and shortfall, and the free-cell condition on exemption). It also
  counts frames it dropped at an open decision against free, which widens its open band, so
  `v16_pushout_toggle` checks 9,383 decisions only within the margin. It prints, without failing,
  pushouts made while its own pool was above the headroom by more than its margin (520 in
  `v16_hot_spot`, 54 in `v8_hot_spot`). These have not been traced.
- Near a full buffer the reference model follows most admission decisions that fall inside its
  timing margin instead of checking them. The counters and status registers are checked exactly.
- The register cases run on the small build only. The V16 and V8 register maps are checked by
  `v16_apb_registers` and `v8_apb_registers`, and the C header only on the small build. A pushout
  answered as not done, and an event in the same cycle as a counter clear, are checked when traffic
  produces them but are no longer forced.
- Cell and entry ownership are proved only to a bounded depth (12 and 7 cycles), and block-level
  cell conservation and ownership to 14 cycles. Within 14 cycles the walker returns no cell and no
  partial chain is dropped, so those two checks are vacuous in the block-level proof and run only in
  simulation. Induction does not close without lemmas on the contents of the FIFOs and RAMs.
- Mutants M006 and M008 survive and are waived, each with its reason in the table. M034 left the
  table when its line was removed, and M037 and M038 were drawn in its place.
- An ingress port can put a cell into the write slot at most every second cycle. Only frames of one
  beat fill cells that fast.
- The chain FIFO holds NUM_CELLS chains, which takes three more two-port macros than planned.
  Egress releases and partial chains from ingress drops must never wait, and together they can
  outrun the walker, so a smaller FIFO would have to stall one of them.
- The release pipeline's 4,096-bit zero-count vector and its decoders take about 40,000 cells at V8.
- `.ci/run` took 34 minutes against the half hour it aims at, while niced synthesis runs shared the
  machine. The mutants take 18 of them, because each mutant builds its test folder again.
- `rtl/mlw_admission.sv` has grown to about 950 lines, past the size at which a module is split.
  The RESERVE-write logic and the entry pool accounting would each make a module of their own.
- The four top-level harnesses share one port module, but each still repeats the clock, the cycle
  counter and the reset-edge counter, so a change to those lands four times.
