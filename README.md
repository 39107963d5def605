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
| `make test` | every unit test, the cell top-level suite on the layout build (`make top-layout`) and the packet top-level suite on the layout build (`make top-pkt-layout`); `make test FULL=1` adds the fabric targets (`make targets`) and the packet suite (`make top-pkt`) on the full build |
| `make targets` | the target lines of `dv/top/runs` at full length on the full build |
| `make top` | the cell top-level suite on the full build at full length, including the runs marked `LONG` |
| `make top-pkt` | the packet top-level suite on the full build |
| `make elab` | Yosys reads both tops flattened at the layout sizes and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs every row of `dv/mutants.tsv` against its test |
| `make coverage` | builds the test suite again with line, branch and covergroup coverage, fails below 90% line or branch on rtl/ and lists every covergroup bin no run reaches (not in CI) |
| `make formal` | the SymbiYosys proofs and bounded checks at four modules; a bounded task is reported as bounded, never as a proof |
| `make synth` | synthesis and timing of each module on ASAP7 at full size, one module at a time |
| `make pnr` | place and route of units of the layout build on ASAP7, one at a time (`PNR_UNITS` chooses them), with both corners, DRC and antenna counts checked against the release rule, then `make gate` |
| `make gate` | the synthesized netlist of the laid-out control network simulated from X in Icarus with the ASAP7 cell models |
| `make model` | the Murphi protocol models (needs the rumur package, outside CI) |
| `make ci` | lint, test, elab and mutants side by side, then formal; this is the test command that `.ci/run` calls |

Tools: Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices and
bitwuzla, gcc, ccache and zlib (Debian packages ccache and zlib1g-dev).

A line of a `runs` file may start with `KNOWN` (a listed known issue, recorded
and not fatal), `FULL` (full build only) or `LONG` (only in `make top`).

## Features

- One fabric core (`rsf_fabric_core`) holds the modules, central stage,
  links, control network, fault manager and registers of both variants, with
  the packet choice as a parameter. The two tops are the port logic around
  it. The restart reset of every IM, OM and CM is made by a reset gate
  (`rsf_reset_gate`) that asserts at once and releases on the clock.
- Cell variant top `rsf_fabric`: 64 AXI4-Stream 256-bit cell ports each way,
  APB4 registers and one interrupt. The layout build (4 modules of 4 ports,
  3 central modules, 256-cell buffers) is `rsf_fabric_layout`.
- Packet variant top `rsf_fabric_pkt`: 64 AXI4-Stream 128-bit packet ports
  each way for packets of 64 to 9,216 bytes, segmentation into cells at
  ingress, complete-packet queueing in the input buffer (a packet is linked
  into its queue whole once its last cell is stored), reassembly at egress
  with 128 contexts a port, a partial-packet bound and a timeout. A
  timed-out packet is counted once, sync markers move only the loss count of
  their context, and a packet cut by a restart of its IM is dropped at the
  segmenter and counted there (`RESTART_DISCARDS`). The output buffer of this
  build reads rows by address. Its layout build is `rsf_fabric_pkt_layout`.
- Ingress header check, class map, multicast group lookup, admission with a
  per-port reservation and a shared dynamic threshold, backpressure only
  between cells.
