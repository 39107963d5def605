raspberry-sf interface
======================

This is what a line card and software see of the fabric: the cell ports, the
APB4 register port, the interrupt, clock and reset. The cell variant top is
``rsf_fabric``. The packet variant (``rsf_fabric_pkt``) has the same APB4 port,
interrupt, clock and reset, and 64 AXI4-Stream packet ports of 128 bits each
way (``tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``, with ``tdest`` and
``tuser`` giving the destination and traffic class on the first beat). Its
ports are listed under Packet ports below.

Clock and reset
---------------

There is one clock, ``clk_i``, near 450 MHz, and one asynchronous active-low
reset, ``rst_ni``, released inside through a two-flop synchronizer. While the
internal reset is asserted and for the two cycles of its release, every
``s_axis_tready_o`` is low, every ``m_axis_tvalid_o`` is low and ``pready_o``
is low, so no port accepts a transfer while the logic behind it is in reset.
The first cycle in which they can be high is the third rising edge after
``rst_ni`` rises. A reset clears every queue, counter, pointer and register to
the reset values below, and the multicast table to empty. The table is
cleared one group a cycle in the first 1,024 cycles after the internal reset
is released. A table access in that time waits (``pready_o`` low) until the
clear has ended, and then completes normally, so a write made then is kept.

Cell ports
----------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_axis_tdata_i[p]``
     - 256
     - in
     - cell beat from the line card of port p
   * - ``s_axis_tvalid_i[p]``
     - 1
     - in
     - beat valid
   * - ``s_axis_tlast_i[p]``
     - 1
     - in
     - last beat of a cell, on beat 3
   * - ``s_axis_tready_o[p]``
     - 1
     - out
     - beat taken when high with ``tvalid``
   * - ``m_axis_tdata_o[p]``
     - 256
     - out
     - cell beat to the line card of port p
   * - ``m_axis_tvalid_o[p]``
     - 1
     - out
     - beat valid
   * - ``m_axis_tlast_o[p]``
     - 1
     - out
     - last beat, on beat 3
   * - ``m_axis_tuser_o[p]``
     - 8
     - out
     - ``{mcast, class, source port[5:0]}``, the same on every beat of a cell
   * - ``m_axis_tready_i[p]``
     - 1
     - in
     - line card takes the beat

All port signals are packed arrays indexed by port, for example
``s_axis_tdata_i[63:0][255:0]``. The ports follow AXI4-Stream: tdata, tlast
and tuser hold while tvalid is high and tready low. A cell is four beats, and
beat 0 carries the 16-byte header in bits 127:0 followed by the first 16 bytes
of payload. Cells leave with the same 128 bytes they entered with.

The fabric lowers ``s_axis_tready_o`` only between cells, never inside one.
It takes at most one cell a slot (four cycles) per port, which is line rate.

Cell header
~~~~~~~~~~~

Byte 0 is bits 7:0 of beat 0.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - rule
   * - 3:0
     - version
     - must be 1
   * - 4
     - mcast
     - 1 for a multicast cell
   * - 7:5
     - tc
     - traffic class, mapped to class 0 or 1 by ``CLASS_MAP``. Class 0 has
       strict priority
   * - 17:8
     - dest
     - output port for unicast (below the port count), multicast group
       otherwise
   * - 31:18
     - reserved
     - must be zero
   * - 111:32
     - user
     - carried unchanged. The packet variant uses bits 64:32 for its segment
       fields
   * - 119:112
     - reserved
     - must be zero
   * - 127:120
     - check
     - XOR of bytes 0 to 14

A cell is dropped at ingress and counted, per port, for these reasons.

.. list-table::
   :header-rows: 1

   * - reason
     - condition
   * - header
     - wrong version, reserved bits set, or wrong check byte
   * - destination
     - unicast dest not below the port count
   * - framing
     - tlast on a beat other than 3, or missing on beat 3. With tlast
       missing, beats are discarded up to and including the next tlast
   * - no path
     - unicast to an OM out of service, or to an OM whose direct link from
       this IM is out of service while no CM is in service. Multicast whose
       port map is empty after the OMs and direct links out of service are
       removed

Ingress never drops for congestion. It holds ``s_axis_tready_o`` low instead.

Ordering
~~~~~~~~

