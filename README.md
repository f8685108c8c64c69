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
  (a MESI translation unit, whose bit the integrator sets in LINE_OWNERS)
  only ever gives up all of its words of a line. GPU units and accelerators
  are word-granular in both shipped builds (LINE_OWNERS defaults to zero).
- Credit-flow link per slice with four message classes, two REQ credit pools
  (writeback and general) and link-ready levels in each direction.
- A client can be reset alone. The translation units quiesce on request in
  two phases (every request completed, then the FWD channel closed and every
  forward taken answered) and report when the reset is safe.
- 48 trackers per slice with a reserved writeback tracker, tree-PLRU
  replacement that prefers lines with no owned words, tag parity.
- Four-bank data array with SECDED(72,64) per 64-bit granule, poison stored in
  the array, byte-enable merge and atomics (swap, compare-and-swap, add, signed
  and unsigned min and max, 32 and 64 bits).
- Victim buffers that free on their last write beat, a write-pending table,
  and a 256-bit AXI4 master with per-granule poison on WUSER and RUSER.
  Poison follows a granule through every owner, the MESI and GPU L1 ports
  included, until every byte of it is written with good data.
- An owned word whose five owner-ID copies vote for no client gets no
  forward; it is taken as answered NotOwner, poisoned and logged in
  PROTO_INFO with the voted ID.
- A refused ReqWB changes nothing at the home, and the writer keeps the words
  it still owns (a MESI L1 gets its line back in M).
- Maintenance commands (clean and invalidate, by address, by set and way, and
  all) run in each slice as low-priority tracker requests that reuse the
  eviction path, with busy, done, error and refused status and an interrupt.
  A line operation by address is done only once the line's latest data is in
  memory, also when a miss is evicting the line at the time.
- A set/way invalidate that rewrites a way failing tag parity first reads the
  way's owner IDs and logs the set, way, owned words, former owners and dirty
  bit, with an interrupt. A later writeback of those words by a former owner
  is answered, not written, and logged as a protocol error.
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
| `make test` | unit and top-level tests, fixed seeds, assertions on, every run from random flop, variable and RAM contents (`--x-initial unique`, `+verilator+rand+reset+2` with a seed fixed per list line) |
| `make coverage` | line and branch coverage of the RTL and the cover points, read from the data of `make test COVER=1` (which it runs first when that data is missing or older than the sources) |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make mutants` | planted faults of `dv/mutants/table.tsv` against their tests |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make synth` | full configuration and both translation units synthesized for ASAP7 and timed at 400 MHz (outside CI) |
| `make pnr` | OpenROAD flow on the units of one slice at 64 KiB, four of them at reduced sizes and the data unit as its bank and merge sub-units, and on both translation units at reduced sizes (syn/README.rst section 2.1; outside CI) |
| `make -C syn gls` | reset check and a three-client exchange on the synthesized netlists of a reduced top level and both translation units, in Icarus (outside CI) |

CI runs `.ci/run`, which installs the packages it needs, runs lint, elab and
formal beside `make test COVER=1`, and then runs coverage and mutants.

## Measured results

The figures below are from the last runs of the named targets. The block
targets are measured by the top-level tests on a 2-slice, 16-way, 64-byte-line
build with 8 clients and 48 trackers per slice, at a 120-cycle memory latency
for the bandwidth figure.

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Accepted requests per cycle per slice, uniform random hit mix, the seven request types in equal shares | >= 0.85 | 1.000 on main and acc (top level) and in the slice testbench with and without sharers; every type within 0.1% of its share (1/7, or 1/6 without ReqS in the accelerator-only build) | `make test` (test_target_throughput on main and acc, and the perf and perf_accel runs of `dv/unit/slice`) |
| Read hit to an unowned word, acceptance to first data flit, unloaded | <= 16 cycles | 12 cycles | `make test` (test_target_latency) |
| Revocations for disjoint-word ReqO by two accelerators | 0 | 0 RvkO and 0 forwards (CNT_RVK and CNT_FWD unchanged) on main and acc, with accelerators that keep every client rule and the LINE_OWNERS of the shipped builds (acc takes the default) | `make test` (test_target_norvk on main and acc) |
| Atomics to a hot non-owned word | >= 1 per 4 cycles | 1 per 2.00 cycles (several clients), 1 per 3.74 cycles (one GPU unit) | `make test` (test_target_amo) |
| Fill bandwidth at 120-cycle latency, 47 misses in flight | >= 23.5 bytes/cycle | 23.59 bytes/cycle, against 25.6 (48 x 64 / 120, which leaves out the pipeline) | `make test` (test_target_membw) |

