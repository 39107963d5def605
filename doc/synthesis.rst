Synthesis
=========

The full-size fabric is too large for one flat synthesis run on our build
machines, so we synthesize each distinct module once with its full-size
parameters (``RSF_CFG_FULL``) and time it on its own. The fabric figure is the
sum over the instances of each module. The input buffer, the transfer stage
and the output buffer keep their submodules during synthesis, so ABC maps
them in smaller pieces, and each of them is still timed as a whole.

Flow
----

``make synth`` runs ``scripts/synth build/syn``, and
``scripts/synth BUILD MODULE...`` runs a chosen set, which may also name a
submodule. For each module the script runs the synthesis step of the stock
OpenROAD flow scripts on ASAP7 with ``syn/config.mk``, then times the netlist
in OpenSTA with ``syn/sta.tcl`` and ``syn/constraint.sdc``. The same
configuration and SDC serve the layout runs, where the top and file list are
set by the caller.

- The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) and synthesis runs
  with ``SYNTH_ARGS = -noabc -noshare``, so the only ABC pass is the flow's
  own mapping to the library. Resource sharing is skipped because it only
  trades timing for area, and on the input buffer it ran for tens of minutes.
- slang runs with ``--no-implicit-memories``. Arrays outside the RAM
  wrappers are register files with many ports, and inferring them as
  memories first made the checks of the transfer stage run for more than
  20 minutes.
- slang elaborates a read such as ``array[variable][constant]`` as a select
  of the whole element ``array[variable]`` and slices it afterwards, and
  Yosys carries that select at full width into the coarse pass. A few
  hundred such reads of a wide buffer keep the coarse pass busy for hours, so
  in synthesized RTL the constant indices are applied first and the variable
  index last.
- ``syn/narrow_mod_map.v`` maps an unsigned remainder at the width of its
  result and of its non-constant dividend bits. The stock mapping builds a
  divider as wide as the widest port, so ``index % 24`` with a 32-bit index
  became a full 32-bit divider. In one input queue its 24 remainders mapped
  to 1,030,146 cells before optimization, against 40,015 with the narrow map.
- ``RSF_ASAP7_MACROS`` is defined, so every RAM wrapper over 4,096 bits is
  tiled onto fakeram macros (``rsf_ram_sp_asap7``, ``rsf_ram_1r1w_asap7``).
  Smaller arrays stay in flops.
- The input buffer, transfer stage and both output buffers keep their
  submodules (``SYNTH_HIERARCHICAL=1``). Flat, the output buffer reached
  1,252,316 gates before mapping and used 16 minutes of CPU before ABC
  started. slang elaborates every instance as its own module, so a repeated
  submodule is still mapped once per instance. Submodules under 1,000 NAND2
  equivalents are flattened into their parent (``SYNTH_MINIMUM_KEEP_SIZE``).
- The same four modules map with ``syn/abc_large.script`` instead of the
  flow's scripts, and so do the input buffer's plan stage and the output
  buffer's transmit FIFO when they are run alone. Both flow scripts start with a choice pass over the whole
  network (``dch``), which took ABC to 8.7 GB on the output buffer's top
  module of 340,301 gates, and the speed script spent more than 16 minutes
  on one 56,000-gate transmit FIFO (``rsf_output_buffer_tx``) without
  finishing. The large script runs one round of the flow's GIA steps
  (``&synch2``, ``&nf``) with the clock as delay target, then the same
  buffering and sizing. On ``rsf_egress_port`` it gave 31,500 cells and
  +931.7 ps of setup slack against 30,586 cells and +935.0 ps with the speed
  script. It does not restructure deep logic for depth as the speed script
  does, so a deep cone may come out slower than it would there.
- ``syn/synth.tcl`` runs the flow's synthesis script with the ABC script
  named by ``RSF_ABC_SCRIPT`` swapped in, and stops with an error if the flow
  script no longer has the call it replaces.
- The libraries are RVT. Setup is timed at the slow corner (WC) and hold at
  the fast corner (BC).
- The packet units (``rsf_pkt_segmenter``, ``rsf_pkt_reassembly``,
  ``rsf_pkt_reg_area``, ``rsf_output_buffer_desc``) and
  ``rsf_output_buffer_pkt`` are read from the packet file list, which
  ``syn/config.mk`` selects by module name. ``rsf_output_buffer_pkt`` (in
  ``syn/``) is the output buffer with ``PACKET`` set, and it runs like the
  cell build's output buffer. ``make synth`` runs the cell units first and
  then the packet units other than the descriptor block, which is part of
  ``rsf_output_buffer_pkt``.

A module that is too large to finish can be sized before ABC. The flow's
``do-yosys-canonicalize`` step writes the elaborated design, and
``syn/coarse_stat.tcl`` runs ``proc`` and constant folding on it, writes the
top module at word level, maps it to gates and writes it again.
``syn/cell_sources.py`` then sums the cells of either file by source line
with a rough count of two-input gates, which shows the lines that end up in
the one network ABC gets for the top module.

Runs are scheduled by the script:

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
     - 4 times the CPU limit
     - wall time limit for synthesis and for timing, each
   * - ``SYNTH_LARGE_TIMEOUT``
     - 7,200 s
     - CPU time limit in place of ``SYNTH_TIMEOUT`` for the large modules
   * - ``SYNTH_LARGE_MEMORY_LIMIT_GB``
     - 12
     - memory limit in place of ``SYNTH_MEMORY_LIMIT_GB`` for the large
       modules
   * - ``SYNTH_CORES``
     - 1
     - cores given to the flow
   * - ``SYNTH_TIGHT_PS``
     - 100
     - setup slack below which every endpoint is listed

The build machines are shared, so one run at a time is the default. The
large modules are the input buffer, the transfer stage, both output buffers
and the input and output module wrappers. With ``SYNTH_JOBS`` above 1 they
still run one at a time, because each needs several GB. The script prints one line per module with cells, macros, area in
square microns (macros included), worst setup and hold slack in picoseconds,
wall time and peak memory. It writes the same with the worst paths' start and
end to ``build/syn/summary.txt``, and the tight endpoints to
``build/syn/tight.txt``. A run that fails, times out, is killed or leaves a
report section missing is printed with its reason and the last Yosys pass,
and the script exits non-zero. Negative slack is printed, not treated as a
failure of the run.

Note that the script is read by bash as it runs, so it must not be edited
while a run is in progress. We run from a copy of the tree when the working
copy is being changed.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk_i``
     - 2,200 ps (450 MHz), ideal before clock tree synthesis
   * - input delay, every data input
     - 440 ps maximum, 50 ps minimum
   * - output delay, every output
     - 440 ps maximum, 50 ps minimum
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF

Every module port faces another module of the fabric, so we give each side
20% of the cycle, and a path from an input straight to an output has 1,320 ps.
``rst_ni`` carries the same input delays as any port. Before placement the
reset net is one unbuffered net to every flop, so ``syn/sta.tcl`` leaves the
asynchronous pins and ``rst_ni`` untimed and times data pins only. Layout
times them once the reset tree is built. There are no other exceptions.

``rsf_link_inject`` has no clock. It sits between the output flops of a module
and the flops of the link delay, so the SDC gives it a virtual clock of the
same period, and its ports keep the budgets above.

Timing is taken without wire parasitics, because the netlist is not placed.
Slack below about 300 ps here is at risk after placement. Hold uses ideal
clocks, so it only shows that no flop feeds another without logic in between
that is faster than the hold time.

Results
-------

