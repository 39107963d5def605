Synthesis
=========

The full-size fabric is too large for one flat synthesis run on our build
machines, so we synthesize every distinct module once with its full-size
parameters (``RSF_CFG_FULL``) and time it on its own against the port budgets
of the SDC. The fabric figure is the sum over the instances of each module.
The layout build is laid out the same way, unit by unit at its own size, with
the same configuration and SDC.

Flow
----

``make synth`` runs ``scripts/synth build/syn`` over every module, and
``scripts/synth BUILD MODULE...`` runs a chosen set, which may also name a
submodule. For each module the script runs the synthesis step of the stock
OpenROAD flow scripts on ASAP7 with ``syn/config.mk`` and then times the
netlist in OpenSTA with ``syn/sta.tcl`` and ``syn/constraint.sdc``. The
libraries are RVT. Setup is timed at the slow corner (WC) and hold at the
fast corner (BC). The timing step also gives the worst output arrival, the
latest time at WC, counted from the clock edge, at which data launched by a
flop or macro of the module reaches an output port, and names that port. A
path from an input port straight to an output port is a feedthrough and is
reported apart by its port-to-port delay, since its budget is 1,320 ps.

We depart from the stock flow in these points:

- The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) with
  ``--no-implicit-memories``, because arrays outside the RAM wrappers are
  register files with many ports and inferring them as memories slows the
  checks of the large modules badly.
- Synthesis runs with ``SYNTH_ARGS = -noabc -noshare``, so the only ABC pass
  is the flow's mapping to the library. Resource sharing only trades timing
  for area and runs for tens of minutes on the input buffer.
- ``syn/narrow_mod_map.v`` maps an unsigned remainder at the width of its
  result and of its non-constant dividend bits. The stock map builds a
  divider as wide as the widest port, so ``index % 24`` on a 32-bit index
  becomes a full 32-bit divider.
- ``RSF_ASAP7_MACROS`` is defined, so every RAM wrapper over 4,096 bits is
  tiled onto fakeram macros (``rsf_ram_sp_asap7``, ``rsf_ram_1r1w_asap7``).
  Smaller arrays stay in flops. Every RAM wrapper and its tiling gives read
  data in the cycle after the read. A 1R1W read of the address written in
  the same cycle is undefined.
- The input buffer, the transfer stage and both output buffers keep their
  submodules (``SYNTH_HIERARCHICAL=1``), so ABC maps them in smaller pieces.
  Each is still timed as a whole. Submodules under 1,000 NAND2 equivalents
  are flattened into their parent (``SYNTH_MINIMUM_KEEP_SIZE``). slang
  elaborates every instance as its own module, so a repeated submodule is
  mapped once per instance.
- The same four modules map with ``syn/abc_large.script``, and so do the
  input buffer's plan stage and the output buffer's transmit FIFO when they
  are run alone. Both flow scripts start with a choice pass over the whole
  network (``dch``), which takes ABC to 8.7 GB on the output buffer's top
  module. The large script runs one round of the flow's GIA steps
  (``&synch2``, ``&nf``) with the clock as delay target, then the same
  buffering and sizing. It does not restructure deep logic for depth, so a
  deep cone can come out slower than with the speed script.
  ``syn/synth.tcl`` swaps the script named by ``RSF_ABC_SCRIPT`` into the
  flow's synthesis script and stops with an error if the call it replaces is
  missing.
- The packet units (``rsf_pkt_segmenter``, ``rsf_pkt_reassembly``,
  ``rsf_pkt_reg_area``, ``rsf_output_buffer_desc``) and
  ``rsf_output_buffer_pkt`` are read from the packet file list, which
  ``syn/config.mk`` selects by module name. ``rsf_output_buffer_pkt`` (in
  ``syn/``) is the output buffer with ``PACKET`` set, and the descriptor
  block is timed inside it by ``make synth``.

The RTL that synthesis reads follows two rules. A read such as
``array[variable][constant]`` is written with the constant indices applied
first and the variable index last, because slang elaborates the whole element
``array[variable]`` and Yosys carries that select at full width into the
coarse pass, which takes hours on a wide buffer. A loop nest must stay under
the slang unroll limit of 4,000 iterations, so the transfer stage computes
each counter's step in a block of its own.

A module that is too large to finish can be sized before ABC. The flow's
``do-yosys-canonicalize`` step writes the elaborated design,
``syn/coarse_stat.tcl`` runs ``proc`` and constant folding on it and writes
the top module at word level and mapped to gates, and
``syn/cell_sources.py`` sums the cells of either file by source line.

The script schedules runs with these settings.

.. list-table::
   :header-rows: 1

   * - setting
     - default
     - meaning
   * - ``SYNTH_JOBS``
     - 1
     - runs at a time
   * - ``SYNTH_MEMORY_GB``
     - 8
     - free memory needed before another run starts
   * - ``SYNTH_MEMORY_LIMIT_GB``
     - 8
     - virtual memory limit of one run
   * - ``SYNTH_TIMEOUT``
     - 1,800 s
     - CPU time limit of each process of a run
   * - ``SYNTH_WALL_TIMEOUT``
     - 4 x ``SYNTH_TIMEOUT``
     - wall time limit for synthesis and for timing, each
   * - ``SYNTH_LARGE_TIMEOUT``
     - 7,200 s
     - CPU time limit of a large module
   * - ``SYNTH_LARGE_MEMORY_LIMIT_GB``
     - 12
     - memory limit of a large module
   * - ``SYNTH_CORES``
     - 1
     - cores given to the flow
   * - ``SYNTH_TIGHT_PS``
     - 100
     - setup slack below which every endpoint is listed

The large modules are the input buffer, the transfer stage, both output
buffers and the input and output module wrappers. They run one at a time
even with ``SYNTH_JOBS`` above 1. The script prints one line per module with
cells, macros, area in square microns (macros included), worst setup and hold
slack, worst output arrival and feedthrough delay, wall time, peak memory and
the output port of the worst arrival. It writes the same with the start and
end of every worst path to ``build/syn/summary.txt``. Endpoints below
``SYNTH_TIGHT_PS`` go to ``build/syn/tight.txt``, up to 200 per module, and
the latest arrival and feedthrough delay of every output bit go to
``build/syn/outputs.txt``. A module with no flop or macro behind an output,
or with no feedthrough, shows ``none`` for that figure. A run
that fails, times out, is killed or leaves a report section missing is
printed with its reason and the last Yosys pass, and the script exits
non-zero. Negative slack is printed and is not a failure of the run.

Note that bash reads the script as it runs, so it must not be edited while a
run is in progress. We run from a copy of the tree when the working copy is
being changed.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk_i``
     - 2,200 ps (450 MHz), ideal before clock tree synthesis
   * - maximum input delay
     - 440 ps on ``clk``, except the messages of the arbitration round (below)
   * - maximum output delay
     - 1,760 ps on ``clk`` (arrival by 440 ps), except the messages of the
       arbitration round and the die ports (below)
   * - minimum input delay
     - 50 ps on the virtual clock ``clk_neighbour``
   * - minimum output delay
     - -50 ps on ``clk_neighbour`` (held until 100 ps), except the die ports
   * - die ports (egress and reassembly ``m_axis_*``, segmenter and ingress
       port ``s_axis_tready_o``, APB outputs and ``irq_o`` of the register block
       and packet register area)
     - 440 ps maximum on ``clk``, 50 ps minimum on ``clk_neighbour``
   * - link injection inputs, and the link outputs that feed them
     - arrival by 240 ps (specification, Port timing)
   * - outputs of a submodule laid out alone (Layout by submodule)
     - 440 ps maximum on ``clk`` (arrival by 1,760 ps), minimum as above
   * - ``clk_neighbour``
     - 2,200 ps, source latency 50 ps
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF

A module port that faces another module of the fabric gives each side 20%
of the cycle, and a path from an input straight to an output has 1,320 ps.
The output side is set as the rest of the cycle, so each unit's own setup
check, before and after layout, checks that its outputs arrive within 440 ps
of the ideal edge, clock insertion of the launching flops included. The
minimum output delay holds every output until 100 ps after the edge, which
is the earliest change that a receiver's hold repair assumes (its 50 ps
minimum input delay on ``clk_neighbour``). Ports that leave the die have no
receiver on the die and keep the interface budget.

The messages of the arbitration round are split differently. Request, grant,
accept and confirm take one cycle each and are registered once per hop, in
the control network, so the arbiter's answer to a message runs in the same
cycle as the network's input logic. A register in the arbiter would add a
cycle to every hop and the round would no longer fit the slot. These ports
therefore carry the budgets of the specification (Port timing): the
network's message outputs must arrive by 350 ps, and the arbiters' message
outputs by 1,600 ps. The network's side leaves room for its clock insertion,
because after clock tree synthesis its flops launch late (a confirm output
of the layout build leaves at 312.3 ps at WC). In each unit's own run the
sender gets the output delay 2,200 ps less its arrival and the receiver the
arrival as its input delay, so every unit's own setup check also checks its
side of these boundaries. ``syn/constraint.sdc`` picks the ports by the name
of the design and sets their minimum delays again, because a maximum set
without ``-add_delay`` replaces them.

The minimum port delays are referenced to ``clk_neighbour``, whose source
latency stands for the clock insertion delay of the neighbouring unit. The
flop on the far side of a port hangs off a clock tree just as the unit's own
flops do, so without this every flop fed from a port would start one
insertion delay short of hold and layout would fill its input cone with hold
buffers. The latency is 50 ps, below the smallest insertion we measured
(52.1 ps on ``rsf_output_arbiter`` at BC after routing, with extracted
parasitics), because a larger value would make that unit's own input hold
check optimistic. The trees measured after clock tree synthesis range from
59 to 68 ps (output arbiter) to 217 to 298 ps (central module) at BC, and
are longer at WC (Unit boundaries). A virtual clock cannot be propagated, so
its source latency still applies after clock tree synthesis. The maximum budgets stay
on the ideal edge of ``clk``, so the latency acts on hold checks only.

One latency serves both corners, so a unit with a deep tree still starts
short of hold at WC on its port-fed flops. The central module's 1,288
registered inputs start about 300 ps short there. It may repair hold with
the PDK's hold buffer ``HB4xp67`` (``syn/hold_buffers.tcl``), which took
4,928 cells where ``BUFx2`` took 16,682. The flow's limit on hold repair
(20% of the instances) is raised for every unit, because the central module
needs 14.5% with ``HB4xp67`` and 49% without it.

``syn/sta.tcl`` leaves the asynchronous pins and ``rst_ni`` untimed, because
before placement the reset is one unbuffered net to every flop. Layout times
them once the reset tree is built. There are no other exceptions.
``rsf_link_inject`` has no clock, so the SDC times its ports against a
virtual clock of the same period.

Timing before placement has no wire parasitics, so a setup slack below about
300 ps is at risk after placement. Hold before placement uses ideal clocks
and only shows that no flop feeds another faster than the hold time.

Results
-------