Cells from one source port to one output port in one class leave in the order
they entered, unicast and multicast together. Between different source ports,
or between classes, the order is free. A multicast cell leaves on every port of
its group's map that is in service when the cell is looked up at ingress.

APB4 register port
------------------

``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[23:0]``, ``pwdata_i[31:0]``,
``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``prdata_o[31:0]``, ``pready_o`` and
``pslverr_o`` on ``clk_i``. Registers are 32 bits and word aligned. Writes
ignore ``pstrb_i`` and ``pprot_i``. Bits of an RW register outside its
listed fields read 0, and writes to them are ignored. An access to an
unmapped address, to a module beyond the build, or to a unit that does not
answer, ends with ``pslverr_o``. ``irq_o`` is high while any enabled bit of
``IRQ_STATUS`` is set.

The address is split as follows.

.. list-table::
   :header-rows: 1

   * - bits
     - meaning
   * - 23:20
     - area: 0 global, 1 fault manager, 2 control network, 3 IM, 4 OM, 5 CM,
       6 multicast table, 7 error injection, 8 packet units (packet variant
       only)
   * - 19:16
     - module index inside the area
   * - 15:0
     - offset inside the module

Inside an IM, offset bits 15:12 select the unit (0 input buffer, 1 input
arbiter, 2 transfer, 3 ingress ports), and for the ports bits 10:8 select the
local port. Inside an OM, bits 15:12 select 0 output buffer, 1 output arbiter,
3 egress ports, and bits 10:8 the local port. The multicast table uses offset
bits 12:3 for the group and bit 2 for the word (0 for ports 31:0, 1 for ports
63:32). A write goes to every IM's copy, and a read returns IM 0's copy. A
table access never ends with ``pslverr_o`` at a valid offset. Lookups by the
ingress ports never delay it, and only the clear after reset makes it wait.
``include/rsf_regs.h`` gives every address as a macro.

Counters are 32 bits, saturate at all ones, and are cleared by a write of any
value. A read returns the value before an increment in the same cycle. A clear
and an increment in the same cycle leave the counter at one.

Global registers (area 0)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - RO
     - 0x5253_4601
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [3:0] modules, [7:4] ports per module, [11:8] CMs, [27:16] buffer
       cells / 16
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] eager request mode, [1] two iterations
   * - 0x014
     - CLASS_MAP
     - RW
     - 0
     - bit t gives the class of traffic class t
   * - 0x018
     - IB_RESERVE
     - RW
     - 16
     - [11:0] cells reserved per ingress port
   * - 0x01C
     - IB_SHIFT
     - RW
     - 1
     - [3:0] a port may hold shared cells up to the free shared pool shifted
       right by this amount
   * - 0x020
     - OB_XOFF_ON
     - RW
     - see output buffer
     - [11:0] class occupancy that asserts xoff
   * - 0x024
     - OB_XOFF_OFF
     - RW
     - see output buffer
     - [11:0] class occupancy at or below which xoff clears
   * - 0x028
     - OB_PORT_XOFF_ON
     - RW
     - see output buffer
     - [11:0] port occupancy that asserts xoff
   * - 0x02C
     - STALL_SLOTS
     - RW
     - 4096
     - [15:0] slots an egress port may wait on tready before it is declared
       stalled, 0 never
   * - 0x030
     - SLOT
     - RO
     - 0
     - [15:0] current slot number
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - [7:0] interrupt causes, listed with the fault manager
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - [7:0] one enable per cause

Writes to CTRL, CLASS_MAP and the thresholds take effect at the next slot
boundary. A change of CTRL applies to matches whose first iteration starts
after that boundary, and a match in flight finishes under the settings it
started with.

Fault manager, service masks and unit registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The service masks, the error-rate thresholds, first-error capture and the
error log are described under Fault manager in "Top level, registers and
fault manager". A mask
write takes effect at the next slot boundary, for matches started and read
plans made from that slot. A cell already bound to a link that leaves service
is still sent, so a CM removed while it works loses nothing. The counters of
each unit are listed in its unit document: "Ingress ports, multicast table
and egress ports", "Input buffer", "Transfer stage", "Arbiters and control
network", "Central module" and "Output buffer and output module".

Error injection (area 7)
~~~~~~~~~~~~~~~~~~~~~~~~