Slack is in picoseconds, setup at WC and hold at BC. Cells and area include
the macros (area in square microns). Every row comes from
``scripts/synth BUILD MODULE...`` with the defaults above, except where the
command column gives a setting. Wall time depends strongly on the load of the
machine and is not given.

The input arbiter row was taken by its designer with the same script. The
plan stage row is from the current RTL, split into its two stages. The output buffer
changed after most of its rows were run (it gained a descriptor path,
``rsf_output_buffer_desc`` and ``rsf_output_buffer_desc_plan``, and its link
block changed), so its submodule rows other than occupancy and inject
describe the previous RTL. The whole input buffer, the transfer stage, the
egress port and the central module were run on the current RTL.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_egress_port``
     - 30,586
     - 4,332.1
     - +935.0
     - +35.2
     - ``scripts/synth BUILD rsf_egress_port``
   * - ``rsf_fault_manager``
     - 25,919
     - 3,496.0
     - +873.3
     - +36.8
     - ``scripts/synth BUILD rsf_fault_manager``
   * - ``rsf_ingress_port``
     - 12,732
     - 1,824.8
     - +787.7
     - +39.9
     - ``scripts/synth BUILD rsf_ingress_port``
   * - ``rsf_input_arbiter``
     - 14,257
     - 1,687.5
     - +299.2
     - +36.2
     - ``scripts/synth BUILD rsf_input_arbiter``
   * - ``rsf_central_module``
     - 74,298
     - 9,910.2
     - +250.9
     - +35.8
     - ``scripts/synth BUILD rsf_central_module``
   * - ``rsf_control_network``
     - 6,821
     - 1,081.3
     - +1,207.5
     - +41.4
     - ``scripts/synth BUILD rsf_control_network``
   * - ``rsf_mcast_table``
     - 4,106
     - 11,957.8
     - +871.5
     - +34.4
     - ``scripts/synth BUILD rsf_mcast_table``
   * - ``rsf_regs``
     - 3,821
     - 430.3
     - +1,296.2
     - +32.9
     - ``scripts/synth BUILD rsf_regs``
   * - ``rsf_output_arbiter``
     - 2,649
     - 304.9
     - +450.1
     - +36.5
     - ``scripts/synth BUILD rsf_output_arbiter``
   * - ``rsf_fault_inject``
     - 1,067
     - 146.7
     - +1,130.1
     - +42.8
     - ``scripts/synth BUILD rsf_fault_inject``
   * - ``rsf_link_delay``
     - 1,611
     - 295.8
     - +1,628.2
     - +30.8
     - earlier run, see below
   * - ``rsf_slot_timer``
     - 74
     - 12.0
     - +1,601.7
     - +38.1
     - earlier run, see below
   * - ``rsf_reset_sync``
     - 5
     - 0.9
     - +1,643.6
     - +34.3
     - ``scripts/synth BUILD rsf_reset_sync``
   * - ``rsf_link_inject``
     - 373
     - 44.1
     - +1,169.7
     - +115.1
     - ``scripts/synth BUILD rsf_link_inject``

The figures of ``rsf_link_delay`` and ``rsf_slot_timer`` come from an
earlier run of the same flow (``SYNTH_JOBS=2 SYNTH_MEMORY_GB=2``), and their
RTL has not changed since.

The transfer stage was synthesized and timed whole, with the kept hierarchy
and the large ABC script. Yosys peaked at 2.0 GB, and ABC mapped the top
module and its submodules in 18 minutes. The run took 34 minutes of wall time on a machine
shared with six other builds.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_transfer``
     - 635,210
     - 86,114.7
     - +201.3
     - +36.5
     - ``SYNTH_TIMEOUT=7200 scripts/synth BUILD rsf_transfer``
   * - ``rsf_transfer_buffer``
     - 15,361
     - 2,119.7
     - +1,090.0
     - +61.3
     - ``scripts/synth BUILD rsf_transfer_buffer``

The transmit buffer row is the submodule run on its own, flat and with the
speed script. Inside the transfer stage there are 15 of them, one per link.
The transfer row is from the RTL with the single-error flags registered
before the corrected count and with the age rule for sync markers. The run
before those changes failed by 551.9 ps (622,622 cells) on the path
described under "Failing and tight paths". The later run took 47 minutes of
wall time and peaked at 2.0 GB.

The input buffer was timed whole on the current RTL in the same way. Yosys
took 29 minutes and peaked at 2.6 GB, and ABC took 14 minutes over all its
modules.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_input_buffer`` (148 macros)
     - 792,346
     - 218,584.6
     - -2,978.8
     - -1.5
     - ``SYNTH_TIMEOUT=7200 SYNTH_MEMORY_LIMIT_GB=13 scripts/synth BUILD rsf_input_buffer``

Its cells are mostly in the 18 queues (318,527), the banks (151,265), the
nine FIFOs of free rows and pages (135,574) and the plan stage (122,190).
After the plan stage was rebuilt, the same command gave 724,632 cells,
212,101.8 um2, -868.4 ps of setup slack and -1.5 ps of hold slack. Its
worst paths now run from ``phase_i`` (440 ps input budget) into the
written-cell counter (``u_written_count``), and the plan stage no longer
holds the worst group.

With the window selects, the written-cell counter, the write placement and
the plan stage changed as listed under "RTL changes for synthesis and
timing", the same command gave 735,919 cells (148 macros), 213,258.1 um2,
-321.6 ps of setup slack and -1.5 ps of hold slack. Synthesis took 33
minutes of wall time at a 2.4 GB peak. The paths from ``phase_i`` no longer
fail. The worst paths now run from ``cell_i`` (the cell meta, 440 ps input
budget) through the write placement into the unclaimed-row counts of
``u_write``, which is the path the write placement shows alone. The worst
hold path is still a bank macro data pin fed from ``stage2_q`` of
``u_banks``.

With the write intake registered, the same command gave 736,897 cells (148
macros), 213,328.1 um2, -41.2 ps of setup slack and -1.5 ps of hold slack.
Synthesis and timing took 22 minutes of wall time at a 2.4 GB peak. No path
from ``cell_i`` and no path into the write placement fails now. The 33
failing endpoints are all in the plan stage: ``head_entry_o`` of stage 1
(``u_plan.u_items``) into its own ``passed_q`` (worst -41.2 ps) and into the
start table of stage 2 (``starts_o`` of ``u_plan.u_accept``). A second
OpenSTA pass on the same netlist puts the worst path into ``u_write`` between
its own registers, from the unclaimed-row counts through the placement into
``held_q``, at +105.3 ps. The closest endpoints behind the write stage are
``min_free_q`` of the occupancy, fed by those counts (+28.6 ps). The worst
hold path has not changed.

With the plan's stage registers in one struct, the same run put the plan
paths at +18.2 ps and failed instead on 8 endpoints of ``min_free_q``
(-46.8 ps), behind a chain of seven compares over the free rows of the
groups. With that minimum found by a tree of pairwise compares, the same
command gave 714,360 cells (148 macros), 212,077.3 um2, +92.4 ps of setup
slack and -1.5 ps of hold slack, in 616 s at a 2.4 GB peak. The worst setup
paths run from the dequeue counts of the plan's second stage into
``freed_page_q`` of the queues. The worst hold path has not changed.

The output buffer was synthesized whole with the kept hierarchy and the
flow's area script, on the RTL before the unpacked row arrays and the tag-first CRC of the link block. Synthesis
took 100 minutes of wall time (27 minutes of CPU in Yosys), and timing took
another 32 minutes. Yosys peaked at 4.3 GB, and ABC reached 8.7 GB on the top
module, which it mapped as one network of 340,301 gates.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_output_buffer`` (224 macros)
     - 1,940,226
     - 386,561.1
     - -1,126.1
     - +31.8
     - ``SYNTH_TIMEOUT=7200 SYNTH_MEMORY_LIMIT_GB=10 scripts/synth BUILD rsf_output_buffer``

