Packet ports
============

The packet variant keeps the cell core and puts two units at its edge. At
every ingress port ``rsf_pkt_segmenter`` cuts a packet into cells of 112
payload bytes, writes a cell header with the segment fields and hands the
cells as 256-bit beats to the port's ``rsf_ingress_port``, which checks and
admits them as in the cell variant. At every egress port
``rsf_pkt_reassembly`` takes the port's cells from the output buffer as
descriptors, keeps the cells of each open packet as addresses in the output
buffer, and reads a packet's cells back by address once the packet is
complete and in order. A packet with a break is released without a read and
counted.

In this section p is the global port, l the local port, k the module count,
M the largest packet in cells (83 in the full build, 10 in the layout build)
and C the output buffer capacity (``CFG.ob_cells``).

Segmenter
---------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_axis_tdata_i``
     - 128
     - in
     - packet beat, byte 0 in bits 7:0
   * - ``s_axis_tkeep_i``
     - 16
     - in
     - byte valid
   * - ``s_axis_tvalid_i``, ``s_axis_tlast_i``, ``s_axis_tready_o``
     - 1 each
     - in, in, out
     - AXI4-Stream handshake and last beat of a packet
   * - ``s_axis_tdest_i``
     - 10
     - in
     - output port (unicast) or multicast group, read on the first beat
   * - ``s_axis_tuser_i``
     - 4
     - in
     - bit 0 mcast, bits 3:1 traffic class, read on the first beat
   * - ``cell_tdata_o``
     - 256
     - out
     - cell beat toward ``rsf_ingress_port`` (its ``s_axis_tdata_i``)
   * - ``cell_tvalid_o``, ``cell_tlast_o``
     - 1 each
     - out
     - cell handshake, ``cell_tlast_o`` on beat 3
   * - ``cell_tready_base_i``, ``cell_tready_bypass_i``
     - 1 each
     - in
     - the ingress port's ``ready_base_o`` and ``ready_bypass_o``, after the
       core's port hold
   * - ``cell_take_i``
     - 1
     - in
     - the input buffer takes the port's head cell (``cell_ready_i`` of the
       ingress port)
   * - ``im_reset_i``
     - 1
     - in
     - the port's IM is held in its own reset (see "IM restart")
   * - ``reg_req_i``, ``reg_rsp_o``
     - struct
     - in, out
     - register window of the port

Cells
~~~~~

Cell i of a packet carries packet bytes 112i to 112i + 111 in cell bytes 16
to 127, so beat 0 of the cell holds packet bytes 112i to 112i + 15 in bits
255:128. Bytes past the end of the packet are zero. The header in cell bytes
0 to 15 is a good cell header (``rsf_cell_hdr_t``): version 1, ``mcast`` and
``tc`` from ``s_axis_tuser_i``, ``dest`` from ``s_axis_tdest_i``, reserved
fields zero and the check byte over bytes 0 to 14. The user field holds the
segment fields (``rsf_seg_info_t``).

.. list-table::
   :header-rows: 1

   * - header bits
     - field
     - value
   * - 47:32
     - ``packet``
     - packet number of the source port
   * - 55:48
     - ``index``
     - cell index i, from 0
   * - 56
     - ``last``
     - 1 on the last cell of the packet
   * - 63:57
     - ``last_bytes``
     - packet bytes in the last cell, 1 to 112, zero in other cells
   * - 64
     - ``aborted``
     - 1 on an abort cell (see below)
   * - 111:65
     - ``unused``
     - zero

The packet number is 16 bits per port, shared by both classes, and wraps
around. It starts at zero after reset and advances by one after every packet
whose first cell was sent, so a dropped packet that sent cells also uses a
number. Reassembly needs only that two packets in a row of one source and
class differ in number, which a number per port also gives.

A cell is sent once its seven beats are in, or at the last beat of the
packet. The segmenter holds three cells and sends them in order, and
``s_axis_tready_o`` is low only while all three are full. Three are needed
because the last cell of a packet can take a single beat (a packet of 113
bytes is eight beats and two cells). With ``tvalid`` held high and every
cell taken four cycles after the previous one, tready never drops, because
every packet of 64 bytes or more takes at least four beats per cell. A cell
leaves at the earliest in the cycle after the beat that completes it.

We compute the cell outputs a cycle ahead and register them, so each port is
driven straight from a flop that drives nothing else and fits the output
budget. The flop of ``cell_tvalid_o`` is loaded with the next ready bit of
the next buffer to send, and that of ``cell_tlast_o`` is set when the next
beat is beat 3. No port changes its cycle, and assertions compare both flops
in every cycle with the ready bit of the buffer being sent and with beat 3.
The beat on ``cell_tdata_o`` is selected from the next buffer and beat. The
beat of a cell that completes into the buffer sent next is built from the
header and first payload beat being written in that cycle. ``cell_tdata_o``
is only defined while ``cell_tvalid_o`` is high.

A cell beat is taken when ``cell_tvalid_o`` is high together with the cell
ready, which the segmenter forms from its three inputs::

    cell_tready = cell_tready_base_i || (cell_tready_bypass_i && cell_take_i)

The cell ready equals the ingress port's ``s_axis_tready_o`` after the port
hold. That tready depends on the take in the same cycle, which reaches the
port late, and passed on through the port it would miss the input budget of
the segmenter. The two parts leave flops in the port, and the take leaves a
flop in the input buffer. ``rsf_fabric_pkt`` asserts in every cycle that the
cell ready of each segmenter equals the core's ``cell_tready_o`` of that
port.

Errors
~~~~~~

The segmenter checks every packet and counts a dropped packet once, under
the first reason in the table. A dropped packet still takes all its beats up
to and including the beat with ``tlast``.

