# raspberry-sf

raspberry-sf is the fabric die of a modular router: a 64-port, 7.4 Tb/s
memory-space-memory cell switching fabric in SystemVerilog. Eight input modules
(IM) buffer cells in virtual queues per output module and class, eight output
modules (OM) buffer them per output port, every IM has a direct link to every
OM, and up to seven bufferless central modules (CM) carry bulk unloads of one
IM and OM pair per slot. The CMs are arbitrated by a distributed
request-grant-accept-confirm exchange.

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

A cell is 128 bytes (16-byte header, 112 bytes of payload) carried as four
256-bit beats, so a slot is four cycles and each port runs at 115.2 Gb/s at
450 MHz.

## Features

- Cell top `rsf_fabric` with 64 AXI4-Stream 256-bit cell ports each way, APB4
  registers and one interrupt. Packet top `rsf_fabric_pkt` with 64
  AXI4-Stream 128-bit ports for packets of 64 to 9,216 bytes, segmented at
  ingress with one class and one multicast map a packet, queued as complete
  packets in the IM and reassembled at egress with 128 contexts a port, a
  partial-packet bound and a timeout.
- Both tops wrap one fabric core (`rsf_fabric_core`). The layout builds
  `rsf_fabric_layout` and `rsf_fabric_pkt_layout` have 4 modules of 4 ports,
  3 CMs and 256-cell buffers.
- Ingress header check, class map, multicast lookup and admission with a
  per-port reservation and a shared dynamic threshold. Backpressure acts only
  between cells.
- Input buffer of 2,048 cells with SECDED rows, pointer parity, page queues
  per OM and class, and a read plan that binds runs to links in queue order.
- Multicast looked up once at ingress, ordered with unicast through markers,
  sent over the direct links and stored once in the OM with a reference
  count. A copy owed to an OM in xoff holds back no other OM.
- Input and output arbiters in threshold and eager modes, one or two
  iterations, grant withholding under xoff.
- Transfer stage with sequence stamps, CRC-32 and trailing-loss sync markers.
  Output buffer with 15 writes and 8 reads a slot and xoff with the headroom
  of the specification. Egress CRC, sequence and stall checks. Every CM and
  OM input counts each beat that breaks the link format, side bits of the
  middle beats included, against its own link.
- Fault manager with service masks applied at slot boundaries, per-link error
  thresholds, event counts, interrupts, first-error capture, an error log and
  restart of any IM, OM or CM through its own reset. An IM restart advances
  its epoch, and an OM restart keeps the cells in the slots of its egress
  ports (specification, OM restart).
- Error injection from the registers on every link, every control message
  kind and both buffer RAMs, one-shot, counted or repeating.

## Building and testing

CI runs `.ci/run`, which installs the Debian packages make, gcc, g++,
zlib1g-dev, python3 and ccache and then calls `make ci`. It expects Verilator
5.052 (with verilator_coverage), slang, Yosys with read_slang and SymbiYosys
with yices and bitwuzla on the path. `make model` also needs rumur,
`make gate` needs Icarus Verilog, and `make synth` and `make pnr` need
OpenROAD-flow-scripts with ASAP7 in `FLOW_HOME`.

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both tops at full and layout size |
| `make test` | every unit bench, then the cell and packet top-level suites on the layout build with `+quick` (`make top-layout`, `make top-pkt-layout`) |
| `make test FULL=1` | the same, then `make targets` and `make top-pkt` |
| `make unit-NAME` | one unit bench of `dv/unit` |
| `make targets` | the fabric target lines of `dv/top/runs` at full length on the full build |
| `make top` | every line of `dv/top/runs` on the full build, including `LONG` lines |
| `make top-pkt` | every line of `dv/pkt/runs` on the full build |
| `make elab` | both layout tops flattened in Yosys, failing on latches, loops and undriven or multiply driven nets |
| `make mutants` | every row of `dv/mutants.tsv` against its bench |
| `make coverage` | the suite again with line, branch and covergroup coverage plus the two `cover_` lines on the full build, failing below 90% line or branch |
| `make formal` | the SymbiYosys tasks, a bounded task reported as bounded |
| `make model` | the Murphi protocol models |
| `make synth` | synthesis and timing of each module at full size on ASAP7, one at a time |
| `make pnr` | layout of units of the layout build one at a time (`PNR_UNITS`), checked against the release rule, then `make gate` |
| `make gate` | the final and the synthesized netlist of every laid-out unit simulated from X in Icarus with the ASAP7 cell models, every output known from reset on and equal in both |
| `make gate-top` | the cell top-level testbench at the layout size with every laid-out unit replaced by its netlist (`dv/gate/runs`) |
| `scripts/glue_timing BUILD` | the logic between units of the full-size cell fabric, with every unit a black box, timed against the port budgets (`GLUE_ARRIVALS=measured` for the measured unit outputs) |
| `make ci` | lint, test, elab and mutants, then formal |