Slack is in picoseconds, setup at WC and hold at BC, and area in square
microns with the macros included. Every row comes from
``scripts/synth BUILD MODULE`` with the settings shown (``make synth`` uses
the defaults). The revision is the commit the run was made on, and a row
gives the RTL and constraints of its revision. The rows of e997c01 run under
the unit constraints, whose output budget is part of their setup slack.
Several older rows are of modules whose RTL or constraints have changed
since and were not run again.

.. csv-table:: Full-size modules, ``make synth``
   :header: "module", "instances", "cells", "area", "setup", "hold", "revision", "settings"

   "``rsf_output_buffer`` (224 macros)", 8, "1,300,929", "325,606.0", "+290.8", "+28.9", "798c86c", "``SYNTH_MEMORY_LIMIT_GB=4``, timing step by hand with 6 GB"
   "``rsf_input_buffer`` (148 macros)", 8, "731,588", "212,489.4", "+24.7", "-1.5", "e4bd66a", "``SYNTH_TIMEOUT=7200 SYNTH_MEMORY_LIMIT_GB=4``"
   "``rsf_transfer``", 8, "643,399", "86,956.9", "+172.7", "+36.6", "71647bc", "``SYNTH_TIMEOUT=7200 SYNTH_MEMORY_LIMIT_GB=6``"
   "``rsf_central_module``", 7, "74,672", "9,906.9", "+238.9", "+35.8", "172fdbd", "``SYNTH_MEMORY_LIMIT_GB=4``"
   "``rsf_egress_port``", 64, "31,577", "4,399.4", "+304.1", "+35.2", "e997c01", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=6``"
   "``rsf_fault_manager``", 1, "25,270", "3,480.5", "+349.0", "+36.6", "6573715", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=3``"
   "``rsf_input_arbiter``", 8, "13,917", "1,651.2", "+97.8", "+36.2", "e1a200a", "as above"
   "``rsf_ingress_port``", 64, "12,656", "1,859.5", "+672.2", "+36.9", "6573715", "as above"
   "``rsf_control_network``", 1, "6,821", "1,081.3", "+47.5", "+42.9", "e1a200a", "as above"
   "``rsf_mcast_table``", 8, "4,167", "11,973.3", "+868.7", "+34.4", "6573715", "as above"
   "``rsf_regs``", 1, "3,821", "430.3", "+1,296.2", "+32.9", "f635961", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=6``"
   "``rsf_output_arbiter``", 8, "2,697", "309.4", "+384.0", "+36.5", "e1a200a", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=3``"
   "``rsf_link_delay``", 64, "1,611", "295.8", "+1,628.2", "+30.8", "f635961", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=6``"
   "``rsf_fault_inject``", 1, "1,067", "146.7", "+1,130.1", "+42.8", "f635961", "as above"
   "``rsf_link_inject``", 176, 373, "44.1", "+1,169.7", "+115.1", "f635961", "as above"
   "``rsf_slot_timer``", 1, 74, "12.0", "+1,601.7", "+38.1", "f635961", "as above"
   "``rsf_reset_sync``", 1, 5, "0.9", "+1,643.6", "+34.3", "f635961", "as above"

The arbiters, the control network, the fault manager and the ingress port
are timed against the split budgets of their message and next-mask ports
(Constraints), so their setup slack is smaller than under 440 ps on every
port although their logic is the same or shorter. The input buffer's setup
path is ``frozen_q`` into the freed-page registers of the queues through the
refill pick, because the freeze net has 80 loads and no buffer before
placement. The transfer stage's is ``return_row_i`` into the registered drop
pulse. The output buffer's synthesis finished in 22.9 minutes at 3.1 GB, and
its timing step ran out of the 4 GB limit and was run by hand on the same
netlist with the same script, SDC and libraries (204 s, 5.7 GB).

Every module meets 2.2 ns at full size in its latest run. Every module but the
input buffer has positive hold slack.

The packet build adds these modules. ``rsf_output_buffer_pkt`` takes the
place of the output buffer in the packet top.

.. csv-table:: Packet-build modules, ``make synth``
   :header: "module", "cells", "area", "setup", "hold", "revision", "settings"

   "``rsf_output_buffer_pkt`` (256 macros)", "1,515,278", "355,496.5", "+191.3", "+1.1", "d7d06a0", "``SYNTH_MEMORY_LIMIT_GB=7``"
   "``rsf_output_buffer_desc`` (32 macros)", "52,289", "15,612.7", "+142.4", "+1.1", "e997c01", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=6``"
   "``rsf_pkt_reassembly`` (18 macros)", "26,845", "8,809.3", "+292.0", "+9.3", "e997c01", "as above"
   "``rsf_pkt_segmenter``", "17,322", "2,553.7", "+1,013.0", "+40.2", "6573715", "``SYNTH_JOBS=2 SYNTH_MEMORY_LIMIT_GB=3``"
   "``rsf_pkt_reg_area``", "15,499", "1,450.0", "+1,272.6", "+32.9", "6573715", "as above"

The submodules below were run alone, flat and with the speed script unless
the settings name the large script. Alone, every input carries the 440 ps
budget of a unit port, so these rows show a submodule's own paths and are
pessimistic where an input is a register inside its parent.

.. csv-table:: Submodules run alone
   :header: "module", "cells", "area", "setup", "hold", "revision", "settings"

   "``rsf_input_buffer_write``", "115,355", "15,267.7", "-119.3", "+37.5", "524df25", "defaults"
   "``rsf_input_buffer_plan``", "60,381", "not recorded", "+282.1", "+36.5", "f2daac9, unchanged", "large ABC script"
   "``rsf_output_buffer_tx``", "57,151", "7,152.9", "+705.1", "+39.4", "e43e2e6, unchanged", "large ABC script"
   "``rsf_output_buffer_place``", "17,801", "2,313.1", "+377.8", "+35.3", "c9a2dd1, before a10e9b2", "defaults"
   "``rsf_transfer_buffer``", "15,361", "2,119.7", "+1,090.0", "+61.3", "32d3e31, unchanged", "defaults"
   "``rsf_output_buffer_regs``", "13,255", "1,740.3", "+929.8", "+39.4", "c9a2dd1, unchanged", "defaults"
   "``rsf_output_buffer_free_list``", "12,727", "1,801.1", "+1,363.9", "+49.3", "c9a2dd1, unchanged", "defaults"
   "``rsf_output_buffer_refs``", "5,874", "799.1", "+1,192.5", "+50.9", "c9a2dd1, unchanged", "defaults"
   "``rsf_output_buffer_occupancy``", "3,135", "394.8", "+355.6", "+52.3", "01885be", "defaults"
   "``rsf_output_buffer_inject``", "2,942", "220.0", "+1,048.0", "+49.5", "5929081, unchanged", "defaults"
   "``rsf_output_buffer_order``", "2,163", "304.5", "+1,224.0", "+37.2", "c9a2dd1, unchanged", "defaults"

The write stage fails alone only from its inputs ``decide_i`` (-119.3 ps)
and ``hold_room_i`` (-89.9 ps) into the unclaimed-row counts
(``open_rows_o``). Inside the buffer ``decide_i`` is the register
``decide_q`` and ``hold_room_i`` is a constant (cell build) or a compare on a
register (packet build), and the worst path between its own registers has
+221.6 ps. ``rsf_output_buffer_read_plan`` does not elaborate alone, because
its ``start_t`` type parameter has no usable default, and is timed only
inside the output buffer.

Worst paths
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - module
     - worst setup path
     - worst hold path
   * - ``rsf_output_buffer``
     - verdict flop of link 7 (``u_link/good_o``) through the write start and
       an append into ``head_q`` of a port queue, arriving at 1,914 ps
     - ``valid_q`` of a multicast order check into itself
   * - ``rsf_output_buffer_pkt``
     - ``cls_by_number_o`` of the input block into ``head_q`` of a port
       queue
     - ``store_word_q`` of the descriptor block into its word macros
   * - ``rsf_input_buffer``
     - ``frozen_q`` through the refill pick into ``freed_page_q`` of the
       queues
     - ``stage2_q`` of ``u_banks`` straight into a bank macro data pin
   * - ``rsf_pkt_reassembly``
     - ``phase_i`` into the write data of the link table macro (``u_links``)
     - ``context_wdata`` straight into the data pin of the context macro
   * - ``rsf_output_buffer_tx``
     - ``bank_word_i`` through the word select and the SECDED decoder into
       ``store_q``, 1,486 ps
     -
   * - ``rsf_output_buffer_occupancy``
     - ``queue_count_i`` to ``queued_cells_o``, 1,404 ps
     -

The hold paths into macro data pins (-1.5 ps on the input buffer, +1.1 ps and
+2.3 ps on the packet units) come from the fakeram models and not from the
logic. Every data pin of these macros has a hold time of 50 ps, the same in
the WC and BC libraries and for any slew, and before clock tree synthesis
the macro's clock pin sees the same ideal edge as the launching flop. A flop
that drives a data pin with no logic between therefore has its clock-to-output
at BC less 50 ps as slack (51.1 ps for ``store_word_q`` of the descriptor
block, a ``DFFHQx4``). The input buffer's ``stage2_q`` drives the data pin of
bank 2 in the same way and is 1.5 ps faster. We leave the SDC as it is,
because the hold time is the macro's own requirement and a margin for it
would hide real hold paths as well. Layout repairs such a bit with a hold
buffer once the clock tree is built, as it does for the port-fed flops. The
descriptor block (8 macros) meets the release rule, but no unit with a
negative macro-pin hold before placement (the input buffer) has been laid
out, so that repair is not shown.

Timing structures
~~~~~~~~~~~~~~~~~

Several blocks are built the way they are to meet 2.2 ns. Most of them move
no cycle at a functional port. The ones that do are these:

- The output buffer's transmit FIFOs and the transfer stage register the
  single-error flags after the SECDED decoders, so ``ECC_CORRECTED`` and
  ``err_o`` bit 15 follow the decode by one cycle.
- The output buffer's occupancy block compares a registered free-row sum
  with ``HEADROOM_CELLS`` + G, the most a cycle can take from the groups, and
  each group's count with ``GROUP_RESERVE``. The reserve is reached no later
  than with the unregistered sum, so the headroom is unchanged.
- The input buffer registers its write intake (queue, class, OM set and tail
  flags of every presented cell). A new cell joins the write decisions one
  cycle after it is presented, and a port with a backlog can lose one of the
  three decision cycles of a frame. This is why the zero-load maximum is
  13.75 slots and not 13.00 (``make targets``). The test input
  ``write_hold_i`` acts one cycle later as well.

The others are local: stamps of the transfer stage counted per key before a
single add, AND-OR merges where at most one source is active
(``a_one_row``), one-hot window selects decoded a cycle ahead
(``a_window_ahead``), a local copy of the phase in the output buffer
(``a_phase_copy``), link tags and port counts registered when the slot
parity flips, appends placed by a prefix count, the input buffer's fullest
group found by a tree of pairwise minima, and the plan stage split into
``rsf_input_buffer_plan_items`` and ``rsf_input_buffer_plan_accept``. The
unit notes describe each block.

