Output buffer and output module
===============================

Each OM holds one ``rsf_output_buffer``. It takes the k + CMs input links,
checks every arriving cell, writes the good ones into n bank groups, links
them into a queue per local port and class (a multicast cell into the queue of
each of its ports), and reads each port's cells ahead
into a transmit FIFO that feeds the port's ``rsf_egress_port``. It raises xoff
per class toward its own output arbiter and, through the control network,
toward every input arbiter.

``rsf_output_module`` wraps the buffer, ``rsf_output_arbiter`` and the n
egress ports and decodes the OM register window. It also drives
``drained_o`` for an OM restart (see the fault manager section). The output is
high when the buffer is drained and every egress port is idle or declared
stalled. The buffer is drained in a cycle, one cycle late, when no link shows
a cell beat, no cell is assembled or waits for its write window, every row is
free, no read is planned and not started, and every transmit FIFO is empty,
or when the buffer is frozen.

The RTL is split by job:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``rsf_output_buffer``
     - group starts and banks, enqueue, freeze
   * - ``rsf_output_buffer_input``
     - slot parity, the link blocks, multicast order checks and their gap sum
   * - ``rsf_output_buffer_events``
     - counter increments, ``err_o`` and the register block
   * - ``rsf_output_buffer_read_plan``
     - head requests in phase 0, the four reads per group in phase 1, the plan
       and active read windows, reads planned and not yet started
   * - ``rsf_output_buffer_occupancy``
     - rows per class, extra copies, free rows, queued copies, xoff and the
       reserve, the rows-accounted sum and the drained flag
   * - ``rsf_output_buffer_link``
     - one input link: capture, SECDED encode, CRC, link monitor, verdict
   * - ``rsf_output_buffer_order``
     - multicast stamp check of one direct link
   * - ``rsf_output_buffer_refs``
     - reference counts of the rows of one group
   * - ``rsf_output_buffer_inject``
     - where RAM error injection requests land
   * - ``rsf_ram_inject`` (common)
     - pending RAM error injection requests, shared with the input buffer
   * - ``rsf_output_buffer_regs``
     - counters, status words and the register response
   * - ``rsf_output_buffer_place``
     - write placement of one slot's arrivals
   * - ``rsf_output_buffer_free_list``
     - free-row list of a group, also used for the page lists
   * - ``rsf_output_buffer_queue``
     - one queue of pages, with its page RAM and page free list
   * - ``rsf_output_buffer_tx``
     - transmit FIFO of one port, SECDED decode, egress handshake
   * - ``rsf_output_buffer_write_rows``
     - the write row of every bank, beat by parity and then link
   * - ``rsf_output_module``
     - OM wrapper and register decode

Storage
-------

A cell address is ``{group, row}`` in ``log2(CFG.ob_cells)`` bits. A group is
four ``rsf_ram_sp`` banks of ``CFG.ob_cells / n`` rows, one per beat. A row is
``ROW_W`` bits: the beat in bits 255:0, the link sideband in bits 319:256 and
the SECDED check bits above. Bank 0 therefore holds the tag and bank 3 the CRC
in its low sideband word, as they came on the link. An access started in cycle
t uses bank b in cycle t + b, so a group takes one start per cycle, read or
write.

The write rows of all banks come from ``rsf_output_buffer_write_rows``. Bank b
only ever writes beat b, and every write reads the link buffer of the slot
parity in its start cycle, which is the same in every group. The module
therefore picks the buffer once per beat and link, from the parity delayed by
b cycles, and each bank selects only among the L links. Selecting both buffer
and link in every bank made up almost all of the logic of
``rsf_output_buffer`` itself.

Slot timing
-----------

All steps are tied to the slot phase. Arrivals of link slot T are written in
the window of slot T + 2, which is the four cycles of that slot. Reads for the
window of slot U are planned in slot U - 1.

