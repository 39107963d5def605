Synthesis
=========

The full-size fabric is too large for one flat synthesis run on our build
machines, so we synthesize each distinct module once with its full-size
parameters (``RSF_CFG_FULL``) and time it on its own. The fabric figure is the
sum over the instances of each module.

Flow
----

``make synth`` runs ``scripts/synth build/syn``. For each module the script
runs the synthesis step of the stock OpenROAD flow scripts on ASAP7 with
``syn/config.mk``, then times the netlist in OpenSTA with ``syn/sta.tcl`` and
``syn/constraint.sdc``. The same configuration and SDC serve the layout runs,
where the top and file list are set by the caller.

- The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) and synthesis runs
  with ``SYNTH_ARGS = -noabc``, so the only ABC pass is the flow's own mapping
  to the library.
- ``RSF_ASAP7_MACROS`` is defined, so every RAM wrapper over 4,096 bits is
  tiled onto fakeram macros (``rsf_ram_sp_asap7``, ``rsf_ram_1r1w_asap7``).
  Smaller arrays stay in flops. The flow refuses any other memory over 4,096
  bits.
- The libraries are RVT. Timing uses the slow corner (WC) only.
- Each module runs with a time limit (``SYNTH_TIMEOUT``, 3,600 s by default)
  and ``SYNTH_CORES`` cores (2 by default).

The script prints one line per module with its cell count, area in square
microns (macros included) and worst setup slack in picoseconds, and writes the
worst path's start and end to ``build/syn/summary.txt``. It exits non-zero
when a run fails, times out, or a report section is missing or cannot be
parsed. Negative slack is printed, not treated as a failure of the run.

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
20% of the cycle. ``rst_ni`` carries the same input delays as any port.
Before placement the reset net is one unbuffered net to every flop, so
``syn/sta.tcl`` leaves the asynchronous pins and ``rst_ni`` untimed and times
data pins only. Layout times them once the reset tree is built.

Timing is taken without wire parasitics, because the netlist is not placed.
Slack below about 300 ps here is at risk after placement.

Results
-------

Slow corner, 2.2 ns. The path column names the start and end of the worst
path.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - slack (ps)
     - worst path
   * - ``rsf_output_arbiter``
     - 2,599
     - 298.2
     - 450.2
     - ``req_i`` to ``gnt_o`` (grant is combinational from the request)
   * - ``rsf_input_arbiter``
     - 14,514
     - 1,691.9
     - 28.8
     - ``phase_i`` to ``req_o``, through the queue counters and the request
       rule
   * - ``rsf_ingress_port``
     - 12,428
     - 1,796.3
     - 958.4
     - ``mask_i`` to ``admit_o``
   * - ``rsf_mcast_table``
     - 3,450
     - 9,136.6
     - 406.2
     - ``sweep_q`` to ``forward_q``, with 32 ``fakeregfile_128x64``
   * - ``rsf_control_network``
     - 6,839
     - 1,082.6
     - 1,203.2
     - ``im_acc_i`` to ``remaining``
   * - ``rsf_regs``
     - 3,549
     - 403.3
     - 1,291.1
     - ``paddr_i`` to ``ctrl_q``
   * - ``rsf_fault_manager``
     - 20,712
     - 2,951.0
     - 985.9
     - ``reg_req_i`` to ``log_count_q``
   * - ``rsf_link_delay``
     - 1,611
     - 295.8
     - 1,628.2
     - last stage to ``beat_o``
   * - ``rsf_slot_timer``
     - 74
     - 12.0
     - 1,601.7
     - ``count_q`` to ``phase_o``

Modules that did not finish
---------------------------

These runs used a 1,200 s limit and one core each, two at a time, on a
machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - module
     - outcome
   * - ``rsf_central_module``
     - Elaboration fails. The slang frontend of Yosys does not support
       ``$onehot`` and ``$onehot0`` in synthesized logic.
   * - ``rsf_output_buffer``
     - Elaboration fails on ``$onehot`` in ``rsf_output_buffer_link``.
   * - ``rsf_input_buffer``
     - Not finished in 20 minutes. The run was still in the coarse
       resource-sharing pass.
   * - ``rsf_egress_port``
     - Not finished in 20 minutes. The run was in ABC mapping.
   * - ``rsf_transfer``
     - Not finished in 20 minutes. Most of the time went to elaboration.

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

The script prints the sum only when every module has finished, so no fabric
figure is given yet.

Not run
-------

- Fast-corner (BC) timing and hold checks. Hold is meaningful only after
  clock tree synthesis, in layout.
- Timing across module boundaries. Each module is timed against the port
  budgets above, not against its neighbours.
- A gate-level simulation of the synthesized netlists.