Unit boundaries
~~~~~~~~~~~~~~~

Every unit assumes that its inputs arrive 440 ps after the clock edge, so the
unit budgets only compose into a timed top level if every output that feeds
another unit arrives within those 440 ps. The exceptions are the messages of
the arbitration round and the fault manager's next mask, whose boundaries are
split elsewhere (Constraints). The table gives, for every output of the units
below, the worst output arrival of ``syn/sta.tcl`` (WC, from the clock edge,
from a flop or macro of the unit), its receivers as connected in
``rsf_fabric_core``, ``rsf_input_module``, ``rsf_output_module`` and
``rsf_fabric_pkt``, and whether it fits. A top-level port has no receiver on
the die. The inputs need no new check, because each unit's own setup run
already times every input cone against its budget.

The figures come from ``scripts/synth build/syn MODULE...`` (the per-module
form of ``make synth``) at full size, with ``SYNTH_JOBS=1`` or ``2`` and a
memory limit of 3 to 6 GB, on the revision given in the table. Rows without a
revision are from f635961, and the RTL and constraints of those units are
unchanged since. The output buffer's timing step ran out of its 4 GB limit
and was run by hand on the same netlist with 6 GB, as the transfer stage's
was on an earlier revision.

.. csv-table:: Unit runs with the output figures, ``scripts/synth``
   :header: "module", "cells", "setup", "hold", "worst output arrival", "port", "feedthrough", "seconds", "MB"

   "``rsf_output_buffer`` (798c86c, 224 macros)", "1,300,929", "+290.8", "+28.9", 292.7, "``beat_valid_o[1]``", "none", "1,575", "3,081 synthesis, 5,725 timing"
   "``rsf_input_buffer`` (e4bd66a, 148 macros)", "731,588", "+24.7", "-1.5", 321.4, "``credit_o[59]``", "214.4 (``phase_i``)", "1,119", "2,423"
   "``rsf_transfer`` (71647bc)", "643,399", "+172.7", "+36.6", 302.8, "``ecc_corrected_o``", "none", "1,634", "1,956"
   "``rsf_central_module``", "74,298", "+250.9", "+35.8", 118.1, "``err_o[0]``", "none", 400, 346
   "``rsf_output_buffer_desc`` (e997c01, 32 macros)", "52,289", "+142.4", "+1.1", 297.6, "``desc_valid_o[1]``", "none", 321, 408
   "``rsf_egress_port`` (e997c01)", "31,577", "+304.1", "+35.2", 557.2, "``m_axis_tdata_o[150]``", "none", 144, 218
   "``rsf_pkt_reassembly`` (e997c01, 18 macros)", "26,845", "+292.0", "+9.3", 844.5, "``m_axis_tkeep_o[1]``", "none", 158, 232
   "``rsf_fault_manager`` (6573715)", "25,270", "+349.0", "+36.6", 227.0, "``mask_next_o[1]``", "511.0 (``reg_req_i`` to ``mask_next_o``)", 75, 248
   "``rsf_output_buffer_pkt`` (d7d06a0, 256 macros)", "1,515,278", "+191.3", "+1.1", 426.5, "``read_ready_o[5]``", "none", "1,475", "3,886"
   "``rsf_pkt_segmenter`` (6573715)", "17,322", "+1,013.0", "+40.2", 313.8, "``s_axis_tready_o``", "191.9 (``im_reset_i``)", 53, 187
   "``rsf_pkt_reg_area`` (6573715)", "15,499", "+1,272.6", "+32.9", 256.0, "``reasm_req_o[1000]``", "none", 47, 167
   "``rsf_input_arbiter`` (e1a200a)", "13,917", "+97.8", "+36.2", "1,311.3", "``req_o[47]``", "1,152.2 (``cnf_i`` to ``req_o``)", 60, 198
   "``rsf_ingress_port`` (6573715)", "12,656", "+672.2", "+36.9", 392.0, "``admit_o``", "246.2 (``port_index_i``)", 30, 176
   "``rsf_control_network`` (e1a200a)", "6,821", "+47.5", "+42.9", 202.5, "``im_xoff_o[100]``", "none", 31, 169
   "``rsf_mcast_table`` (6573715, 40 macros)", "4,167", "+868.7", "+34.4", 411.2, "``lookup_map_o[130]``", "none", 20, 162
   "``rsf_regs``", "3,821", "+1,296.2", "+32.9", 419.2, "``cm_req_o[299]``", "none", 47, 162
   "``rsf_output_arbiter`` (e1a200a)", "2,697", "+384.0", "+36.5", 912.5, "``gnt_o[13]``", "866.0 (``req_i`` to ``gnt_o``)", 25, 168
   "``rsf_link_delay``", "1,611", "+1,628.2", "+30.8", 131.8, "``beat_o[0]``", "none", 56, 159
   "``rsf_fault_inject``", "1,067", "+1,130.1", "+42.8", 354.0, "``om_ram_o[11]``", "189.9 (``phase_i``)", 50, 161
   "``rsf_link_inject``", 373, "+1,169.7", "+115.1", "none", "", "150.3 (``silent_i``)", 30, 158
   "``rsf_slot_timer``", 74, "+1,601.7", "+38.1", 158.3, "``phase_o[0]``", "none", 46, 157
   "``rsf_reset_sync``", 5, "+1,643.6", "+34.3", 116.4, "``rst_no``", "none", 44, 157

The arbiters and the control network are timed against the split budgets,
so their setup column already checks the message ports. The fault manager's
setup is that of ``mask_next_o`` against its 1,300 ps, and the ingress
port's that of ``mask_next_i`` from 1,300 ps. The ingress port's feedthrough
comes from ``port_index_i``, which is a constant in the fabric. Every other
feedthrough is within its 1,320 ps.

Several outputs reach their receiver through logic of a wrapper or of the
core that no unit run times: the register decode and response select of the
input and output modules, the error ORs, the input module's mask gates (one on
the mask, one on the next mask), the core's port hold gate and the link match
of the error injection. The links from the input modules and central modules
also pass the link injection, whose 143.1 ps from ``beat_i`` to ``beat_o`` is
charged to the sender in the table. An output fed by the phase adds the slot
timer's 158.3 ps to its feedthrough, and the table uses that sum where it is
the later arrival.

.. csv-table:: Output arrivals against the receiver's budget, cell and packet builds
   :header: "unit", "output", "arrival", "receiver", "budget", "fits"

   "``rsf_slot_timer``", "``phase_o``, ``slot_o``", 158.3, "every unit with ``phase_i`` or ``slot_i``, top ``phase_o``", 440, "yes"
   "``rsf_reset_sync``", "``rst_no``", 116.4, "asynchronous resets and reset gates, top ``rst_no``", "untimed before layout", "n/a"
   "``rsf_regs``", "``ctrl_o``", 135.9, "input and output module units, reassembly, top ``ctrl_o``", 440, "yes"
   "``rsf_regs``", "``fm_req_o``, ``cn_req_o``, ``mc_req_o``, ``inj_req_o``", 394.3, "fault manager, control network, multicast tables, fault injection", 440, "yes"
   "``rsf_regs``", "``cm_req_o``", 419.2, "central modules", 440, "yes"
   "``rsf_regs``", "``im_req_o``, ``om_req_o``", 419.2, "module units through the register decode", 440, "yes, 20.8 ps left for the decode"
   "``rsf_regs``", "``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o``", 201.6, "top ports (packet build through the read select)", "top port", "n/a"
   "``rsf_fault_manager``", "``mask_o``, ``im_active_o``", 149.1, "central modules, output arbiters, input module units through the mask gate", 440, "yes"
   "``rsf_fault_manager``", "``mask_next_o``, ``im_active_next_o``", "549.4 (phase), 905.3 (``fm_req_o`` 394.3 + 511.0)", "ingress ports through the next-mask gate", "1,300", "yes"
   "``rsf_fault_manager``", "``cm_rst_no``, ``im_rst_no``, ``om_rst_no``", 166.7, "reset gates, top ``im_reset_o``, segmenters (packet build)", "440 at the segmenters", "yes"
   "``rsf_fault_manager``", "``epoch_o``, ``irq_o``, ``reg_rsp_o``", 162.3, "transfer stages, register block", 440, "yes"
   "``rsf_fault_inject``", "``link_hit_o`` and the link fields", 299.6, "link injections through the link match", "440 - 127.2", "yes, 13.2 ps left for the match"
   "``rsf_fault_inject``", "``setup_hit_o``, ``setup_im_o``, ``setup_cm_o``", 331.4, "central modules through the setup parity flip", 440, "yes"
   "``rsf_fault_inject``", "``cm_fail_o``, ``cm_silent_o``", 140.9, "link injections", "440 - 150.3", "yes"
   "``rsf_fault_inject``", "``msg_inject_o``", 274.2, "control network", 440, "yes"
   "``rsf_fault_inject``", "``im_ram_o``, ``om_ram_o``", 354.0, "input and output buffers", 440, "yes"
   "``rsf_control_network``", "message outputs and ``im_xoff_o``", 202.5, "input and output arbiters", 350, "yes"
   "``rsf_control_network``", "``reg_rsp_o``", 118.1, "register block", 440, "yes"
   "``rsf_central_module``", "``out_o``", 118.1, "output buffers through the link injection", "440 - 143.1", "yes"
   "``rsf_central_module``", "``reg_rsp_o``, ``err_o``", 118.1, "register block, fault manager", 440, "yes"
   "``rsf_link_delay``", "``beat_o``", 131.8, "output buffers", 440, "yes"
   "``rsf_ingress_port``", "``admit_o``", 392.0, "input buffer", 440, "yes"
   "``rsf_ingress_port``", "``cell_o``", 265.6, "input buffer", 440, "yes"
   "``rsf_ingress_port``", "``cell_valid_o``", 245.6, "input buffer", 440, "yes"
   "``rsf_ingress_port``", "``lookup_group_o``", 305.1, "multicast table", 440, "yes"
   "``rsf_ingress_port``", "``lookup_valid_o``", 246.2, "multicast table", 440, "yes"
   "``rsf_ingress_port``", "``reg_rsp_o``", 118.1, "register block through the response select", 440, "yes"
   "``rsf_ingress_port``", "``s_axis_tready_o``", 329.9, "top ``cell_tready_o`` through the port hold gate (the segmenter takes the ready halves)", "top port", "n/a"
   "``rsf_mcast_table``", "``lookup_map_o``", 411.2, "ingress ports", 440, "yes"
   "``rsf_mcast_table``", "``reg_rsp_o``", 370.8, "register block", 440, "yes"
   "``rsf_input_buffer``", "every output", 321.4, "ingress ports, input arbiter, transfer stage, fault manager through ``err_o``, register block through the response select", 440, "yes"
   "``rsf_input_arbiter``", "``req_o``", "1,502.2 (``cnf_i`` at its 350 ps)", "control network", "1,600", "yes"
   "``rsf_input_arbiter``", "``acc_o``", 837.5, "control network", "1,600", "yes"
   "``rsf_input_arbiter``", "``plan_valid_o``", 118.1, "input buffer", 440, "yes"
   "``rsf_input_arbiter``", "``plan_o``", 135.9, "input buffer", 440, "yes"
   "``rsf_output_arbiter``", "``gnt_o``", "1,216.0 (``req_i`` at its 350 ps)", "control network", "1,600", "yes"
   "``rsf_output_arbiter``", "``cnf_o``", 512.9, "control network", "1,600", "yes"
   "``rsf_input_arbiter``, ``rsf_output_arbiter``", "``reg_rsp_o``, ``parity_error_o``", 118.1, "register block, fault manager", 440, "yes"
   "``rsf_transfer``", "``direct_o``, ``cm_o``, ``cm_setup_o``, ``reg_rsp_o``", 118.1, "link injections, central modules, register block", "440, 440 - 143.1 on the links", "yes"
   "``rsf_transfer``", "``ecc_corrected_o``, ``ecc_drop_o``", 302.8, "fault manager through the input module's ``err_o``", 440, "yes"
   "``rsf_output_buffer``", "``beat_data_o``, ``beat_side_o``", 107.6, "egress ports", 440, "yes"
   "``rsf_output_buffer``", "``beat_valid_o``, ``beat_last_o``", 292.7, "egress ports", 440, "yes"
   "``rsf_output_buffer``", "``xoff_o``, ``drained_o``, ``err_o``, ``reg_rsp_o``", 139.0, "control network, fault manager, register block", 440, "yes"
   "``rsf_egress_port``", "``beat_ready_o``", 381.5, "output buffer", 440, "yes"
   "``rsf_egress_port``", "``idle_o``, ``reg_rsp_o``", 252.8, "fault manager through the drained AND, register block", 440, "yes"
   "``rsf_egress_port``", "``m_axis_tdata_o``, ``m_axis_tlast_o``", 539.4, "top ports", "top port", "n/a"
   "``rsf_egress_port``", "``m_axis_tuser_o``, ``m_axis_tvalid_o``", 410.4, "top ports", "top port", "n/a"
   "``rsf_pkt_segmenter``", "``cell_tdata_o``", 107.6, "ingress ports", 440, "yes"
   "``rsf_pkt_segmenter``", "``cell_tvalid_o``, ``cell_tlast_o``", 242.6, "ingress ports, ``tvalid`` through the port hold gate", 440, "yes"
   "``rsf_pkt_segmenter``", "``reg_rsp_o``", 118.1, "packet register area", 440, "yes"
   "``rsf_pkt_segmenter``", "``s_axis_tready_o``", 313.8, "top ports", "top port", "n/a"
   "``rsf_pkt_reg_area``", "``seg_req_o``, ``reasm_req_o``", 256.0, "segmenters, reassembly units", 440, "yes"
   "``rsf_pkt_reg_area``", "``prdata_o``, ``pready_o``, ``pslverr_o``", 140.2, "top ports through the read select", "top port", "n/a"
   "``rsf_pkt_reassembly``", "``desc_ready_o``, ``read_*``, ``release_*``, ``beat_ready_o``", 305.5, "packet output buffer", 440, "yes"
   "``rsf_pkt_reassembly``", "``reg_rsp_o``", 118.1, "packet register area", 440, "yes"
   "``rsf_pkt_reassembly``", "``m_axis_*``", 841.1, "top ports", "top port", "n/a"
   "``rsf_output_buffer_desc``", "``desc_valid_o``, ``desc_o``", 305.5, "reassembly units", 440, "yes"
   "``rsf_output_buffer_pkt``", "``read_ready_o``", 426.5, "reassembly units", 440, "yes"
   "``rsf_output_buffer_pkt``", "``release_ready_o``", 204.2, "reassembly units", 440, "yes"
   "``rsf_output_buffer_pkt``", "``desc_valid_o``, ``desc_o``", 279.8, "reassembly units", 440, "yes"
   "``rsf_output_buffer_pkt``", "beat, xoff, error and register outputs", 292.7, "as for the output buffer", 440, "yes"
   "``rsf_output_buffer_desc`` (e997c01)", "``dequeue_o``, ``start_cls_o``, ``held_o``, ``head_parity_error_o``", "297.6 or less", "inside the packet output buffer", 440, "yes"