.. list-table::
   :header-rows: 1

   * - slot
     - phase
     - step
   * - T
     - 2, 3
     - beats 0 and 1 of the arrivals on ``link_i``, beat 0 registered and
       captured in phase 3, ``present`` known
   * - T+1
     - 0 to 2
     - beats 2 and 3, CRC steps, beat 3 captured in phase 2
   * - T+1
     - 1
     - placement stage 1, order of all group starts by free rows
   * - T+1
     - 2
     - placement stage 2, write count per group against the free starts
   * - T+1
     - 3
     - verdict per link, placement stage 3 (starts in time order, link per
       start), tag fields and port count of every link registered for the
       window
   * - T+2
     - 0 to 3
     - write starts, each cell is linked into its queue in its start cycle
   * - U-1
     - 0
     - read plan stage 1: per port the head of class 0, else class 1, when its
       transmit FIFO has room
   * - U-1
     - 1
     - read plan stage 2: at most four reads per group, phase by port order
       from a start that rotates every slot, dequeue, transmit slot reserved
   * - U
     - 0 to 3
     - read starts, the row is returned to the free list at its start
   * - U
     - start + 1 to + 4
     - beats decoded into the transmit FIFO, the cell can leave from start +
       5

At zero load a cell is offered to its egress port 19 cycles after its beat 0
was on the link: written in phase 0 of T + 2, planned in slot T + 3, read from
phase 0 of T + 4.

Input links
-----------

Each link is registered once. The link module keeps two slots of rows, each
encoded with SECDED as it is captured, so a cell stays readable through its
write window while the next slot arrives. The CRC runs over the tag and the
four beats in zlib ``crc32`` order. The 8 tag bytes of beat 0 are folded in
first, and one 32-byte data step serves every beat. The result is compared in
phase 3 of T + 1 with ``side[31:0]`` of beat 3.

The input stage registers each link's tag and its number of local ports in
that same phase 3, when the slot parity flips. The starts, queues and counters
of the window read these registers, so no tag is picked by slot parity in the
cycle that uses it. The starts, appends and the dequeues of the read plan
select by a copy of the phase held in a flop inside the buffer, because
``phase_i`` reaches the buffer late. The copy equals ``phase_i`` from the
second cycle after reset. In the first cycle it can differ after an OM
restart, but no write, read or request is pending then.

A cell starts with a beat 0 of kind ``LINK_CELL``. Its verdict is one of:

- good, when beats 1 to 3 are cell beats, the CRC matches, the tag's
  ``dest_om`` is this OM, and either ``mcast`` is 0 and ``dest_ports`` is
  one-hot within the n local ports, or ``mcast`` is 1, ``dest_ports`` is not
  zero and within the n local ports, the link is a direct link and
  ``src_port`` / n is its index
- CRC drop, when the CRC fails or a later beat is not a cell beat, counted
  per link
- wrong-OM drop, when the CRC holds but the tag check fails, counted once for
  the buffer

A sync marker starts with a beat 0 of kind ``LINK_SYNC`` that carries
``IDLE_DATA``, on a direct link. It gets the verdict of a unicast cell, and
it is broken when a later beat is not a ``LINK_SYNC`` beat with
``IDLE_DATA``. A good marker is placed, written, linked and read exactly like
a unicast cell, so it keeps its place behind the cells of its flow. It takes a
row from its write to its read, which the headroom allows for, because a
direct link carries a marker only in a slot without a cell. The link module
stores beats 1 and 2 with a zero side whatever arrived, and sets bit
``SIDE_SYNC_BIT`` of beat 1 for a marker. The egress port takes the marker
from that bit and sends nothing for it.

A beat is a link error in any of these cases:

- ``LINK_CELL`` at beat 1, 2 or 3 outside a cell
- ``LINK_SYNC`` without ``IDLE_DATA``, on a CM link, or at beat 1, 2 or 3
  outside a marker
- ``LINK_IDLE`` without ``IDLE_DATA`` and ``IDLE_SIDE``, or at beat 1, 2 or 3
  inside a cell or marker
- ``LINK_CELL`` or ``LINK_SYNC`` at beat 1 or 2 with a nonzero ``side``
- any other kind

