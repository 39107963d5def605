Top level, registers and fault manager
======================================

Both tops are a port layer around one core, ``rsf_fabric_core``. The core
holds one ``rsf_reset_sync`` on ``rst_ni``, the slot timer, the APB register
block, the fault manager, the error injection, the control network and the
links, k input modules, the CMs of the build and k output modules. Its
``PACKET`` parameter builds the input and output modules of the packet build.
Every unit runs on the synchronized reset, and each IM, OM and CM also on its
own reset from the fault manager (see "Module resets at the top").

The core has cell streams in and out, the per-port streams of the packet
output buffer and the APB4 port of ``rsf_regs``, and it passes the
synchronized reset, the phase and the settings out to the port layer.

- ``rsf_fabric`` connects the line cards to the cell streams and ties the
  packet streams idle.
- ``rsf_fabric_pkt`` puts a segmenter in front of every cell stream in, a
  reassembly unit on the packet streams of every port, and splits the APB4
  port between ``rsf_pkt_reg_area`` (area 8) and the core.

``rsf_fabric_layout`` instantiates ``rsf_fabric`` with ``RSF_CFG_LAYOUT`` and
exists only so that lint, elaboration and the layout flow have a top for that
build. ``rsf_fabric_pkt_layout`` does the same for the packet top.

Link wiring
-----------

The links between the stages are kept in arrays of the core with fixed names,
because the top-level testbenches bind their link monitors to them
(``dut.u_core.direct_tx`` and so on).

.. list-table::
   :header-rows: 1

   * - array
     - index
     - driven by
     - read by
   * - ``direct_tx[i][j]``
     - IM, OM
     - IM i ``direct_o[j]``
     - injection, then ``rsf_link_delay``
   * - ``direct_rx[j][i]``
     - OM, IM
     - ``rsf_link_delay``
     - OM j ``link_i[i]``
   * - ``im_cm_tx[i][c]``
     - IM, CM
     - IM i ``cm_o[c]``
     - injection
   * - ``cm_in[c][i]``
     - CM, IM
     - injection
     - CM c ``in_i[i]``
   * - ``cm_setup[c][i]``
     - CM, IM
     - injection, from IM i ``cm_setup_o[c]``
     - CM c ``setup_i[i]``
   * - ``cm_tx[c][j]``
     - CM, OM
     - CM c ``out_o[j]``
     - injection
   * - ``cm_out[c][j]``
     - CM, OM
     - injection
     - OM j ``link_i[k + c]``

The ``*_tx`` arrays hold the beats as their sender drives them, and
``direct_rx``, ``cm_in``, ``cm_setup`` and ``cm_out`` hold them as their
receiver sees them, after any injected error. With the injector idle they are
equal.

``rsf_link_delay`` is ``CM_LATENCY`` (two) register stages of
``rsf_link_beat_t``, so a direct link has the same delay as a path through a
CM. Its stages reset to the idle beat, so an OM sees clean idles after reset.

Error injection
---------------

``rsf_fault_inject`` holds the area 7 registers of the interface document and
decides, in phase 3 of every slot, whether the next slot is an injection slot.
During an injection slot it drives one hit from the target it latched at the
start of the slot. Every injection output is driven from a flop, and the hit
flops are loaded one cycle ahead, so each hit appears in the cycle given below.

- A link hit is one cycle on ``link_hit_o`` with the link kind, the two
  indices and the bit. Each link of the top has one ``rsf_link_inject``, an
  XOR on four fixed bits (data bit 0, side bit 0, kind bit 0, data bit 255)
  that compares the indices with its own. The same module applies the failing
  and silent CM modes, which act on every beat of every link of that CM.
- A setup hit flips the setup parity at the top in phase 3.
- A message hit is a ``load`` of ``rsf_msg_inject_t`` with a count of one to
  the control network in phase 0. The network flips the parity of the next
  valid message on that wire (the arbiters section).
- A RAM hit is a one-cycle ``rsf_ram_inject_t`` request to one IM or OM in
  phase 0.

The hits sit on the sender side of the link registers, so a direct-link hit
reaches the OM two cycles later through ``rsf_link_delay``, as the beat would.

Slot timer
----------