.. list-table::
   :header-rows: 1

   * - order
     - check
     - outcome
   * - 1
     - unicast with ``tdest`` not below k * n, on the first beat
     - header drop, no cell is sent
   * - 2
     - ``tkeep`` not all ones on a beat without ``tlast``, or on the beat with
       ``tlast`` not a run of ones from bit 0
     - framing drop
   * - 3
     - ``tlast`` with fewer than 64 bytes in the packet
     - short drop, no cell is sent
   * - 4
     - a beat past the largest packet arrives (beat 577 in the full build,
       whose limit is 9,216 bytes, and beat 65 in the layout build, whose
       limit is 1,024 bytes)
     - long drop, found on that beat. A missing ``tlast`` shows as this
       drop

When a drop is found after cells of the packet were sent, the segmenter sends
one abort cell instead of the cell it was filling. It has the header of the
packet with ``index`` of that cell, ``last`` and ``aborted`` set,
``last_bytes`` zero and a zero payload. A cell whose beats were all in is
sent even when the drop is found before the ingress port takes it, so the
abort cell always follows the cells already made. The input buffer frees the
packet's cells when it sees the abort cell.

The no-path and admission checks stay in ``rsf_ingress_port`` and act on
single cells. A cell of a packet dropped there leaves a gap in the indices,
which the input buffer treats as a broken packet. The class and the
multicast map are taken once per packet. The ingress port maps the traffic
class and looks up the group for the first cell (``index`` 0), and the later
cells take that class and map, as described under "Multicast lookup" in
"Ingress ports, multicast table and egress ports".

IM restart
~~~~~~~~~~

The segmenter runs on the fabric reset, and its IM can be restarted under it.
An IM restart frees every row of the IM at its reset, among them the cells
that the hold store keeps for open packets, so we count these packets at the
segmenter, which sees the restart through ``im_reset_i`` (high while its IM
is held in its own reset).

In the first cycle of ``im_reset_i`` the segmenter cuts every packet that is
not wholly handed to the IM. A packet is cut when at least one of its beats
was taken from the line and its last cell (or abort cell) was not yet taken
by the ingress port (``cell_tvalid_o`` and the cell ready on beat 3). For
every cut packet:

- the cells of it that the segmenter holds are discarded, and no abort cell
  is sent
- if its ``tlast`` was not yet taken, the rest of its beats are taken and
  discarded up to and including ``tlast``
- ``RESTART_DISCARDS`` counts it once, in that first cycle of ``im_reset_i``

In that cycle the line takes no beat, and ``cell_tvalid_o`` may fall without
a transfer, because the IM's ingress port is in reset.

A packet whose first beat is taken after that cycle is handled as usual, so
the restarted IM never sees the tail of a packet cut by its restart and
counts no ``PKT_DISCARDS`` for it. A cell of a cut packet that reached the
ingress port during the drain before the reset is dropped there and counted
in the IM's ``NO_PATH`` as before, which counts cells, not packets.
``RESTART_DISCARDS`` is kept through the IM restart, so software reads it
after the restart. Reading it earlier shows only the restarts already
counted.

Registers
~~~~~~~~~

The window is addr[7:0] of the port in area 8, module p / n, unit 0 (offset
bits 15:12) and local port l (bits 10:8). Every register is a counter as
defined in the specification. Other offsets answer with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x00
     - ``PACKETS``
     - packets whose last cell was sent
   * - 0x04
     - ``HEADER_DROPS``
     - header drops
   * - 0x08
     - ``FRAMING_DROPS``
     - framing drops
   * - 0x0C
     - ``SHORT_DROPS``
     - short drops
   * - 0x10
     - ``LONG_DROPS``
     - long drops
   * - 0x14
     - ``ABORT_CELLS``
     - abort cells sent
   * - 0x18
     - ``RESTART_DISCARDS``
     - packets cut by a restart of the port's IM (see "IM restart")

Complete-packet queueing in the input buffer
--------------------------------------------

The input buffer of the packet build (parameter ``PACKET`` = 1 of
``rsf_input_module`` and ``rsf_input_buffer``) reads the segment fields of
every cell it takes from beat 0 and keeps one open packet per ingress port.
The write placement is unchanged. Between the write placement and the page
queues sits ``rsf_pkt_hold``, so a written cell enters a queue only when its
packet is complete. The rest of the packet variant relies on these rules.

- The cells of an open packet are written into rows as they come, but they
  are in no queue and are not reported in ``enq_counts``.
- A cell with ``last`` set and ``aborted`` clear closes the packet. All its
  cells are linked into their queue in index order, and for multicast a
  marker of every cell goes into the queue of every OM in the cell's set.
  The cells of one packet are contiguous in every queue they enter, so a
  queue toward an OM holds whole packets one after another. The cells are
  reported in ``enq_counts`` of the slots in which they are linked.
- An abort cell, a cell whose index is not the next one, a cell that would
  make the open packet longer than M cells, or a cell with index 0 while a
  packet is open frees the rows of the open packet. The abort cell and a
  cell out of sequence are freed as well, and a cell with index 0 opens the
  next packet.
- A cell with an index other than 0 and no open packet is freed.
- Every broken packet is counted once in ``PKT_DISCARDS``. After a cell out
  of sequence the port drops the rest of that packet without a count, up to
  its last cell or the next cell with index 0.
- Free rows plus queued cells plus the cells held for packets equal the
  capacity at every slot boundary.
- Packets of different ports may be linked in any order, and linking keeps
  up with n cells a slot.

So between one IM and one OM only one packet per class is ever partly sent,
and an OM holds at most 2k partial packets. Admission is unchanged and acts
per cell. An IM holds at most n open packets, nM cells, which is below its
capacity with the default reservation and shift.

Hold store
~~~~~~~~~~

Each port has a circular store of queue entries in flops, 128 entries in the
full build and 64 in the layout build (M plus 32, rounded up to a power of
two). An entry holds the queue entry of the cell (address, OM set, source
port, parity) and its queue, and two flags: ``free`` for a row to be freed
and ``last`` for the last cell of a closed packet. Three pointers split the
store. Entries from the head to the commit point are decided, and entries
from the commit point to the tail belong to the open packet. A close moves
the commit point past the new cell and sets its ``last`` flag. A cut sets
``free`` on every entry of the open packet in the same cycle.

