# raspberry-sf

raspberry-sf is the fabric die of a modular router: a 64-port, 7.4 Tb/s
memory-space-memory cell switching fabric in SystemVerilog. Eight input modules
buffer cells in virtual queues per output module and class, eight output
modules buffer them per output port, every input module has a direct link to
every output module, and up to seven bufferless central modules carry bulk
unloads of one input/output module pair per slot. Arbitration for the central
modules is distributed request-grant-accept-confirm.

```
 64 x AXI4-Stream 256b                                         64 x AXI4-Stream 256b
        |                                                              ^
  +-----v------+   direct links (k x k)                         +------+------+
  | IM 0       |-------------------------------------------->| OM 0        |
  |  ingress x8|        +---------+                           |  buffer     |
  |  buffer    |------->| CM 0..6 |-------------------------->|  egress x8  |
  |  arbiter   |        +---------+  crossbar per slot        |  arbiter    |
  |  transfer  |                                              |             |
  +------------+   ...  IM 1..7                      OM 1..7  +-------------+
        ^                                                              ^
        +------------- control network (request, grant, accept, confirm, xoff)
                                    APB4 -> registers, fault manager, error injection
```

A cell is 128 bytes (16-byte header, 112 bytes of payload) moved as four
256-bit beats, so a slot is four cycles and each port carries 115.2 Gb/s at
450 MHz.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module per file, and the file lists `rsf_fabric.f`, `rsf_fabric_layout.f`, `rsf_fabric_pkt.f` and `rsf_fabric_pkt_layout.f` |
| dv/ | unit testbenches (`dv/unit`), cell top-level testbench (`dv/top`), packet top-level testbench (`dv/pkt`), C reference models (`dv/model`), test inputs (`dv/tests/cases`), mutant table, coverage exclusions |
| doc/ | specification, interface, unit sections, design review, protocol models, verification plan, synthesis |
| formal/ | SymbiYosys proofs and their property checkers |
| include/ | C register header |
| model/ | Murphi models of the arbitration protocol |
| syn/ | synthesis and layout configuration |

## Make targets

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped build (both tops, full and layout sizes) |
| `make test` | every unit test, the cell top-level suite on the layout build (`make top-layout`) and the packet top-level suite on the layout build (`make top-pkt-layout`); `make test FULL=1` adds the fabric targets on the full build (`make targets`) |
| `make targets` | the target lines of `dv/top/runs` at full length on the full build |
| `make top` | the cell top-level suite on the full build at full length, including the runs marked `LONG` |
| `make top-pkt` | the packet top-level suite on the full build |
| `make elab` | Yosys reads both tops flattened at the layout sizes and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs every row of `dv/mutants.tsv` against its test |
| `make coverage` | builds the test suite again with line and branch coverage and fails below 90% on rtl/ (not in CI) |
| `make formal` | the SymbiYosys proofs (not in CI) |
| `make synth` | synthesis and timing of each module on ASAP7 at full size, one module at a time |
| `make model` | the Murphi protocol models (needs the rumur package, outside CI) |
| `make ci` | lint, test, then elab and mutants side by side; this is the test command that `.ci/run` calls |

Tools: Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices and
bitwuzla, gcc, ccache and zlib (Debian packages ccache and zlib1g-dev).

A line of a `runs` file may start with `KNOWN` (a listed known issue, recorded
and not fatal), `FULL` (full build only) or `LONG` (only in `make top`).

## Features

- Cell variant top `rsf_fabric`: 64 AXI4-Stream 256-bit cell ports each way,
  APB4 registers and one interrupt. The layout build (4 modules of 4 ports,
  3 central modules, 256-cell buffers) is `rsf_fabric_layout`.
- Packet variant top `rsf_fabric_pkt`: 64 AXI4-Stream 128-bit packet ports
  each way for packets of 64 to 9,216 bytes, segmentation into cells at
  ingress, complete-packet queueing in the input buffer (a packet is linked
  into its queue whole once its last cell is stored), reassembly at egress
  with 128 contexts a port, a partial-packet bound and a timeout. The output
  buffer of this build reads rows by address. Its layout build is
  `rsf_fabric_pkt_layout`.