- Input buffer of 2,048 cells in bank groups with SECDED rows and parity on
  pointers, page queues per output module and class, a read plan that binds
  runs to links in queue order. A cell is held at its ingress port while the
  queue tails it would enter are full, which wide multicast reaches because
  the page RAM links 32 entries a slot.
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
  CM that left service or that went a whole age period of 1,024 slots
  without a CM cell, in both builds. Bufferless central modules with CRC, tag,
  setup and link checks.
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
| unit and top-level runs on the layout build | 323 runs pass (176 unit, 118 cell top, 29 packet top), no known failure; the two `cover_` lines are left to the full build | `make test` |
| `.ci/run` in a clean clone on two cores (`taskset -c 0,1`, empty HOME), with coverage and full-build runs on the other six cores | 3,475 s (58 minutes) on the code of this revision: lint, 323 test runs, elab of both tops, 32 mutant rows and 15 formal tasks, all passing | `make ci` |
| formal proofs and checks at four modules | 15 of 15 tasks pass on this revision: the control network, both free lists, both arbiters, the output buffer's reference counts and its port queues by k-induction, buffer conservation as a bounded check (16 cycles for the output buffer, 14 for its packet build, 6 for the input buffer in the cell and packet builds, not a proof), and four covers. The slowest task took 209 s, and all of them 11 minutes with two at a time | `make formal` |
| line / branch coverage of rtl/ | 98.8% / 98.4% (2,309 of 2,338 lines, 1,427 of 1,450 branches) over the 323 runs of `make test` and the two `cover_` lines of the full build, built with coverage, all passing, with the exclusions and reasons of `dv/coverage_exclusions.txt`. The top-level covergroups hit 231 of their 235 bins; the 4 holes are lane 1 with one iteration, which the specification rules out | `make coverage` |
| Murphi exchange model | 55,240 states, 56 s on a loaded machine (earlier revision, protocol unchanged) | `make model` |
| Murphi counter-pipeline model | 410,561 states, 133 s on a loaded machine (earlier revision, protocol unchanged) | `make model` |

The fabric targets are measured on the full build (8 modules of 8 ports, 7
central modules, 2,048-cell buffers) by `make targets`, which `make test
FULL=1` runs after the rest of the suite. These figures come from one run of
`make targets` on this revision's cell build, taken before the input
buffer's fullest-group minimum became a tree of compares (the same value,
fewer logic levels), which is the only later RTL change. The full build simulates about 240 cycles per CPU-second,
and its build takes about 40 CPU-minutes.

| full-build check, `make targets` | threshold, one iteration | eager, two iterations | target |
|---|---|---|---|
| zero-load latency, ingress last beat to egress first beat (`zero_load`) | max 13.75, mean 13.01 slots | max 13.75, mean 13.01 slots | at most 16 slots |
| delivered / offered, Bernoulli 0.9, uniform, 20,000 slots after 2,000 (`throughput_uniform`) | 0.99995, no drop | 0.99995, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, trans-diagonal | 1.00000, no drop | 1.00001, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, bi-diagonal | 0.99997, no drop | 0.99997, no drop | within 0.5%, no drop |
| mean delay over the shadow switch, uniform 0.8, less 13.05 slots of pipeline (`delay_shadow`) | 2.10 slots | 1.05 slots | within 3 slots |
| CM failed by injection under uniform 0.9 (`fault_failover`), delivered / offered from 64 slots after removal | 1.00019, out of service 5 slots after its first error, 1 cell lost, inside the CM and counted | | within 2% |
| CM masked under uniform 0.9 (`cm_out`), delivered / offered from 64 slots on | 1.00074 | | within 2% |

The packet suite on the full build (`make top-pkt`) ran on this revision's
packet build: all 29 lines pass, among them `cm_restart`, `cm_fail`,
`age_marker`, `im_restart` and `timeout_late`.

The top-level suites in `make test` run on the layout build (4 modules of 4
ports, 3 central modules, 256-cell buffers) with runs shortened to 2,000
slots after 200 of warm-up (`+quick`). These figures come from the
`.ci/run` above and are not the fabric targets.