A line of a `runs` file may start with `KNOWN` (a listed known issue,
recorded and not fatal), `FULL` (full build only) or `LONG` (`make top`
only). `make coverage`, `make model`, `make synth`, `make pnr`, `make gate`,
`make gate-top`, `scripts/glue_timing` and the full-build suites do not run in CI and are run by hand on the build
machines. `make ci` also leaves the input-buffer row-reuse covers (`input_buffer.sby`
tasks `reuse` and `packet_reuse`) to `make formal`.

## Measured results

| what | result | revision | target |
|---|---|---|---|
| unit and layout-build top runs | 385 pass (217 unit, 124 cell, 44 packet), and the 3 `KNOWN` lines of the frozen packet OM restart fail as listed | 2d03038 | `make test` |
| cell top-level suite on the full build | all 126 lines of `dv/top/runs` pass with `+quick`, the `cover_`, `LONG` and target lines among them | fac96d0 | `make top` |
| `.ci/run` in a clean clone on two cores (`taskset -c 0,1`, empty HOME) | lint clean, 385 test runs pass and the 3 `KNOWN` lines fail as listed, elab clean, 34 mutant rows (31 killed, 2 waived, 1 equivalent), 35 formal tasks pass (12 bounded only), in 155 min (lint 4, test 63, elab and mutants 55, formal 33), above the 90 min that CI allows itself. The full packet top compiled on two other cores during the first 40 min of the test step and ran its suite there for about 70 min, mostly during mutants and formal | fedc951 | `make ci` |
| formal, the step of `make ci` | 35 of 35 tasks pass (12 of them bounded only); the two input-buffer row-reuse covers run in `make formal` only | fedc951 | `make formal` |
| line and branch coverage of rtl/ | 99.6% (2,554 of 2,564) and 99.4% (1,577 of 1,586), 10 line and 9 branch points open (Verification, Coverage). The 3 `KNOWN` lines of the frozen packet OM restart write no data and are named and left out | 454d52f | `make coverage` |
| top-level covergroup bins | 231 of 231 reachable, the 4 lane 1 bins with one iteration ignore bins ruled out by the specification | 454d52f | `make coverage` |
| packet suite on the full build | 45 of the 48 lines of `dv/pkt/runs` pass with `+quick`, `rate_113_long` among them (slowest port 50.65 Gb/s, mean 50.79 Gb/s), and the 3 `KNOWN` lines of the frozen OM restart fail as listed | 002a7e2 | `make top-pkt` |
| Murphi exchange model | 55,240 states, 56 s | earlier, protocol unchanged | `make model` |
| Murphi counter-pipeline model | 410,561 states, 133 s | earlier, protocol unchanged | `make model` |

The fabric targets are defined on the full build (8 modules of 8 ports, 7
CMs, 2,048-cell buffers) and measured by the 12 target lines of `make
targets` at full length. All 12 pass on the full build of fac96d0, whose
cell RTL differs from this revision's only in the packet build's held count
and assertions. Every figure there matched the earlier measurement of
adc9b01 to the digit, but for `cm_out`, whose lowest window fell from 1.014
to 1.009. The layout-build figures come from an
earlier `.ci/run` (da6bb2e) with runs shortened to 2,000 slots after 200 of
warm-up, and are not the targets.