Other results:

| Check | Result | Make target |
|---|---|---|
| T_HIT and T_PASS of section 6.6 of the specification for every request kind, unloaded | T_HIT 8 to 16 cycles over 20 kinds (limit 16); T_PASS 2 to 12 cycles over 17 kinds (limit 12), and 16 and 14 cycles for an atomic that revokes an owned word and for an atomic miss, which pass twice (limit 24) | `make test` (test_target_latency_kinds on main) |
| Link-up after every block reset, and the form of every home-to-client message, in every test | lnk_rdy_o within NUM_SETS + 8 cycles of rst_n rising, each credit wire returning its buffer depth from the second cycle of link-up, every credit back at the network at the end of each test, and the wmask, error code, chunks, wval, byte enables and last flag of every response as section 4 of the specification gives them; checked on every main, acc, big and clients6 list line, which pass; not run on slices16, trackers64 and acc_alt | `make test` |
| Lint, both builds and both translation units | Verilator -Wall and slang clean, Verible format clean on the RTL, checkers, testbenches and proof harnesses | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit and top-level tests, seven builds (main, acc, big, slices16, trackers64, clients6 with six clients, and acc_alt, which is acc compiled with `--unroll-count 4 -fno-dfg`) | in the last CI run, on revision f1e63d0, all 197 list lines and all 58 unit runs passed from random initial state; no known failure is listed | `make test COVER=1` |
| Coverage over the unit runs and every test list line | lines 3,230 of 3,246 (99.5%), branches 1,064 of 1,072 (99.3%), cover points 62 of 62, over 197 test list lines and 58 unit runs, every run from random initial state; toggle not collected | `make coverage` |
| Formal proofs: FIFO, RAM-backed FIFO, arbiter, network port with the link credit block (with a two-cycle link-low variant that must fail), victim buffers, tracker age order, link-to-queue delivery, hold lookup, issue spacing, progress and the wait bound of a ready pass with forced maintenance cycles, one pass of each tracker within one wait, tag pipeline line state, owner-ID protection and the ReqWB commit pass, owner engine forwards, answer count and head-job bound, sharer directory Inv fan-out and Inv-ack counting with the tracker's wait state, and the T3 sharer row on Inv | 33 SymbiYosys tasks pass (the link-low variant fails as it must); the tag pipeline bounded at depth 20, the victim buffers at depth 12, the others unbounded; the RAM-backed FIFO unbounded at depths 3 and 4 | `make formal` |
| Planted faults, 44 one-line deliberate test bugs across every unit (rows 33 to 42 drawn over the maintenance sequencer, split tracker, tag pipeline parts, translation-unit parts and link credit block, rows 43 to 47 over the lost-ownership log, the DAT queue in RAM (now in shn_fifo_ram) and the tag pipeline's registered RAM inputs; rows whose lines moved follow them; rows 12, 22 and 30 left the table when their lines were removed) | 42 killed by their tests, 2 waived as unobservable, none survives | `make mutants` |
| The whole CI run on a clean clone with an empty HOME (lint, elab and formal beside test with coverage, then coverage and mutants) | 61 minutes (3,666 s) limited to two cores (taskset), every step passing, on revision f1e63d0, beside a port trace comparison for its first 35 minutes: 197 of 197 list lines and 58 unit runs, coverage lines 3,230 of 3,246 and branches 1,064 of 1,072, cover points 62 of 62, formal passing, 42 planted faults killed of 44 with 2 waived; the planted faults took 13 minutes. On all eight cores the run on revision 34d3adf took 21 minutes (1,258 s) | `.ci/run` |
| Same stimulus under other code generation (acc against acc_alt) | identical logs, apart from Verilator's run-time report, with `+port_trace` and `+verbose` for test_random seeds 2 to 5 and test_maint_walk_random seed 20, and for test_random seed 3 from random initial state (`+verilator+rand+reset+2 +verilator+seed+77 +shn_ram_random`), on an earlier revision (before the tracker read ports); not run on this revision | `make -C dv build BUILDS="acc acc_alt"` |
| Same stimulus on the RTL before and after the owner engine took its job fields at the push (a27070b against a006b7b), with `+port_trace` and random initial state seeded as the list runs do: every list line of main, acc, big and clients6, test_random seeds 3 to 12 on main and 3 to 8 on big, and test_maint_walk_random seeds 1 to 4 on clients6 | 204 runs pass on both. In all of them what the block receives and both sides of every client link are identical in every cycle. What it drives is identical in 198; in 6 it differs only in the word mask field of a slice's FWD flit while its valid is low, which holds a different unreset value, until that slice's first forward. The AXI length, size and burst fields and APB pslverr are not in the trace | `make -C dv build BUILDS="main acc big clients6"` on each revision |
| Seed sweeps of test_random and test_maint_walk_random, seeds 1 to 20 on main, acc and big and 1 to 10 on clients6, with `+shn_ram_random +net_stall=30 +net_crd_stall=30 +axi_ready=50` and random initial flops seeded by the test seed (`+axi_interleave=1` on test_random, `+ops=150` and `+ops=60` on big and clients6), and seeds 1 to 10 of test_random on acc with `+axi_w_toggle=1` added | 150 of 150 pass on an earlier revision, before the tracker and tag pipeline were split and issue rule S2a was added; on this revision seeds 1 to 12 of both tests on main only, 24 of 24 pass; no run evicted a line with owned words or sharers | loop below |
| Seed sweep of test_random_evict, seeds 1 to 20 on main, acc, big and clients6, with the stall plusargs above, `+axi_interleave=1`, `+ops=80` on big and `+ops=300` on clients6, and random initial flops seeded by the test seed | 20 of 20 pass on each build, run with `+trk_wait`; the longest wait is 62 cycles on main, 33 on acc, 13 on big and 17 on clients6, against 96, 128, 16 and 24. Per run, main evicts 53 to 96 lines with owned words and 215 to 255 with sharers, acc 64 to 100 with owned words, big 196 to 238 and 127 to 187, and clients6 28 to 66 and 104 to 163. Requests meeting an eviction number 50 to 99 per run on main, 24 to 61 on acc, 243 to 316 on big and 26 to 55 on clients6. A run takes about 4 CPU-seconds on main and acc, 17 on big and 9 on clients6 | second loop below |
| Victim order check of the reference model in the test_random_evict sweep above (run on the RTL before the issue rule that holds back a tracker which issued within a wait, when 7 main seeds stopped on the issue wait assertion and were rerun with `+verilator+error+limit+100000`) | no victim against the order on any of the 80 runs. Evictions checked per run: main 287 to 320, acc 62 to 97, big 354 to 400, clients6 156 to 193, of which with owned words 1,382, 1,633, 4,432 and 911 over the 20 runs. Misses for which the model knew a free way: 1,280, 160, 480 and 960. Misses for which it knew an unheld way without owned words: 0 to 66 per run on main, 0 to 2 on acc, 12 to 33 on big and 125 to 192 on clients6. The check adds no list line. On big it took test_random_evict seeds 1 to 4 from 62 to 71 CPU-seconds in all, and three big list lines of test_random and test_maint_walk_random from 66 to 68 | second loop below |
| Message model, 3 clients, one two-word line | 564,338 and 1,225,760 states (two client mixes), no violation; 98 and 185 CPU-seconds with rumur 2025.02.02 in the last run | `make model` |
| Message model with a maintenance agent, MESI, accelerator and GPU | 730,410 states (clean) and 803,621 (invalidate), no violation; 119 and 129 CPU-seconds | `make model` |
| Tag pipeline model, 1 set, 2 ways, 3 lines, 2 trackers, with clean and invalidate, with and without the hold lookup on a clean's replay | 1,200,548 states each, no violation; 114 and 116 CPU-seconds | `make model` |
| Models without a rule that must hold (line hold of a whole-line take, hold lookup past a waiter, hold rules of the line operations) | each of the six variants reports one violation as required | `make -C model variants` |
| Synthesis of the full build (8 slices, 512 sets, 16 ways, 64-byte lines, 32 clients of which 8 line-granular, 48 trackers) and of both translation units, ASAP7 RVT slow corner | 5,357,504 cells, 603,172 flops, 2,192 macros, 674,183 um2 cell area; one slice 665,805 cells, 74,803 flops, 274 macros; slice setup at 400 MHz before placement, with paths between units and no exception, worst +28.6 ps, none of 144,983 endpoints failing; top level and register block +638.4 ps; shn_mesi_tu 48,345 cells, +975.9 ps; shn_gpu_tu 52,868 cells and 13 macros, +417.0 ps; RTL of revision a006b7b | `make synth` |
| Layout of slice units and translation units, slow and fast corners, input delays against a 100 ps slice clock skew budget | all fifteen units pass: shn_llc_maint, shn_llc_shr, shn_llc_ingress, shn_llc_owner, shn_llc_netport, shn_llc_lbuf, shn_llc_merge and shn_llc_regs at slice sizes, shn_llc_resp, shn_llc_trk, shn_llc_miss, shn_llc_tp and the data bank at reduced sizes, and shn_mesi_tu (37,360 cells) and shn_gpu_tu (38,429 cells, 13 macros) at reduced sizes, each routed with no DRC violation and positive setup, hold, recovery and removal slack at both corners; own sink spreads 20.1 to 92.2 ps (none in the merge unit). shn_llc_owner and shn_llc_trk on the RTL of a006b7b, shn_llc_merge, shn_llc_regs and shn_llc_tp on that of 847df72, and the translation units on that of 2061ba6, each unchanged since; the other units on the RTL of fec127f or earlier, unchanged since (syn/README.rst section 4.2) | `make pnr` |
| Gate-level reset check and three-client exchange (accelerator, MESI L1 behind the shn_mesi_tu netlist, GPU L1 behind the shn_gpu_tu netlist, 17 requests) on the reduced top level (250,847 cells) | passes, zero-delay in Icarus, on the RTL of revision a006b7b; 39 control outputs of the top level and both units known for the 464 cycles after reset; the macro tilers match their flop reference in all 13 shapes; 10 minutes beside a layout, a synthesis run and test builds | `make -C syn gls` |

The seed sweep runs as below, after `make -C dv build`.

```
for b in main acc big; do for t in test_random test_maint_walk_random; do for s in $(seq 1 20); do
  echo $b $t $s; done; done; done | xargs -P 3 -L 1 sh -c 'x=; [ $1 = test_random ] && x=+axi_interleave=1;
  [ $0 = big ] && { [ $1 = test_random ] && x="$x +ops=150" || x=+ops=60; };
  cd build/dv/$0 && ./Vshn_tb_top +test=$1 +seed=$2 +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$2 \
    +net_stall=30 +net_crd_stall=30 +axi_ready=50 $x | grep "^TEST"'
```

The sweep of test_random_evict runs as below.

```
for b in main acc big clients6; do for s in $(seq 1 20); do echo $b $s; done; done | xargs -P 2 -L 1 sh -c \
  'x=; [ $0 = big ] && x=+ops=80; [ $0 = clients6 ] && x=+ops=300;
  cd build/dv/$0 && ./Vshn_tb_top +test=test_random_evict +seed=$1 +shn_ram_random +verilator+rand+reset+2 \
    +verilator+seed+$1 +net_stall=30 +net_crd_stall=30 +axi_ready=50 +axi_interleave=1 $x | grep -m1 -E "^TEST|Assertion"'
```

## Release status

Release 1.0 was the RTL of revision fec127f. Cases run at its ports later
found faults that the present RTL mends (doc/design_review.rst section 6),
among them a hang when a client is reset alone and line-granular
accelerators in both shipped builds, so that release should not be used.
The present RTL passes every check of the tables above, each on the
revision given there.

## Known issues

Each line is a missing feature, a missed target, a failing test or a weakness
found by a probe, with its reason.

- `.ci/run` limited to two cores misses the aim of 30 minutes. Its last
  two-core run took 61 minutes, within the limit of 90, partly beside other
  test builds. Instrumented test builds are most of the run. The 16-slice build alone took 793 s and 1,020
  CPU-seconds on two cores, 201 s of it in Verilator before the C++ compile.
- The 16-slice build still compiles the slice code once per slice, because
  Verilator emits the scheduled logic of every slice instance as functions of
  its own (187 MB of C++ for the slice class in the instrumented build). A
  Verilator hierarchical block for shn_llc_slice saved nothing, because the
  commit monitor, RAM doors and cover points bound into the slice call the
  testbench package, and the block would hold its own copy of that package.
  Compiling its 387 files one at a time, rather than in the two groups that
  Verilator forms for two build jobs, was slower, because every file loads a
  194 MB precompiled header (233 files in 11 minutes against 573 s for the
  whole grouped compile).
  Built alone on two cores with JOBS=2 and no compiler cache, beside two
  layouts, the instrumented 16-slice build took 691 s and 1,067
  CPU-seconds. Without coverage instrumentation its C++ is 237 MB in 363
  files against 264 MB in 420, so building it plain would save about a
  tenth of its compile. The slice class holds 179 MB of the plain C++, and
  nearly all of it is copied per slice: 76 MB of active-region logic, 41 MB
  of combinational and 27 MB of sequential logic, and 32 MB of initial
  blocks. The plain build was stopped by the kernel for lack of memory in
  its C++ compile, so its time was not measured.
- `make pnr` lays out the slice unit by unit, not whole. The 100 ps slice
  clock skew budget against which every unit's input delays are counted is a
  requirement on slice assembly that no slice clock tree has yet been built
  to check, and output delays are still counted from the ideal clock edge.
  shn_llc_maint, shn_llc_shr and shn_llc_merge were laid out before the
  clock tree settings changed and not again. The data bank needed a macro
  placement of its own (syn/README.rst section 2.3): with the macro placer's
  it failed its first attempt with a 110.8 ps fast-corner spread and a
  -25.5 ps reset removal check. A detailed route of 20,000 to 40,000 cells
  takes 8 to 15 GB, so only one such route fits beside test builds on a
  machine of 23 GB.
- A read of the requirements and the specification against the tests found
  statements that no top-level test checks exactly. Counter saturation takes 2^32 events and
  no register presets a counter, so it is checked by the register unit
  testbench only, as are the counter-clear race, PSLVERR, and PSTRB on
  read-write fields. At the top level test_counter_clear shows only that a
  clearing write beside one event leaves 0 or 1, because the specification
  does not give the cycle in which an event at the ports is counted.
- test_target_latency_kinds judges an atomic after a revocation and after a
  miss against two T_PASS, because such an atomic passes again after the
  commit or install pass (term x T_PASS of bound B0, section 6.6 of the
  specification). The release of a hold is not seen at the ports, so the
  test measures a parked request from its holder's completion, the latest
  cycle at which the release may come, which makes those three cases a weaker check than T_PASS. The test
  does not fail a response that ends before the last fill beat, its credit
  check after link-up stops one cycle past each buffer depth (a slice that
  returned one credit too many would be caught only by the network's limit
  of 16), it raises the peer's level first in every link-up, and it runs on
  main only. Replays after a fill-pending, victim buffer or write-pending
  park, parked ReqO, ReqS and atomics, misses with a revoked or dirty
  victim and the RspErr of ERR_OWNED are not measured.
- test_reset_alone_fwd resets a client alone only through the quiesce
  procedure of section 11 of the specification, so it shows that no
  forward is lost when the procedure is kept. A client reset without it
  can still lose a forward it has taken, which section 11 forbids.
  While a client is quiesced or its link is down, a forward to it waits in
  the network, and a request waiting for its answer gets that time added to
  its bound (section 6.6). The watchdog allows it only because the tests
  hold a client's reset for a few cycles.
- With one register stage on a client link, a FWD sent with a credit just
  before a quiescing unit's level fell can arrive in the cycle the level
  rises again, which section 11 allows. The link checker's a_push_promised
  would flag that flit, because the unit's count of promised credits is
  cleared while the link is down. The testbench network has no register
  stage, so the case is not reached. A PutM presented in the second phase
  of a quiesce returns the MESI unit to the first phase, so quiet stays high
  only while its L1 presents no PutM (section 11).
- shn_gpu_tu at 128-byte lines fails setup at 400 MHz before placement by
  up to 4,556 ps in the project's own synthesis: one gate drives the 256
  write-mask pins of the miss line RAM's macros, unbuffered. The sign-off
  size (64-byte lines) is unaffected, and the 128-byte unit was neither
  pipelined nor laid out. One RAM per chunk would remove the fan-out.
- test_dat_room_wait shows that the two misses stay parked and that the
  other set's releases happen, but not that the misses replay at those
  releases, which is the case of design review row C35. Its ReqV waits are
  printed (at most 23 cycles) and fail only past 1,000 cycles.
  test_counters counts no RvkO or Inv of an eviction and no tag parity
  refusal, and at the top level test_counter_clear accepts a count of 0
  beside an event in every cycle, so the same-cycle rule of section 10.2 of
  the specification is checked by the register unit testbench only.
  test_client_order judges a request sent while an answer of its client was
  on the network against every answer that reached the client before the
  response, not only those that reached the home first, and its commit-order
  figure has no lower bound.
- The planted-fault result table in dv/README.rst, and the uncovered-line
  list and cover-point table in dv/coverage/README.rst, name the files and
  lines of earlier runs, not those of the split tracker and tag pipeline.
  dv/mutants/table.tsv and the output of make coverage are current.
- The formal proofs are per unit, not of the whole slice with client models.
  The tag pipeline proof is bounded at depth 20 and follows one ReqWB commit
  pass per trace. The tracker entry states after the answer wait (commit and
  install passes, response handshakes), the word effects of FwdData and
  NotOwner answers and the owner engine's victim buffer writes are checked by
  simulation assertions only, and the sharer directory proof has no
  forwards. The issue part of the completion bound of section 6.6 of the
  specification, 2 x (NUM_TRACKERS + F_MNT) cycles, rests on at most one pass
  of every other tracker ahead of a waiting pass. Rule S2a of the issue logic
  holds back a tracker that issued within the wait of a ready pass until that
  pass issues. The issue proof shows at 8 trackers that no tracker issues
  twice within one wait of the followed entry, that the wait rows form a
  strict order (so the tracker whose wait began first is never held) and
  that the followed entry loses no more cycles than the passes ahead of it
  allow. The total of lost cycles in one wait is checked against the bound
  by an assertion (a_wait_total) in every test. Misses parked for an unheld
  victim way still all replay at any hold release, and each such replay now
  costs a waiting pass one pass of its tracker at most. A pass that needs a
  DAT queue entry starts a new wait whenever none is free, and a replay that
  takes the last entry and parks again can pass it once in each such wait.
  That pass is then bounded by the wait of the replay, not by T_PASS_L.
  test_dat_room_wait holds the DAT queue one entry short of full while two
  ReqV misses of a set with every way held are woken by releases in another
  set, and a ReqV to the set passed T3 at most 15 cycles after its
  acceptance (7 with nothing ahead of it) in seeds 1 to 3. Which pass took
  the last entry is not visible at the ports, so the test cannot show that a
  replay passed the ReqV, and a longer loss is not excluded. The
  longest wait seen in the test_random_evict sweep is
  62 cycles against 96 on main, 33 against 128 on acc, 13 against 16 on big
  and 17 against 24 on clients6. It is 16 cycles against 96 in
  test_tu_fwd_inv_fairness and 9 against 128 in acc
  test_r11_dirty_victim_bandwidth with +axi_w_toggle=1. Those figures were
  taken while the issue checker still ended the wait of every replay or new
  request whenever the DAT queue was full. The checker and the issue proof
  now do so only for ReqV, ReqS, ReqO+data and ReqWT+data, as the issue
  logic does. With that count, seeds 1 to 6 of the test_random_evict sweep
  on main reach 56 cycles, test_tu_fwd_inv_fairness 16 and the main
  test_random list line with +seed=2 24, all against 96.
- Two flop stores pass 4,096 bits at the largest corner of the parameter
  range (`syn/stores.sh`, syn/README.rst section 3.1). The tracker byte
  enables are 8,192 bits at 128-byte lines with 64 trackers. They have three
  readers (issue stage, owner engine and response builder), and each needs a
  read one cycle ahead before they can move into a RAM. The MESI unit's
  request slot lines are 4,160 bits at 128-byte lines, and they stay in
  flops because the unit merges the last fill chunk with the stored line in
  the cycle it arrives, so a RAM read would add a cycle to every fill
  response. Neither store passes the limit in the shipped builds.
- While LOST_INFO is valid, a normal race of a ReqWB that crossed an
  eviction's RvkO is also logged in PROTO_INFO when its client, set and words
  match the log, because the address of the dropped line is not known.
  LOST_OWNERS can name a client that owned nothing when the parity error is
  in an owned bit of the entry.
- The equal mix of section 13 of the specification cannot be kept up
  indefinitely, because only ReqWB returns ownership. The throughput tests
  keep it over their 10,000-cycle window by giving each client enough
  resident lines, and the accelerator-only build ends the window with 1,834
  of its 2,048 words owned. The figures are at the link's limit of one REQ
  flit per cycle per slice, so they do not show the slice's own margin.
- A request to a line that a miss is evicting now waits for that miss to
  complete, where it used to wait only until the victim data reached the
  victim buffer. The target tests show no loss, but this latency was not
  measured on its own. A line operation parked on the write-pending table
  wakes on the release of any entry, so it can replay more than once under
  heavy write traffic.
- The message model cannot reach the hold-lookup rule, because every request
  passes T3 in the step that sends it, so only the pipeline model checks it.
  Removing the whole-line rule entirely still passes both models, because the
  deadlock it prevents needs many lines. Neither model has the write-pending
  table, so the park of a line operation on it is checked by simulation only
  (test_maint_wp_park).
- The line buffer's late-write bypass is reached only by its own unit
  testbench (dv/unit/lbuf). The slice's timing keeps top-level reads away
  from a landing write.
- test_maint_vb_park and the slice testbench read tracker state through
  hierarchical references into the slice, and the simulation checkers of the
  owner engine and tracker entry read internal signals, so they must follow
  renames there.
- The gate-level exchange is simulated without delays, because Icarus skips
  the timing checks of the cell models.
- Owned words whose owner-ID vote names no client are made in tests by
  inverting bits of four of a word's five ID copies through the RAM backdoor,
  because the array never stores such an ID otherwise. The reference model
  follows them through requests, evictions and maintenance operations, also
  in a line that a MESI client owns whole. There the RvkO for the client's
  other words names part of the line, so shn_mesi_tu answers it NotOwner
  without a snoop (section 2.2 of the specification). Every word of the line
  is then lost, and the L1 keeps a copy of the line that the home no longer
  records, which only mtu_proto_err and PROTO_INFO report.
- Tests that need more distinct accelerators than the build has fail with a
  message that names the shortfall, unless a GPU client can take a reading
  role or a MESI client can send a ReqS. test_r7_owner_id_double_error and
  test_race_reqs_two_owners run on clients6 this way.
  test_wb_dirty_only_written, test_race_evict_reqo,
  test_ecc_victim_double_error and test_tu_mesi_orders need three
  accelerators and are not run on clients6. The accelerator index still
  wraps, so a test that checks no count can still run with a repeated
  client.
- The accelerator L1 model keeps rule 14 of section 7 of the specification for
  the granules that a RspO+data returns poisoned. Data that a RspV or
  RspWT+data returns poisoned is used once and leaves no mark, and a mark is
  dropped with the last word of its granule that the model holds.
  test_random_errors runs the random traffic of test_random in rounds and
  flips one or two bits of an unowned, resident granule through the RAM door
  in each round, into a line held out of the traffic until it has been quiet
  for 400 cycles. It checks that every ECC count and capture of a round names
  an injected granule and that one read of each live error counts exactly
  once. Seeds 1 to 10 pass on main, each run as run.sh runs a list line with
  only +seed set, and seeds 1 and 3 are list lines. Before that run the
  reference model was corrected in two ways. It now expects the response
  poison of a granule as one bit for both carried words, and it takes that bit
  when the request reads the word, not when the response leaves. On acc seeds
  1 and 3 were run once the same way and pass, and no acc line of the test is
  in the list. The model does not see the eviction of a clean line, so a
  granule injected into a clean line that is then evicted and refilled
  would come back good against a model that still holds it lost. No seed
  of that run reached the case. The answers of the other kind that section 8.3 counts are made
  only on a test's request (test_fwd_answer_kinds, and test_inv_answer_data on
  builds with the sharer directory).