- Ingress header check, class map, multicast group lookup, admission with a
  per-port reservation and a shared dynamic threshold, backpressure only
  between cells.
- Input buffer of 2,048 cells in bank groups with SECDED rows and parity on
  pointers, page queues per output module and class, a read plan that binds
  runs to links in queue order.
- Multicast: the port map is looked up once at ingress, markers in the unicast
  queues keep one ordering domain with unicast, each copy is read when its
  marker reaches the front of its OM's queue, so a copy owed to an OM in xoff
  holds back no other OM, copies go over the direct links, and the output
  buffer stores a copy once with a reference count and checks multicast stamps
  at its input.
- Input and output arbiters with threshold and eager modes, one or two
  iterations on two control lanes, grant withholding under xoff. Cells queued
  toward an output module out of service are discarded at the direct-link
  rate and counted.
- Transfer stage with sequence stamps, CRC-32, central-module setup messages
  and trailing-loss sync markers for flows whose last cells may have been in a
  CM that left service. Bufferless central modules with CRC, tag, setup and
  link checks.
- Output buffer with 15 writes and 8 reads a slot, page queues per port and
  class, and xoff with the headroom derived in the specification.
- Egress end-to-end CRC, sequence check with loss and reorder counts, sync
  markers counted as gaps, stall detection.
