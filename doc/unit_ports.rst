Ingress ports, multicast table and egress ports
===============================================

Every fabric port has one ``rsf_ingress_port`` in its IM and one
``rsf_egress_port`` in its OM. Each IM also holds one ``rsf_mcast_table`` that
its n ingress ports share. In this section l is the local port (p mod n), IM
and OM are the module of the port (p / n), and C is ``CFG.ib_cells``.

Ingress port
------------

The port holds two cell buffers that are used in ring order. A buffer holds
four beats and the cell meta (``rsf_cell_meta_t``) and moves through four
states: free, filling, waiting for its decision, and admitted. The write
pointer names the buffer that the next cell fills and the read pointer names
the oldest cell. Cells leave in arrival order.

Intake
~~~~~~

``s_axis_tready_o`` is high inside a cell, while the port discards beats after
a missing ``tlast``, and before a beat 0 when the next buffer in ring order is
free or is handed to the input buffer in that same cycle. So tready can only
go low before a beat 0, never inside a cell. It is low in reset and in the
first cycle after reset. A dropped cell still takes all its beats.

The port also gives tready in two halves, both straight from flops, so that a
receiver can form it without waiting for the port:

.. list-table::
   :header-rows: 1

   * - output
     - high when
   * - ``ready_base_o``
     - the port is out of reset and is inside a cell, discards beats, or has
       the next buffer in ring order free
   * - ``ready_bypass_o``
     - the port is out of reset and the next buffer in ring order is the
       oldest one and is admitted

In every cycle ``s_axis_tready_o`` equals ``ready_base_o`` or'ed with
``ready_bypass_o`` and ``cell_ready_i``. In the packet build the segmenter
forms its own ready from the two halves and the take of the input buffer.

We check beat 0 in the cycle it is taken and keep the result with the buffer.
The checks and the outcome of each error are below. A cell is counted once,
under the first reason in the table that applies.

.. list-table::
   :header-rows: 1

   * - order
     - check
     - outcome
   * - 1
     - ``tlast`` on beat 0, 1 or 2 (early), or no ``tlast`` on beat 3 (missing)
     - framing drop. After a missing ``tlast`` every following beat is
       discarded up to and including the next beat with ``tlast``
   * - 2
     - ``version`` is not 1, ``reserved`` or ``reserved_high`` is not zero, or
       ``check`` differs from the XOR of bytes 0 to 14 of beat 0
     - header drop
   * - 3
     - unicast with ``dest`` >= k * n
     - destination drop
   * - 4
     - unicast: ``mask.om[dest_om]`` is 0, or ``mask.direct[IM][dest_om]`` is
       0 while no built CM has its ``mask.cm`` bit set. Multicast: the masked
       port map is empty
     - no-path drop
   * - none
     - all checks pass
     - the cell waits for admission

The class is ``ctrl.class_map[tc]``, sampled at beat 0. In the packet build
(parameter ``PACKET`` of ``rsf_ingress_port``) the class is mapped this way
for the first cell of a packet only, the cell whose segment ``index`` is 0.
Every later cell takes the class of that first cell. A unicast cell gets
``dest_om`` = ``dest`` >> log2(n) and ``dest_lport`` = ``dest`` & (n - 1), with
``group`` and ``port_map`` zero. A multicast cell gets ``group`` = ``dest``,
the masked port map, and zero ``dest_om`` and ``dest_lport``. ``src_port`` is
the global port number. The no-path check of a unicast cell uses the mask of
the cycle in which the cell is decided.

Multicast lookup
~~~~~~~~~~~~~~~~

A multicast cell with a good header asks the table for its group once. Port l
raises ``lookup_valid_o`` only in slot phase (l / 2) mod 4, and it is served by
table copy l mod 2, so each copy sees at most one lookup a cycle and n ports
need n / 2 phases. The map arrives one cycle later. It is masked at once with
the OMs whose ``mask.om`` and ``mask.direct[IM][om]`` bits are both set, and the
masked map is stored as ``meta.port_map``. Ports of an OM without a path are
removed from the map without a count, and only an empty result is a no-path
drop. A cell whose lookup is still out is not decided.