One injector can hit any internal link, CM setup, control message or buffer
RAM. Each hit is an XOR on the path (or a one-cycle RAM request), so nothing
changes while the injector is idle. Injections are made in injection slots:
the first starts with the first slot boundary after the injector takes the
write to ``INJ_COUNT`` (two cycles before ``pready_o``), and the next ones
follow every ``INJ_INTERVAL`` slots. Each injection slot makes one hit.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - INJ_TARGET
     - RW
     - 0
     - [3:0] kind, [6:4] index a, [10:8] index b, [12] lane, [17:16] phase,
       [21:20] bit, as in the tables below
   * - 0x004
     - INJ_INTERVAL
     - RW
     - 1
     - [15:0] slots from one injection slot to the next. 0 and 1 both mean
       every slot. A write takes effect after the running interval
   * - 0x008
     - INJ_COUNT
     - RW
     - 0
     - a write sets [15:0] injections to make and [31] repeat until the next
       write, and restarts the interval. A write of 0 stops. A read returns
       the injections still to make and bit 31
   * - 0x00C
     - INJ_DONE
     - counter
     - 0
     - injection slots so far
   * - 0x010
     - INJ_CM_FAIL
     - RW
     - 0
     - [6:0] CM c has data bit 0 flipped on every beat of every input and
       output link
   * - 0x014
     - INJ_CM_SILENT
     - RW
     - 0
     - [6:0] CM c has every input link, setup and output link forced to all
       zero (beat kind 0, no setup)

``INJ_TARGET`` is read when an injection slot starts, so a change applies from
the next one.

.. list-table::
   :header-rows: 1

   * - kind
     - target
     - index a
     - index b
     - hit
   * - 0
     - nothing
     -
     -
     -
   * - 1
     - direct link
     - IM
     - OM
     - the beat leaving the IM in the chosen phase
   * - 2
     - IM to CM link
     - IM
     - CM
     - the beat leaving the IM in the chosen phase
   * - 3
     - CM to OM link
     - CM
     - OM
     - the beat leaving the CM in the chosen phase, which is beat (phase + 2)
       mod 4 of a cell
   * - 4
     - CM setup
     - IM
     - CM
     - the parity bit of the setup in phase 3, sent or not
   * - 5, 6, 7, 8
     - request, grant, accept, confirm
     - IM
     - OM
     - the parity bit of the next valid message of that kind and lane
       between the pair, from phase 1 of the injection slot. A message not
       seen before the next injection slot is replaced by that slot's
   * - 9
     - xoff
     - IM (receiver)
     - OM (sender)
     - the parity bit of the xoff message of one cycle, phase 1
   * - 10
     - IM buffer RAM
     - IM
     - request
     - one request in phase 0: 0 the next bank row written gets one bit
       flipped, 1 two bits, 2 the next pointer written gets its parity
       flipped
   * - 11
     - OM buffer RAM
     - OM
     - request
     - the same in the OM

The bit field picks the bit a link hit flips: 0 data bit 0, 1 side bit 0, 2
kind bit 0, 3 data bit 255. A hit on an idle beat is one link error at the
receiver. A hit on a cell beat moves only the counters in the table below,
which are the OM's ``LINK_ERRORS`` and ``CRC_DROPS`` of the link the cell
arrives on and the CM's ``LINK_ERRORS`` and ``CHECK_FAILS`` of its input.

.. list-table::
   :header-rows: 1

   * - bit hit in a cell beat
     - direct or CM to OM link
     - IM to CM link
   * - data bit, or side bit of beat 0 or 3
     - one CRC drop, cell lost
     - one CM check failure and one OM CRC drop, cell lost
   * - side bit of beat 1 or 2
     - one link error, cell delivered
     - one CM link error, cell delivered
   * - kind bit of beat 1, 2 or 3
     - one link error and one CRC drop, cell lost
     - one CM link error, one OM link error and one OM CRC drop, cell lost
   * - kind bit of beat 0
     - four link errors, cell lost
     - four CM link errors and four OM link errors, cell lost

Indices beyond the build hit nothing, and the slot is still counted in
``INJ_DONE``. The outcomes of the other targets are listed under Error
outcomes in the specification.

Module restart
~~~~~~~~~~~~~~

