Synthesis
=========

The full-size fabric is too large for one flat synthesis run on our build
machines, so we synthesize each distinct module once with its full-size
parameters (``RSF_CFG_FULL``) and time it on its own. The fabric figure is the
sum over the instances of each module. A unit that is too large for one run is
split into its own submodules, which are synthesized the same way and summed
by their instance counts inside the unit.

Flow
----

``make synth`` runs ``scripts/synth build/syn``, and
``scripts/synth BUILD MODULE...`` runs a chosen set. For each module the
script runs the synthesis step of the stock OpenROAD flow scripts on ASAP7
with ``syn/config.mk``, then times the netlist in OpenSTA with
``syn/sta.tcl`` and ``syn/constraint.sdc``. The same configuration and SDC
serve the layout runs, where the top and file list are set by the caller.

- The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) and synthesis runs
  with ``SYNTH_ARGS = -noabc -noshare``, so the only ABC pass is the flow's
  own mapping to the library. Resource sharing is skipped because it only
  trades timing for area, and on the input buffer it ran for tens of minutes.
- slang runs with ``--no-implicit-memories``. Arrays outside the RAM
  wrappers are register files with many ports, and inferring them as
  memories first made the checks of the transfer stage run for more than
  20 minutes.
- ``syn/narrow_mod_map.v`` maps an unsigned remainder at the width of its
  result and of its non-constant dividend bits. The stock mapping builds a
  divider as wide as the widest port, so ``index % 24`` with a 32-bit index
  became a full 32-bit divider. In one input queue its 24 remainders mapped
  to 1,030,146 cells before optimization, against 40,015 with the narrow map,
  and the queue's run went from 107 s and 2.5 GB to 15 s and 0.4 GB.
- ``RSF_ASAP7_MACROS`` is defined, so every RAM wrapper over 4,096 bits is
  tiled onto fakeram macros (``rsf_ram_sp_asap7``, ``rsf_ram_1r1w_asap7``).
  Smaller arrays stay in flops.
- The libraries are RVT. Setup is timed at the slow corner (WC) and hold at
  the fast corner (BC).

Runs are scheduled by the script:

.. list-table::
   :header-rows: 1

   * - setting
     - default
     - meaning
   * - ``SYNTH_JOBS``
     - 2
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
     - 4 times ``SYNTH_TIMEOUT``
     - wall time limit for synthesis and for timing, each
   * - ``SYNTH_CORES``
     - 1
     - cores given to the flow
   * - ``SYNTH_TIGHT_PS``
     - 100
     - setup slack below which every endpoint is listed

The input buffer, transfer stage, output buffer and the input and output
module wrappers run one at a time, because each needs several GB. The script
prints one line per module with cells, macros, area in square microns (macros
included), worst setup and hold slack in picoseconds, wall time and peak
memory. It writes the same with the worst paths' start and end to
``build/syn/summary.txt``, and the tight endpoints to ``build/syn/tight.txt``.
A run that fails, times out, is killed or leaves a report section missing is
printed with its reason and the last Yosys pass, and the script exits
non-zero. Negative slack is printed, not treated as a failure of the run.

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
times them once the reset tree is built.

Timing is taken without wire parasitics, because the netlist is not placed.
Slack below about 300 ps here is at risk after placement. Hold uses ideal
clocks, so it only shows that no flop feeds another without logic in between
that is faster than the hold time.

Results
-------

The figures below come from
``SYNTH_JOBS=2 SYNTH_MEMORY_GB=2 scripts/synth build/syn rsf_input_arbiter
rsf_central_module rsf_output_arbiter rsf_regs rsf_slot_timer
rsf_control_network ...`` with the flow settings above, on the RTL where
module and port indices are input ports. Slack is in
picoseconds, setup at WC and hold at BC. Wall time includes timing and
depends strongly on the load of the machine.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - setup slack
     - hold slack
     - wall time (s)
     - worst setup path
   * - ``rsf_input_arbiter``
     - 14,016
     - 1,631.2
     - 76.5
     - 36.5
     - 153
     - ``phase_i`` to ``req_o``, see the tight paths
   * - ``rsf_output_arbiter``
     - 2,674
     - 308.7
     - 461.3
     - 36.5
     - 47
     - ``req_i`` to ``gnt_o`` (grant is combinational from the request)
   * - ``rsf_regs``
     - 3,549
     - 403.3
     - 1,291.1
     - 32.9
     - 37
     - ``paddr_i`` to ``ctrl_q``
   * - ``rsf_slot_timer``
     - 74
     - 12.0
     - 1,601.7
     - 38.1
     - 27
     - ``count_q`` to ``phase_o``
   * - ``rsf_central_module``
     - 73,943
     - 9,873.5
     - 388.5
     - 35.8
     - 501
     - ``phase_i`` to a counter of ``g_counter[3]``
   * - ``rsf_link_delay``
     - 1,611
     - 295.8
     - 1,628.2
     - 30.8
     - 38
     - last stage to ``beat_o``
   * - ``rsf_control_network``
     - 6,839
     - 1,082.6
     - 1,203.2
     - 41.4
     - 60
     - ``im_acc_i`` to ``remaining``

No module has a hold violation. The worst hold paths are flops that feed
themselves back through one gate (for example ``matched0`` in the output
arbiter and ``state_q`` in the register block).

The central module elaborates again now that its one-hot checks no longer
use ``$onehot``. The run was stopped before ``rsf_mcast_table``,
``rsf_fault_manager``, ``rsf_ingress_port`` and the submodules of the
buffers. Earlier figures for the first three came from the former flow
settings and the slow corner only, and are not repeated here.