.. list-table::
   :header-rows: 1

   * - arriving cell
     - open packet
     - cell
     - counted
   * - ``aborted``
     - freed
     - freed
     - yes, unless the port is dropping with no open packet
   * - index 0
     - freed
     - opens a packet, closes it if ``last``
     - yes if a packet was open
   * - next index, below M
     - kept
     - added, closes the packet if ``last``
     -
   * - any other
     - freed
     - freed, the port drops up to ``last``
     - yes, unless the port is dropping with no open packet

Link step
~~~~~~~~~

The link step works in the cycles of phases 3, 0 and 1, the cycles in which
the write placement can take cells. Each cycle it takes up to four decided
entries from the fronts of the ports, in round-robin order of the ports, and
hands the entries to be linked to the queues' enqueue path in order, as the
write placement did in the cell build. So it links up to twelve cells a slot
against n arriving, and several short packets of different ports can go in
one cycle. A packet that is partly linked at the end of a cycle keeps the
first place in the next cycle until its last cell is linked, which keeps the
packets contiguous in their queues. A port is left for the next one after the
last cell of a packet.

An entry is linked only while the tail of its queue is open and, for a
multicast cell, the tails of its marker queues too, with the same flags the
write placement uses (see "Tail room" in the input buffer section). The link
step adds at most four entries a cycle to a queue and reads flags that
already count the entries of the previous cycle, so a tail stays at or below
20. A port whose next packet meets a closed tail is passed over. A packet
that is partly linked and meets a closed tail stops the link step for the
cycle, because another port's packet could otherwise enter one of its
queues ahead of its last cell.

Closed cells can then wait in the store, so the store tells the write
placement which ports still have room for two entries, the next cell and one
already on its way. A port without room is held at placement like a cell
whose tail is closed. The store is at least M + 32 entries deep, so an open
packet can always grow to M cells once the closed cells ahead of it are
linked.

An entry marked ``free`` goes back to the free-row FIFO of its group. The
FIFO takes one row a cycle, so the link step frees a row only in a group
whose read start does not release a row in that cycle, and at most one row a
group. A port that meets a busy group stops for the cycle. The freed row
leaves the port's admission count like a read. A free of an entry with bad
parity is reported as a pointer parity error and freezes the buffer.

The multicast count of the occupancy (``mcast_cells``) counts the multicast
cells of a packet when the packet closes in the packet build, not when they
are linked a few cycles later. A cell of an open packet is not counted, and a
freed row was never counted, so a free leaves the count alone.

We must not count open cells. The rest of an open multicast packet still
needs admission, and with the cells of n open packets inside the count the
count can sit at the admission limit (``ib_cells / 8 - 2n - 8``, 16 in the
layout build) while no packet can close. The IM then stops for good with
multicast packets held.

Because open packets are left out, the packets of the n ports can close on
top of the limit, so ``mcast_cells`` stays within ``ib_cells / 8 + nM`` (72 in
the layout build, 920 in the full build). The page RAM of the packet build
has ``nMk / 8`` more pages for their markers (20 in the layout build, 664 in
the full build).

Registers
~~~~~~~~~

In the packet build ``QUEUED_CELLS`` (0x010) also counts the cells held for
packets, so ``FREE_ROWS`` plus ``QUEUED_CELLS`` still reads ``ib_cells``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - meaning
   * - 0x020
     - ``PKT_DISCARDS``
     - counter
     - broken packets freed in the input buffer (packet build, ``error`` in
       the cell build)

An IM restart resets the hold store with the rest of the IM. Every open
packet at that point belongs to a packet that its segmenter counts in
``RESTART_DISCARDS`` (see "IM restart" under Segmenter), except a packet
whose last cell reached the ingress port during the drain and was dropped
there as no path, which shows only in ``NO_PATH``.

Reads by address in the output buffer
-------------------------------------

The output buffer of the packet build (parameter ``PACKET`` = 1 of
``rsf_output_module`` and ``rsf_output_buffer``) keeps its storage, placement,
input checks, page queues, xoff and counters. Toward each port it has three
streams in place of the queue-head read.

.. list-table::
   :header-rows: 1

   * - port (per local port)
     - width
     - direction
     - meaning
   * - ``desc_valid_o``, ``desc_ready_i``
     - 1 each
     - out, in
     - descriptor handshake
   * - ``desc_o``
     - ``rsf_pkt_desc_t``
     - out
     - address, tag and segment fields of the queue head, and ``error``
   * - ``read_valid_i``, ``read_ready_o``
     - 1 each
     - in, out
     - read by address
   * - ``read_addr_i``
     - log2(C)
     - in
     - address to read
   * - ``release_valid_i``, ``release_ready_o``
     - 1 each
     - in, out
     - release by address
   * - ``release_addr_i``
     - log2(C)
     - in
     - address to release
   * - ``beat_valid_o`` and the beat fields
     - as in the cell build
     - out
     - beats of the cells read by address, in request order

- A descriptor dequeues the head of the port's queues under strict class
  priority, and the copy stays in use. The segment fields are header bits
  63:32 and 64 of the cell, and the tag is its link tag. ``error`` is set
  when that header word could not be read without an uncorrectable error.
  The output buffer may keep these fields in a descriptor RAM written at
  placement, so that a descriptor needs no bank start.
- A read by address reads the row into the port's transmit FIFO exactly as a
  queue-head read does in the cell build and releases one reference at the
  read start.
- A release by address releases one reference with no read, and the row is
  freed at zero.
- Each stream takes at most one request per port a slot. The read start
  that a port has in every slot serves its reads by address.
- Class occupancy counts a row until the read or release of its last copy,
  and a held copy keeps the OM from reporting itself drained for a restart.
  Port occupancy counts queued copies only. Conservation becomes free rows
  plus queued copies plus pending reads plus held copies (descriptors given
  and not yet read or released), less the extra copies, equals C.

