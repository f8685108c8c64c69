# Schilthorn LLC

Schilthorn LLC is a sliced shared last-level cache and coherence home for a
heterogeneous SoC. Up to 32 dissimilar clients are kept coherent at 32-bit word
granularity in one protocol: MESI CPU L1s through a translation unit,
self-invalidating GPU L1s through a translation unit, and word-owning
accelerator caches natively. The full configuration has 8 slices, 4 MiB,
16 ways, 48 transactions in flight per slice and SECDED-protected data. The
RTL is hand-written Verilog-2005 and the testbench is module-based
SystemVerilog under Verilator.

## Block diagram

```
             client links (REQ, RSP, DAT in / FWD, RSP, DAT out), one per slice
                   |                    |                         |
   +---------------v----+  +------------v-------+      +----------v---------+
   | slice 0            |  | slice 1            |  ... | slice N-1          |
   |  netport           |  |                    |      |                    |
   |  ingress           |  |                    |      |                    |
   |  tracker --------+ |  |                    |      |                    |
   |  tag pipeline    | |  |                    |      |                    |
   |   sharer dir     | |  |                    |      |                    |
   |   owner engine   | |  |                    |      |                    |
   |  data array <----+ |  |                    |      |                    |
   |  miss/victim unit  |  |                    |      |                    |
   +---------+----------+  +---------+----------+      +---------+----------+
             | AXI4 256-bit          | AXI4                      | AXI4
             v                       v                           v
                               memory controller

   APB4 ---> shared register block (configuration, counters, error logs, irq)

   client side:  MESI L1 -- shn_mesi_tu --+
                 GPU L1  -- shn_gpu_tu  --+--> on-chip network --> slices
                 accelerator L1 ----------+
```

## Features

- Request set ReqV, ReqS, ReqWT, ReqO, ReqWT+data, ReqO+data and ReqWB, each
  with a granularity and a word mask; LLC line states I, V, S and O with
  ownership per word and the owner ID kept in the data field.
- Forwarded ReqV, ReqO, ReqO+data and ReqS, RvkO and Inv to clients; requests
  to disjoint words of one line proceed concurrently.
- Credit-flow link per slice with four message classes, two REQ credit pools
  (writeback and general) and link-ready levels in each direction.
- 48 trackers per slice with a reserved writeback tracker, tree-PLRU
  replacement that prefers lines with no owned words, tag parity.
- Four-bank data array with SECDED(72,64) per 64-bit granule, poison stored in
  the array, byte-enable merge and atomics (swap, compare-and-swap, add, signed
  and unsigned min and max, 32 and 64 bits).
- Victim buffers that free on their last write beat, a write-pending table,
  and a 256-bit AXI4 master with per-granule poison on WUSER and RUSER.
- Maintenance commands (clean and invalidate, by address, by set and way, and
  all) run in each slice as low-priority tracker requests that reuse the
  eviction path, with busy, done, error and refused status and an interrupt.
- APB4 register block with configuration, event counters, first-error capture
  and an interrupt. C header in `sw/shn_llc_regs.h`.
- Two shipped builds from one RTL: the full heterogeneous home
  (`rtl/shn_llc_full.f`, SHARERS_EN = 1) and the accelerator-only build
  (`rtl/shn_llc_accel.f`, SHARERS_EN = 0, no sharer directory, no MESI
  translation unit, ReqS refused).

The specification is in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst` and the review findings with their covering tests in
`doc/design_review.rst`.

## Running

The test command is:

```
make test
```

It runs the unit testbenches in `dv/unit/` and the top-level tests in `dv/`
as one pool of `JOBS` jobs (the number of cores unless given). When ccache is
installed, the Verilator runtime and unchanged model files are compiled once.
Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds and both translation units, Verible format check |
| `make elab` | Yosys (read_slang) on each build: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, fixed seeds, assertions on |
| `make formal` | SymbiYosys proofs of `formal/` (outside CI) |
| `make coverage` | line and branch coverage of the RTL over the tests (outside CI) |
| `make mutants` | planted faults of `dv/mutants/table.tsv` against their tests |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make synth` | full configuration synthesized for ASAP7 and timed at 400 MHz (outside CI) |
| `make pnr` | OpenROAD flow on one slice at 64 KiB (outside CI) |