``rsf_slot_timer`` is one counter whose low two bits are ``phase_o`` and whose
upper 16 bits are ``slot_o``. In the first cycle after reset the phase is 0 and
the slot is 0. The slot number advances in the cycle where the phase returns to
0 and wraps at 65,535.

APB slave
---------

``rsf_regs`` starts an access when ``psel_i`` is high and it is idle. It
normally sees the setup phase, and it also starts an access whose setup phase it
missed because it was in reset. ``pready_o`` is high for exactly one cycle per
access, always in the access phase, and ``prdata_o`` changes only in that cycle.
``pslverr_o`` is high only together with ``pready_o``, and a read that ends
with ``pslverr_o`` returns zero.

.. list-table::
   :header-rows: 1

   * - target
     - ``pready_o``
   * - global register (area 0) or an address that is not decoded
     - first cycle of the access phase (no wait state)
   * - a unit on the register bus
     - one cycle after the unit's ``ready``, so normally the third cycle of
       the access phase
   * - a unit that has not answered four cycles after ``valid``
     - the cycle after the fourth, with ``pslverr_o``
   * - multicast table (area 6) during its clear after reset
     - one cycle after the last IM's ``ready``, which comes in the cycle
       after the clear ends
   * - an IM's multicast table that has not answered 1,028 cycles after
       ``valid``
     - the cycle after the 1,028th, with ``pslverr_o``

These addresses end with ``pslverr_o``:

- an area from 8 to 15,
- a module index other than 0 in areas 0, 1, 2, 6 and 7, at or above k in
  areas 3 and 4, or at or above the CM count in area 5,
- an address with bits 1:0 not zero,
- an offset in area 0, 1 or 7 that is not in the tables below,
- an access that a unit answers with ``error``, or does not answer in time.

Writes to the read-only registers of area 0 and area 1 (``ID``, ``BUILD``,
``SLOT``, the ``*_ACTIVE`` masks, ``LOG``, ``MODULE_RESET``, ``IM_EPOCH``) are
accepted and change nothing.

Register bus
~~~~~~~~~~~~

For areas 1 to 7 the offset (``paddr_i[15:0]``), ``pwrite_i`` and ``pwdata_i``
are registered and sent with ``valid`` high for one cycle to the one unit the
area and module select. The unit must answer with ``ready`` one cycle later. An
answer that arrives two to four cycles after ``valid`` is still taken. After
that the access ends with ``pslverr_o`` and a late ``ready`` is ignored, so a
missing or stuck unit is never a silent pass. The multicast table gets 1,024
more cycles (1,028 in all), the length of its clear after reset, because it
holds an access that arrives during the clear.

A multicast table access (area 6) goes to every IM at once. A write ends when
every IM has answered, with ``pslverr_o`` if any of them answered ``error``. A
read ends with the answer of IM 0 and returns its data, and the other IMs'
answers are ignored.

Settings and the slot boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ctrl_o`` and ``mask_o`` change only in cycles where the phase is 0. A
software setting is held in its register and copied to the units on the clock
edge that ends phase 3.

- A write to ``CTRL``, ``CLASS_MAP``, the admission and xoff thresholds or
  ``STALL_SLOTS`` is in force from the first phase 0 after the cycle in which
  ``pready_o`` ends the write.
- A write to a service mask (area 1) is in force from the first phase 0 at or
  after the cycle in which ``pready_o`` ends the write, because the fault
  manager takes the write two cycles before ``pready_o``.

Global register reset values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The global registers are listed in the interface document. The values it
leaves to the build are these.

.. list-table::
   :header-rows: 1

   * - register
     - reset
     - full build
     - layout build
   * - ``BUILD``
     - build
     - 0x0080_0788
     - 0x0010_0344
   * - ``OB_XOFF_ON``
     - buffer cells - 9 x (k + CMs)
     - 1,913
     - 193
   * - ``OB_XOFF_OFF``
     - ``OB_XOFF_ON`` - 128
     - 1,785
     - 65
   * - ``OB_PORT_XOFF_ON``
     - ``OB_XOFF_ON``
     - 1,913
     - 193

These follow the headroom of the output buffer section (nine slots of
arrivals on every link).