The input checks of the output buffer stay as they are. A cell with a bad
CRC or a wrong OM at the OM input is dropped there and never gives a
descriptor, so reassembly sees its packet as a missing cell.

Implementation
~~~~~~~~~~~~~~

The packet build replaces ``rsf_output_buffer_read_plan`` with two modules.
Everything else in the buffer is shared with the cell build.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``rsf_output_buffer_desc``
     - descriptor RAMs, descriptor plan and FIFOs, class RAMs, held copies
   * - ``rsf_output_buffer_desc_plan``
     - reads and releases by address, four group starts a slot, plan and
       active windows

Each group has a descriptor RAM (``rsf_ram_1r1w``, ``ob_cells / n`` words)
holding the tag and header bits 64:32 of every row with SECDED of their own.
The word is encoded from the bank 0 row of the write start and written one
cycle later, and it takes the same injected flips as the bank 0 row, so a
double flip from ``ram_inject_i`` sets ``error`` on the descriptor and drops
the cell at its read. A single flip is corrected silently.

Descriptors follow the read plan of the cell build. In phase 0 every port
with room takes the head of its class 0 queue, else class 1. In phase 1 each
group grants at most four heads, in port order from a start that rotates
every slot, and the heads are dequeued. The grants and the head parity
verdict are picked in phase 0 and registered, so the dequeues and the parity
error leave flops, as the read plan's grants below do. The granted words are read in the
next four cycles (phases 2, 3, 0 and 1), decoded and put into a FIFO of two
descriptors per port. The FIFO's valid is a flop of its own, loaded with
the next count's test for empty. A port asks for a new head only when its
FIFO plus the words in flight leave room, so with ``desc_ready_i`` high in
phase 0 a port still gets one descriptor a slot.

Reads and releases share one plan of 2n requesters (the reads of the n ports,
then their releases). A request is latched in phase 0, a read only when the
transmit FIFO of its port has room, and granted in phase 1 with the same
limit of four starts per group. ``read_ready_o`` and ``release_ready_o`` are
high in phase 1 for a granted request, so the requester must hold valid and
address from phase 0 until then. We pick the grant in phase 0 from the
requests being latched and register it with its start phase, so both ready
outputs come straight from a flop. The pick is the same as one made in phase
1 because the rotating start only moves at the end of phase 1 and a waiting
request cannot change. A granted read reserves a transmit FIFO
slot and starts in the next slot exactly like a queue-head read. A release
takes a group start too, so its reference count is read one cycle ahead and
written back at the start, but its start record is not valid and the banks
stay idle. The row is freed at the start that takes the count to zero.
With every port reading and releasing in one slot, reads and releases take
2n of the 4n group starts, which leaves 2n starts for the k + CMs writes (16
for 15 in the full build, 8 for 7 in the layout build).

The class of a row is not known from its address, so each group keeps it in
a one-bit RAM written at the write start and read in the look-ahead cycle of
the reference count. Class occupancy is decremented with that class.

A copy is held from its dequeue for a descriptor until its read or release
is granted. The held copies are counted per port, the descriptor
block registers their total, and it is added to ``ROWS_ACCOUNTED``, so that register still reads the capacity. Pending reads
include pending releases. A held row is not free, so the OM does not report
itself drained while reassembly holds a copy.

The ports can hold more copies of multicast rows than the buffer has rows,
for example eight ports each holding the copies of a few hundred shared rows.
Free rows plus queued copies plus pending starts, less the extra copies, then
goes below zero. The registered sum is kept at its own width (log2(C) + 5
bits) and the held copies are added at that width, so the result wraps back
to exactly C. Any real loss or double release still shows as a different
value.

We check these properties with assertions in the packet build:

- free rows plus queued copies plus pending starts plus held copies, less
  the extra copies, equal ``ob_cells`` until a freeze
- a port reads or releases only a row it was handed and still holds, and is
  never handed a row it holds
- a descriptor stays valid and unchanged until it is taken
- a requester holds valid and address until its grant

Reassembly
----------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``port_index_i``
     - 6
     - in
     - global port number, constant
   * - ``phase_i``
     - 2
     - in
     - slot phase
   * - ``ctrl_i``
     - ``rsf_ctrl_t``
     - in
     - ``stall_slots`` is read
   * - ``desc_valid_i``, ``desc_ready_o``, ``desc_i``
     - 1, 1, ``rsf_pkt_desc_t``
     - in, out, in
     - descriptors from the output buffer
   * - ``read_valid_o``, ``read_ready_i``, ``read_addr_o``
     - 1, 1, 11
     - out, in, out
     - reads by address
   * - ``release_valid_o``, ``release_ready_i``, ``release_addr_o``
     - 1, 1, 11
     - out, in, out
     - releases by address
   * - ``beat_valid_i``, ``beat_ready_o``
     - 1 each
     - in, out
     - beats of the cells read, four a cell
   * - ``beat_data_i``, ``beat_side_i``, ``beat_last_i``
     - 256, 64, 1
     - in
     - beat, sideband (tag on beat 0, CRC on beat 3) and last beat
   * - ``m_axis_tdata_o``, ``m_axis_tkeep_o``
     - 128, 16
     - out
     - packet beat to the line card and its byte valid
   * - ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``m_axis_tready_i``
     - 1 each
     - out, out, in
     - AXI4-Stream handshake and last beat
   * - ``m_axis_tuser_o``
     - 9
     - out
     - bits 5:0 source port, bit 6 class, bit 7 mcast, bit 8 error
   * - ``stalled_o``
     - 1
     - out
     - the port is declared stalled
   * - ``reg_req_i``, ``reg_rsp_o``
     - struct
     - in, out
     - register window of the port