CI runs `.ci/run`, which installs the packages it needs and calls lint, elab,
test and mutants. Formal proofs, coverage and the models join CI once every
feature is built.

## Measured results

The figures below are from the last runs of the named targets. The block
targets are measured by the top-level tests on a 2-slice, 16-way, 64-byte-line
build with 8 clients and 48 trackers per slice, at a 120-cycle memory latency
for the bandwidth figure.

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Accepted requests per cycle per slice, uniform random hit mix | >= 0.85 | 0.854 | `make test` (test_target_throughput) |
| Read hit to an unowned word, acceptance to first data flit, unloaded | <= 16 cycles | 12 cycles | `make test` (test_target_latency) |
| Revocations for disjoint-word ReqO by two accelerators | 0 | 0 | `make test` (test_target_norvk) |
| Atomics to a hot non-owned word | >= 1 per 4 cycles | 1 per 2.00 cycles (several clients), 1 per 3.74 cycles (one GPU unit) | `make test` (test_target_amo) |
| Fill bandwidth at 120-cycle latency, 47 misses in flight | >= 23.5 bytes/cycle | 23.58 bytes/cycle | `make test` (test_target_membw) |

Other results:

| Check | Result | Make target |
|---|---|---|
| Lint, both builds and both translation units | Verilator -Wall and slang clean, Verible format clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Formal proofs (FIFO, arbiter, network port with the shared link credit block, victim buffers, tracker age order) | 11 proof tasks pass, the victim-buffer task bounded at depth 12 and the others unbounded | `make formal` |
| Unit and top-level tests, all five builds | pass apart from the known failures; 41.6 CPU-minutes, at least 21 minutes on two cores (21 minutes with 2 jobs on a shared 8-core machine) | `make test` |
| The whole CI run (lint, elab, test, mutants) on a clean clone | passes; 22 minutes on 8 cores, 88 CPU-minutes | `.ci/run` |
| Message model, 3 clients, one two-word line | 649,926 and 1,316,646 states (two client mixes), no violation | `make model` |
| Tag pipeline model, 1 set, 2 ways, 3 lines, 2 trackers | 297,866 states after symmetry reduction, no violation | `make model` |
| Synthesis of the full build (8 slices, 512 sets, 16 ways, 64-byte lines, 32 clients, 48 trackers), ASAP7 RVT slow corner | 5,882,111 cells, 707,570 flops, 1,864 macros, 739,149 um2 cell area; one slice 731,971 cells, 87,949 flops, 233 macros | `make synth` |
| Setup timing at 400 MHz, one slice with paths between units, no exception | fails, worst -1,455 ps, 21,581 of 148,055 endpoints | `make synth` |
| Setup timing of the top level and register block with eight slice models | +843 ps | `make synth` |
| Planted faults, 30 one-line deliberate test bugs across every unit | 27 killed by their tests, 2 waived as unobservable, 1 survives (listed below) | `make mutants` |
| Layout of the ingress unit, slow and fast corners | routed, no DRC violation, setup +1,089 ps, hold +13 ps | `make pnr` |

## Known issues

Each line is a missing feature, a missed target, a failing test or a weakness
found by a probe, with its reason.

- The MESI translation unit can still stop taking forwards. A forward that
  takes part of a line needs a writeback buffer for the rest, and a ReqWB can
  wait for forwards sent after any number of such takes. Once more than
  FWD_DEPTH + HOLD_DEPTH of them wait, the unit holds the FWD channel. The
  long test_random runs on the main build (seeds 21 to 24) hang on it and
  are listed in `dv/tests/known_failures.txt`. The fix is expected in the
  home, which could forward every word that a line-granular owner holds.
- test_maint_walk_random on the wide build (seed 7) hangs. A ReqWT tracker of
  slice 0 gets its RvkO answer and never completes, while a maintenance line
  operation later passes on the same line. The same RTL passed the test with
  an earlier testbench, whose processes were ordered differently, so the
  stimulus differs. The cause has not been found, and the test is listed in
  `dv/tests/known_failures.txt`.
