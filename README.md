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
  to disjoint words of one line proceed concurrently. A line-granular owner
  (a MESI translation unit, marked in LINE_OWNERS) only ever gives up all of
  its words of a line.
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
| `make coverage` | line and branch coverage of the RTL and the cover points over the unit and top-level tests (outside CI) |
| `make mutants` | planted faults of `dv/mutants/table.tsv` against their tests |
| `make model` | the two Murphi models under rumur, maintenance line operations included (outside CI) |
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
| Unit and top-level tests, all five builds | every line passes, no known failure is hit; 41.6 CPU-minutes from a cold build, so at least 21 minutes on two cores; 11.5 minutes with 6 jobs on 8 cores and 33.7 CPU-minutes with a warm compiler cache | `make test` |
| The whole CI run (lint, elab, test, mutants) on a clean clone | passes; about 27 minutes on 8 cores shared with a synthesis and a coverage run | `.ci/run` |
| Message model, 3 clients, one two-word line | 649,926 and 1,316,646 states (two client mixes), no violation; 132 and 230 CPU-seconds | `make model` |
| Message model with a maintenance agent, MESI, accelerator and GPU | 839,434 states (clean) and 940,713 (invalidate), no violation; 176 and 178 CPU-seconds | `make model` |
| Tag pipeline model, 1 set, 2 ways, 3 lines, 2 trackers, with clean and invalidate | 1,061,248 states after symmetry reduction, no violation; 134 CPU-seconds | `make model` |
| Models without either hold rule of the line operations | pipeline: deadlock (682,293 states) and T3-order violation (775,127 states); messages: a forward reaches a client that gave the word up (354,791 states); all as required | `make -C model variants` |
| Synthesis of the full build (8 slices, 512 sets, 16 ways, 64-byte lines, 32 clients, 48 trackers), ASAP7 RVT slow corner | 5,925,679 cells, 712,530 flops, 1,864 macros, 746,328 um2 cell area; one slice 737,417 cells, 88,569 flops, 233 macros | `make synth` |
| Setup timing at 400 MHz, one slice with paths between units, no exception, before placement | meets, worst +121 ps, none of 148,879 endpoints failing | `make synth` |
| Setup timing of the top level and register block with eight slice models | +575 ps | `make synth` |
| Coverage over 41 unit runs and all 102 test list lines | lines 2,814 of 2,850 (98.7%), branches 911 of 922 (98.8%), cover points 60 of 60 (53 home action and maintenance, 7 in the checkers), toggle not collected; 27 minutes and 51 CPU-minutes with 3 jobs from a clean build | `make coverage` |
| Planted faults, 30 one-line deliberate test bugs across every unit | 28 killed by their tests, 2 waived as unobservable, none survives; 11.5 minutes with 2 jobs | `make mutants` |
| Layout of the ingress unit, slow and fast corners | routed, no DRC violation, setup +1,089 ps, hold +13 ps | `make pnr` |

## Known issues

Each line is a missing feature, a missed target, a failing test or a weakness
found by a probe, with its reason.

- The MESI translation unit still holds its FWD channel once more than
  FWD_DEPTH + HOLD_DEPTH forwards that take part of a line wait for a
  writeback buffer. The home no longer sends such forwards (next item), so
  test_r6_wb_credit_starvation and the long test_random runs on the main
  build (seeds 21 to 24), which hung on it, pass. The unit's own limit is
  unchanged.
- The home never takes part of a line from a line-granular owner, so the
  MESI translation unit's handling of partial takes (remainder ReqWB,
  writeback buffer claim, held TAKEs) is reached only by its unit testbench.
  test_tu_mesi_orders no longer runs its six partial-take orders at the top
  level. The line-granular owners are set by the LINE_OWNERS parameter, and
  no register can change them.
- The Murphi message model has no line-granular owner, so the rule that
  such an owner gives up its whole line (section 6.4 of the specification)
  has been checked by simulation only.
- Throughput under the uniform mix fell from 0.997 to 0.854 requests per
  cycle, just above the 0.85 target, because a ReqWB that names an owned
  word now takes a commit pass so that it sets dirty only for written words.
- The slice testbench's throughput run (`make -C dv/unit/slice perf`, which
  make test does not run) measures 0.799 accepted requests per cycle and
  fails its 0.85 check, with 2,009 cycles lacking a REQ credit and 2,546
  cycles with every tracker busy. The top-level test_target_throughput
  measures 0.854 on the main build.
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
- Coverage is not part of CI. `make coverage` measured 98.7% of lines and
  98.8% of branches and hit all 60 cover points. Most of the 36 uncovered
  lines are a constant function that runs only at elaboration
  (shn_home_table), the owner engine's victim update on a NotOwner answer,
  a tag-parity answer and a maintenance park on a write-pending entry in the
  T3 decision, parks for lack of sharer room, poison of an atomic result and
  a forward miss that goes to a commit pass. Toggle coverage is not
  collected.
- `make formal` is outside CI. The victim-buffer proof is bounded at depth
  12, and tracker hold exclusivity is checked only by simulation assertions.
- The models found that a clean whose writeback pass parks for a victim
  buffer after its revocation turned its line hold into a parked hold, which
  only younger lookups see, so an older request could act on its line
  (`make -C model variants`, runs pipe_park_release and msg_park_release,
  which keep that behaviour and must fail). The RTL now keeps such a hold a
  full hold until the B response, as the specification says. No top-level
  test reproduces the case, so the fix is covered by the models' reasoning
  and by the maintenance walks passing, not by a directed test.
- The Murphi models check maintenance line operations by address only. The
  message runs take cleans and invalidates separately, without eviction, and
  only with the MESI, accelerator and GPU mix, because the owning-accelerator
  mix passes 1.8 million states. The model runs take 132 to 230
  CPU-seconds each, single-threaded, and 135 to 282 seconds of wall time on
  a machine loaded with other jobs.
- The translation units now share the network port's credit block, which has
  a combinational path from the peer's link-ready input to the credit
  outputs.
- The MESI L1 port has no poison bit on a PutM or a snoop answer, so a line
  installed poisoned and written back loses its poison. The specification
  does not say what follows an RspErr on a ReqWB: the home keeps the words
  owned while the L1 has dropped the line.
- Seed sweeps of test_maint_walk_random (seeds 1 to 60 on the main, acc and
  wide builds, with the list's stress switches and with each switch alone)
  found slice outputs that changed a flit waiting for a credit and atomics
  and ReqWTs that never completed after a revocation. Both are fixed. The
  sweeps passed again with those fixes, before the whole-line revocation
  and the timing changes were added, and were not repeated after them.
  `make test` runs sample seeds only (test_race_amo_parked,
  test_maint_walk_random seeds 6, 7, 54 and 67).
- The hold lookup ignores the park hold of a tracker whose dependency vector
  names the looker, so an atomic that parks after its revocation commit or
  fill install no longer deadlocks with an older ReqWB parked behind it
  (test_random seed 1 and test_s5_one_sided_link_reset on the main build
  reached that deadlock). The tag pipeline Murphi model does not contain this
  rule and has not been run with it.
- Tag parity errors are injected only by the slice testbench. The top-level
  tests reach the data array alone through their backdoor.
- The maintenance sequencer and the new tracker and translation-unit files
  carry no planted faults yet.
- The data unit's result buffer is held in flops (20,480 bits per slice with
  64-byte lines), which is double its earlier size. A macro would need the
  head read started one cycle early.