| layout-build check, `make top-layout` | threshold, one iteration | eager, two iterations | target on the full build |
|---|---|---|---|
| zero-load latency, ingress last beat to egress first beat (`zero_load`) | max 13.75, mean 13.01 slots | max 13.75, mean 13.01 slots | at most 16 slots |
| delivered / offered, Bernoulli 0.9, uniform (`throughput_uniform`) | 0.99951, no drop | 0.99948, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, trans-diagonal | 0.99990, no drop | 0.99993, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, bi-diagonal | 0.99969, no drop | 0.99993, no drop | within 0.5%, no drop |
| mean delay over the shadow switch, uniform 0.8, less 13.05 slots of pipeline (`delay_shadow`) | 1.40 slots | 0.80 slots | within 3 slots |
| CM failed by injection under uniform 0.9 (`fault_failover`), delivered / offered from 64 slots after removal | 1.00174, out of service 5 slots after its first error, 9 cells lost, all inside the CM and counted | | within 2% |
| CM masked under uniform 0.9 (`cm_out`), delivered / offered from 64 slots on | 1.00314 | | within 2% |

Synthesis on ASAP7 at 2.2 ns, slow corner for setup and fast corner for hold,
before placement (`make synth`, module by module at full size). The figures
of every module, the command of each and the RTL revision it describes are in
doc/synthesis.rst. These are the large modules and the ones that miss:

| module | cells | setup slack | hold slack | note |
|---|---|---|---|---|
| rsf_input_buffer (148 macros) | 714,360 | +92.4 ps | -1.5 ps | write intake registered, fullest group found by a tree of compares (-321.6 ps before) |
| rsf_input_buffer_plan, run alone | 60,381 | +282.1 ps | +36.5 ps | stage registers in one struct (+183.2 ps before) |
| rsf_input_buffer_write, run alone | 115,355 | -119.3 ps | +37.5 ps | from `decide_i`, a register inside the whole buffer, with the input budget of a port (-288.6 ps from `cell_meta_i` before) |
| rsf_output_buffer (224 macros) | 1,824,967 | +251.9 ps | +34.8 ps | link tags and port counts registered when the slot parity flips, the reserve compared on the registered free-row sum (-494.4 ps before) |
| rsf_output_buffer with PACKET on (256 macros) | 2,060,510 | +188.2 ps | +1.1 ps | the same changes (-518.9 ps before) |
| rsf_output_buffer_tx, run alone | 57,151 | +705.1 ps | +39.4 ps | beats picked a cycle ahead, single-error flags registered |
| rsf_transfer | 635,210 | +201.3 ps | +36.5 ps | timed before its split into stage modules |
| rsf_central_module | 74,298 | +250.9 ps | | |
| rsf_egress_port | 30,586 | +935.0 ps | +35.2 ps | timed before its counters moved to the shared counter |

Every module meets 2.2 ns at full size in these runs. Every other module
has positive hold slack, and the -1.5 ps on the input buffer's bank macro
data pin is left to hold buffering in layout. Registering the input buffer's
intake costs latency: the zero-load maximum rose from 13.00 to 13.75 slots
and the mean delay over the shadow switch from 1.66 to 2.10 slots in
threshold mode on the full build (`make targets`), against limits of 16 and
3 slots.