- Throughput under the uniform mix fell from 0.997 to 0.854 requests per
  cycle, just above the 0.85 target, because a ReqWB that names an owned
  word now takes a commit pass so that it sets dirty only for written words.
- `make synth` completes, but one slice fails 400 MHz with -1,455 ps worst
  slack and 21,581 failing endpoints. The 1,000 worst paths all start at the
  data unit's result register (dp_res_tag) and end, 76 to 92 stages later,
  in the tracker's entry state, the line buffers, the response builder and
  the tag pipeline's set registers, so the result must be registered before
  it fans out into the other units. Fixing the tag
  pipeline's set-index fan-out took the slice from -2,477 ps to this figure.
  The tracker is mapped without ABC's choice rounds, which did not finish on
  it, so its slack is pessimistic.
- `make pnr` has routed only the ingress unit. The network port did not finish
  detailed routing, and the line buffers and sharer directory stop at clock
  tree synthesis on hold repair of macro inputs driven straight from unit
  inputs. The other units have not been laid out, and no netlist-level top
  test has run (the gate-level reset check ran on a reduced configuration).
- `make test` takes 41.6 CPU-minutes, so it needs at least 21 minutes on two
  cores, against an aim of ten minutes. It took 56.6 CPU-minutes on the same
  machine, at a higher load, before the models were compiled at -O0 and the
  translation-unit testbenches shared one build across seeds. The C++
  compiles take nearly all of it and the simulations about two minutes. The
  16-slice build alone takes 13.8 CPU-minutes, because Verilator keeps one
  copy of the slice code per slice, about 150 MB of C++. Rolling loops and
  leaving out the DFG pass would halve it, but both change the paths of the
  random tests (next item).
- The random tests on +shn_ram_random take other paths when Verilator's code
  generation changes, so their stimulus depends on the order in which
  processes run. With --unroll-count 4 and -fno-dfg, main test_random at seed
  2 fails the netport assertion that a waiting RSP flit is held, and
  test_random on the accelerator-only build (seed 3) and on the 16-slice
  build (seed 5) hang with a tracker busy for 20,000 cycles. These cases pass
  with the default options and have not been looked into.
- Coverage is not part of CI and `make coverage` has not been run end to end.
  The four cover points that no test reached before (ERR_OWNED for
  ReqWT+data and ReqO+data, ReqWB on a line being filled, Inv of a victim's
  sharers) now have directed tests, and four maintenance cover points were
  added, but none of them has been measured.
- `make formal` is outside CI. The victim-buffer proof is bounded at depth
  12, and tracker hold exclusivity is checked only by simulation assertions.
- The Murphi models do not contain maintenance operations (a line operation
  holding the line until its B response, a clean replaying past requests
  parked behind it), so that ordering has not been model-checked. The
  message model runs took 134 and 235 CPU-seconds, single-threaded, on a
  loaded machine, close to the five-minute limit.
- The translation units now share the network port's credit block, which has
  a combinational path from the peer's link-ready input to the credit
  outputs.
- The MESI L1 port has no poison bit on a PutM or a snoop answer, so a line
  installed poisoned and written back loses its poison. The specification
  does not say what follows an RspErr on a ReqWB: the home keeps the words
  owned while the L1 has dropped the line.
- An atomic that replays after its revocation commit uses the same pattern
  as the clean that deadlocked against a parked ReqWB, which is fixed. No test
  places a payload request behind such an atomic.
- Tag parity errors are injected only by the slice testbench. The top-level
  tests reach the data array alone through their backdoor.
- Planted fault 9 (forward and Inv alternation on the FWD output) survives
  and is listed in `dv/mutants/known_survivors.tsv`. test_tu_fwd_inv_fairness
  measures the alternation and passes with the fault in place, because the
  turn then also flips in idle cycles and both kinds stay inside the bound.
  The maintenance sequencer and the new tracker and translation-unit files
  carry no planted faults yet.
- The data unit's result buffer is held in flops (20,480 bits per slice with
  64-byte lines), which is double its earlier size. A macro would need the
  head read started one cycle early.