``SLOT`` reads the slot number of the cycle in which the access started.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` holds the causes below, set by a pulse from the fault manager
and cleared by writing 1. A cause that fires in the cycle of its clearing write
stays set. ``irq_o`` is high while any bit of ``IRQ_STATUS`` and
``IRQ_ENABLE`` is set in both.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - ``LINK_TRIP``
     - a link crossed its error threshold and its CM or direct link left
       service
   * - 1
     - ``FATAL``
     - a unit reported a fatal error
   * - 2
     - ``CAPTURE``
     - ``FIRST_ERROR`` captured an event
   * - 3
     - ``LINK_ERROR``
     - a unit reported a link error
   * - 4
     - ``ECC_CORRECTED``
     - a unit corrected a single-bit error
   * - 5
     - ``ECC_UNCORRECTABLE``
     - a unit found an uncorrectable row
   * - 6
     - ``MESSAGE``
     - a control message or CM setup failed its parity check
   * - 7
     - ``RESTART_DONE``
     - a module restart ended and the module is back in service

An event cause shows in ``IRQ_STATUS`` three cycles after the unit raised the
event.

Fault manager
-------------

``rsf_fault_manager`` keeps the three service masks, counts link errors per
slot against a threshold, and records errors in ``FIRST_ERROR`` and an
eight-entry log. Its inputs are registered once, so every decision sees the
phase and slot of the cycle in which the unit raised the event.

Error events
~~~~~~~~~~~~

Each IM, OM and CM gives one error vector of ``MAX_LINKS`` + 4 = 19 bits. A bit
is a one-cycle pulse per event and any number of bits can be high in one
cycle.

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - 14:0
     - link
     - error on the unit's input link with that index. An OM numbers its links
       as ``link_i`` (direct link from IM i at i, CM c at k + c). A CM uses the
       IM index of its input. IMs leave these bits zero
   * - 15
     - ECC corrected
     - SECDED corrected a single-bit error
   * - 16
     - ECC uncorrectable
     - SECDED found a double-bit error
   * - 17
     - fatal
     - pointer parity error, the buffer is frozen
   * - 18
     - message
     - a control message or CM setup failed its parity check

A link error is any beat that is neither a valid cell beat nor the idle code, a
cell whose CRC fails, or a CM cell whose tag does not match its setup. An IM
raises its message bit for a grant, confirm or xoff that failed parity at its
input arbiter, and an OM for a request or accept that failed parity at its
output arbiter, one pulse a cycle whatever the number of bad messages. The CM's
own ``err_o`` has a link-error bit and a check-failed bit per input and one bit
for a setup with bad parity. The top ORs the first two into the link bits of
the CM's vector and drives the last as its message bit.

Service masks
~~~~~~~~~~~~~

``CM_MASK``, ``DIRECT_MASK_*`` and ``OM_MASK`` hold the masks as software and
the thresholds leave them. A 1 is in service. Bits of CMs, IMs or OMs that are
not built read 0 and cannot be set, so a CM that is not built is never in
service. The ``*_ACTIVE`` registers read ``mask_o``, the masks that the units
use in the current slot. All masks reset to every built link in service.
``im_active_o`` has no software mask. Its bit is 0 only while that IM is
being restarted, and ``IM_ACTIVE`` reads it. It changes at phase 0 like the
masks.

``mask_next_o`` and ``im_active_next_o`` carry the values that ``mask_o`` and
``im_active_o`` take at the next clock edge. They differ from them only in
phase 3. The core masks ``mask_next_o`` per IM with ``im_active_next_o`` in the
same way as ``mask_o``, and the ingress ports load their path flops from it.
Note that these outputs are combinational from ``phase_i`` and from a write to
a ``RESTART_*`` register in that cycle, because a restart written in phase 3
takes its module out at the same edge.

Link error rate
~~~~~~~~~~~~~~~

Every link that reports errors has an 8-bit counter of errored slots. A slot in
which a link raised its error bit at least once counts one, however many beats
were bad. The counters of an OM cover its k direct links and its CM links, and
those of a CM cover its k inputs, which is k x (k + 2C) counters in all (176
in the full build).

- The window is ``ERR_WINDOW`` slots long. At its end every counter is cleared.
  A window of 0 never ends, so counters then saturate at 255.
- A write to ``ERR_WINDOW`` or ``ERR_THRESHOLD`` starts a new window with every
  counter at zero. The rest of the slot of the write counts as the first slot
  of the new window.
- A counter that reaches ``ERR_THRESHOLD`` in slot s trips its link at the end
  of slot s. An ``ERR_THRESHOLD`` of 0 never trips.
- A trip of OM j link i (i < k) clears bit (i, j) of ``DIRECT_MASK`` and sets
  the same bit of ``DIRECT_TRIPPED``. A trip of OM link k + c, or of any input
  of CM c, clears bit c of ``CM_MASK`` and sets bit c of ``CM_TRIPPED``.
- The cleared mask bit is copied to ``mask_o`` at the next slot boundary, so
  the link is out of service from slot s + 2. ``CM_MASK``,
  ``DIRECT_MASK_*`` and ``*_TRIPPED`` show the trip from the second cycle of
  slot s + 1, and ``LINK_TRIP`` is set in ``IRQ_STATUS`` during that slot.
- A trip and a software write to the same mask register in one cycle leave the
  tripped bit cleared. Software puts a link back by writing its mask bit to 1.
  A link that keeps failing trips again when its counter next reaches the
  threshold, which is in the next window at the earliest.

First-error capture and log
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each cycle the fault manager takes at most one event for capture and the log:
the one from the lowest source (IMs, then OMs, then CMs, each by index) and,
inside it, the lowest bit of the vector above. A link bit is taken only in the
first cycle of a slot in which that link is high. Other events of the same
cycle still count in the link counters and in the units' own counters, but they
are not logged.

``FIRST_ERROR`` and every log entry have this format.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - kind: 0 link, 1 ECC corrected, 2 ECC uncorrectable, 3 fatal, 4 message
   * - 7:4
     - link index, for kind 0
   * - 10:8
     - module index
   * - 12:11
     - unit: 0 IM, 1 OM, 2 CM
   * - 15
     - valid
   * - 31:16
     - slot of the event

``FIRST_ERROR`` takes the first event after reset or after a write to it, and
keeps it until the next write. A write and an event in one cycle capture the
event. Each capture sets ``CAPTURE`` in ``IRQ_STATUS``.

The log is a ring of eight entries. Event number e since the last clear (from
0) is written to ``LOG`` entry e mod 8, and ``LOG_COUNT`` counts the events
written, saturating at all ones. A write to ``LOG_COUNT`` clears it and every
entry. A clear and an event in one cycle leave the event in entry 0 and
``LOG_COUNT`` at 1.

Event counts
~~~~~~~~~~~~

``EVENTS`` keeps one counter per event kind over every source. A link event is
counted once per link and slot, as the error rate counts it, and every other
bit is counted once per pulse. Unlike the log, the counters take every event
of a cycle. They are 32 bits, saturate and are cleared by a write of any value.
Each event kind also sets its interrupt cause.

CM restart
~~~~~~~~~~

A write of 1 to bit c of ``RESTART_CM`` starts a restart of CM c, unless one is
already running. The write is taken in slot w, and the steps follow slot by
slot from the slot boundary after it.

.. list-table::
   :header-rows: 1

   * - slot
     - step
   * - w + 1 (s)
     - ``mask_o.cm[c]`` is 0. Read plans from s on bind nothing to the CM,
       and cells bound before go through it up to phase 1 of s + 3
   * - s + 4, s + 5
     - the CM is held in its own reset (``cm_rst_no[c]`` low)
   * - s + 6
     - ``cm_rst_no[c]`` is high again and the CM leaves its reset in the
       second cycle of the slot. Bit c of ``CM_MASK`` is set, ``RESTART_CM``
       bit c reads 0 again and ``RESTART_DONE`` is raised
   * - s + 7
     - ``mask_o.cm[c]`` is 1 and the CM is back in service

``mask_o.cm[c]`` is held at 0 from s to s + 6 whatever is written to
``CM_MASK``. The CM's reset clears its routes, counters and error outputs, and
drives idles on its outputs, so the OMs see clean idle beats throughout. No
read plan binds a cell to the CM from s on, so nothing is lost. A CM that was
out of service when the restart started is back in service at its end.

IM restart
~~~~~~~~~~

A write of 1 to bit i of ``RESTART_IM`` starts a restart of IM i, unless one
is already running. D is ``ib_cells + ib_cells / 8`` slots (2,304 in the full
build, 288 in the layout build).

.. list-table::
   :header-rows: 1

   * - slot
     - step
   * - w + 1 (s)
     - ``im_active_o[i]`` is 0, and IM i gets a mask with every OM, direct link
       and CM out of service. Its ingress ports lower ``s_axis_tready_o``
       after the cell in progress
   * - s + D, s + D + 1
     - the IM is held in its own reset (``im_rst_no[i]`` low), and its epoch
       is one higher from the first cycle of s + D
   * - s + D + 2
     - ``im_rst_no[i]`` is high again and the IM leaves its reset in the
       second cycle of the slot. ``RESTART_IM`` bit i reads 0 again and
       ``RESTART_DONE`` is raised
   * - s + D + 3
     - ``im_active_o[i]`` is 1, IM i gets the mask as it is, and its ingress
       ports take cells again

The epoch of every IM is four bits, zero after the fabric reset, and kept by
the fault manager outside the IM's reset (``IM_EPOCH``). It wraps from 15 to 0.

OM restart
~~~~~~~~~~

A write of 1 to bit j of ``RESTART_OM`` starts a restart of OM j, unless one
is already running. The OM drives ``drained_o`` high in every cycle in which it
is empty (no cell beat on any of its links, no row or read in its buffer, no
cell in its transmit FIFOs and egress ports, where a port declared stalled
counts as empty) and in every cycle in which its buffer is frozen. The fault manager ANDs it over the four cycles of each slot.

.. list-table::
   :header-rows: 1

   * - slot
     - step
   * - w + 1 (s)
     - ``mask_o.om[j]`` is 0. The IMs discard the cells queued toward the OM,
       and cells already filled or matched for it arrive up to slot s + 4
   * - b, b + 1
     - the OM is held in its own reset (``om_rst_no[j]`` low). b is the first
       slot boundary at or after s + 8 that ends a slot in which
       ``drained_o`` was high in every cycle. Its egress ports offer no new
       cell and keep the cells in their slots (Transmit and stall in
       "Ingress ports, multicast table and egress ports")
   * - b + 2
     - ``om_rst_no[j]`` is high again and the OM leaves its reset in the
       second cycle of the slot. Bit j of ``OM_MASK`` is set, ``RESTART_OM``
       bit j reads 0 again and ``RESTART_DONE`` is raised
   * - b + 3
     - ``mask_o.om[j]`` is 1 and the OM is back in service

``mask_o.om[j]`` is held at 0 from s to b + 2 whatever is written to
``OM_MASK``. An OM that was out of service when the restart started is back
in service at its end.

Module resets at the top
~~~~~~~~~~~~~~~~~~~~~~~~

Each IM, OM and CM has its own reset from one ``rsf_reset_gate``
(``g_im[i].u_reset``, ``g_om[j].u_reset``, ``g_cm[c].u_reset`` in the core).
The gate ANDs the synchronized fabric reset with the module's run bit from
the fault manager (``im_rst_no``, ``om_rst_no``, ``cm_rst_no``), drives the
result into the asynchronous clear of a one-stage ``rsf_reset_sync``, and
outputs the AND of the gated reset and that stage. The AND keeps the module
reset low from time 0 in simulation, where a clear that is low from the start
has no falling edge and the stage holds its power-up value until the first
clock. With the output taken from the stage alone, every cell top-level run
stopped at the first rising edge on a central-module check
(``a_idle_without_route``), so the AND stays.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk_i``
     - in
     - fabric clock
   * - ``rst_ni``
     - in
     - synchronized fabric reset
   * - ``run_i``
     - in
     - run bit, low while the fault manager holds the module
   * - ``rst_no``
     - out
     - the module's reset

The module reset asserts in the same cycle as either input falls, and it is
released on the first rising clock edge after both inputs are high. Both
inputs are flops on ``clk_i``, so one release stage is enough. A module
therefore leaves a restart reset one cycle after its run bit returns, in the
second cycle of the slot, and it comes out of the fabric reset one cycle after
the units on the synchronized reset, in phase 1 of slot 0. Its first slot
boundary in service is three cycles later in both cases. Synthesis and layout
see each derived reset as the output of one named instance, which is where a
reset buffer tree starts.

The multicast table and the stamp counters of an IM, and the line stage of
every egress port, stay on the fabric reset (``keep_rst_ni``). ``epoch_i`` of
IM i is its epoch in the fault manager.

The core holds the cell source of every ingress port of an IM out of service
(the line card, or the segmenter in the packet variant). It follows the
source's cells by ``tlast``, and once the source is between cells and no beat
waits at the port, it holds the port's ``tready`` low and shows the port
``tvalid`` low until ``im_active_o`` returns. The port therefore never sees
``tvalid`` fall without a transfer. A source that stops inside a cell for the
whole drain is not held, and its cell is cut by the IM's reset.

Registers (area 1)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - ``CM_MASK``
     - RW
     - built CMs
     - [6:0] CM c in service
   * - 0x004
     - ``DIRECT_MASK_LO``
     - RW
     - built links
     - bit i x 8 + j: direct link from IM i (0 to 3) to OM j in service
   * - 0x008
     - ``DIRECT_MASK_HI``
     - RW
     - built links
     - bit (i - 4) x 8 + j: the same for IM 4 to 7
   * - 0x00C
     - ``OM_MASK``
     - RW
     - built OMs
     - [7:0] OM j in service
   * - 0x010
     - ``CM_ACTIVE``
     - RO
     - built CMs
     - ``mask_o.cm``
   * - 0x014
     - ``DIRECT_ACTIVE_LO``
     - RO
     - built links
     - ``mask_o.direct`` of IM 0 to 3
   * - 0x018
     - ``DIRECT_ACTIVE_HI``
     - RO
     - built links
     - ``mask_o.direct`` of IM 4 to 7
   * - 0x01C
     - ``OM_ACTIVE``
     - RO
     - built OMs
     - ``mask_o.om``
   * - 0x020
     - ``ERR_WINDOW``
     - RW
     - 256
     - [15:0] window length in slots, 0 never ends
   * - 0x024
     - ``ERR_THRESHOLD``
     - RW
     - 4
     - [7:0] errored slots in one window that trip a link, 0 never
   * - 0x028
     - ``CM_TRIPPED``
     - W1C
     - 0
     - [6:0] CM c was taken out of service by a trip
   * - 0x02C
     - ``DIRECT_TRIPPED_LO``
     - W1C
     - 0
     - direct links of IM 0 to 3 taken out by a trip, bits as the mask
   * - 0x030
     - ``DIRECT_TRIPPED_HI``
     - W1C
     - 0
     - the same for IM 4 to 7
   * - 0x034
     - ``FIRST_ERROR``
     - RO, write clears
     - 0
     - first event after a clear
   * - 0x038
     - ``LOG_COUNT``
     - RO, write clears
     - 0
     - events written to the log
   * - 0x040 to 0x05C
     - ``LOG[0..7]``
     - RO
     - 0
     - log entries
   * - 0x060 + 4 x kind
     - ``EVENTS[0..4]``
     - counter
     - 0
     - events of that kind (link, ECC corrected, ECC uncorrectable, fatal,
       message)
   * - 0x080
     - ``RESTART_CM``
     - RW
     - 0
     - write 1 to bit c to restart CM c, read [6:0] CMs restarting
   * - 0x084
     - ``RESTART_IM``
     - RW
     - 0
     - write 1 to bit i to restart IM i, read [7:0] IMs restarting
   * - 0x088
     - ``RESTART_OM``
     - RW
     - 0
     - write 1 to bit j to restart OM j, read [7:0] OMs restarting
   * - 0x08C
     - ``MODULE_RESET``
     - RO
     - 0
     - [6:0] CM c, [15:8] IM i, [23:16] OM j held in its own reset
   * - 0x090
     - ``IM_EPOCH``
     - RO
     - 0
     - bits 4i + 3 to 4i: epoch of IM i
   * - 0x094
     - ``IM_ACTIVE``
     - RO
     - built IMs
     - ``im_active_o``, IM i in service

A trip sets a ``*_TRIPPED`` bit in the same cycle as a clearing write leaves it
set.

Verification
------------

``make BUILD=build/top-rtl unit-regs`` runs ``dv/unit/regs``. It puts
``rsf_regs``, ``rsf_fault_manager``, ``rsf_fault_inject`` and
``rsf_slot_timer`` of the full build and of the layout build side by side,
with one ``rsf_link_inject`` and with register-bus stand-ins for every other
unit whose answer delay the test sets. Expected values are written in the
testbench from this section and the interface document. Each run starts from
random initial state with assertions on.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - reset values
     - every global and fault-manager register, ``ctrl_o`` and ``mask_o``
   * - access in the first cycle after reset
     - read of ``ID`` whose setup phase is the first clock edge after
       ``rst_ni`` rises, at the start and after a later reset
   * - reset during an access
     - ``pready_o`` low in reset, registers back to reset values
   * - global settings
     - 48 random writes at random phases, ``ctrl_o`` unchanged until the first
       phase 0 after ``pready_o`` and equal to the write from then on
   * - unmapped addresses
     - gaps, unaligned offsets, module indices beyond the build, areas 8 to 15
   * - routing
     - write and read back through every IM, OM, CM, the control network and
       the multicast broadcast (read from IM 0)
   * - late and missing units
     - answers after 2 to 4 cycles are taken, after 5 or 9 cycles or never give
       ``pslverr_o``, unit errors give ``pslverr_o``, the next access is normal.
       A multicast write needs every IM, a read only IM 0. The table's answer
       after 1,024 cycles is taken, and one after 1,029 cycles ends 1,024
       cycles later than the timeout of other units
   * - service masks
     - random mask writes in force from the first phase 0 at or after
       ``pready_o``, bits beyond the build never in service
   * - error rate
     - errored slots below the threshold and across windows do not trip, the
       third errored slot trips a direct link from slot s + 2 with the
       interrupt, OM CM links and CM inputs trip their CM, threshold 0 never
       trips
   * - capture and log
     - first error kept until cleared, lowest source wins in one cycle, ring
       of eight and ``LOG_COUNT``, clear
   * - event counts
     - 60 rounds of random pulses from every source, some held over a slot
       boundary. ``EVENTS`` against the bench's own count (link events once
       per link and slot) and the event causes in ``IRQ_STATUS``
   * - CM restart
     - three restarts of random CMs, one of a CM out of service. ``mask_o``
       and ``cm_rst_no`` every cycle against the slot table above, a mask
       write and a second restart during the restart change nothing,
       ``RESTART_CM``, ``CM_MASK`` and ``RESTART_DONE`` at the end
   * - IM restart
     - two restarts of random IMs: ``im_active_o``, ``im_rst_no`` and the
       epoch of every IM each cycle against the slot table, no other module
       or mask touched, ``MODULE_RESET`` and ``IM_ACTIVE`` in the reset,
       ``RESTART_IM``, ``IM_EPOCH`` and ``RESTART_DONE`` at the end
   * - OM restart
     - three restarts of random OMs, one of an OM out of service, with
       ``drained_i`` low until a random slot and one cycle low in a later
       slot: ``mask_o.om`` and ``om_rst_no`` each cycle against the slot
       table, a mask write and a second restart change nothing, ``OM_MASK``
       and ``RESTART_DONE`` at the end
   * - injection schedule
     - reset values and spare bits of area 7. 33 counted runs, three of every
       target kind with random indices, lane, phase, bit, count (1 to 4) and
       interval (0 to 3): every hit the injector drives, with its cycle,
       against the injection slots of the interface document. A repeating run
       stopped by a write, ``INJ_DONE`` and ``INJ_COUNT``
   * - link XOR
     - 200 random beats through ``rsf_link_inject`` with random hits, bits,
       failing and silent modes

Both seeds pass (seed 1 and seed 7, about 46,000 checks per build in 5,100
cycles). We also checked that the test catches five one-line faults: masks
copied at phase 2, settings copied every cycle, a CM beyond the build left in
service, a response limit of six cycles, and link errors counted per beat.
