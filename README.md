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
                                    APB4 -> registers, fault manager
```

A cell is 128 bytes (16-byte header, 112 bytes of payload) moved as four
256-bit beats, so a slot is four cycles and each port carries 115.2 Gb/s at
450 MHz.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module per file, and the file lists `rsf_fabric.f` and `rsf_fabric_layout.f` |
| dv/ | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), C reference model (`dv/model`), test inputs (`dv/tests/cases`), mutant table |
| doc/ | specification, interface, unit sections, design review, protocol models, verification plan |
| include/ | C register header |
| model/ | Murphi models of the arbitration protocol |
| syn/ | synthesis and layout configuration |

## Make targets

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped build |
| `make test` | every unit test, then the top-level suite on the layout build (`make top-layout`) |
| `make top` | the top-level suite on the full build (not in `make test`, see the known issues) |
| `make elab` | Yosys reads the whole design, flattened at the layout sizes, and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs every row of `dv/mutants.tsv` against its test |
| `make model` | the Murphi protocol models (needs the rumur package, outside CI) |
| `make ci` | lint, test, elab and mutants; this is the test command that `.ci/run` calls |

Tools: Verilator 5, slang, Yosys with read_slang, gcc and zlib (Debian package
zlib1g-dev).

## Features

- Cell variant top `rsf_fabric`: 64 AXI4-Stream 256-bit cell ports each way,
  APB4 registers and one interrupt. The layout build (4 modules of 4 ports,
  3 central modules, 256-cell buffers) is `rsf_fabric_layout`.
- Ingress header check, class map, multicast group lookup, admission with a
  per-port reservation and a shared dynamic threshold, backpressure only
  between cells.
- Input buffer of 2,048 cells in bank groups with SECDED rows and parity on
  pointers, page queues per output module and class, a read plan that binds
  runs to links in queue order.
- Input and output arbiters with threshold and eager modes, one or two
  iterations on two control lanes, grant withholding under xoff.
- Transfer stage with sequence stamps, CRC-32 and central-module setup
  messages, bufferless central modules with CRC, tag and link checks.
- Output buffer with 15 writes and 8 reads a slot, page queues per port and
  class, and xoff with the headroom derived in the specification.
- Egress end-to-end CRC, sequence check with loss and reorder counts, stall
  detection.
- Fault manager with service masks applied at slot boundaries, per-link error
  thresholds, first-error capture and an error log.

## Measured results

| what | figure | make target |
|---|---|---|
| unit tests | every unit bench passes; the count is printed as `test: N passed, N failed` | `make test` |
| input arbiter, slow corner, before placement | +28.8 ps slack at 2.2 ns | `make synth` |
| output arbiter, slow corner, before placement | +450.2 ps slack at 2.2 ns | `make synth` |
| Murphi exchange model | 55,240 states, about 30 s | `make model` |
| Murphi counter-pipeline model | 430,411 states, about 72 s | `make model` |

The top-level suite runs in `make test` on the layout build (4 modules of 4
ports, 3 central modules, 256-cell buffers) with runs shortened to 2,000
slots after 200 of warm-up (`+quick`). These figures come from that run. They
are not the fabric targets, which are defined on the full build over 20,000
slots and have not been measured yet (see the known issues).

| layout-build check, `make top-layout` | figure | target on the full build |
|---|---|---|
| zero-load latency, ingress last beat to egress first beat | max 13.50, mean 12.76 slots | at most 16 slots |
| delivered / offered, Bernoulli 0.9, uniform | 0.99951, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, trans-diagonal | 0.99993, no drop | within 0.5%, no drop |
| delivered / offered, Bernoulli 0.9, bi-diagonal | 0.99979, no drop | within 0.5%, no drop |
| mean delay over the shadow switch, uniform 0.8, less pipeline latency | 0.51 slots | within 3 slots |
| CM masked under uniform 0.9, delivered / offered from 64 slots on | 1.0007 | within 2% |
| all 14 top-level tests | pass | |

## Releases

None yet.

## Known issues

- The full-size top-level testbench does not fit the build budget: Verilator
  generates about 1.1 GB of C++ for it, and the compile ran the machine out of
  memory. `make top` is therefore not part of `make test`, no fabric target
  has been measured on the full build, and its simulation rate is unknown.
  Most of the generated code is logic on the input buffer's bank read data,
  repeated for every bank of every IM.
- Multicast cells are queued but never sent. The input buffer credits a
  planned multicast cell back, and the output buffer drops a multicast tag as
  a wrong-OM cell. The ordering, replication and reference-count rules are in
  the specification only.
- While an OM is out of service the input arbiter stops filling toward it, so
  its queued cells wait instead of being discarded and counted at the
  direct-link rate. The arbitration model keeps filling there, so the two
  differ when an OM is masked (the arbiter tests keep every OM in service in
  their model runs).
- Module quiesce and restart, the IM epoch flip, the trailing-loss sync
  marker and error injection on links, SRAM and pointers are not built. The
  control-network injection input is tied off in the top.
- The packet variant is not built.
- The input arbiter's request path has 28.8 ps of slack before placement and
  will likely fail after it. The fix is to register the per-OM sums at phase 3.
- `make synth` did not finish rsf_input_buffer, rsf_egress_port and
  rsf_transfer within its time limit on a loaded machine, and
  rsf_central_module and rsf_output_buffer have not been synthesized since
  their one-hot checks were rewritten for the Yosys front end.
- The Murphi counterexample traces in `dv/tests/cases/protocol_*.txt` are not
  replayed by a bench. The arbiter and input-buffer benches have directed
  cases for the same failures.
- A read of the multicast table answers `pslverr` when lookups occupy both
  table copies in that cycle, and during the 1,024-cycle clear after reset.
- The one-bit IM epoch can alias after two restarts when no cell of the middle
  epoch reaches a port.
- In the layout build the output buffer's group reserve (36 of 64 rows) makes
  xoff start near 112 cells.
- `make elab` reads the design at the layout sizes only. Flattening the full
  build in Yosys ran out of the machine's 24 GB, and a run that kept the
  hierarchy was still in its first clean-up pass after 27 minutes, so it was
  stopped.
- Coverage and formal checks are not set up yet.
- Mutants 8 and 19 are waived with the reasons in `dv/mutants_waived.txt`.
  Mutant 12 is proved equivalent on every run by `scripts/mutant_equiv`.
- `make ci` took 26 minutes on 8 cores in a clean clone, against the ten minutes aimed
  at, mostly in building the unit benches and the mutant copies.