| check (test) | full, threshold 1 | full, eager 2 | layout, threshold 1 | layout, eager 2 | target |
|---|---|---|---|---|---|
| zero-load latency, max / mean slots (`zero_load`) | 13.75 / 13.01 | 13.75 / 13.01 | 13.75 / 13.01 | 13.75 / 13.01 | at most 16 |
| delivered / offered, Bernoulli 0.9 uniform (`throughput_uniform`) | 0.99995 | 0.99995 | 0.99951 | 0.99948 | within 0.5%, no drop |
| the same, trans-diagonal | 1.00000 | 1.00001 | 0.99990 | 0.99993 | within 0.5%, no drop |
| the same, bi-diagonal | 0.99997 | 0.99997 | 0.99969 | 0.99993 | within 0.5%, no drop |
| mean delay over the shadow switch at 0.8, slots (`delay_shadow`) | 2.10 | 1.05 | 1.40 | 0.80 | within 3 |
| CM failed under uniform 0.9, lowest / mean of the 64-slot windows from removal + 64, delivered over the ideal switch (`fault_failover`) | 1.019 / 1.038 | | 1.031 / 1.043 | | each window at least 0.98 |
| CM masked under uniform 0.9, the same (`cm_out`) | 1.009 / 1.037 | | 1.037 / 1.045 | | each window at least 0.98 |

No throughput run dropped a cell. In `fault_failover` the CM left service 5
slots after its first error, and the cells lost (1 on the full build, 5 on
the layout build) were all inside the CM and counted. The delay is measured
less the pipeline latency of 13.05 slots.

The two CM removal rows on the layout build come from 26fec13. Both builds
use the check of Verification, Basic tests: every window of 64 slots
from the removal + 64 on must deliver, within 20 slots of its end, 98% of its
own cells that an ideal output-queued switch delivers inside it, so backlog
from before a window never counts for it.

Synthesis (`make synth`) times each module alone at full size at 2.2 ns,
setup at the slow corner and hold at the fast corner, before placement. Every
module meets setup. The largest modules are below, and Synthesis, Results
gives every module with its command and revision. Every row but that of
`rsf_output_buffer_pkt` describes the RTL of this revision. That row is of
d7d06a0, earlier RTL without the descriptor block's output flops of 65a664e
and c30bab9.

| module | cells | setup slack | hold slack | revision |
|---|---|---|---|---|
| `rsf_output_buffer` (224 macros) | 1,300,929 | +290.8 ps | +28.9 ps | 798c86c |
| `rsf_output_buffer_pkt` (256 macros) | 1,515,278 | +191.3 ps | +1.1 ps | d7d06a0 |
| `rsf_input_buffer` (148 macros) | 731,588 | +24.7 ps | -1.5 ps | e4bd66a |
| `rsf_transfer` | 643,399 | +172.7 ps | +36.6 ps | 71647bc |
| `rsf_central_module` | 74,672 | +238.9 ps | +35.8 ps | 172fdbd |

The full-size cell fabric sums to 25,058,762 cells and 5,608,269.6 um2 over
the instances of each module's run, glue of the wrappers not counted.

Each unit's worst output arrival before placement is checked against the
budget its receiver assumes for that input (Synthesis, Unit boundaries), and
every output of a synthesized unit that feeds another unit arrives within it.
The unit constraints set that rule: an ordinary output must arrive by 440 ps
and hold until 100 ps after the edge, so `make synth` and the release rule of
`make pnr` check it, after layout with the clock insertion of the launching
flops. The messages of the arbitration round, the
fault manager's next mask and the links into the link injection have budgets
of their own (specification, Port timing). Outputs that leave the die keep
the interface budget. The logic between units does not yet fit (Known
issues).

`make pnr` lays out units of the layout build one at a time. The release rule
for a unit is every net routed, no DRC or antenna violation and no negative
setup or hold slack at either corner at 2.2 ns, under the unit constraints.