A write of 1 to bit c of ``RESTART_CM``, bit i of ``RESTART_IM`` or bit j of
``RESTART_OM`` (fault manager) restarts that module. The fault manager takes
the module out of service at a slot boundary, lets what is committed to it
pass, drains or discards what it holds, holds it in its own reset for two
slots, and puts it back in service. The rules are under Resets in the
specification, and the slot timing is under Fault manager in "Top level,
registers and fault manager".

- While a module is in its own reset its register window does not answer, so
  an access to it ends with ``pslverr_o``, and its counters restart from zero.
- IM restart: the ports of the IM lower ``s_axis_tready_o`` after the cell in
  progress and keep it low until the IM is back in service, about
  ``ib_cells + ib_cells / 8`` slots later. The cells the IM held are
  discarded and counted in its ``OM_DROPS``, ``MC_NO_PATH`` and ingress
  ``NO_PATH`` counters, which software reads before the reset. The IM's
  epoch (``IM_EPOCH``) advances by one, and cells from the IM carry the new
  epoch from then on. The multicast table copy of the IM is kept.
- OM restart: the OM is out of service (``OM_ACTIVE``), so unicast cells to
  its ports are dropped at ingress as no path and the IMs discard the cells
  queued toward it. The OM sends the cells it already holds on its ports, and
  its reset starts once it is empty. During the reset its ports offer no new
  cell, and a cell already on the line (``m_axis_tvalid_o`` high) keeps its
  beat offered until the line card takes it and leaves whole, ahead of any
  later cell (OM restart under Resets in the specification).
- ``MODULE_RESET`` shows which modules are held in reset, and
  ``RESTART_DONE`` in ``IRQ_STATUS`` is raised at the end of every
  restart.

Where two requests meet
-----------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - APB write to a multicast group and a lookup of that group in one cycle
     - the lookup returns the old map
   * - APB access to the multicast table and lookups on every ingress port
     - the access is answered without delay and the lookups are served
   * - APB access to the multicast table during its clear after reset
     - the access waits for the clear to end and then completes
   * - mask write and a match in flight
     - the match finishes. Read plans from the next slot boundary bind only
       to links in service, and cut cells stay queued
   * - CTRL write and an iteration in flight
     - the iteration finishes under the old settings
   * - mask write during a CM restart
     - the CM stays out of service until the restart ends, and is in service
       after it
   * - link trip and the end of a CM restart in one cycle
     - the trip wins and the CM stays out of service
   * - mask write during an OM restart
     - the OM stays out of service until the restart ends, and is in service
       after it
   * - restart write to a module already restarting
     - ignored, the running restart goes on
   * - APB access to an IM, OM or CM in its own reset
     - ``pslverr_o``
   * - multicast table access while an IM is in its own reset
     - answered as usual, because the table copy is kept through the IM's
       reset
   * - hit from the injector and a failing CM on data bit 0
     - the two flips cancel
   * - counter read and increment in one cycle
     - the read returns the old value and the increment is kept
   * - counter clear and increment in one cycle
     - the counter reads one
   * - two sources to one output port
     - the order between them is free
   * - unicast and multicast of one source, output port and class
     - they leave in ingress order

Packet ports
------------

The packet variant (``rsf_fabric_pkt``) replaces the cell ports with the
packet ports below and keeps clock, reset, the APB4 port and the interrupt.
All port signals are packed arrays indexed by port, for example
``s_axis_tdata_i[63:0][127:0]``, and follow AXI4-Stream. Byte 0 of a packet is
bits 7:0 of its first beat.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_axis_tdata_i[p]``
     - 128
     - in
     - packet beat from the line card of port p
   * - ``s_axis_tkeep_i[p]``
     - 16
     - in
     - byte valid. All ones on every beat but the last, and a run of ones
       from bit 0 on the last
   * - ``s_axis_tvalid_i[p]``
     - 1
     - in
     - beat valid
   * - ``s_axis_tlast_i[p]``
     - 1
     - in
     - last beat of a packet
   * - ``s_axis_tdest_i[p]``
     - 10
     - in
     - output port for unicast, multicast group otherwise. Read on the first
       beat of a packet
   * - ``s_axis_tuser_i[p]``
     - 4
     - in
     - bit 0 mcast, bits 3:1 traffic class (mapped by ``CLASS_MAP``). Read on
       the first beat of a packet
   * - ``s_axis_tready_o[p]``
     - 1
     - out
     - beat taken when high with ``tvalid``
   * - ``m_axis_tdata_o[p]``
     - 128
     - out
     - packet beat to the line card of port p
   * - ``m_axis_tkeep_o[p]``
     - 16
     - out
     - byte valid, as on the input
   * - ``m_axis_tvalid_o[p]``
     - 1
     - out
     - beat valid
   * - ``m_axis_tlast_o[p]``
     - 1
     - out
     - last beat of a packet
   * - ``m_axis_tuser_o[p]``
     - 9
     - out
     - bits 5:0 source port, bit 6 class, bit 7 mcast, the same on every beat
       of a packet. Bit 8 (error) can be set only with ``tlast``
   * - ``m_axis_tready_i[p]``
     - 1
     - in
     - line card takes the beat