The unit is split along its steps.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``rsf_pkt_reassembly``
     - context RAM and its ports, time, counters and registers
   * - ``rsf_pkt_reasm_desc``
     - takes a descriptor, decides it by the context table, holds the writes
   * - ``rsf_pkt_reasm_sweep``
     - timeout sweep
   * - ``rsf_pkt_reasm_lists``
     - link RAM, send and release lists, reads and releases by address,
       context valid bits and partial count
   * - ``rsf_pkt_send``
     - send, checks and stall

Addresses are ``CELL_ADDR_W`` bits wide and the unit uses the low log2(C).
``desc_ready_o`` is high in phase 0 only, so the unit takes at most one
descriptor a slot. It reads the context in phase 0, decides in phase 1 and
writes the context and the links in phases 2 and 3.

Every output but the ``m_axis_*`` stream leaves a flop. The flop of
``desc_ready_o`` is loaded on the edge that ends phase 3, because the phase
input cannot pass through logic to an output, and that of ``beat_ready_o``
with the value its expression takes in the next cycle. ``stalled_o`` leaves
a copy of the stall flop that nothing else reads. The copy is set and
cleared under an enable of its own while the stall flop takes its next value
in every cycle, which keeps the two flops apart in synthesis, as in the
egress port. ``reg_rsp_o``
comes from flops that only the port reads. The read and release valids and
addresses leave flops that the list pops also read. A copy of a valid would be
loaded exactly as the original is, and synthesis merges the two, so the
valids keep that load. No port changes its cycle, and assertions compare each port flop in
every cycle with the expression or flop it stands for.

Contexts
~~~~~~~~

A context is a source port and class of the tag, 128 per egress port. The
context RAM (128 words, ``rsf_ram_1r1w``) holds the state, the packet number,
the next index, the first and last address of the packet's cells, the cell
count and the time of its last cell. A next-address RAM (C words) links the
cells of one packet in index order. The same RAM links complete packets into
two send lists (one per class) and released cells into one release list, so
a packet moves from one list to another with one write.

A context is idle, open or dropping. Every descriptor is handled by the first
row of the table that applies, with i, q, last and bytes the segment fields
of the cell and P and x the packet number and next index of the context. A
cell is bad when i >= M, or when ``last`` is set with ``bytes`` 0 or above
112, or with i = 0 and ``bytes`` below 64.

.. list-table::
   :header-rows: 1

   * - state and cell
     - outcome
     - count
     - next state
   * - open, q differs from P
     - the open packet is released, then the cell is handled as in idle
     - ``MISSING_DISCARDS``
     -
   * - dropping, q differs from P
     - the cell is handled as in idle
     -
     -
   * - dropping, q = P
     - the cell is released
     -
     - idle if ``last``
   * - idle or open, ``error`` or ``aborted`` set
     - the cell and any open packet are released
     - ``ERROR_DISCARDS``
     - dropping q, idle if ``last``
   * - idle or open, the cell is bad
     - the cell and any open packet are released
     - ``INDEX_DISCARDS``
     - dropping q, idle if ``last``
   * - idle, i = 0
     - a packet opens with the cell, and a single-cell packet is complete
     -
     - open P = q, x = 1, idle if ``last``
   * - idle, i > 0
     - the cell is released
     - ``MISSING_DISCARDS``
     - dropping q, idle if ``last``
   * - open, i = x
     - the cell is added, and the packet is complete if ``last``
     -
     - open x + 1, idle if ``last``
   * - open, i < x
     - the cell and the open packet are released
     - ``DUPLICATE_DISCARDS``
     - dropping P, idle if ``last``
   * - open, i > x
     - the cell and the open packet are released
     - ``MISSING_DISCARDS``
     - dropping P, idle if ``last``

Every lost packet is counted once. A packet that is complete joins the send
list of its class and its context becomes idle, so the next packet of that
context starts clean.

Sync markers
~~~~~~~~~~~~

A sync marker stored in the output buffer reaches reassembly as a descriptor
like a cell, and its segment fields are header bits 64:32 of the idle data
(``IDLE_DATA``): ``packet`` 0x5A5A, ``index`` 90, ``last`` clear,
``last_bytes`` 45 and ``aborted`` clear. The segmenter never makes these
fields, because ``last_bytes`` is zero in every cell without ``last``. A
descriptor without ``error`` whose segment fields are exactly these is a
marker, and it takes no part in the context table.

- Its row is released.
- The context keeps its state, packet number, next index, cells and time.
  No packet counter and no partial count moves.
- If the marker is unicast and its context's stamp is known with the same
  epoch and the marker's ``seq`` is ahead of the expected stamp by d (0 < d
  < 2^15), ``LOST`` grows by d and the expected stamp becomes ``seq``. In
  every other case the stamp context is left as it is, and ``REORDERED``
  does not move.

So trailing loss of a flow is counted in ``LOST`` as at the cell variant's
egress port, and a packet of the marker's context that is open when the
marker arrives goes on unharmed. The OM's input checks act on a marker as on
a cell, and a marker whose descriptor has ``error`` set is handled as a cell
with ``error``.

Sequence check
~~~~~~~~~~~~~~

The context word also holds the expected unicast stamp and epoch of its
source and class, with a valid bit per context in flops that only reset
clears. Every unicast descriptor without ``error`` is checked by the table of
the cell variant's egress port (``LOST`` += d for a stamp d ahead, one
``REORDERED`` for a stamp behind, a new epoch or an unknown context set
without a count), whatever the context rules do with the cell. Multicast
stamps are checked at the OM input as in the cell variant. So a cell lost
after its stamp is counted in ``LOST`` as the loss accounting rule asks, and
its packet is also counted once by the reason it was discarded for.

Partial bound and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~

The partial count is the number of cells held by open contexts of the port.
When a cell would open a packet of more than one cell, or extend an open
packet without completing it, while the count before the cell is at or above
``PARTIAL_MAX``, that packet and the cell are released instead, counted in
``PARTIAL_DISCARDS``, and the context goes to dropping (idle if ``last``).
The reset value is 2kM (1,328 in the full build, 80 in the layout build).
With complete-packet queueing in the IM a port never holds more, because its
open contexts hold at most one packet per IM and class, so the bound acts
only on faults. The bound is per port. A packet stays open until its port
has taken the descriptor of its last cell, one descriptor a slot, so under
load the counts of the n ports of an OM add up to more than 2kM while at most
2kM cells belong to packets that have not wholly arrived.

