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
| `make test` | every unit test and the top-level tests |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs every row of `dv/mutants.tsv` against its test |
| `make model` | the Murphi protocol models (needs the rumur package, outside CI) |
| `make ci` | lint, test, elab and mutants; this is the test command that `.ci/run` calls |

Tools: Verilator 5, slang, Yosys with read_slang, gcc and zlib (Debian package
zlib1g-dev).

## Status

Work in progress. Results and releases are listed here only once a make
target has measured them.
