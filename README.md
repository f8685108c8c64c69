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
  Poison follows a granule through every owner, the MESI and GPU L1 ports
  included, until every byte of it is written with good data.
- A refused ReqWB changes nothing at the home, and the writer keeps the words
  it still owns (a MESI L1 gets its line back in M).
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
`make test COVER=1` builds every simulation with coverage instrumentation
under `build/coverage`, and `make coverage` then reads the data those runs
wrote, so no simulation is compiled or run twice. Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds and both translation units, Verible format check |
| `make elab` | Yosys (read_slang) on each build: no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, fixed seeds, assertions on |
| `make coverage` | line and branch coverage of the RTL and the cover points, read from the data of `make test COVER=1` (which it runs first when that data is missing or older than the sources) |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make mutants` | planted faults of `dv/mutants/table.tsv` against their tests |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make synth` | full configuration synthesized for ASAP7 and timed at 400 MHz (outside CI) |
| `make pnr` | OpenROAD flow on the units of one slice at 64 KiB (outside CI) |
| `make -C syn gls` | reset check and a three-client exchange on the synthesized netlist of a reduced top level, in Icarus (outside CI) |

CI runs `.ci/run`, which installs the packages it needs and calls lint, elab,
`make test COVER=1`, coverage, formal and mutants.

## Measured results

The figures below are from the last runs of the named targets. The block
targets are measured by the top-level tests on a 2-slice, 16-way, 64-byte-line
build with 8 clients and 48 trackers per slice, at a 120-cycle memory latency
for the bandwidth figure.

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Accepted requests per cycle per slice, uniform random hit mix | >= 0.85 | 0.995 (top level), 0.991 (slice testbench) | `make test` (test_target_throughput, and the perf run of `dv/unit/slice`) |
| Read hit to an unowned word, acceptance to first data flit, unloaded | <= 16 cycles | 12 cycles | `make test` (test_target_latency) |
| Revocations for disjoint-word ReqO by two accelerators | 0 | 0 | `make test` (test_target_norvk) |
| Atomics to a hot non-owned word | >= 1 per 4 cycles | 1 per 2.00 cycles (several clients), 1 per 3.74 cycles (one GPU unit) | `make test` (test_target_amo) |
| Fill bandwidth at 120-cycle latency, 47 misses in flight | >= 23.5 bytes/cycle | 23.59 bytes/cycle | `make test` (test_target_membw) |

Other results:

| Check | Result | Make target |
|---|---|---|
| Lint, both builds and both translation units | Verilator -Wall and slang clean, Verible format clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit and top-level tests, six builds (main, acc, big, slices16, trackers64, and acc_alt, which is acc compiled with `--unroll-count 4 -fno-dfg`) | every line passes, and the known-failures list is empty | `make test COVER=1` |
| Coverage over the unit runs and every test list line | lines 2,821 of 2,844 (99.2%), branches 909 of 918 (99.0%), cover points 60 of 60, over 119 test list lines and 50 unit runs; toggle not collected | `make coverage` |
| Formal proofs: FIFO, arbiter, network port with the link credit block (with a two-cycle link-low variant that must fail), victim buffers, tracker age order, link-to-queue delivery, hold lookup, issue spacing and progress, tag pipeline line state and owner-ID protection | 22 SymbiYosys tasks pass; the tag pipeline bounded at depth 20, the victim buffers at depth 12, the others unbounded; about 3 minutes on two cores | `make formal` |
| Planted faults, 40 one-line deliberate test bugs across every unit (rows 33 to 42 drawn over the maintenance sequencer, split tracker, tag pipeline parts, translation-unit parts and link credit block) | 38 killed by their tests, 2 waived as unobservable, none survives | `make mutants` |
| The whole CI run on a clean clone (lint, elab, test with coverage, coverage, formal, mutants) | passes; 49 minutes (2,937 s) on 6 cores shared with a seed sweep, a layout and the two-core run below. Limited to two cores (taskset, JOBS=2) it passes in 71 minutes (4,268 s): lint, elab, test and coverage 47 minutes, formal 3, planted faults 21 | `.ci/run` |
| Same stimulus under other code generation (acc against acc_alt) | identical port traces and commit order for test_random seeds 2 to 5 and test_maint_walk_random seed 20, compared run by run with `+port_trace` and `+verbose` | `make -C dv build BUILDS="acc acc_alt"` |
| Seed sweeps of test_random and test_maint_walk_random, seeds 1 to 60 on main, acc and big, with `+shn_ram_random +net_stall=30 +net_crd_stall=30 +axi_ready=50` (`+axi_interleave=1` on test_random, `+ops=150` and `+ops=60` on big) | 360 of 360 pass on the merged RTL | loop below |
| Message model, 3 clients, one two-word line | 564,338 and 1,225,760 states (two client mixes), no violation; 131 and 240 CPU-seconds | `make model` |
| Message model with a maintenance agent, MESI, accelerator and GPU | 730,410 states (clean) and 803,621 (invalidate), no violation; 159 and 173 CPU-seconds | `make model` |
| Tag pipeline model, 1 set, 2 ways, 3 lines, 2 trackers, with clean and invalidate, with and without the hold lookup on a clean's replay | 1,200,548 states each, no violation; 146 and 153 CPU-seconds | `make model` |
| Models without a rule that must hold (line hold of a whole-line take, hold lookup past a waiter, hold rules of the line operations) | each variant reports its violation as required | `make -C model variants` |
| Synthesis of the full build (8 slices, 512 sets, 16 ways, 64-byte lines, 32 clients, 48 trackers), ASAP7 RVT slow corner | 5,121,791 cells, 569,370 flops, 2,088 macros, 638,592 um2 cell area; one slice 636,931 cells, 70,674 flops, 261 macros; slice setup at 400 MHz before placement, with paths between units and no exception, worst +118.9 ps with none of 132,589 endpoints failing; top level and register block +575.1 ps | `make synth` |
| Layout of slice units, slow and fast corners | shn_llc_maint (526 cells) routed with no DRC violation, setup +1,566.7 ps and hold +31.8 ps at worst; shn_llc_ingress routed and passing under the earlier input delays; shn_llc_lbuf (4,365 cells, 13 macros) routed with no DRC violation and setup met, but fast-corner hold -2.8 ps | `make pnr` |
| Gate-level reset check and three-client exchange (accelerator, MESI L1, GPU L1, 16 requests) on the reduced top level (315,791 cells, 12 macros) | passes, zero-delay in Icarus; every control output known after reset | `make -C syn gls` |