Tight paths
-----------

Every endpoint with less than 100 ps of setup slack is listed in
``build/syn/tight.txt``. The fixes below keep the cycle behaviour of each
unit.

- ``rsf_input_arbiter``, +76.5 ps, from ``phase_i`` to ``req_o``, with 22
  outputs under 100 ps (+28.8 ps before the index became a port, when
  ``cnf_i`` to ``req_o`` also had +34.7 ps). This is a path from input to
  output with 1,320 ps for about 1,220 ps of logic: the phase decode gates the returned
  reservations (``return_inc0``, ``return_inc1``), which are added to the
  queue counts (``pv_returned``), masked by xoff (``open_cells``), summed over
  both classes less the fill (``after_fill``) and compared in
  ``make_request``. The fix is to register the class sum of ``pv`` with xoff
  applied at phase 3, so phase 0 adds only the returned cells to a
  registered total, and to take ``phase0`` from a flop loaded with
  ``phase_i == 3``.
- ``rsf_transfer`` (not yet timed, see below). The stamp of each link is the
  stored stamp plus one for every earlier link with the same key
  (``seq[link] = seq[link] + 1'b1`` in a loop over up to 14 links), which
  builds a chain of 14 incrementers behind a 1,024-entry read of
  ``stamp_q``. Counting the matching earlier links first and adding the
  count once gives one adder, and the keys are known from phase 2, so the
  count can be registered there.

Modules that did not finish
---------------------------

These runs were made on a machine shared with other builds and short of
memory, where the kernel stopped runs when the machine ran out, and where a
run got as little as 8% of a core. They used a 2,400 s wall time limit, which
is why the limit is now on CPU time.

.. list-table::
   :header-rows: 1

   * - module
     - outcome
   * - ``rsf_input_buffer``
     - Killed at 6.3 GB in the optimization after technology mapping, when
       the machine ran out of memory. The queues (18 per buffer) dominate,
       see below.
   * - ``rsf_output_buffer``
     - Killed at 6.3 GB in the same pass, for the same reason.
   * - ``rsf_transfer``
     - Stopped after 23 minutes still in slang elaboration. With memory
       inference it elaborates in 78 s to 5.2 million wire bits, and the
       first check pass then ran for more than 8 minutes. The 32 bank returns write
       ``beat_q`` (2 slots, 15 links, 4 banks of 320 bits, 38,400 bits) at a
       variable link index, so every write is a demultiplexer over the whole
       array, and ``stamp_q`` (16,384 bits) is written and read at variable
       indices by every link.
   * - ``rsf_input_buffer_queues``
     - Killed at 3.6 GB in technology mapping, when the machine ran out of
       memory.
   * - ``rsf_input_buffer_banks``
     - Timed out at 2,400 s after ABC mapping, in the final passes.
   * - ``rsf_egress_port``
     - Timed out at 2,400 s in the database step after synthesis, having used
       126 s of CPU in 32 minutes. Alone on the machine an earlier run of the
       same unit took 128 s.

Why the input buffer is large. By the wrappers' tiling rule its 32 banks of
256 rows of 330 bits map to macros (one ``fakeram7_256x256`` and three
``fakeram7_256x32`` each, 128 in all), and its page RAM of 292 rows of 194
bits to 12 ``fakeregfile_128x64`` tiles, so the RAMs are not the cause. The cost is in the 18 queues. Each moves its 16 front and 24 tail
entries of 23 bits with a variable shift every cycle, and it computed each
tail index as ``(index + tail_removed) % TAIL_CELLS`` with a 32-bit sum and
``TAIL_CELLS = 24``, 432 remainders by 24 in one buffer. The narrow map takes
care of the remainders in synthesis. In the RTL the sum never reaches 24
(``index < tail_kept`` implies ``index + tail_removed < tail_count_q``), so the
fix is to index ``tail_q`` with the 5-bit sum and drop the remainder.

Fixes for the transfer stage, to make it synthesizable in one run:

- Write ``beat_q`` through one multiplexer per link and bank. For link ``l``
  and bank ``b`` a one-hot select over the 8 groups
  (``return_tag_i[group][b].valid`` and ``.link == l``) picks the decoded row
  with an AND-OR, and the slot bit picks which of the two buffers loads it.
  This replaces 32 array-wide writes by 60 selects of 8 rows.
- Replace ``% L`` and ``% K`` on link and OM numbers by a range check and
  the narrow index, as the assertions already require ``link < L``.

Full-size figure
----------------

The fabric sum multiplies each module's cells and area by its instance count
and adds them. Glue logic in ``rsf_input_module``, ``rsf_output_module`` and
``rsf_fabric`` is not included, and neither is the reset synchronizer.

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
       ``rsf_slot_timer``
     - 1 each

Inside the units the submodules count as follows.

.. list-table::
   :header-rows: 1

   * - submodule
     - per unit
   * - ``rsf_input_buffer_queues``, ``rsf_input_buffer_banks``,
       ``rsf_input_buffer_write``, ``rsf_input_buffer_plan``
     - 1 per input buffer
   * - ``rsf_output_buffer_link``
     - 15 per output buffer (one per link)
   * - ``rsf_output_buffer_queue``
     - 16 per output buffer (port and class)
   * - ``rsf_output_buffer_tx``, ``rsf_output_buffer_free_list``
     - 8 per output buffer
   * - ``rsf_output_buffer_place``
     - 1 per output buffer

The script prints the fabric sum only when every unit has finished, so no
fabric figure is given yet.

Not run
-------

- Timing across module boundaries. Each module is timed against the port
  budgets above, not against its neighbours.
- A gate-level simulation of the synthesized netlists.