A beat that matches several cases is one error. Link errors are counted per
link and pulsed on ``err_o``. They do not change the verdict rules above. The
CRC covers the tag and the data only, and a cell or marker whose only fault is
a nonzero side on beat 1 or 2 is still good. A ``LINK_SYNC`` beat 0 that
carries cell data (a cell beat with its kind bit flipped) starts no marker, so
such a cell is lost with link errors only.

Write placement
---------------

Reads are planned first. A write takes a start in a group that has no read at
that phase, and each write goes to the group with the most free rows among
those that still have a free start. We implement this exactly and not as a
sequence of picks. The j-th write into group g is worth ``free(g) - j``, the
candidates are ranked by that value (ties to the lower group), and the m best
candidates are taken for m arrivals. Taking the best candidate one at a time
gives the same set, so this is the greedy rule in three pipelined stages.

``free(g)`` is the group's free-row count in phase 1 less the writes of the
window in progress that have not yet started. A group is never given more
writes than it has free rows.

Within a group the writes take its free phases in order. The arrivals are then
handed out in link order to the chosen starts in time order (phase, then
group), and a cell is linked into its queue in its start cycle. Two cells of
one queue in one slot are therefore linked in link order, direct link first
and CMs by index, which keeps a bulk run in order. Arrivals of one slot toward
one OM come from at most one bulk IM, so link order is the per-source order
that the specification asks for.

A present cell that finds no start is dropped and counted as a placement drop
if its verdict is good (a bad cell is counted under its verdict). Placement
counts present cells, so a start given to a bad cell stays unused and its row
stays free.

Queues
------

There are 2n queues, one per local port and class. A queue is a linked list of
pages of eight cell addresses, each address with even parity. The tail page,
the head page and the next page after the head sit in registers. A tail page
that fills is written to the page RAM in the same cycle, together with the
number of its successor page, which was taken from the free list in advance.
The head reads the tail page directly while the queue fits in one page. The
next page is read ahead from the page RAM, so a head page switches without a
wait. Up to n cells can join one queue in a cycle.

Each queue has its own page RAM and page free list of ``ob_cells / 8 + 4``
pages, so one queue can hold the whole buffer. A queue holds the pages of its
entries, its tail page and one page taken ahead, so with h entries already
read from the head page it holds (h + count) / 8 + 2 pages, rounded down. This is one RAM per port and
class, not one per port. With one RAM per port, both classes of a port can
complete a page in one cycle, which would need two write ports.

Multicast
---------

A multicast cell takes one write start and one row like a unicast cell. In
its start cycle its address is appended to the class queue of every port in
``dest_ports``. Each group takes one start a cycle, so each queue still takes
at most one append per group per cycle.

``rsf_output_buffer_refs`` keeps a count per row in a ``rsf_ram_1r1w`` of
``ob_cells / n`` words of four bits. A write start stores the number of
ports. A read start decrements the count, and the read that finds one frees
the row. The schedule of read starts is fixed one slot ahead, so the count of
the row read in cycle t is read in cycle t - 1 and written back in cycle t. A
write in cycle t - 1 to the same row is forwarded. The group has one start a
cycle, so there is one write a cycle.

Copies of one row are separate reads. When several ports read the same row
in one slot, each takes one of the group's four read starts.

Order check
~~~~~~~~~~~

Each direct link has a ``rsf_output_buffer_order`` with one context per
source port of its IM and class (2n contexts), holding the expected stamp and
the epoch in a ``rsf_ram_1r1w`` and a valid bit in a flop. A good multicast
copy is checked in its write window: the context is read in phase 0 and
written in phase 1, one cell per link a slot. With d = (stamp - expected) mod
2^16:

.. list-table::
   :header-rows: 1

   * - case
     - count
     - context after
   * - context not valid
     - none
     - stamp + 1, tag epoch, valid
   * - tag epoch differs from the context
     - ``MCAST_RESYNCS`` += 1
     - stamp + 1, tag epoch
   * - d = 0
     - none
     - stamp + 1
   * - 1 <= d < 2^15
     - ``MCAST_LOST`` += d
     - stamp + 1
   * - d >= 2^15
     - ``MCAST_REORDERED`` += 1
     - unchanged