Its cells are mostly in the top module (581,676), the eight transmit FIFOs
(410,356), the 40 flop arrays of ``rsf_ram_1r1w`` under 4,096 bits
(404,296), the 30 CRC blocks of the links (166,515) and the 15 link blocks
(149,183).

Apart from the input buffer, no module or submodule has a hold violation, and every other run
except the packet reassembly, the descriptor block and the packet output
buffer (through that block) has at least 30 ps of hold slack.

The submodules below were run on their own, flat and with the speed script.
Each is timed against the port budgets above, as if it were a unit, so they
show a submodule's own paths where the whole run is pessimistic or old.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_output_buffer_order``
     - 2,163
     - 304.5
     - +1,224.0
     - +37.2
     - ``scripts/synth BUILD rsf_output_buffer_order``
   * - ``rsf_output_buffer_free_list``
     - 12,727
     - 1,801.1
     - +1,363.9
     - +49.3
     - ``scripts/synth BUILD rsf_output_buffer_free_list``
   * - ``rsf_output_buffer_refs``
     - 5,874
     - 799.1
     - +1,192.5
     - +50.9
     - ``scripts/synth BUILD rsf_output_buffer_refs``
   * - ``rsf_output_buffer_place``
     - 17,801
     - 2,313.1
     - +377.8
     - +35.3
     - ``scripts/synth BUILD rsf_output_buffer_place``
   * - ``rsf_output_buffer_inject``
     - 2,942
     - 220.0
     - +1,048.0
     - +49.5
     - ``scripts/synth BUILD rsf_output_buffer_inject``
   * - ``rsf_output_buffer_regs``
     - 13,255
     - 1,740.3
     - +929.8
     - +39.4
     - ``scripts/synth BUILD rsf_output_buffer_regs``
   * - ``rsf_output_buffer_occupancy``
     - 3,135
     - 394.8
     - +355.6
     - +52.3
     - ``scripts/synth BUILD rsf_output_buffer_occupancy``
   * - ``rsf_output_buffer_tx``
     - 57,151
     - 7,152.9
     - +705.1
     - +39.4
     - ``scripts/synth BUILD rsf_output_buffer_tx``
   * - ``rsf_input_buffer_plan``
     - 59,234
     - 6,463.1
     - +183.2
     - +36.5
     - ``scripts/synth BUILD rsf_input_buffer_plan``
   * - ``rsf_input_buffer_write``
     - 115,355
     - 15,267.7
     - -119.3
     - +37.5
     - ``scripts/synth BUILD rsf_input_buffer_write``

