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
| Accepted requests per cycle per slice, uniform random hit mix | >= 0.85 | 0.997 | `make test` (test_target_throughput) |
| Read hit to an unowned word, acceptance to first data flit, unloaded | <= 16 cycles | 12 cycles | `make test` (test_target_latency) |
| Revocations for disjoint-word ReqO by two accelerators | 0 | 0 | `make test` (test_target_norvk) |
| Atomics to a hot non-owned word | >= 1 per 4 cycles | 1 per 2.00 cycles (several clients), 1 per 3.74 cycles (one GPU unit) | `make test` (test_target_amo) |
| Fill bandwidth at 120-cycle latency, 47 misses in flight | >= 23.5 bytes/cycle | 23.58 bytes/cycle | `make test` (test_target_membw) |

Other results:

| Check | Result | Make target |
|---|---|---|
| Lint, both builds and both translation units | Verilator -Wall and slang clean, Verible format clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Formal proofs (FIFO, arbiter, network port, victim buffers, tracker age order) | 7 proofs pass, 6 unbounded, 1 bounded at depth 12 | `make formal` |
| Unit and top-level tests, all builds, two jobs | pass apart from the known failures; 3,214 CPU-seconds (67 minutes wall on a machine with a load average of 12 to 45 on 8 cores) | `make test` |
| Message model, 3 clients, one two-word line | 649,926 and 1,316,646 states (two client mixes), no violation | `make model` |
| Tag pipeline model, 1 set, 2 ways, 3 lines, 2 trackers | 297,866 states after symmetry reduction, no violation | `make model` |
| Synthesis per unit at full size, ASAP7 slow corner, 400 MHz | register block, ingress, netport, sharer directory, line buffers, owner engine and response builder meet timing (worst +720 ps); tag pipeline fails by 540 ps | `make synth` |
| Planted faults, 30 one-line deliberate test bugs across every unit | 24 killed by their tests, 2 waived as unobservable, 4 survive (listed below) | `make mutants` |
| Layout of the ingress unit, slow and fast corners | routed, no DRC violation, setup +1,089 ps, hold +13 ps | `make pnr` |

## Known issues

Each line is a missing feature, a missed target, a failing test or a weakness
found by a probe, with its reason.

- The MESI translation unit does not answer a forward or RvkO that crosses its
  own outstanding ReqWB, so the slice deadlocks on that line. The top-level
  tests test_random (main build), test_r6_wb_credit_starvation and
  test_s5_one_sided_link_reset fail on it and are listed in
  `dv/tests/known_failures.txt`.
- test_reset_mid_traffic (main build) deadlocks since the slice number became
  a port: requests wait on owners until a tracker times out. Its cause is not
  yet found, and it is listed in `dv/tests/known_failures.txt`.
- Maintenance operations (clean and invalidate by address, by set and way, and
  all) are not built. Their registers read back and a command has no effect.
- `make synth` does not complete. The full slice did not finish technology
  mapping in 90 minutes, so the slice, the tracker, the data unit and every
  path between units are untimed, and the eight-slice total is not formed.
  Per unit, the tag pipeline fails 400 MHz by 540 ps on a 64-pin fan-out of
  the sharer read address register.
- `make pnr` has routed only the ingress unit. The network port did not finish
  detailed routing, and the line buffers and sharer directory stop at clock
  tree synthesis on hold repair of macro inputs driven straight from unit
  inputs. The other units have not been laid out, and no netlist-level top
  test has run (the gate-level reset check ran on a reduced configuration).
- Two flop arrays exceed 4,096 bits outside the RAM wrappers: the result
  buffer of the data unit (8,192 bits) and the DAT queue of the response
  builder (4,464 bits). Synthesis admits them by raising its memory limit.
- Loop variables shared between always blocks in the tracker, the data unit
  and the response builder appear as multiply driven nets in the synthesis
  flow, although `make elab` passes.
- `make test` needs about 54 CPU-minutes, which is about 27 minutes on two
  cores, against an aim of ten minutes. The five top-level Verilator builds
  take 69% of it and the 16-slice build alone 20 CPU-minutes, because its
  slice model is 145 MB of C++ against 22 MB in the 2-slice build. The unit
  testbenches take 30% and the top-level runs 1.4%.
- Coverage is not yet part of CI. Its steps, run one by one on a testbench a
  little older than the one committed, gave 98.8% of RTL lines and 98.6% of
  branches, but 4 of the 49 cover points were not hit (ERR_OWNED for
  ReqWT+data and for ReqO+data, ReqWB on a line being filled, Inv of a
  victim's sharers). `make coverage` has not been run end to end.
- The victim-buffer proof is bounded at depth 12, and tracker hold exclusivity
  is checked only by simulation assertions, not proved. Under a load average
  near 40 three network-port proofs ran past their first 240-second limit;
  the limit is now 900 seconds, and a proof that reaches it still fails.
- A ReqWB sets the dirty bit at T3 even when none of its words turns out to
  be owned by the sender, which can cause an unneeded write-back.
- shn_gpu_tu.v (about 710 lines of logic) and shn_mesi_tu.v (about 650) are
  over the 600-line split guide. Their link and credit block is the same in
  both and is the piece to move out.
- Four planted faults survive their tests and are listed in
  `dv/mutants/known_survivors.tsv`: the line-wide hold dependency (no test
  yet separates it from the word dependency), an S and V swap in the line
  state (equivalent by reading, no eqy proof run), the forward and Inv
  alternation on the FWD output (fairness is not measured) and a writeback
  buffer of the MESI translation unit reserved by reset (capacity after reset
  is not measured).
- `make -C dv lint` reports 23 unused-signal and unused-parameter warnings in
  the bound checkers.
- Poison and RspErr on writebacks through the MESI translation unit, and
  malformed home messages, are only lightly tested.