The seed sweep ran as below, after `make -C dv build`:

```
for b in main acc big; do for t in test_random test_maint_walk_random; do for s in $(seq 1 60); do
  echo $b $t $s; done; done; done | xargs -P 3 -L 1 sh -c 'x=; [ $1 = test_random ] && x=+axi_interleave=1;
  [ $0 = big ] && { [ $1 = test_random ] && x="$x +ops=150" || x=+ops=60; };
  cd build/dv/$0 && ./Vshn_tb_top +test=$1 +seed=$2 +shn_ram_random +net_stall=30 +net_crd_stall=30 +axi_ready=50 $x | grep "^TEST"'
```

## Known issues

Each line is a missing feature, a missed target, a failing test or a weakness
found by a probe, with its reason.

- `.ci/run` limited to two cores misses the aim of 30 minutes and the limit
  of 60 after two attempts. The first took 123 minutes on a clean clone while
  the machine ran other jobs at a load average of 12 to 36. The second
  passed in 71 minutes, of which lint, elab, test and coverage took 47,
  formal 3 and the planted faults 21, while other jobs ran on the other
  cores. Instrumented test
  builds take 65 CPU-minutes, of which the 16-slice build is 18.5, and the
  40 planted faults about 40 CPU-minutes.
- The 16-slice build still compiles the slice code once per slice. A Verilator
  hierarchical block for shn_llc_slice saved nothing, because the commit
  monitor, RAM doors and cover points bound into the slice call the testbench
  package, and the block would hold its own copy of that package.
- `make pnr` has laid out shn_llc_maint under the present constraints,
  shn_llc_ingress under the earlier input delays, and shn_llc_lbuf, which
  misses fast-corner hold by 2.8 ps. A 20 ps hold repair margin was added
  after that run, which was not repeated with it. shn_llc_shr still stops in
  clock tree synthesis under the present constraints, where hold repair of
  544 endpoints reached the flow's buffer limit after 858 buffers.
  shn_llc_owner, shn_llc_regs, shn_llc_resp, shn_llc_netport, shn_llc_tp,
  shn_llc_miss, shn_llc_trk and the data unit's bank and merge sub-units have
  not been laid out, and the reduced sizes set for them in `syn/config.mk`
  have not been synthesized.
- The formal proofs are per unit, not of the whole slice with client models.
  The tag pipeline proof is bounded at depth 20 and leaves out the ReqWB
  commit pass, and the owner engine, the sharer directory's ack counting and
  the tracker entry state machine are checked by simulation assertions only.
  The progress bound of 4 cycles at the head of an issue class is counted in
  the simulation checker only, and the completion bound of section 6.6 of the
  specification may not count forced maintenance passes.
- No directed test reaches a maintenance park on a write-pending entry at T3,
  poison of an atomic result or a forward miss that goes to a commit pass.
- Both throughput testbenches give ReqWB about twice the share of the other
  request types (slice perf run: 2,435 ReqWB against 1,210 to 1,275 of each
  other type), because ReqO and ReqO+data grant ownership faster than ReqWB
  returns it, so the equal shares of section 13 of the specification do not
  hold in steady state.
- At 128-byte lines the response builder's DAT queue holds 8,192 bits in four
  2,048-bit flop FIFOs, above the 4,096-bit limit for a store in flops. The
  shipped builds use 64-byte lines, where it holds 4,096 bits. The data
  unit's four bank command queues (2,704 bits each) are counted as separate
  stores.
- A maintenance invalidate by set and way that rewrites a way with a tag
  parity error drops its owned words without an RvkO (section 10.5.2 of the
  specification), so an owner, such as a MESI L1 given its line back after a
  refused PutM, still believes it owns them. The specification does not say
  what the owner must do.
- The message model cannot reach the hold-lookup rule, because every request
  passes T3 in the step that sends it, so only the pipeline model checks it.
  Removing the whole-line rule entirely still passes both models, because the
  deadlock it prevents needs many lines.
- The design review table gives results on the main build and the unit
  testbenches. The other builds' lines of the same tests were not run for it.
- test_maint_vb_park reads tracker state through hierarchical references into
  the slice, so it must follow renames there.
- The gate-level exchange is simulated without delays, because Icarus skips the
  timing checks of the cell models. It was last run before a formatting
  change of its bench, after which only the RTL run was repeated.
- `make synth` ran on the merged RTL before the last one-line change of the
  owner engine's protocol log condition, and was not repeated after it.