- test_r11_dirty_victim_bandwidth on big (8 trackers) reaches 6.05 bytes per
  cycle with +axi_ready=50 or +axi_w_toggle=1, below the 8.0 floor the test
  sets for it, with the same figure under both, so the 8 trackers and not the
  W path limit it. The run is not in the test list.
- test_random and test_maint_walk_random still evict no line with owned
  words or sharers. test_random_evict does, on every run of its sweeps. The
  reference model checks the class of every victim that sends an RvkO or
  Inv against the order of section 6.3, but not the tree-PLRU way within a
  class, because the commit report carries no way and the specification
  does not state which passes update the PLRU bits. A V victim sends no
  message and is not checked. The check of an owned victim decides only
  where few enough ways of the set can be held or owned, which on the
  4-way acc build is 0 to 2 misses per run.
- The tag pipeline still takes the transaction IDs of all trackers as one
  flat bus (384 bits at 48 trackers) to select one by its T3 index, where the
  owner engine and response builder now use read ports of the tracker.
  shn_llc_trk.v is about 1,120 lines, most of them ports and sub-unit wiring,
  so it is still past the split limit of about 600 lines. Bringing it under
  needs part of its slice interface moved to a unit of its own in the slice.
- The victim buffer waiters of the tracker take the freed-buffer event
  straight from the AXI W-channel ready through the miss unit, a short path
  that starts at a slice input.