A packet is 64 to 9,216 bytes in the full build and 64 to 1,024 bytes in the
layout build. Each port takes and sends one beat a cycle (57.6 Gb/s at
450 MHz), and the fabric moves at least 50.6 Gb/s of packet bytes per port
(packets of 113 bytes, two cells, every port at line rate to its own output,
slowest port over 60,000 cycles, measured by the line ``rate_113_long`` of
``make top-pkt``). The output queues still grow slowly at that load, by about
0.1% of the input, so the figure is that of a long run rather than of a
settled state. A packet of L bytes
takes (L + 15) / 16 beats, so the bus carries 50 Gb/s for every length except
65 to 69, 81 to 83 and 97 bytes, whose last beat is mostly empty.
``s_axis_tready_o`` can go low inside a packet. Reset holds the ports as for
the cell ports.

A packet is dropped at ingress and counted, per port, for these reasons, and
a dropped packet still takes all its beats up to its ``tlast``.

.. list-table::
   :header-rows: 1

   * - reason
     - condition
   * - header
     - unicast ``tdest`` not below the port count
   * - framing
     - ``tkeep`` breaks the rule above
   * - short
     - fewer than 64 bytes
   * - long
     - more bytes than the largest packet. A missing ``tlast`` shows as a
       long packet, and the beats after the limit are discarded up to the
       next ``tlast``

The packet is cut into cells that pass the cell checks of ingress one by one
(no path, admission), so a packet can lose a cell there. Such a packet, and
any packet with a cell lost inside the fabric, is discarded whole at every
egress port it reaches and counted there with its reason. No short or
reordered packet leaves the fabric. Packets from one source port to one
output port in one class leave in the order they entered, unicast and
multicast together, and a multicast packet leaves whole on every port of its
group's map that is in service when its first cell is looked up at ingress.
The class and the multicast map are taken once per packet, from its first
cell after the segmenter. The class is mapped by the ``CLASS_MAP`` in force
when the ingress port takes the header beat of that cell. The map is the one
the table holds for the group when the ingress port looks that cell up, in
the first cycle of the port's lookup phase after the header beat, one to four
cycles later (Multicast lookup in "Ingress ports, multicast table and egress
ports"). A write in force by then applies to the whole packet, even when it
came after the packet's first beat, and a later write applies from the next
packet on.

A packet leaves with the error bit only when the rest of it is lost after it
went on the line. That happens when a cell turns bad inside the output
buffer after it was checked, or when the port is declared stalled while the
packet is being sent (see ``STALL_SLOTS``). The packet ends with ``tlast``
and ``m_axis_tuser_o[8]`` set after a whole number of cells, and the line
card must drop it.

Packet registers (area 8)
~~~~~~~~~~~~~~~~~~~~~~~~~

Area 8 holds the packet units of the packet variant. Bits 19:16 give the
module (p / n), offset bits 15:12 the unit (0 ingress, 1 egress), bits 10:8
the local port and bits 7:0 the register. In the cell variant area 8 answers
with ``pslverr_o``. The registers of each unit are listed under Segmenter and
Reassembly in "Packet ports". The ingress port counters of the IM window count
cells in the packet variant. The OM has no egress port window there, because
reassembly takes the place of the cell egress port.

Area 8 runs on the fabric reset and keeps its counters through a module
restart. The packets cut by an IM restart are counted per port in the
segmenter's ``RESTART_DISCARDS`` (0x18), one count per packet, made in the
first cycle of the IM's own reset, so software reads it after the restart. A
packet that times out at reassembly is counted once, in
``TIMEOUT_DISCARDS``, and its later cells are released without a count.