The check runs before placement and while the buffer is frozen, so a copy
that is not stored still moves its context. The gaps of one slot are summed
over two phases and added to ``MCAST_LOST`` in phase 0 of the next slot.

Error injection
---------------

``ram_inject_i`` carries one-cycle requests. Each request is held until the
next write start, which takes all requests pending in that cycle, and is
applied to the lowest group with a write start in that cycle. The pending
requests are kept by ``rsf_ram_inject``, which the input buffer uses as well.
There a pointer request waits for the next queue entry linked rather than the
next row written.

.. list-table::
   :header-rows: 1

   * - request
     - what is stored
     - outcome
   * - ``row_single``
     - bank 0 row with bit 0 of the codeword flipped
     - corrected on every read of the row, ``ECC_CORRECTED`` per read
   * - ``row_double``
     - bank 0 row with bits 0 and 1 flipped (it wins over a single pending
       in the same cycle, which then waits for the next write)
     - every copy dropped at its read, ``ECC_DROPS`` per copy
   * - ``pointer``
     - the cell's entry in its lowest port's queue with its parity flipped
     - freeze when that entry is dequeued, fatal error, ``PARITY_ERRORS``

Transmit FIFOs and egress
-------------------------

Every port has a transmit FIFO of four cells (16 beats of 320 bits in flops).
A read is planned only when the FIFO has a free cell slot, and the slot is
reserved at the plan. The reserved read always gets its start. Beats are
SECDED-corrected as they arrive. A cell is offered to the egress port only
after its beat 3 has been decoded, and a cell with an uncorrectable row is
dropped there and counted. Corrected rows are counted, with the single-error
flags registered after the decoder, so ``ECC_CORRECTED`` and ``err_o`` bit 15
follow the decode by one cycle. The decoder and the count do not fit into one
cycle behind the bank read. Each FIFO picks its beats from the bank accesses
of its port one cycle ahead of the words, so only the word select and the
decoder remain between the bank read and the FIFO. A port starts at most one
read a slot, so two overlapping reads of a port never bring the same beat in
one cycle. Each FIFO therefore has one lane and one decoder per beat. A lane
selects only among the n banks of its beat, and each stored beat is written
from its own lane alone. Beats go to the egress
port on ``beat_valid``/``beat_ready`` with the tag in ``side`` of beat 0, the
CRC in ``side[31:0]`` of beat 3 and ``beat_last`` on beat 3.

The data and side of the beat at the port come from a register of 320 bits
per port. Each cycle it loads the beat that the head pointer and beat count
will select after the handshake, from the store or, when a lane writes that
beat in the same cycle, from the lane's decoder. The port therefore sees the
same beat in the same cycle as a direct select from the store would give, and
``a_beat_from_store`` checks this every cycle. The direct select of 16 beats
took 488.8 ps from the head pointer, against the 440 ps that the egress port
assumes for its inputs.

The architecture asked for two cells. From plan to the first beat a read
takes 9 to 12 cycles here, and a slot frees only when its last beat leaves,
so two cells sustain about half a cell a slot. Four cells give 7.99 cells a slot
over all eight ports in the unit test. The FIFO is made of flops because two
reads of one port can overlap by up to three cycles and then two beats arrive
in one cycle.

Strict priority holds at the read plan. Class 1 is read only when the class 0
head is not ready. Cells already in the FIFO leave in FIFO order.

xoff and headroom
-----------------

Class occupancy counts rows of class c in use, from the write start to the
start of the read of the last copy, so a multicast cell counts once. Port
occupancy counts the copies in the port's two queues. ``xoff[c]`` asserts
when:

- the class c occupancy reaches ``ob_xoff_on``, or
- the total occupancy of any port (both classes) reaches ``ob_port_xoff_on``,
  or