Time is counted in units of 16 slots. A sweep reads one context a slot, in
phase 3, so every context is visited every 128 slots. A context that takes a
descriptor in the slot of its visit is skipped. The time of a context is set
by every cell that the context table handles for it, including a cell
released in dropping, and is not set by a sync marker. ``TIMEOUT`` 0 turns
the timeout off.

- An open context whose time is more than ``TIMEOUT`` units old is
  released and counted once in ``TIMEOUT_DISCARDS``. It goes to dropping
  with its packet number, and its time is set to the time of the sweep.
- A dropping context whose time is more than ``TIMEOUT`` units old goes idle
  without a count.

A packet with no new cell for more than 16 x ``TIMEOUT`` slots is discarded
within 16 x (``TIMEOUT`` + 1) + 128 slots of its last cell. Its later cells
then meet a dropping context with their packet number and are released
without a count (the row "dropping, q = P" of the context table), up to its
last cell. A late cell that comes more than ``TIMEOUT`` units after the
timeout, or after the previous late cell, finds the context idle and counts
as a new loss by the table.

The timeout must be longer than the longest gap between the descriptors of
one packet at its port. The cells of a packet reach the OM with gaps bounded
by the OM's xoff, and at the port a class 1 packet also waits while class 0
descriptors arrive at one a slot or faster. Two sources sending class 0
packets of M cells to one port at line rate stop class 1 there for more than
140 slots in the full build. Both waits last at most as long as the buffer
needs to drain, so the reset value of 1,024 units (16,384 slots) covers a
full buffer drained by one port. A shorter timeout can discard a packet that
is still arriving. It is counted in ``TIMEOUT_DISCARDS`` only, and its later
cells are released as above.

Send
~~~~

The send step takes the oldest packet of the class 0 list first, and of
class 1 only when class 0 has none, at packet boundaries. It walks the
packet's cells and asks for one read by address a slot, with at most eight
reads whose cells have not arrived. A new read can be asked for in the cycle
in which the output buffer takes the previous one, so a port whose reads are
taken in one fixed phase still gets one a slot. Each returning cell
is checked like a cell of the cell variant's egress port: the CRC over the
tag and the 128 cell bytes against ``beat_side_i[31:0]`` of beat 3, and the
tag's ``dest_om`` and ``dest_ports`` bit l.

The payload leaves as 128-bit beats, seven for every cell but the last and
(``last_bytes`` + 15) / 16 for the last, whose final beat has ``tkeep`` equal
to ones in its low ``last_bytes`` - 16 * ((``last_bytes`` - 1) / 16) bytes.
``m_axis_tuser_o`` holds the source port, class and mcast of the tag on every
beat of the packet. A cell is sent only after it passed its checks. The last
beat of a cell that is not the packet's last is held until the next cell has
passed, so a failure can still end the packet on the line.

- A failure on the first cell drops the packet from the line, counted in
  ``ERROR_DISCARDS``. The send step reads every cell of a packet in any
  case, so a failure leaves nothing to release.
- A failure on a later cell ends the packet with the held beat, ``tlast``
  and ``m_axis_tuser_o[8]`` set, and drops the rest of it, counted in
  ``ABORTED``. The line card must drop a packet that ends with the error
  bit.

A failure on a later cell is possible only when a row turns uncorrectable
after the cell was placed, because the OM input checks every cell.

The send stage holds three cells, so the first cell of the next packet is
received and checked while the last two cells of a packet wait for the line.
A packet of 64 bytes takes one read and four beats a slot, and a packet of
113 bytes two reads and eight beats in two slots. These are the hardest
lengths. With the line card always ready, reads taken in one fixed phase and
the first beat 6 to 11 cycles after the read, the bench measured 2,400 beats
in 2,401 or 2,402 cycles for the first and 3,200 beats in 3,225 cycles for
the second.

Stall
~~~~~