In the packet build only the first cell of a packet asks the table. The port
keeps the masked map of that cell, and a later multicast cell of the packet
takes it without a lookup, masked again with the usable OMs of the cycle in
which it is loaded (one or two cycles after its beat 0). A later cell thus
goes to the ports of its first cell's map, less the OMs that lost their path
since, in the same way as a queued multicast cell loses OMs in the input
buffer. An empty result is a no-path drop, so every cell of a packet whose
first cell had no path is dropped too. A packet's class is mapped by the
``CLASS_MAP`` in force when the port takes the header beat of its first cell,
and its map is the one the table holds for the group at that cell's lookup,
one to four cycles later. A later write applies from the next packet on. The
kept map is empty after a reset and after a first cell with a bad header, and
the kept class is 0 after a reset.

The map of a first cell is back at least two cycles before the next cell of
the port is complete, so a later cell never waits for it.

Admission
~~~~~~~~~

A cell is decided after its last beat, when its header, framing and (for
multicast) its map are known. Drops are decided only for the oldest cell. A
good cell is admitted when it is the oldest cell, or when the oldest cell is
already admitted and waits for the input buffer. ``admit_o`` pulses in the
admission cycle and the buffer becomes admitted, so the input buffer never
counts a cell that is later dropped and no un-admit is needed. A cell that
cannot be admitted stays in its buffer, both buffers fill, and the port
backpressures the line card before its next beat 0. The port never drops a
cell for congestion.

The rule uses these values. own is ``occupancy.port_cells[l]``, used is
``occupancy.used``, rows is ``occupancy.min_group_free`` (free rows of the
fullest group), R is ``ctrl.ib_reserve`` and s is ``ctrl.ib_shift``.

- Reservation path: when own < R, the cell is admitted if rows > 2n.
- Shared path: when own >= R, let free = C - n * R - n - used. The cell is
  admitted if free > 0, own - R < (free >> s) and rows > 2n + R.
- A multicast cell also needs ``occupancy.mcast_cells`` < C / 8 - 2n - 8 (one
  cycle old, like the other terms). The margin covers the two admitted cells a
  port may hold and the cells taken while the count lags, so the input buffer
  never holds more than C / 8 multicast cells and its page RAM has room for
  their markers.

Timing of the rule:

- An admission in cycle t uses ``occupancy_i`` of cycle t - 1. The settings
  ``ib_reserve`` and ``ib_shift`` are sampled one cycle earlier still.
- A port admits at most once every four cycles. So, if the input buffer shows
  an admit in ``occupancy_i`` at most two cycles after the pulse, every port
  sees all its own admits, and at most n - 1 admits of other ports are missing
  from any value it uses.

The rule keeps every reservation. Let shared cells be those a port holds above
R. A shared admission needs used + n <= C - n * R - 1 on a value that misses at
most n - 1 admits, so shared cells never exceed C - n * R. A port holds at most
R cells that are not shared. So used never exceeds C, and a port below R always
finds room for its next cell. The shared path also keeps R more rows in the
fullest group than the reservation path, so a reserved cell is not held back by
shared traffic filling the groups. Software must keep n * R + n below C.
Otherwise the shared path is closed and the guarantee needs n * R <= C.

Hand-off and latency
~~~~~~~~~~~~~~~~~~~~

``cell_valid_o`` is high while the oldest buffer is admitted, and ``cell_o`` is
held until ``cell_ready_i``. When that cell is taken, the next admitted cell is
presented in the next cycle. A port holds at most two admitted cells that the
input buffer has not taken. ``s_axis_tready_o`` depends on ``cell_ready_i``
through the same-cycle buffer reuse above. The port also gives the two parts
of it, ``ready_base_o`` and ``ready_bypass_o``, for a receiver that adds the
take itself, so that ``s_axis_tready_o`` equals ``ready_base_o`` ||
(``ready_bypass_o`` && ``cell_ready_i``) in every cycle.