The full-size fabric comes to 29,063,289 cells and 5,943,549.8 square
microns, the sum over the instances of each module's full-size run (`make
synth`, one module at a time), with the output and input buffers above.
doc/synthesis.rst gives each figure with its count and the revision it
describes. Glue in the input, output and top modules is not counted.

The layout build is laid out unit by unit at its own size (`make pnr`) from
the same syn/config.mk and syn/constraint.sdc. It does not fit one run here:
its whole top ran out of 12 GB in synthesis, and its units synthesized one
at a time add up to 6,187,620 cells over their instances (each input buffer
463,962, each output buffer 687,879). The release rule for a unit is every
net routed, no DRC or antenna violation and no negative setup or hold slack
at both corners at 2.2 ns.

| unit at layout size, `make pnr` | cells | setup WC / BC | hold WC / BC | DRC, antenna | release rule |
|---|---|---|---|---|---|
| rsf_control_network | 5,329 | +1,162.6 / +1,497.0 ps | +8.3 / +21.8 ps | 0, 0 | met |
| rsf_fault_manager | 13,298 | +898.4 / +1,413.8 ps | +27.5 / +20.6 ps | 0, 0 | met |
| rsf_output_arbiter | 1,565 | +668.2 / +1,024.6 ps | +8.5 / +28.5 ps | 0, 0 | met |
| rsf_ingress_port | 15,190 | +581.7 / +986.0 ps | +27.9 / +23.6 ps | 0, 0 | met, on its RTL before the counters moved to `rsf_counter` |
| rsf_input_arbiter | 7,971 | +236.5 / +821.7 ps | +11.8 / +17.6 ps | 0, 0 | met |

Every net of these five is routed and their total negative slack is 0. Not
laid out: the input buffer, transfer stage and output buffer (and the input
and output modules around them), each far beyond one run. The central module
does not pass global routing (111 overflows at 40% utilization, 169 at 30%),
because hold repair adds about 17,000 buffers in front of its 1,288 input
flops, whose clock arrives about 210 ps late at the fast corner. The egress
port meets setup through global routing (+428.7 ps) but still had 3,952
router violations when its detailed routing was stopped after 131 minutes.
The synthesized control network netlist passes the gate-level check from X
in Icarus on this revision (`make gate`, 58,757 checks). doc/synthesis.rst
describes how the figures were put together.

## Releases

A fresh clone carries no tags, so this table is the record of each release
and the commit it was made on.

| tag | commit | scope | proved by |
|---|---|---|---|
| `v0.1` | 630ca22 | the cell variant end to end: direct links, central modules, threshold mode, unicast, CRC and sequence checks, with the throughput, zero-load latency and delay targets on the full build | `make lint`, `make test`, `make elab`, `make targets` |
| `v0.2` | c01affb | eager mode, two iterations, two classes with strict priority, admission thresholds, xoff and multicast, with bursty traffic and the spread pattern clean and the delay measured against the shadow switch in both request modes | `make lint`, `make test` (every mode, iteration count, pattern and arrival process, the class, admission, xoff and multicast lines on the layout build), `make elab`, `make mutants`, `make targets` (the full build, both modes) |
| `v0.3` | da6bb2e | error detection and recovery: SECDED on both buffers, link health with per-link thresholds, service masks at slot boundaries, quiesce and restart of an IM, OM or CM, interrupts, first-error capture and the error log, with failover within 2% and every injection kind detected and counted at the top level. Miss: buffer conservation is proved by induction in neither buffer after three attempts and stays a bounded check (16 and 14 cycles for the output buffer, 6 for the input buffer); the arbiters, control network, free lists, reference counts and output queues are proved by k-induction | `make lint`, `make test`, `make elab`, `make mutants`, `make formal`, `make coverage` (98.8% lines, 98.4% branches, 231 of 235 covergroup bins, the 4 holes ruled out by the specification), `make targets` (`fault_failover`, `cm_out`) |

Each tag also carries the rest of the RTL as it stands. No release passes
`make pnr` yet, so there is no release 1.0.

## Known issues

- Timing at 2.2 ns (`make synth`): every module meets setup at full size
  and the slow corner, but only module by module. There is no timing across
  module boundaries, because the full-size fabric does not fit one
  synthesis run here. The hold slack of -1.5 ps on the input buffer's bank
  macro data pin is left to hold buffering in layout.
- Synthesis figures that predate a change: the transfer stage (+201.3 ps)
  was timed before it was split into stage modules and before the age rule
  returned to the packet build, and the ingress and egress ports before
  their counters moved to the shared counter and register window.
- Layout (`make pnr`): only five units of the layout build are laid out (the
  control network, the fault manager, the output arbiter, the ingress port
  and the input arbiter), and all of them meet the release rule. The central
  module fails global routing after hold repair (about 17,000 hold buffers
  in front of its input flops), and the egress port had 3,952 router
  violations left when its detailed routing was stopped after 131 minutes.
  Routing the central module on more layers or with the platform's hold
  delay cells has not been tried. The input buffer, transfer stage and
  output buffer are each too large for one place-and-route run here
  (463,962, 178,291 and 687,879 cells at the layout size), and the whole
  layout top ran out of 12 GB in synthesis. The gate-level check (`make
  gate`) runs the control network's netlist, not a top-level test on a
  netlist of a whole top. No release therefore passes `make pnr`.
- Formal (`make formal`): buffer conservation is proved by neither
  k-induction nor pdr after three attempts, so it stays a bounded check, at
  16 cycles for the output buffer, 14 for the output buffer of the packet
  build and 6 for the input buffer in both builds. The invariant that was
  missing is now written (queue structure, page ownership, parity of every
  live word, every copy tied to its queue entry), and the output queues
  alone are proved by induction with it, but the induction step of the
  whole buffer stays undecided in the solvers (doc/verification.rst,
  Formal). The buffer proofs run at 2 ports per module and 16 cells, not 4
  ports, and the input-buffer model carries the queues and plan of 8
  modules.
- Coverage: the top-level covergroups miss 4 of their 235 bins, requests,
  grants, accepts and confirms on lane 1 with one iteration, which the
  specification rules out. The bins above y = 3 and above 16 multicast
  ports are reached only by the two `cover_` lines on the full build, which
  `make coverage` runs and `make test` does not.
- Verilator 5.052 runs an `assert final` at once and does not flush it when
  the process runs again, so a check can see outputs half updated in a
  coverage build. `rsf_rr_pick` now checks its outputs in the process that
  computes them. `dv/tests/cases/deferred_assert_run` shows the tool's
  behaviour on a small pick and fails while it lasts.
- The fabric targets and the packet suite on the full build run in
  `make test FULL=1` (or `make targets` and `make top-pkt`), not in the plain
  `make test` that CI runs, because the two full builds take about 40
  CPU-minutes each to compile and a 22,000-slot target run about 400
  CPU-seconds. Verilator 5.052 stops with an internal error when a
  hierarchical block has a struct type parameter, so the modules cannot be
  compiled once each.
- The rest of `dv/top/runs` runs on the full build only in `make top`,
  outside CI, and has not run at full size on this revision. On an earlier
  revision all 104 lines then in the file passed with `SIM_ARGS=+quick`.
- `fault_age_marker` and the packet line `age_marker` allow up to two age
  periods (1,024 to 2,048 slots) for the loss to be counted, because a flow
  becomes pending at any point of a period and is owed its marker only at
  the end of the first whole period without a CM cell.
- Packet variant: a multicast packet counts against the multicast admission
  limit only from its close, so the input buffer's page RAM has 664 more
  pages in the full packet build for the markers counted beyond the limit.
  The hold store of open packets is in flops (128 entries a port).
- Packet variant: a cell of a packet cut by an IM restart that reached the
  ingress port during the drain before the reset is dropped there and
  counted in the IM's `NO_PATH`, so such a packet shows in cells there and
  not in the segmenter's `RESTART_DISCARDS`.
- Admission is blind to class, so while class 1 fills an input buffer up to
  its limit, class 0 cells wait behind it at the line cards. `class_priority`
  measures class 0 after the buffers are full (2 x `ib_cells` slots of
  warm-up), and class 0 then keeps its throughput.
- `mcast_xoff` meets its limit on the last copy after the xoff fall (16
  slots) with no margin at full size, because the cells already in the
  stalled ports' transmit FIFOs and egress ports leave first.
- Mutants 8 and 19 are waived with the reasons in `dv/mutants_waived.txt`.
  Mutant 12 is proved equivalent on every run by `scripts/mutant_equiv`.
  Rows whose lines are gone (and once a row that did not build) left the
  table, and later draws added rows from 34 on.
- In the layout build the output buffer's group reserve (36 of 64 rows) makes
  xoff start near 112 cells.