| unit, `make pnr` | setup WC / BC | hold WC / BC | DRC, antenna | release rule | peak memory | RTL and SDC |
|---|---|---|---|---|---|---|
| `rsf_reset_sync` | +157.0 / +307.8 ps | +47.4 / +27.8 ps | 0, 0 | met | 0.9 GB | ac8d096 |
| `rsf_slot_timer` | +138.9 / +303.6 ps | +44.8 / +13.8 ps | 0, 0 | met | 0.9 GB | ac8d096 |
| `rsf_link_inject` | +3.0 / +100.0 ps | +78.7 / +39.1 ps | 0, 0 | met (third run) | 1.1 GB | ac8d096 |
| `rsf_fault_inject` | -47.4 / +109.1 ps | +29.8 / +11.8 ps | 0, 0 | not met (second run) | 1.3 GB | ac8d096 |
| `rsf_output_arbiter` | +153.1 / +309.5 ps | +33.9 / +13.2 ps | 0, 0 | met | 1.3 GB | ac8d096 |
| `rsf_link_delay` | +140.2 / +300.8 ps | +28.2 / +20.1 ps | 0, 0 | met | 1.6 GB | ac8d096 |
| `rsf_regs` | +15.9 / +237.2 ps | +23.4 / +27.4 ps | 0, 0 | met (third run) | 2.4 GB | 9e1dff0 |
| `rsf_control_network` | +17.1 / +193.0 ps | +28.7 / +23.5 ps | 0, 0 | met | 3.7 GB | ac8d096 |
| `rsf_pkt_reg_area` | +36.1 / +239.6 ps | +40.1 / +28.0 ps | 0, 0 | met | 4.3 GB | ac8d096 |
| `rsf_input_arbiter` | +151.6 / +296.4 ps | +40.5 / +25.5 ps | 0, 0 | met | 5.7 GB | ac8d096 |
| `rsf_fault_manager` | +66.5 / +255.4 ps | +52.1 / +35.7 ps | 0, 0 | met | 4.3 GB | ac8d096 |
| `rsf_ingress_port` | +59.8 / +253.0 ps | +40.6 / +37.2 ps | 0, 0 | met (second run) | 5.3 GB | 48ec1e4 |
| `rsf_pkt_segmenter` | +97.4 / +258.3 ps | +52.2 / +41.0 ps | 0, 0 | met (second run) | 7.3 GB | 48ec1e4 |
| `rsf_egress_port` | +55.6 / +232.3 ps | +80.3 / +35.8 ps | 0, 0 | met | 11.2 GB | fac96d0 |
| `rsf_central_module` | -218.8 / -7.9 ps | +83.8 / +38.2 ps | 0, 0 | not met (first run, then four clock tree settings), `out_o` | 17.7 GB | 48ec1e4 |
| `rsf_pkt_reassembly` | -24.9 / +192.1 ps | +80.1 / +22.3 ps | 0, 0 | not met (second run), `reg_rsp_o` | 13.0 GB | 91784cf |
| `rsf_mcast_table` | -1,281.5 / -714.5 ps after global routing | +80.9 / +38.9 ps after global routing | | not met, `lookup_map_o`, not routed in detail | | 9f1c3af |
| `rsf_output_buffer_desc` | +4.9 / +204.9 ps | +83.0 / +24.2 ps | 0, 0 | met (second run) | 7.4 GB | c30bab9 |

The last column is the revision a unit was laid out on. The values of its
constraints are unchanged since that revision, and so is its RTL, except for
two changes in 704e728 that leave the synthesized logic the same. The
reassembly lists lost two port copies of their valids, which synthesis had
merged with the original flops, and the egress port lost one assertion. The
multicast table was laid out under the earlier constraints, on RTL before its
clear flops, and under the unit rule only to global routing (Synthesis,
Layout results). The hold store has not been laid out,
and the buffers and the transfer stage go by their submodules, which have an
output budget of their own because most of their ports stay inside the unit
(Synthesis, Layout by submodule). Seven of them meet the release rule under
it, five on ee5141e and the read plan and injection block on 454d52f, and
three met the unit rule on 48ec1e4. Four pieces (the input buffer's bank
logic, the output buffer's write rows, the packet output buffer's own logic
and the hold store) do not fit one run (Synthesis, Layout results and Layout
by submodule).

`make gate` (`scripts/gate_check units`) passes on the ten netlists laid out
for this revision, final and synthesized alike (9f1c3af, 20,355 checks each):
the egress port (3,112 checks), the packet reassembly (4,411), the descriptor
block (1,604), and the seven submodules of ee5141e and 454d52f. The other
netlists passed the earlier check of the synthesized netlist when they were
laid out and have not been kept (Synthesis, Gate-level check). `make gate-top`
(`throughput_uniform` and `cm_out` on the cell top with eleven units as
netlists) used the netlists of an earlier revision and was not run again
(Synthesis, Netlist top test).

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