- Fault manager with service masks applied at slot boundaries, per-link error
  thresholds, event counts, interrupt causes per event kind, first-error
  capture, an error log, and restart of a CM, IM or OM through its own reset
  (an IM restart advances that IM's four-bit epoch). Control messages that
  fail parity are reported as message events.
- Error injection from the registers on every direct, central and setup link,
  every control-message kind on both lanes, xoff messages and the IM and OM
  buffer RAMs (single-bit and double-bit row flips, pointer parity), one-shot,
  counted or repeating.
- Multicast group table read by software from a copy of its own, so a read
  never waits on lookups; an access during the clear after reset is held
  until the clear ends.

## Measured results

| what | figure | make target |
|---|---|---|
| unit and top-level runs on the layout build | 294 runs pass (167 unit, 104 cell top, 23 packet top), 1 listed known failure (`review_interleave`) | `make test` |
| `.ci/run` in a clean clone on two cores (`taskset -c 0,1`) | 64 minutes: lint 8, unit benches 19, cell layout build and suite 12, packet layout build and suite 8, elab and mutants side by side 17 (all 32 mutant rows pass, two of them waived and one proved equivalent) | `make ci` |
| formal proofs | 12 of 12 tasks pass: arbiters and control network by induction, both free lists and the output buffer's reference counts by induction, output-buffer conservation bounded at 12 cycles, input-buffer conservation bounded at 6, covers (ten tasks in one `make formal` run of this revision, the two output-buffer tasks run again with `sby` after their cut points took the new port types) | `make formal` |
| line / branch coverage of rtl/, partial data | 95.6% / 94.1% (from an earlier revision, runs incomplete, not run on this revision) | `make coverage` |
| Murphi exchange model | 55,240 states, 56 s on a loaded machine (earlier revision, protocol unchanged) | `make model` |
| Murphi counter-pipeline model | 410,561 states, 133 s on a loaded machine (earlier revision, protocol unchanged) | `make model` |

The fabric targets are measured on the full build (8 modules of 8 ports, 7
central modules, 2,048-cell buffers) by `make targets`, which `make test
FULL=1` runs after the rest of the suite. These figures come from one run of
`make targets` on this revision's RTL before the last change of the packet
build's multicast count, which leaves the logic of the cell build as it was. The full build simulates about 230 cycles a
second (a 22,000-slot run simulates about 92,000 cycles in 400 CPU-seconds), so a 22,000-slot target
run takes about 400 CPU-seconds, and its build takes 39 CPU-minutes
(2,351 s of user time, 3.4 GB peak).

| full-build check, `make targets` | threshold, one iteration | eager, two iterations | target |
|---|---|---|---|
| zero-load latency, ingress last beat to egress first beat (`zero_load`) | max 13.00, mean 13.00 slots | max 13.00, mean 13.00 slots | at most 16 slots |
| delivered / offered, Bernoulli 0.9, uniform, 20,000 slots after 2,000 (`throughput_uniform`) | 0.99995, no drop | 0.99996, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, trans-diagonal | 1.00000, no drop | 1.00001, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, bi-diagonal | 0.99996, no drop | 0.99997, no drop | within 0.5%, no drop |
| mean delay over the shadow switch, uniform 0.8, less 12.98 slots of pipeline (`delay_shadow`) | 1.66 slots | 0.61 slots | within 3 slots |
| CM failed by injection under uniform 0.9 (`fault_failover`), delivered / offered from 64 slots after removal | 1.00014, out of service 5 slots after its first error, 2 cells lost, both inside the CM and counted | | within 2% |
| CM masked under uniform 0.9 (`cm_out`), delivered / offered from 64 slots on | 1.00071 | | within 2% |

The top-level suites in `make test` run on the layout build (4 modules of 4
ports, 3 central modules, 256-cell buffers) with runs shortened to 2,000
slots after 200 of warm-up (`+quick`). These figures come from that run and
are not the fabric targets.

| layout-build check, `make top-layout` | threshold, one iteration | eager, two iterations | target on the full build |
|---|---|---|---|
| zero-load latency, ingress last beat to egress first beat (`zero_load`) | max 13.00, mean 13.00 slots | max 13.00, mean 13.00 slots | at most 16 slots |
| delivered / offered, Bernoulli 0.9, uniform (`throughput_uniform`) | 0.99951, no drop | 0.99951, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, trans-diagonal | 0.99993, no drop | 0.99997, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, bi-diagonal | 0.99979, no drop | 0.99993, no drop | within 0.5%, no drop |
| mean delay over the shadow switch, uniform 0.8, less 12.98 slots of pipeline (`delay_shadow`) | 0.51 slots | -0.10 slots | within 3 slots |
| CM failed by injection under uniform 0.9 (`fault_failover`), delivered / offered from 64 slots after removal | 1.00174, out of service 5 slots after its first error, 8 cells lost, all inside the CM and counted | | within 2% |
| CM masked under uniform 0.9 (`cm_out`), delivered / offered from 64 slots on | 1.00314 | | within 2% |

Synthesis on ASAP7 at 2.2 ns, slow corner for setup and fast corner for hold,
before placement (`make synth`, module by module at full size). The figures
of every module, the command of each and the RTL revision it describes are in
doc/synthesis.rst. These are the modules that miss or were not run:

| module | cells | setup slack | hold slack | note |
|---|---|---|---|---|
| rsf_input_buffer (148 macros) | 773,841 | -2,347.4 ps | -1.9 ps | before the write-path change that moved the placement a cycle, not timed since |
| rsf_input_buffer_plan (part of the input buffer) | 54,468 | -460.2 ps | | after the bulk acceptance moved to stage 2, before the last plan change |
| rsf_output_buffer (224 macros) | 1,940,226 | -1,126.1 ps | +31.8 ps | before the row arrays and the tag-first CRC |
| rsf_transfer | | | | not timed: the whole run did not fit the machine's memory |
| rsf_output_buffer with PACKET on | | | | not run (about two hours) |

Every other module meets 2.2 ns with positive hold slack; the tightest are
rsf_output_buffer_occupancy (+229.5 ps), rsf_input_arbiter (+299.2 ps) and
rsf_pkt_reassembly (+294.2 ps).

## Releases

None yet. The cell-variant scope of the first release (direct links, central
modules, threshold mode, unicast, CRC and sequence checks) passes `make lint`,
`make test`, `make elab` and `make targets` on this revision, but the suite on
the full build found an input-buffer queue overflow with multicast traffic
(see the known issues), and a release carries no known data corruption.

## Known issues

- The fabric targets on the full build run in `make test FULL=1` and
  `make targets`, not in the plain `make test` that CI runs. The full build
  takes 39 CPU-minutes to compile and each 22,000-slot target run about
  400 CPU-seconds, so the twelve target runs and the build come to
  about 100 CPU-minutes, which does not fit next to lint, the unit
  benches, both layout suites, elab and mutants in the 60 minutes CI has on
  two cores. Verilator 5.052 generates the code of every IM and OM instance
  separately (3.4 million lines a cycle in the full build), and it stops with
  an internal error when a hierarchical block has a struct type parameter, so
  the modules cannot be compiled once each.
- On the full build (`scripts/run_sims` over the other lines of
  `dv/top/runs` with `+quick`, binary of `make top` from this revision's RTL
  before the packet-only multicast count change), 83 of 91 lines pass and 8
  fail. They pass on the layout build. `mcast_direct_mask`, `mcast_admission`,
  `mcast_rewrite` and `mcast_all_groups` stop on the input-buffer queue
  assertion `a_tail_bound` (more cells enqueued into a queue tail in one
  cycle than it holds), a multicast design fault at eight ports a module.
  `mcast_xoff` and `mcast_xoff_queue` see OM 7's xoff low with 88 cells in its
  stalled ports and its held copies never leave. `class_priority` misses the
  class 0 throughput at the overloaded OM, and `fault_classes` reports link
  CRC and idle-beat errors outside the injected ones. None of the eight is
  triaged yet. `mcast_stamp_wrap` had not finished on the full build, and
  `make top-pkt` (the packet suite at full size) has never run.
- Packet variant: a multicast packet counts against the multicast admission
  limit only from its close, so the input buffer's page RAM has 664 more
  pages in the full packet build for the markers counted beyond the limit.
  Their area has not been synthesized.
- Packet variant: `review_interleave` delivers every packet, but OM 0 holds
  100 cells of open packets against the bound of 2kM = 80 cells that the
  specification derives for the layout build. It is a listed known failure.
- Packet variant: an IM restart loses the cells of open packets without a
  count of their own, the hold store of open packets is in flops (128
  entries a port), and the input-buffer conservation property of
  `make formal` counts rows from their link, so it does not hold in the
  packet build and is not run there.
- The packet top repeats the core wiring of `rsf_fabric` (IMs, OMs, CMs,
  arbiters, control network, fault manager and registers) instead of sharing
  one core module with it, so a change of the core must be made in both tops.
- A trailing loss is counted through a sync marker only for flows that are
  pending when a CM leaves service or that have a CM cell in that slot or the
  four after it. The loss of the last cells of a flow through a CM that stays
  in service is counted when a later cell of the flow arrives.
- Timing: the input buffer, its plan stage and the output buffer miss
  2.2 ns (table above), and the transfer stage and the packet build's output
  buffer are not timed. There is no fabric total and no timing across module
  boundaries. The output buffer, egress port and central module now take the
  tag bytes of the CRC first, which makes that XOR path deeper, and they have
  not been timed again.
- `make formal` is not in CI, and its output-buffer conservation proof is
  bounded at 12 cycles (before the first read) and the input-buffer one at 6,
  so reads and frees are proved only by the reference-count and free-list
  inductions.
- Coverage is not in CI. Built with Verilator's coverage counters, the
  arbiter bench fails an `rsf_rr_pick` assertion that passes without them.
- `make elab` reads both tops at the layout sizes only. Flattening the full
  build in Yosys ran out of the machine's memory.
- The y moves from 7 to 5 and the module restarts are shown at the layout
  size (3 CMs) only, and the fault tests inject control messages on lane 0
  only.
- `mcast_stamp_wrap` needs 2^16 copies of one flow at one a slot, so it
  takes about 350 CPU-seconds on the layout build, the longest line of
  `make test`.
- Mutants 8 and 19 are waived with the reasons in `dv/mutants_waived.txt`.
  Mutant 12 is proved equivalent on every run by `scripts/mutant_equiv`.
  Rows whose lines are gone (and once a row that did not build) left the
  table, and later draws added rows from 34 on. Rows 36 and 37 joined for
  the packet units.
- In the layout build the output buffer's group reserve (36 of 64 rows) makes
  xoff start near 112 cells.
- `.ci/run` took 64 minutes on two cores (`taskset -c 0,1`, clean clone,
  empty HOME), over the 60-minute guidance. That run was made on the
  revision before the packet multicast fix, where `make test` failed on the
  two packet multicast lines and stopped `make ci`, so elab and mutants were
  timed in the same clone right after it. Lint has since been split into one
  target per build run side by side, which is not timed on two cores yet.