The arbiters' message outputs are given from their message inputs at the
350 ps of the split, and the input arbiter's ``acc_o`` with the phase
feedthrough.

These arrivals are taken before placement, from an ideal clock. After layout
every flop launches later by its clock insertion, at WC 142.3 ps in the
control network, 319 ps in the packet reassembly and 370 ps in the central
module, so an output more than a gate or two behind a flop
misses 440 ps there even when it fits here. The release rule of ``make pnr``
checks the arrivals after layout (Layout results). The rows of the ingress
port, egress port and segmenter are of their RTL before their outputs were
moved onto flops.

The packet output buffer's ``read_ready_o`` and ``release_ready_o`` leave a
flop now. The group pick of the descriptor read plan runs in phase 0 on the
requests and addresses being latched and is registered for phase 1, which
is what the old pick saw, because a requester holds valid and address until
its grant. ``read_ready_o`` arrives at 229.5 to 426.5 ps by port, the
spread being the fanout of the grant flop into the plan windows, so it fits
with only 13.5 ps to spare (a ready flop of its own per port would widen
that). ``release_ready_o`` arrives at 175.5 to 204.2 ps.

How the misses were closed
^^^^^^^^^^^^^^^^^^^^^^^^^^

Fourteen outputs missed their budget on f635961, the input buffer's run
on 22dfe37 added three more and a setup miss, and the packet output
buffer's run on 71647bc two more. Each of these was closed without
a cycle at a functional port, and each new register has an assertion that compares
it with the expression it replaced. The unit notes describe each change.

.. csv-table:: Outputs that missed, before and after
   :header: "output", "before", "after", "change"

   "``rsf_input_arbiter`` ``req_o``, ``acc_o``", "1,212.1, 889.1", "1,311.3, 837.5", "split budget of the arbitration round (Constraints)"
   "``rsf_output_arbiter`` ``gnt_o``, ``cnf_o``", "984.1, 529.7", "984.1, 512.9", "as above"
   "``rsf_input_arbiter`` ``plan_valid_o``", 500.8, 118.1, "loaded in phase 0 from the values the plan takes at that edge"
   "``rsf_ingress_port`` ``admit_o``", 597.9, 392.0, "path checks per buffer, the admission rule and guard merged a cycle ahead, the path and usable sets registered from the next mask"
   "``rsf_ingress_port`` ``cell_o``, ``lookup_group_o``", "469.0, 470.4", "265.6, 305.1", "copies of the read pointer for each slice and for the lookup"
   "``rsf_mcast_table`` ``lookup_map_o``", 454.1, 411.2, "a clear flop per port, so the read data needs no buffer tree"
   "``rsf_pkt_segmenter`` ``cell_tdata_o``", 585.2, 107.6, "the beat picked a cycle ahead into a register"
   "``rsf_pkt_reg_area`` ``seg_req_o``, ``reasm_req_o``", 715.9, 256.0, "a valid flop per unit and a copy of the request fields per module"
   "``rsf_transfer`` ``ecc_drop_o``", 890.3, 118.1, "the drop pulse registered in phase 2 from the flags of the next slot"
   "``rsf_output_buffer`` ``beat_data_o``, ``beat_side_o``", 488.8, 107.6, "the port beat picked a cycle ahead into a register"
   "``rsf_input_buffer`` ``parity_error_o``", "1,405.6", 212.4, "the checks of pointers that only an upset can break registered"
   "``rsf_input_buffer`` ``frozen_o``, ``write_drop_o``", "507.4, 522.5", "134.0, 118.1", "a copy of the freeze flop, a drop flag of its own"
   "``rsf_input_buffer`` setup", "-59.3", "+24.7", "the markers taken in phase 2 registered, the item heads moved in phase 3"
   "``rsf_output_buffer_pkt`` ``read_ready_o``, ``release_ready_o``", "1,287.2, 1,237.3", "426.5, 204.2", "the group pick of the descriptor read plan a cycle ahead into a register"

The arbitration messages keep their one-cycle hops, so they fit only because
the specification gives them their own split (Port timing). The control
network leaves 47.5 ps and the input arbiter 97.8 ps of that split, and the
input arbiter's margin moved by 69 ps with a small RTL change, so it must be
checked again after any change there.

Two changes are visible at all. A parity error of an input-buffer page or
free-list pointer, which no input and no injection can cause, now freezes the
buffer one cycle later (Input buffer, Pointer parity and freeze). The
segmenter's ``cell_tdata_o`` is defined only while ``cell_tvalid_o`` is high,
as AXI4-Stream allows.

Some outputs over 440 ps have no unit receiver. The egress port's
``m_axis_tdata_o`` and ``m_axis_tlast_o`` (539.4 ps, from ``slot_ready_q``
through the beat select) and the reassembly unit's ``m_axis_*`` (841.1 ps,
from ``u_send.send_sel_q`` through the send select) are top-level ports, and
their budget is set by whatever sits outside the die. The descriptor block's
``held_o``, ``head_parity_error_o`` and ``dequeue_o`` arrived at 943.2, 747.7
and 655.1 ps before they were registered in the block, and now leave flops
(e997c01, worst output of the block 297.6 ps).

Logic between units
^^^^^^^^^^^^^^^^^^^

The unit runs do not see the gates that the wrappers and the core put between
units. ``scripts/glue_timing BUILD`` times them at full size. It elaborates
``rsf_fabric`` with the 17 units of ``scripts/synth`` as black boxes (stubs of
their port lists, because slang cannot leave a module with type parameters
unelaborated), maps what remains (13,224 cells) at the slow corner with the
flow's speed script and no repair, and times it with every unit output
arriving at its budget (440 ps, or the split of the arbitration messages and
the next mask) and every unit input required at its budget. With
``GLUE_ARRIVALS=measured`` the unit outputs arrive instead at the worst
arrival of their unit in the table above. The link injection's inputs are
required 150.3 ps early, its feedthrough. The run takes about 1.5 minutes and
1.6 GB and fails on negative slack or a missing report line.

The specification's split leaves no time for a gate between units, so at the
budget arrivals every gate there fails (-387.5 ps worst, 70,056 endpoints, on
083b798). With the measured arrivals 887 endpoints still fail:

.. csv-table:: Logic between units that misses, ``scripts/glue_timing`` with ``GLUE_ARRIVALS=measured``, 083b798
   :header: "logic", "from", "to", "slack (ps)", "endpoints"

   "link match of the error injection", "fault injection ``link_*_o``", "link injection ``hit_i``", -247.1, 176
   "register decode, ports", "``rsf_regs`` ``om_req_o``, ``im_req_o``", "egress and ingress ``reg_req_i``", "-192.5, -158.2", ""
   "setup parity flip", "fault injection ``setup_im_o``, ``setup_hit_o``", "CM ``setup_i``", -155.7, 56
   "register decode, other units", "``rsf_regs`` ``im_req_o``, ``om_req_o``", "buffers, arbiters, transfer ``reg_req_i``", "-100.1 to -84.0", ""
   "port hold gate", "top ``s_axis_tvalid_i``", "ingress ``s_axis_tvalid_i``", -36.5, ""
   "response select", "unit ``reg_rsp_o``", "``rsf_regs`` ``im_rsp_i``", -29.6, ""
   "link bits", "fault injection ``link_bit_o``", "link injection", -9.9, 352