For a unicast cell with its admission rule holding, ``admit_o`` pulses in the
cycle after beat 3 and ``cell_valid_o`` rises one cycle later. A multicast cell
can wait up to four more cycles for its lookup phase and map, except a later
cell of a packet, which is timed like a unicast cell. With
``tvalid`` held high, a port sustains one unicast cell every four cycles while
the input buffer takes each cell within one slot of ``cell_valid_o``. For
multicast, line rate was measured with the input buffer taking each cell in the
cycle it is offered. A later take can cost one cycle until the arrivals line
up with the port's lookup phase.

Output timing
~~~~~~~~~~~~~

The input buffer, the multicast table and the segmenter assume that the
outputs of the port arrive within 440 ps of the clock edge. A flop wired
straight to an output arrives near 380 ps after layout at the slow corner, so
every output to another unit leaves a flop. Each flop is loaded with the value
that the output's expression will have in the next cycle, computed from the
next state of the buffers, so no output moves by a cycle. Assertions compare
every registered output with its expression in every cycle out of reset.

.. list-table::
   :header-rows: 1

   * - output
     - source
   * - ``ready_base_o``, ``ready_bypass_o``, ``cell_valid_o``, ``admit_o``,
       ``lookup_valid_o``
     - one flop each
   * - ``lookup_group_o``
     - 10 flops without reset, loaded in reset as well
   * - ``s_axis_tready_o``
     - the two ready flops and ``cell_ready_i`` through an AND-OR gate
   * - ``cell_o``
     - the flops of the head store, with no select after them

``lookup_valid_o`` is loaded with the compare of ``phase_i`` plus one, so the
port relies on the slot phase stepping by one in every cycle (asserted).
``admit_o`` is loaded from the path and usable terms of ``mask_next_i`` and
from the multicast limit of ``occupancy_i`` of the current cycle.

``s_axis_tready_o`` still follows ``cell_ready_i`` in the same cycle, so it
cannot meet the unit rule. It is meant for the line card in the cell build,
and a receiver on the die uses the two halves instead.

The control of the buffers works in ring order as above, but the beats and
meta are not stored by buffer. The oldest cell is always kept in store 0 and
the other buffer in store 1, so ``cell_o`` is wired to store 0. When the head
leaves, store 1 moves to store 0, and every write goes to the store that its
buffer will occupy in the next cycle. The select thus sits on the write side,
where it has the whole cycle, and no second copy of the cell is needed. The
group field also moves from store 0 to store 1, because ``lookup_group_o``
names the free buffer while no lookup is pending. Control that reads the meta
of a buffer (the multicast flag and the group) selects the store with the
read pointer.

``lookup_group_o`` is the group of the buffer that the lookup select names,
in every cycle. While that buffer has not been written since reset, its group
is a stale value from the cell stores, which have no reset, and it can differ
from the group that buffer held before the reset. The table reads the group
only with ``lookup_valid_o``, whose buffer is always written.

The path check and the usable OMs of the multicast map are also kept in flops
(one bit per OM each), loaded in every cycle from ``mask_next_i``. They reset
to the terms of the mask with every built link in service, which is the mask
after a fabric reset. After an IM restart the IM leaves its reset while its
mask is still all zero, so these flops differ from ``mask_i`` for the first
cycle. That is harmless because both buffers are free in that cycle and the
port takes no beat.

Ingress registers
~~~~~~~~~~~~~~~~~