- Under the unit rule the central module misses by 218.8 ps at WC on `out_o` (one run, on 48ec1e4). Its flops are wired straight to the port, which must arrive by the 240 ps of the links into the link injection, and the clock tree of the 39,460-cell unit alone takes 217 to 298 ps at BC. With four other settings of the flow's clock tree step on the unit's placement (454d52f), the worst `out_o` before repair is -326.4 ps at WC at best, against -331.5 ps with the defaults, with the clock at 348 ps or more. No tree setting fits the budget, so -218.8 ps is the unit's best figure (Synthesis, Layout results).
- The unit budgets do not yet compose through the logic between units. `scripts/glue_timing` times that logic with every unit as a black box: with each unit's measured output arrivals 887 endpoints miss, worst the link match of the error injection (-247.1 ps), the register decode to the ports (-192.5 ps) and the CM setup parity flip (-155.7 ps), and at the budget arrivals every gate between units misses, because the split leaves it no time (Synthesis, Logic between units). The input arbiter and the control network keep 97.8 and 47.5 ps of the arbitration round's split before placement (Synthesis, Unit boundaries).
- The input buffer has -1.5 ps of hold before placement on a bank macro data pin, which is the fakeram's flat 50 ps hold time against an ideal clock. The descriptor block (8 macros) meets the release rule, but no unit with a negative macro-pin hold before placement has been laid out, so that repair is not shown (Synthesis, Worst paths).
- Under the unit constraints `rsf_fault_inject` misses the release rule after two attempts: its `cm_fail_o`, a flop wired straight to the port, arrives at 287 ps at WC against the 240 ps of the link controls (-47.4 ps). (Synthesis, Layout results).
- The packet reassembly unit misses the unit rule by 24.9 ps at WC after two runs (91784cf), only on outputs wired straight from flops: 20 bits of `reg_rsp_o`, `desc_ready_o` (-3.7 ps) and `release_valid_o` (-0.3 ps). Its clock tree takes 319 ps at WC and the flop 97 ps more, which leaves the port about 24 ps of the 440 ps. No RTL change can take a flop-to-port path below that; the unit needs a shallower clock tree or a budget that credits the receiver's own clock insertion (Synthesis, Layout results).
- The multicast table does not meet the release rule, so no release passes `make pnr`. Under the unit rule a run to global routing (9f1c3af) misses by 1,281.5 ps at WC on `lookup_map_o`, whose read data crosses a core sized for the spaced macros, so its outputs need registers away from the macros. Detailed routing was not run. Its two earlier runs, under the earlier constraints, ran out of 14 GB in the detailed router (Synthesis, Layout results).
- The hold store is not laid out, and of the buffers and transfer stage only ten small submodules are. The input buffer's bank logic (48,421 cells), the output buffer's write rows (88,652), the packet output buffer's own logic (96,551) and the hold store (87,895) do not fit one run without a change of the RTL, the transmit FIFOs of ports 1 to 3 come to 45,397 to 47,413 cells through their wrappers, near the limit of one run, and the flow's hierarchical build is not set up (Synthesis, Layout by submodule).
- The whole layout top ran out of 12 GB in synthesis (Synthesis, Not run).
- The netlist top test takes netlists only of units that meet the release rule, and the packet top is not run on netlists (Synthesis, Netlist top test).
- Output buffer: ownership of every row and copy and the capacity sum are proved by induction on the composition of its hand-off contracts, and every block contract on its block, but the composition ties fault injection off, so it never sees a queue head with a bad parity verdict (Verification, Output buffer by hand-off contracts).
- Input buffer: ownership of every row is proved by induction on the composition of the write, queue and read-plan contracts in both builds, but only the write contract is proved on its block, the queues and read-plan contracts are bounded on their blocks (4 and 5 cycles, with facts assumed that their neighbours' contracts do not yet give, and their induction steps undecided after 15 to 27 minutes), the capacity sum is bounded at 5 cycles on the composition and at 10 in the block harness, short of a row's return at step 11, and pages have no contract (Verification, Input buffer by hand-off contracts).
- The descriptor block's harness (`formal/rsf_output_buffer_desc_contract_fv.sv`) repeats the parameters and set-up of the plan contract's harness (18 lines and seven shorter runs) and 14 lines of `formal/rsf_output_buffer_fv.sv`, where a shared include would serve, as it now does for the input buffer (Verification, Output buffer by hand-off contracts).
- The buffer proofs run at 2 ports per module, with 16 cells in the output buffer and 8 in the input buffer (Verification, Formal).
- The two input-buffer row-reuse covers (11 and 23 minutes on one core) run in `make formal` but not in `make ci` (Verification, Formal).
- `make coverage` on 454d52f leaves out the 3 `KNOWN` lines of the frozen packet OM restart, which stop on an assertion and write no coverage data. 10 line and 9 branch points are open, among them counter saturation, a packet unit that does not answer in time, four default or else arms whose reachability the specification does not settle and an egress port arm that no cell reaches. Exclusions are keyed by line, so an RTL change can move one off its point (Verification, Coverage).
- Verilator 5.052 runs `assert final` early, and `dv/tests/cases/deferred_assert_run` fails while it does (Verification, Coverage).
- `.ci/run` takes 155 min on two cores of this machine (fedc951, `taskset -c 0,1`), above its 90 min: 63 min of it is the test step, mostly compiling the two layout tops and 19 benches from a cold cache, 55 min elab and the 34 mutants, and 33 min formal. The full packet top ran on two other cores for part of it. The landing run of the previous revision took 75 min on the CI machine, but a two-core machine as slow as this one would be stopped at the 120 min cut, and no step has been moved out of CI yet.
- The fabric targets and the full-size packet suite are not in CI (Verification, Not run).
- `make gate` has run the ingress port's driver only on the RTL, because no ingress layout has been kept, so its `lookup_group_o` and `cell_o` are not yet checked at gate level. The random inputs never raise the reassembly unit's `m_axis_tvalid_o`, so its `m_axis_tdata_o` is not checked either (Synthesis, Gate-level check).
- `fault_age_marker` and `age_marker` allow up to two age periods for the loss count (Verification, Fault tests).
- Packet build: an OM restart of a frozen buffer fails (`om_frozen_mid`, `om_frozen_held`, `om_frozen_free` in `dv/pkt/runs`, marked `KNOWN`). Reassembly keeps the addresses it holds through the reset of its OM, and the output buffer's assertion that a port reads or releases only a row it holds fires as the OM leaves its reset. With that stop ignored, line cards take packets joined from two, rows of the buffer are counted twice and copies sent after the restart are lost. An OM restart with copies held by reassembly is not built (Packet ports, Top level). The drained restarts of the same lines pass (Verification, Packet top-level suite).
- The testbench model derives seed k's random stream from seed 0's shifted by k draws, so nearby seeds give nearly the same traffic. The failover statistics were drawn with seeds far apart; the other seeded lines keep their seeds.
- The per-window failover check leaves the full build 2.9 points of margin in its lowest window (`cm_out`, 1.009 against 0.98 on fac96d0), measured on full-length runs of single seeds only.
- `rate_113_long` measures 50.65 Gb/s on the slowest port over 60,000 cycles, but the output queues still grow slowly at that load, so the settled rate is not known.
- Packet build: the class and the multicast map are taken from a packet's first cell at the ingress port, the class when the port takes its header beat and the map at its lookup, as the interface states (Packet ports), not at the first beat that the port table names for `tdest` and `tuser`. A write that comes shortly after the first beat therefore still applies to the packet, which leaves whole in the new setting, up to the cut-offs that `class_map_beat` and `mcast_map_beat` measure (Verification, Packet top-level suite). Taking both at the first beat needs the segmenter to map the class and look up the group itself, which is not built.
- Packet build: multicast admission counts a packet from its close, so the page RAM has 664 extra pages, and the hold store of open packets is in flops (Packet ports, Complete-packet queueing in the input buffer).
- Packet build: a cell of a packet cut by an IM restart that reached the ingress port during the drain is counted in the IM's `NO_PATH`, in cells (Packet ports, IM restart).
- Admission is blind to class, so class 0 waits behind class 1 at the line cards while a buffer fills, and `class_priority` measures after the fill (Verification, Arbitration tests).
- `mcast_xoff` meets its 16-slot limit with no margin at full size (Verification, Multicast tests).
- Mutants 8 and 19 are waived and mutant 12 is equivalent (Verification, Mutants).
- In the layout build the output buffer's group reserve makes xoff start near 112 cells (Output buffer and output module, xoff and headroom).