The mask gate of each IM passes with the measured arrivals (+27.5 ps) but
not at the budget (-263.4 ps), and so does the next-mask gate. The wires of
the links and of the arbitration messages meet with no slack to spare, as
they must. The run has no timing repair, so its gate delays are pessimistic,
it folds each input bus into one start point, it leaves hold, the packet
build and the feedthroughs inside units untimed, and some measured arrivals
are of older revisions. Each miss above needs its gate moved into a unit,
behind a flop loaded a cycle ahead or into the receiver's input cone, and
none has been moved yet.

Full-size figure
----------------

The cell fabric sums to 25,058,762 cells and 5,608,269.6 square microns over
the instances of the full-size table (``make synth``). The output buffers
give 10,407,432 cells, followed by the input buffers (5,852,704) and the
transfer stages (5,147,192). The sum is worked out by hand from the table,
because ``scripts/synth`` prints ``fabric_sum`` only when every unit finishes
in one run.

Every module of ``rtl/rsf_fabric.f`` is one of the modules of the table or a
submodule of one, except the wrappers ``rsf_input_module``,
``rsf_output_module`` and ``rsf_fabric`` and the 23 reset gates of the module
restarts (``rsf_reset_gate``), which are not counted. ``rsf_link_inject`` has
176 instances, one on every direct link and one on each side of every CM.

Layout
------

Each unit of the layout build (``rsf_fabric_layout``, 4 modules of 4 ports,
3 CMs, 256-cell buffers) is laid out alone. ``make pnr`` runs
``scripts/pnr build/pnr`` and then ``make gate``, and
``make pnr PNR_UNITS="..."`` lays out a chosen set.

- ``syn/config.mk`` takes ``RSF_CFG`` and passes it to slang as
  ``-G CFG=rsf_pkg::RSF_CFG_LAYOUT``. Without it a unit elaborates at full
  size, as in ``make synth``.
- The flow runs from synthesis to ``finish`` with the fakeram LEFs and
  libraries, both corners, a macro halo of 2 um and the GDS merge with empty
  fakeram cells. The core is sized for 40% utilization and placed at 0.60
  density. Units are flat and use the speed script, and the large modules
  keep the settings they have in synthesis.
- ``syn/hold_buffers.tcl`` raises the flow's limit on hold buffers from 20%
  of the instances to 100%, and is sourced before clock tree synthesis and
  before global routing.
- ``syn/final_corners.tcl`` runs after the flow's final report and writes the
  worst slack and total negative slack of setup and hold at each corner,
  whether every net is routed, and the worst setup path at WC and hold path
  at BC to ``6_corners.rpt``, and every endpoint that misses setup at WC
  to ``6_endpoints_WC.rpt``. The flow's own report gives only the worse
  corner.
- ``scripts/pnr_report`` prints these figures with the area, utilization,
  cell count without fill and tap cells, and the DRC and antenna counts of
  the detailed router. It fails when a file or a line it reads is missing and
  when a unit misses the release rule, and then prints the worst paths.
- A run gets 12 GB of virtual memory (``PNR_MEMORY_LIMIT_GB``), 14,400 s of
  wall time (``PNR_TIMEOUT``) and two cores (``PNR_CORES``). A finished unit
  is only reported again on a later call unless ``PNR_RERUN=1`` is given.

The release rule for a unit is every net routed, no DRC or antenna violation
after detailed routing, and no negative setup or hold slack at either
corner, all at 2.2 ns.

Layout results
~~~~~~~~~~~~~~

Slack is in picoseconds after detailed routing, with parasitics estimated
from the global route. Cells exclude fill and tap cells, and area is that of
the placed cells in square microns. Every row comes from
``make pnr PNR_UNITS=MODULE`` (``scripts/pnr BUILD MODULE``). Peak is the
largest resident memory of any flow step. The last column gives the
revision the unit was laid out on. The values of each unit's constraints are
unchanged since the revision in its row, and so is its RTL, except for two
changes in 704e728 that leave the synthesized logic the same. The
reassembly lists lost two port copies of their valids, which synthesis had
merged with the original flops, and the egress port lost one assertion.
Every unit was laid out from a copy of main with no other layout beside it,
but the rows of ac8d096 and later shared the machine with simulations, so their minutes are
long. Rows marked "earlier constraints" were laid out under constraints that
did not check the unit rule of Constraints, so their slack does not show that
rule and the unit has to be laid out again.

.. csv-table:: Units of the layout build, ``make pnr``
   :header: "unit", "cells", "area", "util.", "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "antenna", "release rule", "minutes", "peak GB", "RTL and SDC"

   "``rsf_reset_sync``", 16, 3, "15%", "+157.0", "+47.4", "+307.8", "+27.8", 0, 0, "met", 1, 0.9, "ac8d096"
   "``rsf_slot_timer``", 144, 18, "61%", "+138.9", "+44.8", "+303.6", "+13.8", 0, 0, "met", 2, 0.9, "ac8d096"
   "``rsf_link_inject``", "1,006", 93, "21%", "+3.0", "+78.7", "+100.0", "+39.1", 0, 0, "met (third run)", 4, 1.1, "ac8d096"
   "``rsf_fault_inject``", "1,455", 183, "47%", "-47.4", "+29.8", "+109.1", "+11.8", 0, 0, "not met (second run)", 5, 1.3, "ac8d096"
   "``rsf_output_arbiter``", "1,551", 194, "47%", "+153.1", "+33.9", "+309.5", "+13.2", 0, 0, "met", 11, 1.3, "ac8d096"
   "``rsf_link_delay``", "3,581", 438, "60%", "+140.2", "+28.2", "+300.8", "+20.1", 0, 0, "met", 6, 1.6, "ac8d096"
   "``rsf_regs``", "4,089", 448, "32%", "+15.9", "+23.4", "+237.2", "+27.4", 0, 0, "met (third run)", 10, 2.4, "9e1dff0"
   "``rsf_control_network``", "4,886", 577, "56%", "+17.1", "+28.7", "+193.0", "+23.5", 0, 0, "met", 10, 3.7, "ac8d096"
   "``rsf_pkt_reg_area``", "5,993", 575, "8%", "+36.1", "+40.1", "+239.6", "+28.0", 0, 0, "met", 13, 4.3, "ac8d096"
   "``rsf_input_arbiter``", "7,694", 922, "43%", "+151.6", "+40.5", "+296.4", "+25.5", 0, 0, "met", 16, 5.7, "ac8d096"
   "``rsf_fault_manager``", "13,643", "1,750", "45%", "+66.5", "+52.1", "+255.4", "+35.7", 0, 0, "met", 31, 4.3, "ac8d096"
   "``rsf_ingress_port``", "15,037", "2,103", "44%", "+59.8", "+40.6", "+253.0", "+37.2", 0, 0, "met (second run)", 21, 5.3, "48ec1e4"
   "``rsf_pkt_segmenter``", "17,601", "2,681", "42%", "+97.4", "+52.2", "+258.3", "+41.0", 0, 0, "met (second run)", 46, 7.3, "48ec1e4"
   "``rsf_egress_port``", "31,129", "4,653", "34%", "+55.6", "+80.3", "+232.3", "+35.8", 0, 0, "met", 130, 11.2, "fac96d0"
   "``rsf_central_module``", "39,460", "5,304", "24%", "-218.8", "+83.8", "-7.9", "+38.2", 0, 0, "not met (first run, then four clock tree settings), ``out_o``", 67, 17.7, "48ec1e4"
   "``rsf_pkt_reassembly`` (18 macros)", "43,019", "6,584", "44%", "-24.9", "+80.1", "+192.1", "+22.3", 0, 0, "not met (second run), ``reg_rsp_o``", 166, 13.0, "91784cf"
   "``rsf_mcast_table`` (40 macros)", , , , "-1,281.5 after global routing", "+80.9", "-714.5", "+38.9", , , "not met, ``lookup_map_o``, not routed in detail", 25, , "9f1c3af"
   "``rsf_output_buffer_desc`` (8 macros)", "20,888", "4,922", "47%", "+4.9", "+83.0", "+204.9", "+24.2", 0, 0, "met (second run)", 146, 7.4, "c30bab9"
   "``rsf_pkt_hold``", , , , , , , , , , "not laid out, 87,895 cells, too large for one run", , ,
   "``rsf_input_buffer``", , , , , , , , , , "by submodule (Layout by submodule)", , ,
   "``rsf_transfer``", , , , , , , , , , "by submodule", , ,
   "``rsf_output_buffer``", , , , , , , , , , "by submodule", , ,

Under the unit rule every output is part of the setup and hold figures.
The first runs under it showed these misses:

- ``rsf_slot_timer`` held ``slot_o`` 4.3 ps short of the 100 ps at BC after
  detailed routing, where hold repair had found no violation on the global
  route. Hold is now repaired to 20 ps of slack (``HOLD_SLACK_MARGIN`` in
  ``syn/config.mk``), and every unit of this revision meets hold with that.
- ``rsf_link_inject`` had no time at all while its inputs kept 440 ps
  (-207.9 ps). With a share of 160 ps it missed by 31.6 ps on ``silent_i``,
  which fans out to every bit of the beat, and with 200 ps it meets with
  +3.0 ps (specification, Port timing).
- ``rsf_fault_inject`` drove ``link_hit_o`` and the other hits from the phase
  input (-323.9 ps). The hits are now loaded a cycle ahead into flops. On the
  second run ``cm_fail_o``, a flop wired straight to its port, arrives at
  287 ps against the link controls' 240 ps (-47.4 ps), so the unit does not
  meet the rule (Known issues in the README). With its ports left unbuffered
  (``DONT_BUFFER_PORTS=1``, RTL and SDC of 454d52f) each flop drives its port
  wire itself, and the unit misses by 51.9 ps on ``link_a_o`` with more
  outputs late, so the flow keeps its port buffers.
- ``rsf_egress_port``, with its line stage on the fabric reset, missed by
  154.9 ps at WC on ``beat_ready_o`` (flop, then four gates), by 111.7 ps on
  ``idle_o`` and by 10.9 ps on ``stalled_o``, a flop whose internal load put
  two buffers in front of the port. ``beat_ready_o`` and ``stalled_o`` now
  leave flops that drive nothing else, loaded with the next value, and
  ``idle_o`` is one AND of two such flops (Ingress ports, multicast table
  and egress ports). The second run met with +48.9 ps, and the run of the port that keeps
  both slots through its OM's reset meets with +55.6 ps. The removal check
  of ``keep_rst_ni`` took 13 hold buffers at BC, and its recovery check is
  met with over 1,300 ps.