- the reserve is reached: free rows in the previous cycle at most
  ``HEADROOM_CELLS`` + G, or any group with at most ``GROUP_RESERVE`` free
  rows.

It clears when the class occupancy is at most ``ob_xoff_off``, every port is
below ``ob_port_xoff_on`` and the reserve is not reached. The reserve applies
to both classes and does not depend on the registers, so no setting of the
thresholds can make the buffer overflow.

The sum of the free rows over the groups is registered before it is compared,
to keep the adder out of the xoff path. A cycle takes at most one row from
each group, so the registered sum is compared against ``HEADROOM_CELLS`` + G
(143 in the full build, 67 in the layout build). The reserve is then reached
no later than on the current sum, up to G rows early, and it clears a cycle
late (``a_reserve_not_late`` checks the first part). Each group's count is
compared with ``GROUP_RESERVE`` on its own, without a minimum over the
groups. The derivation below does not change. Note that with the present
constants the group compare is always reached no later than the sum compare
in both builds, because ``HEADROOM_CELLS`` + G free rows over G groups leave
some group at 17 rows or fewer.

Cells read into a transmit FIFO no longer count, but a port reads at most one
cell a slot. A burst toward one OM (up to 15 arrivals a slot in the full build)
can therefore reach ``ob_xoff_on`` before the transmit FIFOs have filled, and
the cells that the IMs have not yet sent wait for the xoff to clear. With every
port of the OM stalled, the count stays where the full FIFOs leave it, so the
xoff clears only when a port is released or declared stalled.

The specification's derivation counts eight slots. This pipeline adds one. A
cell is counted when it is linked, in the window two slots after it was on the
link, and xoff is a register after the counts. If the count reaches the
threshold in phase 1 of slot S - 2, xoff rises in phase 3, too late for the
decisions of slot S - 1. Those decisions lead to link slots up to S + 4, and
the arrivals of slot S - 4 that are linked in phases 2 and 3 are not yet
counted. That is nine slots of arrivals.

.. list-table::
   :header-rows: 1

   * - build
     - ``HEADROOM_SLOTS``
     - ``HEADROOM_CELLS``
     - ``GROUP_RESERVE`` (rows per group)
     - suggested ``ob_xoff_on`` reset value
   * - full
     - 9
     - 135
     - 36
     - 1913
   * - layout
     - 9
     - 63
     - 36
     - 193

``GROUP_RESERVE`` is four rows per group per slot of the window. In the layout
build it is more than half of a 64-row group, so the reserve there raises xoff
from about 112 cells on. We suggest ``ob_xoff_off`` = ``ob_xoff_on`` - 128
and ``ob_port_xoff_on`` = ``ob_xoff_on`` as reset values.

Conservation
------------

A row is free or in use. A row in use has as many copies as its reference
count, each in a queue or in a read that has been dequeued and has not
started yet. So free rows plus queued copies plus pending reads, less the
copies beyond the first of every row in use, equal ``CFG.ob_cells``.
``ROWS_ACCOUNTED`` shows that sum as it was one cycle before, because the sum
is registered to keep the free-row counts off a path to the register block.
In the packet build the copies held with descriptors are added too. The
descriptor block registers their total, so it lines up with the registered
sum and leaves the block from a flop.
Assertions check every cycle that the sum
is the capacity, that free rows plus the rows in use per class are the
capacity, that a count is never zero at a read, and, on a shadow bit per
row, that a row is written only when free and freed exactly once. Cells in
the transmit FIFOs have left the banks and hold no row. After a pointer
parity error the copy counts no longer add up, so the checks stop at the
freeze.

Pointer parity
--------------

Parity is checked on a queue head address when it is dequeued, on the next
page number read from a page RAM, and on every entry read from a free list. A
mismatch sets the frozen state until reset, pulses the fatal error bit and
counts one parity error. A head that fails parity is dequeued without a read. A frozen buffer plans no reads and places no writes.
Arrivals are then counted as placement drops. Cells already in the transmit
FIFOs still leave.