Alone, every input of the write placement carries the 440 ps input budget.
The row is from the RTL with the registered intake (see "RTL changes for
synthesis and timing"). Before it, the same command gave 114,522 cells,
15,148.6 um2 and -288.6 ps, on a path from ``cell_meta_i`` through the queue
lookup, the tail flags and the placement into the unclaimed-row counts
(``open_rows_o``). The worst path now starts at ``decide_i`` and ends in the
same counts. A second OpenSTA pass on both netlists gave the worst slack from
each input to any endpoint:

.. list-table::
   :header-rows: 1

   * - from
     - before
     - after
     - endpoint after
   * - ``cell_meta_i``
     - -288.6
     - +1,313.3
     - ``tails_open_q``
   * - ``tail_open_i``
     - -278.1
     - not timed
     - (read by an assertion only)
   * - ``tail_open_next_i``
     -
     - +1,314.5
     - ``tails_open_q``
   * - ``decide_i``
     - -178.5
     - -119.3
     - ``open_rows_o``
   * - ``hold_room_i``
     - -135.9
     - -89.9
     - ``open_rows_o``
   * - ``cell_valid_i``
     - -128.2
     - +1,698.2
     - ``seen_q``
   * - ``read_busy_i``
     - +184.9
     - +74.4
     - ``open_rows_o``
   * - registers
     - +189.1
     - +221.6
     - ``open_rows_o``

Inside the whole buffer ``decide_i`` is the register ``decide_q`` and
``hold_room_i`` is a constant (cell build) or a compare on a register
(packet build), so the placement there starts from registers and has about
the slack of the last row. An earlier run, before the written count was taken
from the linked movers and before the unclaimed-row select, gave 114,634
cells and -608.2 ps from ``tail_open_i`` to ``written_o``.

The packet units were run from the packet file list on the current RTL.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_pkt_segmenter``
     - 15,754
     - 2,312.4
     - +993.3
     - +38.0
     - ``scripts/synth BUILD rsf_pkt_segmenter``
   * - ``rsf_pkt_reassembly`` (18 macros)
     - 26,356
     - 8,727.0
     - +294.2
     - +2.3
     - ``scripts/synth BUILD rsf_pkt_reassembly``
   * - ``rsf_pkt_reg_area``
     - 15,553
     - 1,288.0
     - +1,044.1
     - +32.9
     - ``scripts/synth BUILD rsf_pkt_reg_area``
   * - ``rsf_output_buffer_desc`` (32 macros)
     - 51,814
     - 15,535.0
     - +816.8
     - +1.1
     - ``scripts/synth BUILD rsf_output_buffer_desc``

The worst setup path of the reassembly runs from ``phase_i`` to the write
data of the link table macro (``u_links``). Its worst hold path is the flop
``context_wdata`` straight into the data pin of the context macro
(``u_contexts``), which is the same case as the input buffer banks and is
left to hold fixing in layout. The descriptor block of the output buffer has
the same case on its word macros (``store_word_q`` into ``u_words``).

The packet build's output buffer was synthesized whole on the current RTL,
with the kept hierarchy and the large ABC script. Yosys took about 60 minutes
of wall time and peaked near 5 GB, 26 minutes of it in ABC.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - command
   * - ``rsf_output_buffer_pkt`` (256 macros)
     - 2,175,181
     - 408,163.7
     - -1,271.3
     - +1.1
     - ``scripts/synth BUILD rsf_output_buffer_pkt``

Its cells are mostly in the top module of the buffer (718,994), the eight
transmit FIFOs (627,852), the 48 flop arrays of ``rsf_ram_1r1w`` under 4,096
bits (405,248) and the 15 link blocks (141,283). The descriptor block and
its plan take 30,855 and 16,579. Timing took another 6 minutes and 5.5 GB.
The cell build's output buffer on the current RTL, with the same command and
the large ABC script, gave 1,961,620 cells (224 macros), 378,368.1 um2,
-1,270.0 ps of setup slack and +35.3 ps of hold slack in 79 minutes at a
4.4 GB peak. Its worst path is the one of the earlier run, ``back_q``
through the transmit FIFO and its SECDED decoder into the error counter
``u_regs/g_counter[3]``.

On the RTL with the transmit FIFO, placed-write and append changes described
under "RTL changes for synthesis and timing", the cell build's buffer was run
again with ``SYNTH_TIMEOUT=7200 SYNTH_MEMORY_LIMIT_GB=10 scripts/synth BUILD
rsf_output_buffer`` (large ABC script). It gave 1,841,938 cells (224 macros),
369,464.0 um2, -494.4 ps of setup slack and +25.1 ps of hold slack, with
3,469 endpoints failing, in 74 minutes at a 4.3 GB peak. No transmit FIFO
path is left among the 200 worst endpoints. The worst paths now start at the
slot parity flop, which selects the tag of every link, and run through the
copy counts into ``u_occupancy/extra_copies_o`` (-494.4 ps) and the
``MCAST_COPIES`` counter (``u_events/u_regs/g_counter[7]``), or through the
appends into ``next_q`` and ``head_q`` of the port queues. Most of the 200
worst endpoints are the queue paths from ``phase_i`` (440 ps input budget),
at -245.6 ps and better.

The packet build's buffer on the same RTL, with the same command, gave
2,049,086 cells (256 macros), 399,390.1 um2, -518.9 ps of setup slack and
+1.1 ps of hold slack, with 3,511 endpoints failing, in 49 minutes at a
4.8 GB peak. Its worst paths are those of the cell build, from the slot
parity flop into ``extra_copies_o``, and from ``phase_i`` into ``head_q`` of
the port queues (-337.5 ps).

We then registered each link's tag and port count at the phase-3 parity
flip, with a local phase flop for the window selects. The cell build's
buffer, with the same command, gave 1,825,170 cells (224 macros),
368,895.8 um2, -144.8 ps of setup slack and +34.8 ps of hold slack, with 3
endpoints failing (``xoff_o`` and ``guard_o`` of the occupancy block, from
the free-row counts of the groups). No slot parity or ``phase_i`` path was
left failing. The output-buffer proof failed on this RTL at first, because
its cut link block drew a free tag and verdict every cycle, so a tag
registered a cycle earlier no longer belonged to the verdict it was checked
with (``a_write_ports`` in task ``rows``). The cut block now writes its rows
on the schedule of the real link block and draws each verdict with its tag,
so both are held through the write window.

With the reserve of the occupancy block registered as well (see "RTL changes
for synthesis and timing"), the cell build's buffer
(``scripts/synth BUILD rsf_output_buffer``, large ABC script) gave 1,824,967
cells (224 macros), 368,892.4 um2, +251.9 ps of setup slack and +34.8 ps of
hold slack, with no endpoint under 100 ps, in 45 minutes at a 4.2 GB peak.
Its worst path starts at the verdict flop of link 7 (``u_link/good_o``) and
runs through the write start and the append of a port queue into its
``head_q``, arriving at 1,914 ps. The worst hold path is ``valid_q`` of a
multicast order check into itself.

The packet build's buffer on the same RTL
(``scripts/synth BUILD rsf_output_buffer_pkt``) gave 2,060,510 cells
(256 macros), 401,712.5 um2, +188.2 ps of setup slack and +1.1 ps of hold
slack, with no endpoint under 100 ps, in 47 minutes at a 4.9 GB peak. Its
worst path runs from the verdict flop of link 5 through the write starts and
the copy sum of the event block into the ``MCAST_COPIES`` counter
(``u_events/u_regs/g_counter[7]``) and arrives at 1,973 ps. Its worst hold
path is still ``store_word_q`` of the descriptor block into its word macros.

The transmit FIFO row is from the RTL that picks the beats a cycle ahead and
registers the single-error flags (see "RTL changes for synthesis and
timing"), mapped with the large ABC script in 11 minutes at a 324 MB peak. Its
worst path runs from ``bank_word_i`` (440 ps input budget) through the word
select and the SECDED decoder into ``store_q`` and arrives at 1,486 ps. The
single-error flags and the pick no longer reach an output in the same cycle.

The occupancy and inject rows are from the current RTL. The occupancy block
now registers the sum of accounted rows and the free-row sum of the reserve,
so the path from ``row_count_i`` to ``rows_accounted_o`` that failed by
51.1 ps alone is gone, and its worst path runs from ``queue_count_i`` to
``queued_cells_o`` (1,404 ps).

``rsf_output_buffer_read_plan`` does not elaborate on its own, because its
``start_t`` type parameter has no usable default (``logic``). It is timed
only inside the output buffer.

Failing and tight paths
-----------------------

Every endpoint with less than 100 ps of setup slack is listed in
``build/syn/tight.txt``, up to 200 per module.

- ``rsf_input_buffer`` fails by 2,978.8 ps, with 1,586 endpoints failing.
  The groups below come from a second OpenSTA pass on the same netlist that
  lists every failing endpoint.

  .. list-table::
     :header-rows: 1

     * - from
       - to
       - worst slack
       - endpoints
     * - ``u_plan/bulk_item_q``, ``u_plan/head_entry_q``
       - ``u_plan/starts_o``
       - -2,978.8
       - 944
     * - ``u_plan/bulk_item_q``
       - ``mc_no_path_o``, ``credit_o``, ``deq_markers_o``, ``deq_count_o``,
         ``om_drops_o``, ``link_plan_o`` of ``u_plan``
       - -1,487.4 to -2,024.7
       - 198
     * - ``u_plan/bulk_item_q``
       - ``u_plan/passed_q``
       - -1,614.1
       - 176
     * - ``phase_i``
       - ``u_written_count``
       - -902.3
       - 32
     * - ``phase_i``
       - ``u_write`` outputs and state (``open_rows_o``, ``wait_q``,
         ``last_group_q``, ``start_port_o`` and others)
       - -482.4
       - 222
     * - ``plan_i``, ``phase_i``
       - ``u_plan/mc_used_q``, ``used_q``
       - -49.8
       - 14

  The stage-2 logic of the plan stage takes about 120 gate levels from
  ``bulk_item_q`` to the bank starts, all in one cycle. The write paths start
  at the 440 ps input budget of ``phase_i``. The earlier worst group, from
  ``frozen_q`` through ``u_write`` into the queue enqueue, no longer fails.
  Every hold violation (6,528 endpoints, worst -1.5 ps) is a bank macro data
  pin fed straight from the ``stage2_q`` flops of ``u_banks``, which hold
  fixing in layout will buffer.

  The plan stage has since been rebuilt so that its start table, link
  bindings and marker picks are decided from all reads at once instead of by
  a chain of updates, stage 1 registers the flags of items that share a
  group or a cell, and the dequeue counts no longer wait on the whole
  acceptance. Run alone with the large ABC script (the speed script had not
  finished after 17 minutes of ABC), the plan stage went from -3,457.7 ps
  (124,549 cells) on the RTL of the whole-buffer run above to -77.5 ps
  (59,848 cells). Its 646 failing endpoints were the bank starts
  (``starts_o``, worst -69.6 ps), four ``credit_o`` bits (-57.1 ps) and
  ``om_drops_o`` (-77.5 ps), all behind the stage-2 acceptance.

  With the changes listed under "RTL changes for synthesis and timing" the
  plan stage meets 2.2 ns alone with +183.2 ps (59,234 cells, 259 s, 315 MB,
  ``scripts/synth BUILD rsf_input_buffer_plan``). Its worst path now runs
  from ``plan_i`` (440 ps input budget) through the stage 1 item lookup into
  the multicast read flag ``mc_read_q``, and stage 2 has more slack than that.
  Inside the whole buffer with the registered write intake, the plan stage
  held the only failing paths, from ``head_entry_o`` of stage 1 (-41.2 ps,
  33 endpoints, see Results), until its stage registers became one struct.

- ``rsf_output_buffer`` fails by 1,126.1 ps, with 51,747 endpoints failing,
  in the run on the RTL before the unpacked row arrays. These are the groups
  among the 200 worst endpoints.

  .. list-table::
     :header-rows: 1

     * - from
       - to
       - worst slack
       - endpoints
     * - ``back_q`` through ``g_tx[*].u_tx``
       - error counter ``u_regs/g_counter[3]``
       - -1,126.1
       - 32
     * - ``back_q`` through ``g_tx[*].u_tx``
       - ``err_o``
       - -785.3
       - 1
     * - ``phase_i``
       - ``u_occupancy/extra_copies_o``
       - -699.7
       - 13
     * - ``back_q``
       - ``g_tx[*].u_tx/store_q``
       - -496.1
       - 51
     * - ``phase_i``
       - ``head_q``, ``next_q`` and ``head_next_q`` of the port queues
       - -485.9
       - 103

  On the worst path ``back_q`` selects a word in the transmit FIFO, the
  lane's SECDED decoder checks it, and the error flags of the lanes are
  summed into a register counter, all in one cycle. The FIFO part ends at
  1,477 ps, the decoder at 2,380 ps and the counter at 3,289 ps. The phase
  groups start at the 440 ps input budget.

  Every group of this table and of the packet build below is addressed by an
  RTL change under "RTL changes for synthesis and timing" (transmit FIFO beat
  pick and error flags, placed writes, appends). The occupancy block already
  registers the extra copies. Alone, the transmit FIFO now has +705.1 ps.
  The whole cell-build buffer failed by -494.4 ps on the slot parity paths
  described under Results, and with the registered link tags and reserve it
  meets 2.2 ns with +251.9 ps, and the packet build's buffer with +188.2 ps.

- ``rsf_transfer`` failed by 551.9 ps before its single-error flags were
  registered, with 33 endpoints failing, all of them on one path. A bank row enters at ``return_row_i`` behind the 440 ps
  input budget, its SECDED decoder (``g_group[*].g_bank[*].u_decoder``) is
  done at 1,019 ps, and the 32 single-error flags are then summed into
  ``corrected_now`` in the same cycle.

  .. list-table::
     :header-rows: 1

     * - from
       - to
       - worst slack
       - endpoints
     * - ``return_row_i``
       - ``ecc_corrected_o``
       - -551.9
       - 1
     * - ``return_row_i``
       - ``u_corrected_count`` (``value_o`` flops)
       - -287.9 to -354.0
       - 32

  The stamps, the transmit buffers and the link outputs all pass. With the
  flags registered the stage meets 2.2 ns with +201.3 ps.

- ``rsf_output_buffer_pkt`` fails by 1,271.3 ps, with 52,509 endpoints
  failing. The 200 worst endpoints fall into three groups, the same as in the
  earlier run of the cell build's buffer: ``back_q`` through the transmit
  FIFO and its SECDED decoder into the error counters of ``u_regs``
  (-1,271.3 ps, 32 endpoints), the same path to ``err_o`` (-913.8 ps), and
  ``phase_i`` into ``head_q`` of the port queues (-860.7 ps, 167 endpoints).
  Its worst hold path (+1.1 ps) is ``store_word_q`` of the descriptor block
  into its word macros.

RTL changes for synthesis and timing
------------------------------------

Apart from the registered single-error flags of the output buffer's transmit
FIFOs, the registered free-row sum of its reserve and the registered intake of
the input buffer, none of these changes moves a cycle at the functional ports.
The reserve raises xoff no later than before. The intake change lets a new
cell take part in write decisions one cycle after it is presented instead of
at once, which raised the zero-load maximum on the layout build from 13.00 to
13.75 slots (``make top-layout``). The one other cycle that moves is at the
test input ``write_hold_i`` of the input buffer, which the input module ties
to zero.

- ``rsf_transfer``, stamps. The stamp of a link was the stored counter plus
  one for every earlier link with the same key, a chain of up to 14
  incrementers behind a 1,024-entry read of ``stamp_q``. The earlier links
  with the same key are now counted first and the count is added once. Each
  counter adds the number of cells sent on its key in phase 3, which equals
  the last stamp plus one, so the update no longer passes through the read.
  A direct link reads the bank of its own OM and every CM link reads the bank
  of the bulk OM, selected once, so each read is 128 entries instead of
  1,024. The assertions ``a_direct_bank`` and ``a_bulk_bank`` hold every
  stamped key to that bank.
- ``rsf_transfer``, transmit buffers. A returned row was written into
  ``beat_q`` through a priority chain over the eight groups. At most one
  group loads a given slot, link and beat in a cycle (``a_one_row``), so the
  rows are now merged with an AND-OR.
- ``rsf_transfer``, counter updates. The per-counter step is computed in one
  block per counter. A single loop nest over the 1,024 keys and 15 links
  exceeds the unroll limit of 4,000 in the slang frontend.
- ``rsf_transfer``, slot views. ``beat_q`` was read as ``beat_q[slot_q]``
  and ``beat_q[next_slot]``. slang turns such a read into a select of the
  whole slot (19,200 bits) before the link and beat are sliced out, about 150
  times, and this gave the 10.7 million wire bits of the first runs. Both
  slots are now read through a 2:1 select per link and beat with constant
  indices (``current_beat``, ``next_beat``). Elaboration with proc then takes
  under 2 minutes and leaves 977,003 wire bits.
- ``rsf_output_buffer``, bank write data. Each of the 32 banks wrote
  ``link_rows[access.link][{access.buffer, 2'(b)}]``, which slang elaborates
  as a select of all eight rows of a link (2,640 bits) before the row slice.
  This is where the 1,252,316 gates before mapping came from. The beat is now
  sliced out of every link first (``beat_rows``), so each bank selects one
  row.
- ``rsf_input_buffer``, window selects. The start table was read at
  ``phase_i + 1`` for the reads of the cycle and at ``phase_i + 2`` for the
  groups closed to writes, so ``phase_i`` (440 ps input budget) went through
  a four-way select into the group availability of the write placement and
  from there into every placement register and the written-cell counter.
  The phase steps by one every cycle, so both selects are now one-hot
  registers decoded a cycle ahead (``a_window_ahead``). They are not valid in
  the first cycle after reset, when the start table is still empty. The test
  input ``write_hold_i`` enters the same availability, so it is registered
  too and acts one cycle later.
- ``rsf_input_buffer``, written-cell counter. The cells placed in a cycle are
  counted from the registered movers a cycle later, when they are linked,
  and added to ``u_written_count`` then, which takes the popcount and the
  32-bit adder off the placement. A register read adds the step in flight
  with saturation, and a clear empties the counter and keeps that step, so
  CELLS_WRITTEN reads as before.
- ``rsf_input_buffer_write``, unclaimed rows. Each group's count of
  unclaimed rows was updated by an adder behind the group's write grant. Both
  results, with and without a claimed row, are now formed from the register
  and the freed row, and the grant only selects one.
- ``rsf_input_buffer_write``, intake. The placement decoded the queue of each
  cell from ``cell_meta_i`` in the decision cycle and looked up the tail
  flags of that queue and of its marker queues, so the 440 ps budget of
  ``cell_i`` and an 18-way lookup came ahead of the mover ranking and the
  group choice. The queue, class and OM set of every presented cell are now
  registered, and so are its tail flags, which the queues give one cycle
  early (``tail_open_next``), so the flags are the ones the old lookup saw
  (``a_tails_ahead``). A cell presented and not taken in the previous cycle
  is still presented with the same meta (``a_cell_held``), so pending cells
  come from ``seen_q`` and ``cell_valid_i`` leaves the placement too. The
  preferred group is also checked for every port before the mover select.
  On the layout build (``make top-layout``) the zero-load latency went from
  13.00 to 13.75 slots at most and from 13.00 to 13.01 on average, the
  measured pipeline latency from 12.98 to 13.05 slots, and the mean delay
  over the shadow switch at load 0.8 from 0.51 to 1.40 slots in threshold
  mode and from -0.10 to 0.80 slots in eager mode with two iterations. The
  limits are 16 and 3 slots. After a take in phase 2 the port's next cell is
  seen only in phase 0, so a port with a backlog can lose one of the three
  decision cycles of a frame, which costs more under load than for lone cells.
  On the full build (``make targets``) the delay over the shadow switch went
  from 1.66 to 2.10 slots in threshold mode and from 0.61 to 1.05 slots in
  eager mode with two iterations.
- ``rsf_input_buffer``, fullest group. ``min_free_q`` took the minimum of the
  groups' unclaimed rows through a chain of seven compares. A tree of
  pairwise compares gives the same value three compares deep.
- ``rsf_input_buffer_plan``. The plan is split into its stages,
  ``rsf_input_buffer_plan_items`` (stage 1) and
  ``rsf_input_buffer_plan_accept`` (stage 2). The OM drop count and the
  credit are formed after their registers, from the registered drop flags
  and the registered request and acceptance counts, so the popcount and the
  subtraction leave the stage 2 acceptance. The multicast starts per group
  are summed in stage 2 from the registered heads instead of in stage 1,
  where they waited on the copies of both classes. A bulk item with fewer
  than ``BANKS_PER_GROUP - NUM_CLASSES`` items ahead of it always finds a
  start, because each class adds at most one multicast start, so the first
  two items are accepted without waiting for their count
  (``a_bulk_start_placed``).
- ``rsf_output_buffer_tx``, beat pick and error flags. Each FIFO picked its
  two lanes out of ``back_q`` with a priority chain over the 32 banks, selected
  the words with the encoded bank numbers and summed the decoders' single-error
  flags into the error counter in the same cycle. The lanes are now picked
  from the bank accesses one cycle ahead and registered as one-hot selects, so
  ``back_q`` is gone and the word select is an AND-OR. The single-error flags
  are registered after the decoders, so ``ECC_CORRECTED`` and ``err_o`` bit 15
  follow the decode by one cycle, as in the transfer stage. Beats and cells
  reach the FIFO in the same cycle as before.
- ``rsf_output_buffer``, placed writes. The write start, ports, class and copy
  count of a group were looked up through ``place_link[phase_i]``, so the late
  ``phase_i`` ran through the link select and the population count into the
  queues and counters. They are now looked up for each of the four phases and
  ``phase_i`` picks one of the four results.
- ``rsf_output_buffer_input``, window tags. The tag of every link was read
  out of its row buffer by the slot parity during the write window, so the
  parity flop fanned out through a 2:1 select of each tag into the link
  lookup, the population count, the queues and the counters. Each link now
  registers its tag and its number of local ports in phase 3, when the parity
  flips, from the buffer of the coming window. The buffer looks the copy
  count up per link instead of counting the ports after the link select.
- ``rsf_output_buffer``, local phase. The four-way phase select of the
  starts, appends, copy counts and read-plan dequeues was driven by
  ``phase_i``, which arrives with a 440 ps input budget. It is now driven by
  ``phase_q``, a flop that follows ``phase_i`` (``a_phase_copy``). The read
  plan and the descriptor block take the same copy.
- ``rsf_output_buffer_occupancy``, reserve. The free rows of the eight groups
  were summed, and their minimum taken through a chain of compares, in the
  cycle that sets xoff. The sum is now registered and compared with
  ``HEADROOM_CELLS`` + G, the most a cycle can take from the groups, and each
  group's count is compared with ``GROUP_RESERVE`` on its own. The reserve is
  reached no later than before, so the headroom is unchanged.
- ``rsf_output_buffer_queue``, appends. The appends of a cycle were placed in
  the tail page by a chain of eight position increments. Each append's
  position is now the tail fill plus the number of appends below it, and
  every entry is picked with an AND-OR.
- ``rsf_input_buffer_queue``. Each tail index was
  ``(index + tail_removed) % TAIL_CELLS`` with a 32-bit sum and
  ``TAIL_CELLS = 24``, 432 remainders by 24 in one buffer. The sum never
  reaches 24 where it is used, so the queue now indexes ``tail_q`` with the
  narrow sum.

Full-size figure
----------------

The fabric sum multiplies each module's cells and area by its instance count
and adds them. Glue logic in ``rsf_input_module``, ``rsf_output_module`` and
``rsf_fabric`` is not included.

.. list-table::
   :header-rows: 1

   * - module
     - instances
   * - ``rsf_ingress_port``, ``rsf_egress_port``, ``rsf_link_delay``
     - 64 each
   * - ``rsf_mcast_table``, ``rsf_input_buffer``, ``rsf_input_arbiter``,
       ``rsf_transfer``, ``rsf_output_buffer``, ``rsf_output_arbiter``
     - 8 each
   * - ``rsf_central_module``
     - 7
   * - ``rsf_control_network``, ``rsf_regs``, ``rsf_fault_manager``,
       ``rsf_fault_inject``, ``rsf_slot_timer``, ``rsf_reset_sync``
     - 1 each
   * - ``rsf_link_inject`` (every direct link, and both sides of every CM)
     - 176

Inside the output buffer the submodules count as follows.

.. list-table::
   :header-rows: 1

   * - submodule
     - per output buffer
   * - ``rsf_output_buffer_link``
     - 15 (one per link, under ``rsf_output_buffer_input``)
   * - ``rsf_output_buffer_queue``
     - 16 (port and class)
   * - ``rsf_output_buffer_order``, ``rsf_output_buffer_tx``,
       ``rsf_output_buffer_free_list``, ``rsf_output_buffer_refs``
     - 8 each
   * - ``rsf_output_buffer_input``, ``rsf_output_buffer_events``,
       ``rsf_output_buffer_place``, ``rsf_output_buffer_inject``,
       ``rsf_output_buffer_regs`` (under ``rsf_output_buffer_events``)
     - 1 each

The fabric sum below takes each module's latest full-size run from this
note. The revision column names the commit whose RTL the run describes.
Where the module's RTL changed after that commit, the change is named.

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - cells
     - area (um2)
     - setup slack
     - revision
   * - ``rsf_output_buffer`` (224 macros)
     - 8
     - 1,824,967
     - 368,892.4
     - +251.9
     - 01885be (link tags registered, the reserve on the registered sum); the
       later commits add an assertion only
   * - ``rsf_input_buffer`` (148 macros)
     - 8
     - 714,360
     - 212,077.3
     - +92.4
     - the fullest group found by a tree of compares, with the plan stage
       registers in one struct, current
   * - ``rsf_transfer``
     - 8
     - 635,210
     - 86,114.7
     - +201.3
     - e2d1994, before its split into stage modules and the age rule in both builds
   * - ``rsf_egress_port``
     - 64
     - 30,586
     - 4,332.1
     - +935.0
     - 32d3e31, before its counters moved to ``rsf_counter``
   * - ``rsf_ingress_port``
     - 64
     - 12,732
     - 1,824.8
     - +787.7
     - c9a2dd1, before its counters moved to ``rsf_counter``
   * - ``rsf_central_module``
     - 7
     - 74,298
     - 9,910.2
     - +250.9
     - 285da6e, current
   * - ``rsf_input_arbiter``
     - 8
     - 14,257
     - 1,687.5
     - +299.2
     - 3e95128, unchanged since
   * - ``rsf_link_delay``
     - 64
     - 1,611
     - 295.8
     - +1,628.2
     - 425b597, unchanged since
   * - ``rsf_link_inject``
     - 176
     - 373
     - 44.1
     - +1,169.7
     - 89f982f, unchanged since
   * - ``rsf_mcast_table``
     - 8
     - 4,106
     - 11,957.8
     - +871.5
     - c9a2dd1, unchanged since
   * - ``rsf_fault_manager``
     - 1
     - 25,919
     - 3,496.0
     - +873.3
     - c9a2dd1, unchanged since
   * - ``rsf_output_arbiter``
     - 8
     - 2,649
     - 304.9
     - +450.1
     - c9a2dd1, unchanged since
   * - ``rsf_control_network``
     - 1
     - 6,821
     - 1,081.3
     - +1,207.5
     - c9a2dd1, unchanged since
   * - ``rsf_regs``
     - 1
     - 3,821
     - 430.3
     - +1,296.2
     - c9a2dd1, unchanged since
   * - ``rsf_fault_inject``
     - 1
     - 1,067
     - 146.7
     - +1,130.1
     - c9a2dd1, unchanged since
   * - ``rsf_slot_timer``
     - 1
     - 74
     - 12.0
     - +1,601.7
     - c9a2dd1, unchanged since
   * - ``rsf_reset_sync``
     - 1
     - 5
     - 0.9
     - +1,643.6
     - c9a2dd1, unchanged since

"Unchanged since" means that neither the module's files nor its submodules'
have changed after that commit. The package gained constants and types for
other units in between, which these modules do not use. The central module
changed after its earlier row (74,082 cells, +361.7 ps) with the unpacked row
arrays and the tag-first CRC, so we ran it again at full size
(``scripts/synth BUILD rsf_central_module``, 327 MB peak). Its worst path
is now 110.8 ps tighter.

The cell build comes to 29,063,289 cells and 5,943,549.8 square microns. The
output buffers give half of it (14,599,736 cells), followed by the input
buffers (5,714,880) and the transfer stages (5,081,680). The transfer stage's
figure is from before its split into stage modules, and the ingress and egress
ports' from before their counters moved to ``rsf_counter``. The 23 reset gates of
the module restarts (``rsf_reset_gate``, a synchronizer and a gate each) are
not in the sum. Every module of
``rtl/rsf_fabric.f`` is either one of the modules above or a submodule of
one, except the wrappers ``rsf_input_module``, ``rsf_output_module`` and
``rsf_fabric``, whose glue is not counted. The sum is worked out by hand from
the table, because ``scripts/synth`` prints ``fabric_sum`` only when every
unit finishes in one run.

Every module meets 2.2 ns at full size in its latest run. Every module but
the input buffer has positive hold slack, and the input buffer's -1.5 ps on
a bank macro data pin is left to hold buffering in layout.

Layout
------

The layout build (``rsf_fabric_layout``, 4 modules of 4 ports, 3 central
modules, 256-cell buffers) is too large for one place-and-route run on our
machines, so we lay it out unit by unit. Each unit is elaborated with
``CFG = RSF_CFG_LAYOUT`` and runs through the stock flow with the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, so every port has
its own minimum and maximum delay. ``make pnr`` runs ``scripts/pnr
build/pnr`` and then the gate-level check below. ``make pnr PNR_UNITS="..."``
lays out a chosen set.

- ``syn/config.mk`` takes ``RSF_CFG`` and passes it to slang as
  ``-G CFG=rsf_pkg::RSF_CFG_LAYOUT``. A unit without it elaborates at full
  size, as in ``make synth``.
- The flow runs from synthesis to ``finish`` with the fakeram LEFs and
  libraries, both corners, a macro halo of 2 um and the GDS merge with empty
  fakeram cells. The core is sized for 40% utilization and placed at 0.60
  density. Units are flat and use the flow's speed script.
- ``syn/final_corners.tcl`` runs after the flow's final report. It writes the
  worst slack and total negative slack of setup and hold at each corner, and
  whether every net is routed, to ``6_corners.rpt``, together with the worst
  setup path at WC and hold path at BC. The flow's own report gives only the
  worse of the two corners.
- ``scripts/pnr_report`` prints these figures with the area and utilization
  of the final report, the cell count without fill and tap cells, and the
  DRC and antenna counts of the detailed router. It fails when a file or a
  line it reads is missing, and when a unit misses the release rule, in
  which case it also prints the start and end of the worst paths.
- Each run is limited to 12 GB of virtual memory (``PNR_MEMORY_LIMIT_GB``),
  14,400 s of wall time (``PNR_TIMEOUT``) and two cores (``PNR_CORES``). A
  unit that finished is only reported again on a later call, unless
  ``PNR_RERUN=1`` is given.

The release rule for a unit is every net routed, no DRC or antenna
violation after detailed routing, and no negative setup or hold slack at
either corner, all at 2.2 ns.

Hold repair
~~~~~~~~~~~

The minimum port delays (50 ps) are taken from the ideal clock edge, while a
flop's clock arrives through the clock tree, so every flop fed straight from
a port starts with a hold violation of about the tree's insertion delay. In
the control network, which registers every hop, 431 endpoints started at
down to -95.2 ps after clock tree synthesis. The flow stops hold repair once
its buffers reach 20% of the instances, which left -40.8 ps. The layout runs
therefore raise that limit to 100% (``syn/hold_buffers.tcl``, sourced before
clock tree synthesis and global routing), and the SDC is left as it is. In
the fabric the launching flop sits behind the same tree, so these buffers
overstate the area of a unit laid out alone.

The central module registers all 1,288 bits of ``in_i``, and at BC its clock
reaches these flops about 210 ps after the edge. Hold repair after clock
tree synthesis found 2,238 endpoints down to -270.1 ps and inserted 17,054
buffers, most of them in chains in front of ``in_q`` and on ``rst_ni``.
Sized for the common 40%, the unit went from 43% to 57% utilization, and
global routing stopped after its 30 extra iterations with 111 overflows on
M2, M4 and M6 along the right edge of the core, where the ``in_i`` and
``out_o`` nets run (71 minutes of wall time, 1.4 GB peak). A looser
placement did not help. Sized for 30% and placed at 0.50 density, the unit
got 19,335 hold buffers (44% utilization after clock tree synthesis) and the
congestion moved to the die edges, with 169 overflows left after 30
iterations (42 minutes). Both runs stopped before detailed routing.

Layout build synthesis
~~~~~~~~~~~~~~~~~~~~~~

The whole layout top was synthesized first, with the kept hierarchy and the
large ABC script and 12 GB of memory (``SYNTH_LARGE_TIMEOUT=14400
SYNTH_LARGE_MEMORY_LIMIT_GB=12 scripts/synth BUILD rsf_fabric_layout``). It
did not finish. Yosys stopped in the technology mapping pass after 99
minutes of wall time (48 minutes of CPU), before ABC, when it reached the
12 GB limit (11.9 GB peak). A layout run gets at most 12 GB here, so
the layout build cannot be laid out or even synthesized in one run, and we
did not try it again.

Each unit was therefore synthesized and timed alone at the layout size with
``RSF_CFG=RSF_CFG_LAYOUT scripts/synth BUILD MODULE...``, which uses the same
flow and timing script as the full-size rows. The instance column counts the
unit in the layout build (16 ports, 4 input and output modules, 3 central
modules, and a link injection on each of the 16 direct links and on both
sides of the 12 central links).

.. list-table::
   :header-rows: 1

   * - module at layout size
     - instances
     - cells
     - area (um2)
     - setup slack
     - hold slack
   * - ``rsf_egress_port``
     - 16
     - 29,933
     - 4,293.5
     - +970.1
     - +35.2
   * - ``rsf_central_module``
     - 3
     - 28,098
     - 4,146.7
     - +474.8
     - +36.8
   * - ``rsf_ingress_port``
     - 16
     - 12,336
     - 1,789.5
     - +856.6
     - +40.1
   * - ``rsf_fault_manager``
     - 1
     - 10,919
     - 1,517.5
     - +1,068.3
     - +34.9
   * - ``rsf_input_arbiter``
     - 4
     - 7,464
     - 905.3
     - +335.4
     - +36.5
   * - ``rsf_mcast_table`` (40 macros)
     - 4
     - 3,291
     - 11,901.4
     - +863.7
     - +34.4
   * - ``rsf_regs``
     - 1
     - 3,003
     - 355.0
     - +1,301.4
     - +32.9
   * - ``rsf_control_network``
     - 1
     - 2,705
     - 416.0
     - +1,250.1
     - +39.9
   * - ``rsf_link_delay``
     - 16
     - 1,611
     - 295.8
     - +1,628.2
     - +30.8
   * - ``rsf_output_arbiter``
     - 4
     - 1,265
     - 169.1
     - +727.2
     - +36.0
   * - ``rsf_fault_inject``
     - 1
     - 1,012
     - 137.7
     - +1,117.5
     - +40.1
   * - ``rsf_link_inject``
     - 40
     - 373
     - 44.1
     - +1,169.7
     - +115.1
   * - ``rsf_slot_timer``
     - 1
     - 74
     - 12.0
     - +1,601.7
     - +38.1
   * - ``rsf_reset_sync``
     - 1
     - 5
     - 0.9
     - +1,643.6
     - +34.3

These units come to 867,092 cells and 170,607.2 square microns over their
instances in the layout build. The input buffer, transfer stage and output
buffer were run the same way, with the kept hierarchy and the large ABC
script of their full-size runs
(``RSF_CFG=RSF_CFG_LAYOUT SYNTH_LARGE_MEMORY_LIMIT_GB=8 scripts/synth BUILD
rsf_transfer rsf_input_buffer rsf_output_buffer``).

.. list-table::
   :header-rows: 1

   * - module at layout size
     - instances
     - cells
     - area (um2)
     - setup slack
     - hold slack
   * - ``rsf_output_buffer`` (32 macros)
     - 4
     - 687,879
     - 133,660.0
     - -428.1
     - +12.8
   * - ``rsf_input_buffer`` (36 macros)
     - 4
     - 463,962
     - 102,422.8
     - -269.1
     - -1.5
   * - ``rsf_transfer``
     - 4
     - 178,291
     - 27,242.2
     - +481.0
     - +36.5

With them the layout build comes to 6,187,620 cells and 1,223,907.2 square
microns, about 200 times what one layout run routes in an hour here. The
buffers fail on the same paths as at full size. The input buffer's worst
setup path runs from ``phase_i`` (440 ps input budget) into the written-cell
counter ``u_written_count``, and its hold violations are the ``stage1_q``
flops of ``u_banks`` straight into the bank macros' data pins. The output
buffer's worst path runs from ``back_q`` into the error counter
``u_regs/g_counter[3]``.

Layout results
~~~~~~~~~~~~~~

Slack is in picoseconds after detailed routing, with parasitics estimated
from the global route. Cells exclude fill and tap cells, area is the area of
the placed cells, and total negative slack is zero wherever the slack is
positive. Every row comes from ``make pnr PNR_UNITS=MODULE``.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - utilization
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - antenna
     - release rule
   * - ``rsf_control_network``
     - 5,329
     - 609
     - 59%
     - +1,162.6
     - +8.3
     - +1,497.0
     - +21.8
     - 0
     - 0
     - met
   * - ``rsf_fault_manager``
     - 13,298
     - 1,706
     - 45%
     - +898.4
     - +27.5
     - +1,413.8
     - +20.6
     - 0
     - 0
     - met
   * - ``rsf_output_arbiter``
     - 1,565
     - 194
     - 47%
     - +668.2
     - +8.5
     - +1,024.6
     - +28.5
     - 0
     - 0
     - met
   * - ``rsf_ingress_port``
     - 15,190
     - 2,079
     - 47%
     - +581.7
     - +27.9
     - +986.0
     - +23.6
     - 0
     - 0
     - met
   * - ``rsf_input_arbiter``
     - 7,971
     - 956
     - 43%
     - +236.5
     - +11.8
     - +821.7
     - +17.6
     - 0
     - 0
     - met

The ingress port was laid out on its RTL before its counters moved to
``rsf_counter`` and its register answers to ``rsf_reg_window``, with 3,400
timing repair buffers. The input arbiter has 490.

The control network's cells include 2,132 timing repair buffers, nearly all
of them for hold on the hop flops (see "Hold repair"). The run took 41
minutes of wall time on a machine shared with seven other builds, 25 of them
in detailed routing, which needed four iterations (1,120 violations after the
first). It peaked at 2.1 GB. The fault manager took 61 minutes and peaked at
4.3 GB, with 1,406 timing repair buffers, and its router needed five
iterations (2,958 violations after the first). The output arbiter took 8
minutes and peaked at 1.3 GB, with 192 timing repair buffers.

These units were not laid out:

- ``rsf_input_buffer``, ``rsf_transfer`` and ``rsf_output_buffer``, and so
  the input and output modules that contain them. At the layout size they
  are 178,291 to 687,879 cells each, far beyond what one run routes in the
  memory (12 GB) and time a run gets here, and both buffers already miss
  2.2 ns before placement.
- ``rsf_central_module``, whose global routing does not converge at 40% or
  at 30% utilization (see "Hold repair").
- ``rsf_egress_port``, which did not finish detailed routing in 131 minutes
  of wall time. It met timing through global routing, with +428.7 ps of
  setup slack and no hold violation left after 3,085 hold buffers at 43%
  utilization. The router's first iteration took 40 minutes and left 7,557
  violations, and the second was at 3,952 when the run was stopped. The
  router held 9.5 to 10.0 GB, which is why a run is now allowed 12 GB.
- The small units (``rsf_mcast_table``, ``rsf_regs``, ``rsf_link_delay``,
  ``rsf_link_inject``, ``rsf_fault_inject``, ``rsf_slot_timer``,
  ``rsf_reset_sync``), because the time went to the larger units first.


Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` (also the last step of ``make pnr``) runs ``scripts/gate_check``
on the synthesized netlist of the laid-out control network
(``1_2_yosys.v``). Icarus Verilog compiles it with the ASAP7 cell models
(``*RVT*.v`` and ``empty.v`` of the platform), whose flops start at X. The
testbench ``syn/tb_gate_control_network.sv`` holds reset for four cycles with
every input low and then checks the following.

- Every output is known in the two cycles after reset.
- For 400 cycles of random messages on every request, grant, accept,
  confirm and xoff wire, each output is the input of the mirrored wire one
  cycle earlier, and each xoff message carries its parity.
- An injection of two messages on the lane 1 request wire from IM 2 to OM 3
  flips the parity of exactly the next two valid requests there.
- The request counter of the register window reads 2, and the remaining
  count reads 0.

The check passes with 58,757 comparisons. It fails if the reset is never
asserted (the injection target then stays at X) and if two injections are
expected but three are counted.

Not run
-------


- Timing across module boundaries. Each module is timed against the port
  budgets above, not against its neighbours, and each laid-out unit is
  routed alone.
- A gate-level simulation of any netlist other than the control network's.
- Synthesis of the whole layout top, which ran out of its 12 GB (see
  "Layout build synthesis").