- ``rsf_ingress_port`` missed by 226.5 ps at WC on its first run. Six
  outputs were late: ``s_axis_tready_o`` (666.5 ps, through the take of
  ``cell_ready_i``), ``lookup_valid_o`` (632.0), ``admit_o`` (546.1),
  ``lookup_group_o`` (up to 492.7), ``cell_valid_o`` (476.1) and 386 bits of
  ``cell_o`` (452 to 468 ps, a select by the head pointer). Each now leaves a
  flop loaded with its next value, and the head cell always sits in store 0,
  so ``cell_o`` has no select. ``s_axis_tready_o`` leaves the die in the cell
  build, and in the packet build the segmenter forms its ready from the two
  registered halves and the input buffer's take. The second run meets with
  +59.8 ps.
- ``rsf_pkt_segmenter`` missed by 19.8 ps at WC on ``cell_tvalid_o``, a
  select by ``send_sel_q``. It and ``cell_tlast_o`` now leave flops loaded a
  cycle ahead, and the second run meets with +97.4 ps.
- ``rsf_pkt_reassembly`` missed by 155.0 ps at WC on its first run under the
  rule. Seven outputs to the packet output buffer and the register area were
  late: ``desc_ready_o`` (from ``phase_i``, -155.0 ps), ``beat_ready_o``
  (-136.8), ``stalled_o`` (-47.1), ``reg_rsp_o`` (-28.7), ``read_valid_o``
  (-5.7), ``release_addr_o`` (-5.2) and ``read_addr_o`` (-3.6). The ready
  outputs and ``stalled_o`` now leave flops loaded with the next value, and
  the second run misses by 24.9 ps, only on outputs wired straight from
  flops: 20 bits of ``reg_rsp_o`` (-1.1 to -24.9), ``desc_ready_o`` (-3.7)
  and ``release_valid_o`` (-0.3). The clock reaches the response flops
  through six levels of ``BUFx24`` at 319 ps at WC, and the flop takes
  97 ps more, so the port has about 24 ps for its wire (``6_endpoints_WC.rpt``,
  and the path re-timed on the routed layout). The unit is listed
  (Known issues in the README).
- ``rsf_central_module`` missed by 218.8 ps at WC on ``out_o`` on its first
  run (48ec1e4). Every bit of ``out_o`` is a flop wired to its port, due by
  the 240 ps of the links. With the flow's defaults the clock reaches the
  worst of those flops through a root buffer and four levels of ``BUFx24``
  in 370 ps at WC, and the flop takes 127 ps more. We ran the flow's clock tree step again on the
  unit's placement (454d52f, ``SKIP_CTS_REPAIR_TIMING=1``) with four other
  tree settings and timed ``out_o`` with placement parasitics. The defaults
  gave -331.5 ps at WC, clusters of at most 50 sinks within 100 um gave
  -326.4 ps, 80 sinks within 150 um -333.1 ps, 30 sinks within 60 um
  -365.8 ps and a buffer every 100 um -491.8 ps. The clock at the worst
  flop took 348 to 518 ps. No tree setting brings the clock inside the
  budget, so the unit was not laid out again and is listed
  (Known issues in the README).
- ``rsf_regs`` decoded each unit's request valid after the area and module
  flops (``cm_req_o``, -23.3 ps). Each valid now leaves a flop of its own,
  decoded when the request is taken, and the third run, on 9e1dff0, meets
  with +15.9 ps.

The control network missed on its first run under the arbitration split,
by -12.3 ps at WC (TNS -48.7 ps), on a confirm output: its flops launch one
clock insertion late after clock tree synthesis (142.3 ps at WC), and the
output left at 312.3 ps against a split of 300 ps. With the network's side of
the split at 350 ps the second run met, with its worst path again an output
(``im_xoff_o``, +38.4 ps).

Under the earlier constraints the packet reassembly unit took 5,433 repair
buffers, and its detailed router grew to 13.5 GB and needed 111 minutes.
Under the unit rule it took 6,310 and 77 minutes on three cores. The fault
manager was laid out again with its next-mask outputs and meets the rule. The fault manager's setup margin fell from +896.0 to
+273.2 ps at WC with the next-mask outputs and their split; we have not
traced its worst path, which the flow's corner report does not give.

The descriptor block registers ``held_o``, the sum of the held counts of its
ports, picks the dequeues and the head parity verdict a cycle ahead, and
loads the flop of ``desc_valid_o`` with the next count's test for empty.
Computed behind logic, the two outputs miss the unit rule, ``held_o`` by
535.7 ps (48ec1e4) and ``desc_valid_o``, an OR of the FIFO count, by 51.4 ps
after global routing (6d9d59f). With its outputs on flops the block meets the rule on
c30bab9 with +4.9 ps at WC, 8,160 repair buffers and 146 minutes on a
machine shared with simulations. Under the earlier constraints it met the
rule with 5,263 repair buffers and +0.6 ps of hold at BC.

The seven smallest units gave the same figures to the digit as their layout
on abece1f, and six of them (all but the output arbiter) gave them again when
they were laid out once more on this revision for their netlists. Their
thinnest hold margins are at BC, in the fault injection (+11.8 ps), output
arbiter (+13.2 ps) and slot timer (+13.8 ps). Some units get
their own floorplan in ``scripts/pnr``: a larger core for the reset
synchronizer (5%), so that a flop fits in a row, and for the units with many
pins (link injection 10%, register block 25%, packet register area 6%). The
egress port and central module have dies sized for their pins in
``syn/config.mk`` (120 um with pins at least 9 tracks apart, and 150 um with
pins at least 3 tracks apart and a placement density of 0.45), with pins on
all four sides.

The control network, packet register area and central module had run out of
memory when they shared the machine with other layouts (4 GB, 2 GB and
11 GB), and the egress port's run had been stopped in detailed routing.
Alone, with a limit of 18 to 21 GB, the control network, packet register
area and egress port meet the rule, and the central module routes with no
violation but misses setup on ``out_o`` (above). The egress
port's detailed router reached 11.2 GB and went from 7,543 violations after
its first iteration to none after its seventh. The
central module took 8,974 repair buffers, 4,248 of them ``HB4xp67`` hold
buffers that clock tree synthesis put in front of its registered inputs. Its detailed router grew to
15.4 GB in the first iteration (7,374 violations) and then converged in four
more iterations to none, so it needs a machine with about 17 GB free.

The multicast table does not meet the rule:

- ``rsf_mcast_table`` had placed its 40 macros with 4 um channels that their
  2 um halos cover, so a repair buffer placed there could not be legalized,
  and clock tree synthesis failed on its own legalization. Its macros are
  now spaced by the platform's 10 um halo with 2 um blocked, on a core of
  15% utilization (80,878 um2) because the spaced macros did not fit the
  default core. Placement, clock tree synthesis and global routing then
  pass, with +1.6 ps of setup and +39.5 ps of hold and no overflow after
  global routing over 625 mm of wire, but the detailed router ran out of
  its 14 GB within four minutes. A first try at 40% stopped in macro
  placement. Both runs were under the earlier constraints. Under the unit
  rule a run to global routing (``PNR_TARGET=grt``, 9f1c3af, 25 minutes)
  gives -1,281.5 ps at WC and -714.5 ps at BC, +80.9 and +38.9 ps of hold,
  all on ``lookup_map_o``. Its read data leaves the spaced macros and
  arrives at 1,721.5 ps at WC against 411.2 ps before placement, so the
  table needs its outputs registered away from the macros before it can
  meet the rule. Detailed routing was not run.

Layout by submodule
~~~~~~~~~~~~~~~~~~~

The input buffer, the transfer stage, both output buffers and the hold store
are far beyond one run at the layout size, so they go to layout by their
submodules. We synthesized each distinct submodule alone at the layout size
(``RSF_CFG=RSF_CFG_LAYOUT scripts/synth``, 4 GB) and each parent flat with its
submodules as black boxes, whose cells less the black boxes are the parent's
own logic. A submodule synthesized alone keeps the logic that is constant
inside its parent (the output buffer's write rows have inputs for 16 link
slots and use 7), so these counts are higher than the earlier layout-size
figures of the parents. Black boxes cannot take type parameters, so the read
plans and the events block stay in the output buffers' own logic.

A submodule whose parent sets a parameter away from its default is laid out
through a wrapper in ``syn/`` that sets it the same way (``RSF_WRAPPERS`` in
``syn/config.mk``): the transfer stage's two kinds of transmit buffer, the
output buffer's row free list and the two read plans. The input buffer's ten
queues and the output buffer's transmit FIFOs of ports 1 to 3 differ only in
a number, so one wrapper each (``syn/rsf_input_buffer_queue_n.sv``,
``syn/rsf_output_buffer_tx_n.sv``) serves the design names
``rsf_input_buffer_queue_0`` to ``_9`` and ``rsf_output_buffer_tx_1`` to
``_3``, and takes its module name and number from defines that
``syn/config.mk`` sets. A Yosys equivalence check of each against its
instance in the parent, both at the layout size, proves all 13 equal, and
fails when a wrapper is compared with a neighbouring instance. Synthesized
alone at the layout size, a queue has 17,529 cells (+764.0 / +49.1 ps) and
the transmit FIFOs of ports 1 to 3 have 45,507, 45,397 and 47,413 cells
(port 0 gives 48,039 the same way, more than the 37,362 to 38,444 of the
table below, which we have not explained). The FIFOs get a 15% core for
their 5,695 pins. ``scripts/pnr BUILD SUBMODULE`` runs any submodule, and
``PNR_TARGET`` can stop a run at an earlier step.

.. csv-table:: Submodules at the layout size, cells of one instance
   :header: "block", "submodule", "instances", "cells", "fits one run"

   "input buffer", "``rsf_input_buffer_plan``", 1, "35,063", "yes"
   "", "``rsf_input_buffer_write``", 1, "13,638", "yes"
   "", "``rsf_input_buffer_queue`` (in the queues)", 10, "17,529", "yes, needs a wrapper per queue"
   "", "own logic of ``rsf_input_buffer_queues`` (4 register-file macros)", 1, "14,269", "yes"
   "", "``rsf_secded_enc`` (in the banks)", 16, 686, "yes"
   "", "own logic of ``rsf_input_buffer_banks`` (32 macros)", 1, "48,421", "no"
   "", "own logic of ``rsf_input_buffer``", 1, "5,261", "yes"
   "transfer stage", "``rsf_transfer_buffer`` of a direct link", 4, "11,682", "yes"
   "", "``rsf_transfer_buffer`` of a central link", 3, "11,644", "yes"
   "", "``rsf_transfer_stamps``", 1, "26,460", "yes"
   "", "``rsf_transfer_sync``", 1, "3,687", "yes"
   "", "``rsf_secded_dec``", 16, "1,477", "yes"
   "", "``rsf_crc32``", 7, "1,992", "yes"
   "", "own logic of ``rsf_transfer``", 1, "22,523", "yes"
   "output buffer", "``rsf_output_buffer_link`` (in the input block)", 7, "12,577", "yes"
   "", "``rsf_output_buffer_order`` (in the input block)", 4, "1,160", "yes"
   "", "own logic of ``rsf_output_buffer_input``", 1, "26,031", "yes"
   "", "``rsf_output_buffer_queue``", 8, "19,639", "yes"
   "", "``rsf_output_buffer_tx``", 4, "37,362 to 38,444", "yes, close to the limit, ports 1 to 3 need a wrapper"
   "", "``rsf_output_buffer_write_rows``", 1, "88,652", "no, it has no submodules"
   "", "``rsf_output_buffer_place``", 1, "4,847", "yes"
   "", "``rsf_output_buffer_free_list``", 4, "2,679", "yes"
   "", "``rsf_output_buffer_refs``", 4, "1,485", "yes"
   "", "``rsf_output_buffer_occupancy``", 1, "1,487", "yes"
   "", "``rsf_output_buffer_inject``", 1, "1,400", "yes"
   "", "``rsf_output_buffer_read_plan``", 1, "2,975", "yes"
   "", "``rsf_output_buffer_events``", 1, "6,378", "yes"
   "", "own logic of ``rsf_output_buffer`` (32 macros)", 1, "16,893", "yes"
   "packet output buffer", "``rsf_output_buffer_desc`` (8 register-file macros)", 1, "13,575", "yes"
   "", "``rsf_output_buffer_desc_plan``", 1, "4,210", "yes"
   "", "own logic of ``rsf_output_buffer_pkt`` (32 macros)", 1, "96,551", "no"
   "hold store", "``rsf_pkt_hold``, no submodules", 1, "87,895", "no"