Registers
---------

Offsets are inside the buffer's part of the OM window (OM window offset
0x0000 to 0x0FFF). Counters are 32 bits, saturate, and are cleared by a write
of any value. Writes to status registers are ignored. Any other offset answers
with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x00
     - ``CELLS_WRITTEN``
     - counter
     - 0
     - cells and sync markers written and linked into their queues, a
       multicast cell once
   * - 0x04
     - ``WRONG_OM_DROPS``
     - counter
     - 0
     - cells with a good CRC whose tag breaks the tag rule above
   * - 0x08
     - ``PLACEMENT_DROPS``
     - counter
     - 0
     - good cells that found no start, also every arrival while frozen
   * - 0x0C
     - ``ECC_CORRECTED``
     - counter
     - 0
     - rows corrected on read, once per copy
   * - 0x10
     - ``ECC_DROPS``
     - counter
     - 0
     - copies dropped for an uncorrectable row
   * - 0x14
     - ``PARITY_ERRORS``
     - counter
     - 0
     - pointer parity errors
   * - 0x18
     - ``FREE_ROWS``
     - status
     - capacity
     - free rows in all groups
   * - 0x1C
     - ``QUEUED_CELLS``
     - status
     - 0
     - entries in the port queues (cells and sync markers), a multicast
       cell once per port
   * - 0x20
     - ``XOFF``
     - status
     - 0
     - bits 1:0 xoff per class, bit 8 frozen, bit 9 reserve reached
   * - 0x24
     - ``ROWS_ACCOUNTED``
     - status
     - capacity
     - free rows + queued copies + pending reads - extra copies, the
       capacity until a freeze
   * - 0x28
     - ``TX_CELLS``
     - status
     - 0
     - cells reserved or held in the transmit FIFOs
   * - 0x2C
     - ``MCAST_CELLS``
     - counter
     - 0
     - multicast cells written
   * - 0x30
     - ``MCAST_COPIES``
     - counter
     - 0
     - copies linked into port queues by multicast cells
   * - 0x34
     - ``MCAST_LOST``
     - counter
     - 0
     - sum of multicast stamp gaps at the input
   * - 0x38
     - ``MCAST_REORDERED``
     - counter
     - 0
     - late multicast stamps at the input
   * - 0x3C
     - ``MCAST_RESYNCS``
     - counter
     - 0
     - multicast contexts resynchronized by an epoch change
   * - 0x40 + 4 l
     - ``CRC_DROPS[l]``
     - counter
     - 0
     - CRC drops on input link l
   * - 0x80 + 4 l
     - ``LINK_ERRORS[l]``
     - counter
     - 0
     - link errors on input link l

Error outputs
-------------

``err_o`` has ``MAX_LINKS`` + 4 bits, each a one-cycle pulse.

.. list-table::
   :header-rows: 1

   * - bit
     - meaning
   * - l < k + CMs
     - link error or CRC drop on input link l (one pulse when both fall in one
       cycle)
   * - 15
     - at least one row corrected, one cycle behind the decode
   * - 16
     - at least one cell dropped for an uncorrectable row
   * - 17
     - pointer parity error that froze the buffer
   * - 18
     - 0, the buffer sends no control messages

Output module
-------------

``rsf_output_module`` connects the buffer's transmit FIFOs to the egress
ports by local port, gives the output arbiter the buffer's xoff directly and
drives ``xoff_o`` toward the control network from the same register. Its
``err_o`` is the buffer's, and ``ram_inject_i`` goes to the buffer unchanged.
``slot_i`` is not used.

The OM window is decoded on ``addr[15:12]``: 0 is the buffer, 1 the output
arbiter and 3 the egress ports with ``addr[10:8]`` the local port. Each unit
sees its own offset with the unit and port bits cleared. Any other unit code,
a port number of n or more, or ``addr[11]`` set for the ports answers with
``error`` one cycle later.

Packet build
------------

