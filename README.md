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

@@RESULTS@@