The stall timer, the declaration and ``stalled_o`` of the send stage follow
the egress port of the cell variant (Transmit and stall in "Ingress ports,
multicast table and egress ports"), on the packet beats of the line. The send
stage runs on the top reset, so an OM restart neither clears the timer nor
defers a declaration.

While stalled, the port still asks for reads and takes every cell that comes
back, so the output buffer drains, and it drops the cells that start in that
time. A packet whose first cell is dropped this way is dropped whole and
counted in ``STALL_DISCARDS``. A packet that had cells stored before the
stall and loses a later one is ended on the line with the error bit when the
line card takes beats again, and counted in ``ABORTED``. The cells already
stored are kept.

Release
~~~~~~~

The release step walks the release list and asks for one release by address
a slot. A packet discarded at the descriptor step joins the list with one
write, so a discard never waits for its cells to be released.

Registers
~~~~~~~~~

The window is addr[7:0] of the port in area 8, module p / n, unit 1 (offset
bits 15:12) and local port l (bits 10:8). Offsets up to 0x24 are counters as
defined in the specification, and so are ``LOST`` and ``REORDERED``. Other
offsets answer with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x00
     - ``PACKETS``
     - counter
     - 0
     - packets sent without the error bit (last beat taken)
   * - 0x04
     - ``MISSING_DISCARDS``
     - counter
     - 0
     - packets discarded for a missing cell
   * - 0x08
     - ``DUPLICATE_DISCARDS``
     - counter
     - 0
     - packets discarded for a repeated index
   * - 0x0C
     - ``INDEX_DISCARDS``
     - counter
     - 0
     - packets discarded for an index or length outside the limits
   * - 0x10
     - ``ERROR_DISCARDS``
     - counter
     - 0
     - packets discarded for a cell error
   * - 0x14
     - ``TIMEOUT_DISCARDS``
     - counter
     - 0
     - packets discarded by the timeout, once each (their late cells are
       not counted again)
   * - 0x18
     - ``PARTIAL_DISCARDS``
     - counter
     - 0
     - packets discarded at the partial bound
   * - 0x1C
     - ``ABORTED``
     - counter
     - 0
     - packets ended on the line with the error bit (a later cell failed or
       was dropped while stalled)
   * - 0x20
     - ``STALL_DISCARDS``
     - counter
     - 0
     - packets whose first cell came while stalled
   * - 0x24
     - ``STALLS``
     - counter
     - 0
     - stall declarations
   * - 0x28
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``stalled_o``, bits 27:16 partial count
   * - 0x30
     - ``LOST``
     - counter
     - 0
     - sum of unicast stamp gaps
   * - 0x34
     - ``REORDERED``
     - counter
     - 0
     - unicast cells with a stamp behind the expected one
   * - 0x40
     - ``TIMEOUT``
     - RW
     - 1,024
     - [15:0] timeout in units of 16 slots, 0 off
   * - 0x44
     - ``PARTIAL_MAX``
     - RW
     - 2kM
     - [11:0] partial bound in cells

Synthesis
---------

Both units are synthesized at full size by ``make synth``, and their figures
are under Results in "Synthesis". The RAM wrapper tiles 128 x 64 macros, so
the link RAM of reassembly (2,048 links of 12 bits) takes 16 of its 18 macros
and uses less than a fifth of their bits. Across 64 ports that is 1,152
macros, and packing several links into one word would cut it.

Top level
---------

``rsf_fabric_pkt`` takes the parameters of ``rsf_fabric`` (``CFG``,
``reg_req_t``, ``reg_rsp_t``) and keeps its clock, reset, APB4 and interrupt
ports under the same names. Its packet ports are the packed arrays of the
interface section, ``[P-1:0]`` by port, so ``s_axis_tkeep_i`` is
``[P-1:0][15:0]``, ``s_axis_tdest_i`` ``[P-1:0][9:0]``, ``s_axis_tuser_i``
``[P-1:0][3:0]`` and ``m_axis_tuser_o`` ``[P-1:0][8:0]``.

Each segmenter drives the cell port of its IM in place of a line card, so the
IM keeps its ``rsf_ingress_port``. Each reassembly unit sits on the three
per-port streams and the beat stream of its OM in the packet build. Both
units get the synchronized reset of the top and take the register accesses
of area 8. The file list is ``rtl/rsf_fabric_pkt.f``.

The top instantiates ``rsf_output_module`` with ``PACKET`` = 1, which builds
the output buffer of the packet build and no egress ports. Its egress window
answers with ``error``. The APB4 port is split in the top: accesses to area 8
go to ``rsf_pkt_reg_area``, which passes them to the addressed unit and
answers with ``pslverr_o`` for a module, unit or port outside the build or an
address that is not word aligned. Every other area goes to ``rsf_regs`` as in
the cell variant. Both hold their read data between responses, and a flop in
the top remembers which one answered last, so ``prdata_o`` keeps the last
response until the next ``pready_o``.

The register area drives the requests of all 2P packet units. Each unit's
``valid`` comes from a flop of its own, and each module gets its own copy of
the ``write``, ``addr`` and ``wdata`` flops for its segmenters and reassembly
units, so the requests leave within the output budget. The copies carry the
``keep`` attribute because synthesis would otherwise merge them. The bus
protocol and the cycle of the request at the units are those of a single
register.

The top also instantiates ``rsf_input_module`` with ``PACKET`` = 1.
``rsf_fabric_pkt_layout`` is the same top at the layout sizes (4 modules of 4
ports, 3 CMs, 256-cell buffers), with its file list
``rtl/rsf_fabric_pkt_layout.f``. The packet testbench picks the layout sizes
as the cell testbench does, with ``RSF_TB_LAYOUT`` and the ``CFG`` parameter.
``make lint`` runs Verilator ``-Wall`` and slang on both tops as on the cell
tops, and ``make elab`` elaborates ``rsf_fabric_pkt_layout`` after
``rsf_fabric_layout``.

Not built:

- An OM restart with copies held by reassembly. Reassembly runs on the top
  reset and keeps its addresses through the restart of its OM, and the OM
  does not report itself drained while copies are held.

Verification
------------

``unit-pkt_segmenter`` and ``unit-pkt_reassembly`` are the bring-up benches
of the two units. Each builds its expected results from this section on its
own, without the RTL's structs.

- The segmenter bench sends random packets with random gaps on both sides and
  injects every error kind. It drives each value of the cell ready as one of
  the mixes of base, bypass and take that give it. It builds the expected
  cells byte by byte from the cell layout above, compares every cell, reads
  every counter, clears one, and checks that tready never drops at line rate
  with packets of 64 to 128 bytes. One run resets the unit in mid-packet and
  reads a counter in the first cycle after the reset. One run drives random
  ``tdest`` and ``tuser`` on every beat after the first, and the cells must
  still carry the values of the first beat. The restart runs hold the cell
  port, fill the store with one whole packet and the start of another, raise
  ``im_reset_i`` and expect no cell of either, the rest of the second taken
  from the line and ``RESTART_DISCARDS`` at 2.
- The reassembly bench stands in for the output buffer with a row store that
  checks every read and release against the rows it handed out, and feeds
  interleaved packets of ten contexts. It loses, repeats, mislabels, flags
  and aborts cells, cuts packet tails, and corrupts stored cells or gives
  them the tag of another port so that the send stage finds them. A reference of the context table decides every
  packet and counter, and zlib's crc32 over DPI-C gives the CRC of every
  row. Packets are compared per class because the order between classes
  depends on timing. The reset runs restart the unit in mid-traffic and read
  a counter in the first cycle after the reset. The marker runs put sync
  markers (idle data, the stamp of the next cell or one past a gap of up to
  three) between the cells of open packets, and ``marker_case`` plays the
  directed case ``dv/tests/cases/pkt_marker_open_packet.txt``. The timeout
  runs abandon packets, wait for them to time out, turn the timeout off and
  then send their late cells, which must count nothing. In the stall runs the line card pauses for 200 to 600
  cycles at random. The reference cannot tell which packets meet a stall, so
  a packet missing from the line counts as dropped whole and one that ends
  early must end with the error bit after a whole number of cells and match
  the start of its packet. The counters must agree with that split. The
  ``stall_lower`` runs hold the line under a one-cell packet for 60 slots
  with the limit at 100 and then at 0, lower it to 2, and expect the
  declaration in the first phase 0 cycle of the new limit, one count for the
  wait and the packet whole on the line afterwards.

.. list-table::
   :header-rows: 1

   * - test
     - runs
     - result
   * - ``unit-pkt_segmenter``
     - 7 full, 4 layout
     - pass
   * - ``unit-pkt_reassembly``
     - 16 full, 6 layout
     - pass

``unit-output_buffer_pkt`` runs the output buffer of the packet build at
full size. The bench drives the 15 input links as the cell bench does, with
xoff obeyed, and stands in for the eight reassembly units. Every descriptor
must be the oldest copy of its flow (source port, local port and class) not
yet described, with the tag and segment fields of that cell, and a port may
never be handed a row it already holds. The bench reads held copies in a
random order and releases some instead, checks every cell read by address
against the row it named (data, tag and CRC), and reads ``ROWS_ACCOUNTED``
every 37 slots. After the drain every copy must have been described once,
read or released once, and ``FREE_ROWS``, ``QUEUED_CELLS``,
``ROWS_ACCOUNTED``, ``TX_CELLS``, ``CELLS_WRITTEN``, the class occupancy and
``drained_o`` must show an empty buffer.

.. list-table::
   :header-rows: 1

   * - run
     - what it drives
     - result
   * - ``mixed``
     - unicast at full load, 20% of copies released, reads in random order
       among up to eight held copies per port
     - pass, 25,605 descriptors, 20,356 reads, 5,249 releases
   * - ``mcast``
     - as ``mixed`` with 40% of direct-link cells multicast
     - pass, 16,245 rows as 26,568 descriptors
   * - ``phases``
     - descriptors taken in every phase, up to 30 held copies per port,
       ports ready 60% of cycles, 15% multicast
     - pass
   * - ``rate``
     - reads only, in descriptor order, every port backlogged
     - pass, 7.986 cells a slot over 2,000 slots (at least 7.76 required)
   * - ``release``
     - 50% multicast at 40% load, every copy held, then each port in turn
       gives its copies back (even ports by release, odd ports by read)
     - pass, ``FREE_ROWS`` equals the capacity less the rows with a copy
       still held after every port, 1,232 after port 0 and 2,048 after
       port 7
   * - ``release_long``
     - as ``release`` over 400 slots, which must end with at least 2,500
       copies held
     - pass, 3,300 copies held in 1,798 rows
   * - ``inject``
     - 20 single and 10 double row requests on ``ram_inject_i``, reads only
     - pass, 10 descriptors with ``error``, ``ECC_DROPS`` 10,
       ``ECC_CORRECTED`` 20

``unit-input_buffer_pkt`` runs the input buffer and transfer stage of the
packet build at full size with the arbiter, ingress and link models of the
cell bench. Each port sends packets of 1 to M cells (multicast packets at most
8 cells), short ones as often as long ones, and a share of them broken: an
abort cell, a skipped index, a new packet before the last cell, a packet
without its first cell, or a packet of M + 2 cells. The bench applies the
rules of this section to every cell it sees taken and expects a cell on its
links only once its packet closed. It checks that the cells of a closed
packet leave every queue one after another, that a freed row held a cell of a
broken packet, that ``PKT_DISCARDS`` matches the broken packets and the freed
rows match their cells, and that free rows plus queued cells equal the
capacity at every slot. The runs with masks, row errors, an OM out of service
or a reset cannot tell a lost cell from a gap and leave the contiguity check
out.

.. list-table::
   :header-rows: 1

   * - run
     - what it drives
     - result
   * - ``packets``
     - full load, fill and drain phases
     - pass, 1,012 packets, 21,719 cells in order, up to 422 cells held
   * - ``single_cells``
     - packets of one cell at full load, at most 16 cells held
     - pass, 16,000 packets, at most 4 held
   * - ``two_cells``
     - packets of one or two cells, at most 24 cells held
     - pass, 10,661 packets, at most 11 held
   * - ``breaks``
     - 30% of packets broken
     - pass, 368 discards, 6,006 rows freed
   * - ``long``
     - 10% of packets M + 2 cells long, 10% broken
     - pass, 100 discards, 5,792 rows freed
   * - ``mcast``
     - 30% of packets multicast
     - pass, 5,287 copies
   * - ``mcast_breaks``
     - 30% multicast, 25% broken
     - pass, 305 discards
   * - ``slow_queue``
     - one queue served one slot in 40, 10% broken
     - pass
   * - ``masks``
     - links in and out of service, 20% multicast, 10% broken
     - pass, 258 copies given up
   * - ``ecc``
     - row errors in 20% of writes, 10% broken
     - pass
   * - ``reset``
     - reset in mid-traffic, 20% broken
     - pass
   * - ``om_down``
     - an OM out of service every 100 slots, 20% multicast, 10% broken
     - pass, 231 cells discarded at the OM
   * - ``mcast_wide``
     - every packet multicast, which fills the queue tails and needs the
       hold at intake
     - pass

The input-buffer checker of the formal proof is compiled into this bench,
broken packets included (see Formal in "Verification").

The packet top-level suite (``dv/pkt``) drives ``rsf_fabric_pkt`` at the
layout sizes in ``make test``. Its lines and results are given under "Packet
top-level suite" in "Verification".