The input buffer comes to 293,258 cells this way, the transfer stage to
171,906, the output buffer to about 553,639 and the packet output buffer to
about 646,872. The packet output buffer has the submodules of the cell build
otherwise. Four pieces do not fit one run and cannot be split without a
change of the RTL: the banks' own logic, the write rows, the packet output
buffer's own logic (mostly AND2, AO21 and buffers, a wide select whose
source we have not traced) and the hold store. The flow's hierarchical build,
in which the parents' own logic would be laid out around the hardened
submodules, needs a block configuration per parent and is not set up.

Most of a submodule's ports stay inside its unit, and several submodules
have paths from an input to an output with no register (the SECDED decoder,
the CRC, the reference and occupancy sums), which the unit arrival would
leave no time. The SDC therefore gives a submodule's outputs the budget the
parent's logic behind them needs: they must arrive 440 ps before the next
edge, so the parent keeps 440 ps behind the submodule as it has in front of
it. The unit rule applies where the parent's ports are. A few submodule
outputs are also unit outputs (the transmit FIFOs' beats, the write block's
ready, the occupancy block's xoff and drained), and these are timed under
the unit rule only in the parent's synthesis run (Unit boundaries), not
after layout. A parent's own logic around its submodules is not timed after
layout until the hierarchical build is set up.

We laid out the smallest submodules one at a time with ``scripts/pnr``, each
from a copy of the RTL of its time. The rows of ee5141e are under the
submodule budget above, and they meet the release rule. Under the unit rule
two of them had missed on a path from an input to an output, the reference
counts by 106.9 ps (``read_i`` to ``last_o``) and the occupancy block by
759.2 ps (``queue_count_i`` to ``queued_cells_o``), on d104b90. The read
plan and the injection block, which had missed the unit rule on 48ec1e4,
meet the release rule under the submodule budget on 454d52f, on a machine
shared with simulations, so their minutes are long. The rows marked
"earlier constraints" met the release rule under those constraints (Layout
results). The order check, the sync block and the write placement also met
the unit rule on 48ec1e4, whose figures were not kept.

.. csv-table:: Submodules laid out, ``scripts/pnr BUILD SUBMODULE``
   :header: "submodule", "cells", "area", "setup WC / BC", "hold WC / BC", "DRC, antenna", "minutes", "peak GB", "revision"

   "``rsf_output_buffer_order``", "1,180", 181, "+1,211.7 / +1,518.5", "+14.5 / +36.4", "0, 0", 3, 1.7, "earlier constraints"
   "``rsf_output_buffer_refs``", "1,464", 215, "+1,095.5 / +1,217.8", "+39.6 / +51.5", "0, 0", 9, 1.8, "ee5141e"
   "``rsf_output_buffer_occupancy``", "1,786", 213, "+429.6 / +906.0", "+49.8 / +14.9", "0, 0", 5, 1.6, "ee5141e"
   "``rsf_secded_dec``", "2,106", 280, "+378.0 / +898.4", "+82.1 / +38.5", "0, 0", 8, 1.3, "ee5141e"
   "``rsf_crc32``", "2,258", 352, "+758.1 / +1,059.8", "+173.6 / +81.0", "0, 0", 6, 1.4, "ee5141e"
   "``rsf_output_buffer_free_list_rows``", "2,652", 398, "+1,204.7 / +1,508.2", "+35.0 / +31.7", "0, 0", 17, 2.1, "ee5141e"
   "``rsf_output_buffer_read_plan_block`` (the read plan)", "3,928", 470, "+970.0 / +1,162.5", "+22.1 / +29.8", "0, 0", 48, 2.0, "454d52f"
   "``rsf_output_buffer_inject``", "1,477", 84, "+1,068.5 / +1,203.6", "+53.2 / +15.8", "0, 0", 7, 1.6, "454d52f"
   "``rsf_transfer_sync``", "4,010", 478, "+1,223.4 / +1,499.1", "+4.5 / +38.2", "0, 0", 8, 2.2, "earlier constraints"
   "``rsf_output_buffer_place``", "5,139", 624, "+645.6 / +1,262.4", "+13.1 / +35.6", "0, 0", 9, 3.7, "earlier constraints"

The injection block failed its first run in pin placement (1,381 pins for
1,364 places on the die of a 10% core) and met on a 5% core.

``scripts/gate_check units`` passes every one of these netlists (Gate-level
check). Those of ee5141e and 454d52f pass on both netlists on 9f1c3af, and
the others passed on their synthesized netlist when they were laid out.

Every other submodule of the table above and the own logic of every parent
is not laid out: in the input buffer all of it (293,258 cells), in the
transfer stage all but the 16 decoders, 7 CRC blocks and the sync block
(130,643 cells left), in the output buffer all but the order checks, reference counts,
occupancy, free lists, read plan, injection block and write placement (about
521,700 cells left), the whole packet output
buffer's own logic and its descriptor read plan, and the hold store. The
descriptor block is laid out as a unit (Layout results).

Layout-size synthesis
~~~~~~~~~~~~~~~~~~~~~

Every unit was also synthesized and timed alone at the layout size with
``RSF_CFG=RSF_CFG_LAYOUT scripts/synth BUILD MODULE...``, and the buffers and
transfer stage with ``SYNTH_LARGE_MEMORY_LIMIT_GB=8`` and the large ABC
script. The instance count is that of the layout build, with a link injection
on each of the 16 direct links and on both sides of the 12 central links.
The rows were taken under the earlier constraints, the units at cdc68b4 and
the buffers and transfer stage at b75b501. Both buffers have changed since,
and at full size they now meet 2.2 ns.

.. csv-table:: Units at the layout size, ``scripts/synth`` with ``RSF_CFG=RSF_CFG_LAYOUT``
   :header: "module", "instances", "cells", "area", "setup", "hold"

   "``rsf_output_buffer`` (32 macros)", 4, "687,879", "133,660.0", "-428.1", "+12.8"
   "``rsf_input_buffer`` (36 macros)", 4, "463,962", "102,422.8", "-269.1", "-1.5"
   "``rsf_transfer``", 4, "178,291", "27,242.2", "+481.0", "+36.5"
   "``rsf_egress_port``", 16, "29,933", "4,293.5", "+970.1", "+35.2"
   "``rsf_central_module``", 3, "28,098", "4,146.7", "+474.8", "+36.8"
   "``rsf_ingress_port``", 16, "12,336", "1,789.5", "+856.6", "+40.1"
   "``rsf_fault_manager``", 1, "10,919", "1,517.5", "+1,068.3", "+34.9"
   "``rsf_input_arbiter``", 4, "7,464", "905.3", "+335.4", "+36.5"
   "``rsf_mcast_table`` (40 macros)", 4, "3,291", "11,901.4", "+863.7", "+34.4"
   "``rsf_regs``", 1, "3,003", "355.0", "+1,301.4", "+32.9"
   "``rsf_control_network``", 1, "2,705", "416.0", "+1,250.1", "+39.9"
   "``rsf_link_delay``", 16, "1,611", "295.8", "+1,628.2", "+30.8"
   "``rsf_output_arbiter``", 4, "1,265", "169.1", "+727.2", "+36.0"
   "``rsf_fault_inject``", 1, "1,012", "137.7", "+1,117.5", "+40.1"
   "``rsf_link_inject``", 40, 373, "44.1", "+1,169.7", "+115.1"
   "``rsf_slot_timer``", 1, 74, "12.0", "+1,601.7", "+38.1"
   "``rsf_reset_sync``", 1, 5, "0.9", "+1,643.6", "+34.3"

Over their instances the layout build comes to 6,187,620 cells and
1,223,907.2 square microns, of which the units other than the buffers and the
transfer stage give 867,092 cells and 170,607.2 square microns.

Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` (also the last step of ``make pnr``) checks every unit under
``BUILD/pnr`` with a finished layout. A unit has two netlists, the final
netlist of the layout (``6_final.v``) and the synthesized one
(``1_2_yosys.v``), and fails when either is missing. Icarus Verilog compiles
each netlist with the ASAP7 cell models of the platform (``*RVT*.v`` and
``empty.v``), whose flops start at X, and with our own models of the fakeram
macros. ``scripts/gate_check`` reads the port list of the netlist and writes a
testbench into ``BUILD/gate``. The testbench holds reset for four cycles with
every other input at zero, then drives new values on every input at each
falling edge for 400 cycles. Every output bit must be 0 or 1 at the last cycle
of reset and 0.5 ns after each change of the inputs, before the rising edge
that takes them, so that a combinational output is seen with the inputs it
answers.

Final netlist
^^^^^^^^^^^^^

The final netlist is the one that is built. It adds the clock tree, the
repair and hold buffers and the resized cells to the synthesized netlist. The
layout writes it without its tap, fill and decap cells. A netlist that holds
them compiles as well, because ``empty.v`` models them as empty modules, and
we checked this on the netlists of the CRC block and the reference counts
written again from their databases with all 4,029 and 2,541 of these cells.

The final netlist needs two things that the synthesized one does not:

- The clock reaches the flops through buffers. With cells of zero delay, a
  flop behind more buffers than another would take that flop's new value on
  the same edge. The script therefore delays the output of every flop and
  latch by 10 ps, in a copy of the sequential models under ``BUILD/gate``.
  The trees of the present netlists put every sink at the same depth (five
  buffers in the egress port, seven in the reassembly), so the delay changes
  no output there. On a copy of the egress port's netlist with half the
  sinks of every leaf net six buffers deeper, the models without the delay
  let no cell reach the line, and the delayed ones match the synthesized
  netlist in every check.
- The layout writes the ports in another order. Inputs are drawn and
  outputs compared in the order of their names, so both netlists see the
  same words.

The synthesized netlist runs with the same testbench and models, and its
outputs must equal those of the final netlist at every check, X included.

Protocol drivers
^^^^^^^^^^^^^^^^

Inputs are random, except where random words would read RAM words that the
parent never reads before writing them, or would never form a cell. For these
units a driver in ``dv/gate/drivers`` keeps the named inputs within the unit's
own assertions, and the other inputs stay random.

- The order check's tag changes only at the start of phase 0, where the
  output buffer loads it, so it is held from the context read to the check.
- The reference counts are read only for rows in use, one cycle after the
  look-ahead of the same row and never in a cycle with a write, and a write
  takes 1 to 4 copies.
- The egress port receives cells of four beats with ``beat_last`` on beat 3,
  each beat held until it is taken. The tag names the port (below 4, so in
  OM 0 in both builds) and the driver computes the CRC in beat 3. One cell in
  8 keeps a random route, one in 8 has a bad CRC and one in 16 is a sync
  marker.
- The ingress port receives cells of four beats from the line card, each
  beat held until it is taken, with version 1, zero reserved fields and the
  right check byte. Half are multicast and the unicast ports are below 16.
  One cell in 16 ends early and one in 16 has a bad check byte. Every link is
  in service and the occupancy is empty with the fullest group free.
- Both ports see the slot phase step by one in every cycle.

Icarus cannot read ``rsf_pkg``, so the drivers hold the bit positions of the
tag, the cell header and the occupancy. A driver names its inputs, so a
renamed port fails the check. A valid that the driver must raise
(``m_axis_tvalid_o`` of the egress port, ``lookup_valid_o`` and
``cell_valid_o`` of the ingress port) fails the check if it stays low for all
400 cycles, so a changed structure that stops the traffic is found too. The
script prints the number of cycles in which each of them is high.

No layout of the ingress port has been kept, so its driver has run only on
the RTL. Icarus compiles its testbench against the port list of the
netlist format, and on the RTL at the layout size in Verilator with
assertions on (five seeds) no assertion fires, ``lookup_valid_o`` is high in
28 to 38 and ``cell_valid_o`` in 114 to 150 of the 400 cycles. The egress
driver passes the same RTL run with ``m_axis_tvalid_o`` high in 319 to 332
cycles (three seeds).

A few outputs carry storage that has no reset. They are listed in
``dv/gate/x_outputs`` with a reason each, and such an output is read only
while its valid output is high, or never when it carries RAM read data.

Failures
^^^^^^^^

A unit fails when a netlist is missing, does not compile or a port is not
parsed, when it has flops but no reset input or its reset input drives
nothing, when any checked output bit is X, when a driven valid never rises,
or when its two netlists differ. We checked that the script fails on copies
of final netlists and on a broken driver:

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - reference counts, reset input tied high at its buffer
     - reset input drives nothing
   * - egress port, reset tied high behind its buffer, ``rst_ni`` kept on a
       dangling buffer
     - fails 1,597 of 2,406 checks, counted before the port drivers
   * - reference counts, one ``NAND2x1`` renamed to a cell the library does
       not have
     - does not compile
   * - reference counts, folder without ``6_final.v``
     - no final netlist
   * - egress port, one beat flop of the slots fed from its own output
     - fails 41 of 3,112 checks on ``m_axis_tdata_o``, and passes without
       the driver, where ``m_axis_tdata_o`` is never read
   * - egress port with its driver's CRC left uninverted
     - ``m_axis_tvalid_o`` never high
   * - egress port, the buffer of one ``m_axis_tdata_o`` bit made an
       inverter in the final netlist only
     - the two netlists differ at check 3

A reset tied off behind the port is found only where a flop is not loaded
from the inputs in reset. The reference counts pass with it, because their
one reset flop takes a known value from the zero inputs in the first cycle of
reset. With the reset of the order check's valid flags tied off in its
synthesized netlist the script fails 196 of 1,604 checks, and with the
forwarding flop of the reference counts fed from a constant 25 of 401.

The control network also keeps its own testbench,
``syn/tb_gate_control_network.sv``. After a reset from X every hop must be
one register, an injection must flip exactly the next two requests, and the
register window must read 2 and 0 (58,757 comparisons on its earlier
layout).

Results
^^^^^^^

The table gives the last run of each netlist and the revision it was laid
out on. The rows of ee5141e, 454d52f, fac96d0, 91784cf and c30bab9 were
checked on both netlists with equal outputs, and the others on the
synthesized netlist when they were laid out. Rows marked "earlier
constraints" were laid out under the earlier constraints. A count marked "not kept" belongs to a netlist that
passed in a run over every unit of its revision whose count per unit was not
recorded.

.. csv-table:: Gate-level check of the laid-out units and submodules, ``scripts/gate_check units``
   :header: "unit", "checks", "result", "netlist"

   "``rsf_control_network``", "2,406, and 58,757 in its own testbench", "pass", "ac8d096"
   "``rsf_crc32``", 401, "pass", "ee5141e"
   "``rsf_egress_port``", "3,112, ``m_axis_tvalid_o`` high in 353 cycles", "pass", "fac96d0"
   "``rsf_fault_inject``", "5,614", "pass", "ac8d096"
   "``rsf_fault_manager``", "4,010", "pass", "ac8d096"
   "``rsf_ingress_port``", "not kept", "pass", "48ec1e4"
   "``rsf_input_arbiter``", "2,406", "pass", "ac8d096"
   "``rsf_link_delay``", 401, "pass", "ac8d096"
   "``rsf_link_inject``", 401, "pass", "ac8d096"
   "``rsf_output_arbiter``", "1,604", "pass", "ac8d096"
   "``rsf_output_buffer_free_list_rows``", "1,604", "pass", "ee5141e"
   "``rsf_output_buffer_inject``", 802, "pass", "454d52f"
   "``rsf_output_buffer_occupancy``", "3,609", "pass", "ee5141e"
   "``rsf_output_buffer_desc``", "1,604", "pass", "c30bab9"
   "``rsf_output_buffer_order``", "1,604", "pass", "earlier constraints"
   "``rsf_output_buffer_place``", "1,203", "pass", "earlier constraints"
   "``rsf_output_buffer_read_plan_block``", "3,208", "pass", "454d52f"
   "``rsf_output_buffer_refs``", 401, "pass", "ee5141e"
   "``rsf_pkt_reassembly``", "4,411", "pass", "91784cf"
   "``rsf_pkt_reg_area``", "2,005", "pass", "ac8d096"
   "``rsf_pkt_segmenter``", "2,005", "pass", "earlier constraints"
   "``rsf_regs``", "not kept", "pass", "9e1dff0"
   "``rsf_reset_sync``", 401, "pass", "ac8d096"
   "``rsf_secded_dec``", "1,203", "pass", "ee5141e"
   "``rsf_slot_timer``", 802, "pass", "ac8d096"
   "``rsf_transfer_sync``", 802, "pass", "earlier constraints"

The ten netlists of ee5141e, 454d52f, fac96d0, 91784cf and c30bab9 were
checked together with ``scripts/gate_check units`` on 9f1c3af, final and
synthesized netlist alike (20,355 checks each). The egress port's 3,112
checks include ``m_axis_tdata_o`` and ``m_axis_tuser_o`` in each of the 353 cycles with
``m_axis_tvalid_o`` high. The other rows were checked on their synthesized
netlist when they were laid out, before the port drivers, so the ingress
port's ``lookup_group_o`` and ``cell_o`` have not been read on a netlist.
The central module has no finished layout of this revision and no row. The descriptor block's
``desc_o`` and ``start_cls_o`` are RAM read data listed in
``dv/gate/x_outputs`` and are not checked. The reassembly unit's
``m_axis_tdata_o`` is never read, because the random inputs never raise its
``m_axis_tvalid_o``, and its ``release_addr_o`` is listed in
``dv/gate/x_outputs``.

Netlist top test
~~~~~~~~~~~~~~~~

``make gate-top`` builds the cell testbench at the layout size with each
laid-out unit replaced by its netlist. A wrapper written by
``scripts/gate_check`` keeps the module name and parameters of the RTL and
takes the netlist where the instance has the synthesized parameters and
port widths. Elsewhere it keeps the renamed RTL, which applies to the
one-stage reset synchronizers of the module reset gates (the netlist is
synthesized with two stages). Every unit without a netlist on the run stays
RTL.

Verilator accepts the library cell models, but it elaborates them in every
instance and runs out of memory on the whole top. We therefore simulate with
two-state models of the 72 cells that the netlists use and of the seven
macros (``dv/gate``). Icarus compares the cell models with the library
models before every build, over every input combination of each gate and 400
random steps of each flop, and each netlist is built once as a hierarchical
block. The lines of ``dv/gate/runs`` are ``throughput_uniform`` and
``cm_out``, both with ``+quick``. They send cells to every output module
over direct links and through the central modules, and the scoreboard checks
data, CRC and order at egress.

.. csv-table:: Netlist top test, ``make gate-top``
   :header: "line", "netlists", "cells", "result"

   "``throughput_uniform``", "11 laid-out units", "31,781", "pass, delivered / offered 0.99951"
   "``cm_out``", "11 laid-out units", "6,849", "pass, delivered / offered 1.00314"
   "``throughput_uniform``", "14 synthesis-only netlists, 109 instances", "31,781", "pass, on abece1f"

The first two rows used the laid-out netlists of the central module, control
network, egress port, fault injection, ingress port, link delay, link
injection, output arbiter, register block, reset synchronizer and slot timer
in 100 instances (the three central modules, 16 ingress ports, 16 egress
ports, 16 link delays, 40 link injections, four output arbiters and one of
each other unit), so every cell reached the scoreboard through an egress
port netlist. Every other module of the cell top stayed RTL (45 modules,
among them the multicast tables, fault manager, input arbiters, buffers and
transfer stages). The packet register area is in the packet top only. The
third row, from an earlier revision, used netlists synthesized without layout
for every unit of the layout unit list on the cell top. One inverted data bit
in the link delay netlist made both lines fail.

Not run
-------

- Timing across module boundaries beyond the output arrivals of "Unit
  boundaries". Each module is timed against the port budgets, not against
  its neighbours, and each laid-out unit is routed alone.
- Synthesis of the whole layout top. With the kept hierarchy, the large ABC
  script and 12 GB (``SYNTH_LARGE_TIMEOUT=14400
  SYNTH_LARGE_MEMORY_LIMIT_GB=12 scripts/synth BUILD rsf_fabric_layout``)
  Yosys reached the limit in technology mapping after 99 minutes, before
  ABC, so the layout build cannot be laid out in one run here.
- Layout of the input buffer, the transfer stage and the output buffer, and
  so of the input and output modules. At the layout size they are 178,291 to
  687,879 cells each, far beyond what one run routes in 12 GB.
- Timing in the gate-level simulations, which run without SDF.
- The packet top on netlists. The packet units have only the reset check.