The window is addr[7:0] of the port (IM window, unit 3, addr[10:8] = l). Every
register is a counter as defined in the specification (32 bit, saturating,
cleared by a write of any value). Other offsets answer with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - counts
   * - 0x00
     - ``CELLS``
     - RO, write clears
     - 0
     - admitted cells (``admit_o`` pulses)
   * - 0x04
     - ``HEADER_ERRORS``
     - RO, write clears
     - 0
     - header drops
   * - 0x08
     - ``DEST_ERRORS``
     - RO, write clears
     - 0
     - destination drops
   * - 0x0C
     - ``FRAMING_ERRORS``
     - RO, write clears
     - 0
     - framing drops
   * - 0x10
     - ``NO_PATH``
     - RO, write clears
     - 0
     - no-path drops
   * - 0x14
     - ``STALL_CYCLES``
     - RO, write clears
     - 0
     - cycles with ``s_axis_tvalid_i`` high and ``s_axis_tready_o`` low,
       including the first cycle after reset. The cycles in which the core
       holds the port for an IM restart are not counted, up to and
       including the first cycle of slot s + D + 3 (IM restart in "Top
       level, registers and fault manager")

Drop counters count when the drop is decided at the head, which can be some
cycles after the last beat.

Multicast table
---------------

The table holds 1,024 port maps of 64 bits in three copies. Each of the two
lookup copies is two ``rsf_ram_1r1w`` of 1,024 x 32 bits (ports 31..0 and
ports 63..32). Each has one read port, which serves the lookup of its ports
in that cycle, so the two copies serve n lookups a slot in the full build and
are fully used when every port receives multicast at line rate. Register
reads therefore go to a third copy, two ``rsf_ram_sp`` of 1,024 x 32 bits that
only the register side uses. A write goes to the same word of all three
copies. ``lookup_map_o[l]`` is the output of copy l mod 2 and
is valid in the cycle after ``lookup_valid_i[l]``.

Register writes are posted for one cycle. A lookup in the cycle of the write
returns the old map, and a lookup from the next cycle on returns the new one.
In the cycle of the RAM write the new word is forwarded from the write
register, because the RAM macro does not define a read of the address being
written.

A register access is done in the cycle of ``valid`` and answered one cycle
later, whatever the lookups do. The register copy is written in that cycle
and the lookup copies one cycle later.

After reset the table clears itself. For the first 1,024 cycles after reset it
writes zero to one group a cycle in all three copies. In that time every
lookup returns an empty map. A register access that arrives then is held and
done in the first cycle after the clear, and it is answered in the cycle
after that (at most 1,025 cycles after ``valid``). A held write is kept. The
register bus allows the table 1,028 cycles for this (see the top-level
section).

.. list-table::
   :header-rows: 1

   * - offset (area 6)
     - name
     - access
     - reset
     - meaning
   * - group * 8
     - ``MAP_LOW[group]``
     - RW
     - 0
     - ports 31..0 of the group
   * - group * 8 + 4
     - ``MAP_HIGH[group]``
     - RW
     - 0
     - ports 63..32 of the group

All 64 bits of a map are stored as written, and a lookup ignores the ports
beyond the build. Offsets with addr[15:13] or addr[1:0] not zero answer with
``error``.

The ingress ports assume that ``lookup_map_o`` arrives within 440 ps of the
clock edge. Each port therefore has its own flop for the empty map of the
clear, so the read data of a copy drives one gate per port instead of a
buffer tree. The output then leaves the macro through the row select of
``rsf_ram_1r1w``, the forward select and that gate.

Egress port
-----------

Beats from the output buffer are taken into one of two cell slots, checked,
and sent on AXI4-Stream only once the whole cell has passed its checks. So a
bad cell never shows on the line. The slots are used in turn, one per cell.

Receive and checks
~~~~~~~~~~~~~~~~~~

The CRC is accumulated as the beats arrive. The 8 tag bytes of beat 0 are
folded in first, and one 32-byte ``rsf_crc32`` step takes the data of each
beat. The cycle after beat
3 is the verdict cycle. The checks and outcomes are below, and a cell is
counted once, under the first that applies.

.. list-table::
   :header-rows: 1

   * - order
     - check
     - outcome
   * - 1
     - the inverted CRC state differs from ``side[31:0]`` of beat 3
     - CRC drop, no sequence update
   * - 2
     - tag ``dest_om`` is not this OM, or ``dest_ports`` lacks bit l
     - misroute drop, no sequence update
   * - 3
     - the port was stalled when any beat of the cell was taken
     - sequence update (unicast), stall drop
   * - none
     - all checks pass
     - sequence update (unicast), cell queued for sending

A stall drop updates its sequence context, so stall drops are not counted
again as lost cells. A CRC or misroute drop does, so the next good cell of the
flow counts it as lost.

The output buffer must put ``beat_last`` on beat 3 and only there (asserted).
``beat_ready_o`` is evaluated per beat. Beat b of a new cell can enter its slot
once beat b of the cell still being sent from that slot has left, so
``beat_ready_o`` can go low inside a cell when the line card is slow. It is
high for every beat while the port is stalled, and low in reset and in the
first cycle after reset.

Sequence check
~~~~~~~~~~~~~~

Unicast cells are checked per source port and class (128 contexts). A context
holds the expected stamp and the epoch in a 128 x 17 ``rsf_ram_1r1w`` and a
valid bit in a register, and all valid bits clear in reset. The context is read
at beat 0 and written in the verdict cycle, and a back-to-back cell of the same
flow gets the written value forwarded. With d = (stamp - expected) mod 2^16:

.. list-table::
   :header-rows: 1

   * - case
     - count
     - context after
   * - context not valid, or tag epoch differs from the context
     - none
     - stamp + 1, tag epoch, valid
   * - d = 0
     - none
     - stamp + 1
   * - 1 <= d < 2^15 (ahead)
     - ``LOST`` += d
     - stamp + 1
   * - d >= 2^15 (behind)
     - ``REORDERED`` += 1
     - unchanged

Multicast cells are not checked here, and they do not touch any context. A
port sees only the copies that name it, so its stamps can jump by 2^15 or
more, and the OM input checks them instead, where every stamp of the
sequence arrives. The CRC and route checks apply to every cell.

Sync markers
~~~~~~~~~~~~

A sync marker reaches the port as a four-beat item with bit
``SIDE_SYNC_BIT`` of beat 1 side set by the output buffer. Its CRC and route
are checked and counted like a cell, and it is never sent or counted as a
stall drop. Its stamp is the one the next cell of the flow will take, so a
good unicast marker acts on the context as follows.

.. list-table::
   :header-rows: 1

   * - case
     - count
     - context after
   * - context not valid, or tag epoch differs from the context
     - none
     - unchanged
   * - d = 0, or d >= 2^15
     - none
     - unchanged
   * - 1 <= d < 2^15 (ahead)
     - ``LOST`` += d
     - stamp

The marker takes a cell slot while it is checked, as a cell does.

Transmit and stall
~~~~~~~~~~~~~~~~~~

The older of the cells that passed is sent first, one beat a cycle while
``m_axis_tready_i`` is high, with ``m_axis_tuser_o`` = {mcast, class,
src_port}. ``tdata``, ``tlast`` and ``tuser`` hold while ``tvalid`` is high and
``tready`` low. The first beat leaves two cycles after beat 3 arrives, so with
back-to-back beats the port adds five cycles from beat 0 in to beat 0 out.
Output and input both sustain one beat a cycle.

The stall timer counts the phase-0 cycles of one unbroken wait
(``m_axis_tvalid_o`` high and ``m_axis_tready_i`` low) and stops at its
largest value, 2^17 - 1. With S = ``ctrl.stall_slots`` not zero, the port is
declared stalled in the first phase-0 cycle of the wait in which the timer
holds S or more. With S unchanged that is the (S + 1)th such cycle. A write
that lowers S to the timer or below, or sets it from 0, during a wait
declares the port in the first phase-0 cycle in which the new S is in force.
A wait is declared once, ``stalled_o`` is high from the cycle after the
declaration, and every declaration is counted. The timer clears in every cycle
without a wait. ``stalled_o`` clears in
the cycle after ``m_axis_tready_i`` is seen high. While stalled, the port takes
every beat from the output buffer and drops the cells, and a cell that was
being received when the stall began is dropped too. The cells already in the
slots are kept and sent when the line card takes beats again.

``idle_o`` is high when the port holds no cell, none is arriving and none
waits for its verdict, and also while the port is declared stalled, because a
stalled port drops what reaches it. The OM uses it to end the drain of a
restart.

The port has two resets. ``rst_ni`` is the OM's own reset, and
``keep_rst_ni`` the fabric reset, which also asserts ``rst_ni``. The line
stage (slot flags, send order, stall timer and ``stalled_o``) runs on
``keep_rst_ni``, and the rest of the port, counters included, on ``rst_ni``.
While ``rst_ni`` is low, and in the first cycle after it, the port takes no
beat and offers no new cell. The cell on the line, whose beat was offered in
the cycle before and is not its last one taken, stays offered with that beat
held and goes on as the line card takes its beats. The other slot is kept as
well, and its cell is offered once the one on the line has left and the port
is out of the reset. Both leave before any cell received after the reset. A
port declared stalled stays declared through the reset until
``m_axis_tready_i`` is seen high, and the timer of a wait goes
on counting. A wait that reaches S inside the reset is declared in the first
phase-0 cycle after it, where the declaration is counted. A cell whose last
beat is taken while ``rst_ni`` is low is not counted in ``CELLS``.

Output timing
~~~~~~~~~~~~~

The output buffer and the OM assume that the outputs of the port arrive
within 440 ps of the clock edge. The ready rule above takes a slot select, a
beat compare and the stall terms, which is too deep behind a flop, so we
drive the outputs to other units from flops:

- ``beat_ready_q`` is loaded with the value the ready rule takes in the next
  cycle, computed from the next state of the receive and line-stage flops.
  ``beat_ready_o`` therefore equals the rule evaluated on the current flops
  in every cycle, through the resets, stalls and commits. The port takes
  beats with the rule itself, so the wide load of the beat enables stays off
  the output.
- ``stalled_o`` leaves ``stalled_port_q``, a copy of ``stalled_q`` that
  drives nothing else, so the port is not behind the buffers of the internal
  load of ``stalled_q`` (Synthesis, Layout results). Synthesis merges a copy
  that is loaded by the same statements as its original, as it did with the
  valid copies of the reassembly lists, and feeding the copy from its own
  output does not prevent this. The copy is therefore set and cleared under
  an enable of its own while ``stalled_q`` takes ``stalled_d`` in every
  cycle, and the synthesized and final netlists of fac96d0 keep the two
  flops apart.
- ``idle_o`` is the AND of two flops. Each is loaded with the next value of
  one half of the idle condition, ORed with the next value of ``stalled_o``.
  The receive half (no cell arriving and no verdict pending) is a flop on
  ``rst_ni``, which an OM reset sets at once, so ``idle_o`` follows the reset
  in the cycle it begins. The slot half (both slots empty) is a flop on
  ``keep_rst_ni`` like the slot flags.

.. list-table::
   :header-rows: 1

   * - output
     - source
     - logic after the flops
   * - ``beat_ready_o``
     - ``beat_ready_q``
     - none
   * - ``idle_o``
     - ``idle_receive_q``, ``idle_slots_q``
     - one AND gate
   * - ``stalled_o``
     - ``stalled_port_q``
     - none
   * - ``reg_rsp_o``
     - register window response
     - none
   * - ``m_axis_t*``
     - slot flags, send counts and beats
     - slot and beat select (die outputs, timed to the interface)

Egress registers
~~~~~~~~~~~~~~~~

The window is addr[7:0] of the port (OM window, unit 3, addr[10:8] = l).
Offsets 0x00 to 0x18 are counters as in the specification. Other offsets answer
with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x00
     - ``CELLS``
     - RO, write clears
     - 0
     - cells sent (last beat taken)
   * - 0x04
     - ``CRC_DROPS``
     - RO, write clears
     - 0
     - CRC drops
   * - 0x08
     - ``MISROUTE_DROPS``
     - RO, write clears
     - 0
     - misroute drops
   * - 0x0C
     - ``LOST``
     - RO, write clears
     - 0
     - sum of sequence gaps, added one cycle after the verdict
   * - 0x10
     - ``REORDERED``
     - RO, write clears
     - 0
     - late cells
   * - 0x14
     - ``STALL_DROPS``
     - RO, write clears
     - 0
     - cells dropped while stalled
   * - 0x18
     - ``STALLS``
     - RO, write clears
     - 0
     - stall declarations
   * - 0x1C
     - ``STATUS``
     - RO
     - 0
     - bit 0 is ``stalled_o``. A write is ignored

Verification
------------

Each unit test has its own reference in the testbench, written from this
section. The ingress test runs all n ports of IM 2 with the real multicast
table, an input buffer model that counts ``admit_o`` and drains, and a beat
parser that classifies every cell the line cards send. The egress test checks
every CRC against zlib's crc32 over DPI-C and runs a sequence and stall
reference. The ingress and egress tops hold one bench per build and ``+build``
picks the full or the layout build. The ingress top also holds a bench of
layout size with ``PACKET`` set (``+build=packet``). Every run starts from
random initial state with assertions on.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - runs
     - result
   * - ``unit-ingress_port``
     - header errors of every kind, destination on both sides of the last
       port, early and missing ``tlast``, class map, unicast decode, no path
       with the OM, direct-link and CM masks, multicast maps and masking,
       admission limits of one port against the rule, group gates of both
       paths, a late port getting its reservation after the pool is taken,
       occupancy lag of one and two cycles, line rate with late takes, reset
       in mid-cell with the line cards carrying on, counters and clear, tready
       against its two halves in every cycle. In the
       packet build, packets of one to six cells while ``CLASS_MAP`` and one
       group are rewritten every 8 to 40 cycles, every later cell with the
       class and map of its first cell
     - 7 full, 3 layout, 1 packet
     - pass
   * - ``unit-egress_port``
     - CRC errors in data, tag and CRC word, misroute by OM and by port bit,
       gaps, late cells and wrap of the stamp, epoch change, multicast not
       checked, random ``m_axis_tready``, short holds and stalls with drops,
       a stall limit lowered below a running wait (from 40 and from 0 to 2
       after 12 slots), the OM's own reset with the line held after 0 to 3
       beats of a cell, declared stalled or not and taking beats again inside
       the reset or after it, line rate both sides, reset in mid-traffic,
       counters and clear, a run of 85% multicast copies with random stamps
       and 15% faults, whose CRC and route are counted and whose stamps are
       not, and sync markers between cells (ahead of, at and behind the
       expected stamp, damaged, multicast, new epoch)
     - 11 full, 6 layout
     - pass
   * - ``unit-mcast_table``
     - clearing sweep and its length, a write and a read held through the
       clear with their answer cycles, lookup during a write and after it,
       reads answered at once beside lookups on both copies, random lookups,
       reads and writes with the answer cycle of each
     - 2 full
     - pass

The RTL carries these assertions: tready never low inside a cell, line card
stability, cells held until taken, admits four cycles apart, lookups in their
phase, at most one lookup per copy a cycle, the sweep covering the whole table,
AXI4-Stream stability on the egress, kept through the OM's own reset, no beat
taken and no new cell offered in reset, no beat written over
one not yet sent, ``beat_last`` only on beat 3, and the registered
``beat_ready_o`` and ``idle_o`` equal to their expressions. On the ingress the
registered outputs must equal their expressions, ``s_axis_tready_o`` must
equal the two ready halves combined with ``cell_ready_i``, and ``cell_o`` and
every decided buffer must match a reference copy of the buffers indexed by
buffer. From the first
cycle in which the ingress port takes beats, its path and usable flops must
equal the terms computed from ``mask_i``. In the packet build, a later cell of a packet
must leave with the class of its packet's first cell and a map within that
cell's map.

Counter saturation is not simulated, because it needs 2^32 events.