With ``PACKET`` = 1 the output module builds no egress ports. The buffer keeps
the cells of partial packets, hands descriptors to the reassembly unit of each
local port and reads rows by address for it. This build is described under
"Reads by address in the output buffer" in "Packet ports".

Verification
------------

``make BUILD=build/om unit-output_buffer`` runs ``dv/unit/output_buffer`` on
the full build. The testbench drives the 15 links with cells whose CRC comes
from zlib, acts as the eight egress ports and checks every delivered cell
against its own queue per source port, local port and class (data, tag, CRC
and order). A multicast cell puts one copy into the queue of each of its
ports, and unicast and multicast stamps are told apart within a queue. The
testbench keeps its own model of the multicast stamp check and its counters,
and checks on every cycle that each queue holds between count / 8 + 2 and
(count + 7) / 8 + 2 pages and writes at most two pages a slot. Its sources obey xoff with the worst-case delay of the
specification: a cell on the links in slot T is sent only if xoff was low in
phase 2 of slot T - 6. Runs start from random state. ``ROWS_ACCOUNTED`` is
read every 37 slots. ``drained_o`` must stay low while cell beats arrive and
must be high once every cell has left.

.. list-table::
   :header-rows: 1

   * - run
     - what it drives
     - result
   * - ``full1``, ``full2``
     - 15 cells a slot, all ports draining, xoff cycles, reset in mid-traffic
     - pass, 7.99 cells a slot delivered while every port is backlogged, no
       loss
   * - ``headroom``
     - all ports stopped, class and port thresholds out of reach
     - pass, 120 cells taken after xoff rose (headroom 135), no loss
   * - ``slow``
     - port 3 ready 25% of cycles and 20% of traffic toward it, port limit 600
     - pass, no loss
   * - ``errors``
     - CRC-bad, wrong-OM and two-port cells, multicast copies on a CM link or
       from another IM, damaged idles (one of them a marker start followed
       by idles), single and double bit flips in bank rows, 30% multicast on
       the direct links
     - pass, per-link counters exact, lost copies equal ``ECC_DROPS``
   * - ``overflow``
     - sources ignore xoff and all ports stop for half the run
     - pass, lost cells equal ``PLACEMENT_DROPS``, ``CELLS_WRITTEN`` exact
   * - ``mcast``
     - 60% of direct-link cells multicast with fan-out 1 to 8, every port
       ready a random 10% to 100% of cycles, redrawn every 250 slots
     - pass, 3,016 multicast cells as 13,689 copies, no loss, multicast
       counters exact
   * - ``overload``
     - every direct link sends a copy to all eight ports each slot its class
       allows, ports ready 30% to 100%
     - pass, queues up to 131 pages, two page writes in a slot at most, no
       loss
   * - ``order``
     - multicast stamps skipped, repeated late, restarted with a new epoch
       and wrapping past 65535, with 2% link faults
     - pass, 588 lost, 110 reordered and 33 resyncs, equal to the model
   * - ``sparse``
     - direct link 0 sends one source's copies every slot for 34,000 slots,
       and the last port is in the set only after more than 33,000 stamps
     - pass, no loss, no reorder and no gap counted
   * - ``inject``
     - 40 single and 20 double row requests on ``ram_inject_i`` under
       unicast load
     - pass, ``ECC_CORRECTED`` 40, ``ECC_DROPS`` 20, 20 cells lost
   * - ``pointer``
     - one pointer request under mixed load, sources stopped until the
       freeze and then sending without regard to xoff, then a reset and a
       clean run
     - pass, frozen, one parity error and one fatal pulse, every row sent
       before the freeze written, 765 placement drops for the 765 rows sent
       after it
   * - ``sync``
     - 30% of the good unicast items on the direct links sent as sync
       markers, ports ready 30% to 100%
     - pass, 2,503 markers delivered in their flows with the marker bit, no
       loss, ``CELLS_WRITTEN`` exact

The unit test does not build the layout configuration, which is only linted.
Free rows bunched in a few groups arise in the overflow run, where groups fill
to zero at different slots, but no run forces a chosen bunching.
