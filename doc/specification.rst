raspberry-sf specification
==========================

raspberry-sf is a 64-port memory-space-memory cell fabric on one clock. Eight
input modules (IM) of eight ports buffer cells in virtual queues per output
module (OM) and class. Eight OMs buffer cells per output port. Every IM has a
direct link to every OM, and up to seven bufferless central modules (CM) carry
bulk unloads, in which one IM sends up to seven extra cells to one OM in a slot.
We follow the modified MSM Clos structure and its distributed arbiters as given
in "Packet Dispatching Scheme Employing Distributed Arbiters for Modified MSM
Clos Switching Fabric" (Kleban), sections on the modified MSM architecture and
the dispatching scheme. Its notation is kept: k modules, n ports per module,
m - 1 CMs, and y CMs in service.

This document gives the system rules and the boundaries between units. Each
unit has its own unit document for its inside. What is seen at the ports and
registers is in "raspberry-sf interface".

Sizes
-----

Every size comes from ``rsf_pkg::rsf_cfg_t``. Struct fields in ``rsf_pkg`` are
sized for the full build and a smaller build leaves their top bits zero.

.. list-table::
   :header-rows: 1

   * - build
     - modules (k)
     - ports per module (n)
     - CMs
     - IM and OM buffer cells
     - groups
     - rows per bank
   * - full (``RSF_CFG_FULL``)
     - 8
     - 8
     - 7
     - 2,048
     - 8
     - 256
   * - layout (``RSF_CFG_LAYOUT``)
     - 4
     - 4
     - 3
     - 256
     - 4
     - 64

Port p belongs to module p / n and is local port p mod n there. IM i holds
ports i*n to i*n + n - 1, and so does OM i on the output side.

Slot and phase
--------------

A cell is four 256-bit beats, so a slot is four cycles. ``rsf_slot_timer``
gives every unit the phase (0 to 3) and a 16-bit slot number that advances at
phase 0. All settings that act "at a slot boundary" change in the cycle of
phase 0 and hold for the whole slot. Links carry beat b of a slot's cell in
phase b.

Slot pipeline
-------------

A cell sent on the links in slot T goes through these steps.

.. list-table::
   :header-rows: 1

   * - slot
     - phase
     - step
   * - before T-5
     - any
     - Ingress receives the cell, the IM writes it to a bank group and links
       it to its queue, and reports the enqueue to the input arbiter
   * - T-5
     - 0
     - Direct-link fill for slot T from the per-queue counters (PV), then
       requests on lane 1
   * - T-5
     - 1, 2, 3
     - Grant, accept (PV reserved), confirm of iteration 1
   * - T-4
     - 0
     - Lane 1 confirm reaches the IM. Lane 2 requests of iteration 2 for slot
       T, when enabled
   * - T-4
     - 1, 2, 3
     - Grant, accept, confirm of iteration 2
   * - T-3
     - 0
     - Lane 2 confirm reaches the IM
   * - T-3
     - 1
     - The input arbiter hands the slot plan for T to the input buffer
   * - T-3
     - 1 to 3
     - Read plan: the input buffer binds cells to the links in service and
       assigns bank-group starts. Cut cells are credited back to PV
   * - T-3, T-2
     - 3 to 2
     - Bank reads start, from phase 3 of T-3 to phase 2 of T-2, so that the
       last beat is decoded in time for the CM setup in phase 3 of T-1
   * - T-1
     - 0 to 3
     - Last bank reads, SECDED correction, stamps, CRC. Every transmit buffer
       holds its whole cell with its ECC verdict before T. In phase 3 each CM
       link carries the setup message for T
   * - T
     - 0 to 3
     - Links carry the cell. The CM crossbar follows the setup messages
   * - T
     - 2 to 3, T+1 0 to 1
     - OM input sees the 15 arrivals of slot T, two cycles late on every path
   * - T+1, T+2
     -
     - OM CRC check, write plan and writes, enqueue to port queues
   * - T+2 on
     -
     - OM read into the port's transmit FIFO, egress checks, AXI4-Stream out

The zero-load latency from ingress last beat to egress first beat is about
13 slots against the limit of 16. A unit can add a stage where timing
needs it, provided the order of the steps holds and the xoff headroom below is
recomputed.

Mode and iteration changes (``CTRL``) apply to matches whose iteration 1
starts at or after the slot boundary where the change takes effect. A match in
flight finishes with the settings it started with.

Counter pipeline
----------------

Decisions are counts, and cells are bound to links only at the read plan, in
slot order. The input arbiter keeps PV per unicast queue, the cells and
multicast markers queued and not committed. The class sums of PV used by the
phase 0 requests are registered at the end of phase 3, which changes no value.

All PV updates of one IM follow a fixed order inside the slot.

.. list-table::
   :header-rows: 1

   * - phase
     - step
   * - 0
     - Confirms due in this phase commit their reservations, and
       reservations with no valid confirm are returned. The fill for slot S+5
       reads PV with those returns and takes one cell per OM. Lane 1 requests
       for S+5 are made on PV less the fill. Lane 2 requests for S+4 are made
       on the same counts by IMs that accepted nothing on lane 1 for S+4
   * - 1
     - OMs grant
   * - 2
     - The IM accepts, lane 2 (slot S+4) first and then lane 1 (slot S+5)
       against what remains, and reserves the accepted cells by decrementing PV
       in this cycle. Cells are reserved from the class 0 queue first
   * - 3
     - OMs confirm. The input buffer reports the cells it linked into each
       queue during the slot (``enq_counts``) and the cells the read plan of
       this slot cut (``credit``), and both are added to PV at the end of the
       phase

Iteration 2 for slot T runs under the y, mode and iteration settings of slot
T-5, so both arbiters keep those settings for one more slot. An OM takes part
in iteration 2 for T only if it sent no iteration-1 confirm for T. With y = 0
nobody requests in either mode. In eager mode an accept reserves min(PV, y)
from the PV left at that moment, and in threshold mode it reserves y or
declines. Only a lane-1 grant can be declined, because lane 2 reserves first.
The read plan runs in phase 1 or later, after both lanes' commits, and cuts a
run at its first unreadable cell, crediting back that cell and every cell
after it.

So a cell is never committed twice and PV never goes below zero. Because every
update falls on a known phase, the arbitration model in the testbench can
follow the RTL slot by slot and compare the matchings exactly. The protocol
models ("Protocol models") check these rules at two IMs and two OMs.

Arbitration
-----------

Each slot the fill takes one cell per OM for the direct link without
arbitration, class 0 before class 1. A multicast copy is counted as a cell of
its OM's unicast queue (see "Multicast"), so unicast and multicast of one class
share the direct link in arrival order. Requests are made on the counts left
after the fill, over the classes whose OM is not in xoff.

While OM j is out of service (``mask.om``), the fill of IM i for OM j takes a
discard instead: one cell a slot from class 0, or from class 1 when class 0 is
empty, whatever the xoff and the direct link. The plan for the slot carries it
with ``direct_drop[j]`` set, and the read plan of that slot removes the head of
the queue and frees its row without sending it. The cell is counted in the
input buffer's ``OM_DROPS`` when its row is freed. A discard that finds no
head in the front is credited like a cut cell.

- Threshold mode: IM i requests OM j when PV(i,j) >= y, and the match carries
  y cells on the CMs.
- Eager mode: IM i requests with any backlog and sends min(PV, y) in the
  3-bit count. The OM grants a request with count y first, round-robin, else
  the largest count with round-robin tie-break.
- Direct link (i,j) out of service: the pair requests with any backlog in
  both modes, and the match carries min(PV, y).
- With y = 0 nobody requests.
- An OM with every class in xoff grants nothing.

A lane 2 match for slot T is made one slot after the fill for T, so its OM may
have no direct cell in T (the fill found nothing open in T-5). Its cells still
go on the CMs only, and the direct link carries only what ``direct_valid``
plans.

The OM grants one request per iteration from its grant pointer, the IM accepts
one grant from its accept pointer, and the OM confirms the accepted grant. The
IM transfers only on a valid confirm. Both pointers move one beyond the partner
on a confirmed iteration-1 match only.

Control network
---------------

``rsf_control_network`` carries request, grant, accept and confirm between
every IM and OM pair, on two lanes, with one register per hop. Every message
has a valid bit and even parity over all its fields (``rsf_req_msg_t``,
``rsf_ack_msg_t``). A message whose parity fails is discarded and counted, and
its receiver treats it as absent.

- A lost request or grant leaves both sides unmatched.
- A lost accept means no confirm, and both sides stay unmatched.
- A lost confirm leaves the OM reserved and idle for the slot, and the IM
  returns its reservation and sends nothing.

xoff from each OM to every IM, per class, rides the same network with parity
(``rsf_xoff_msg_t``), and a message whose parity fails reads as xoff on every
class.

The error injector can flip the parity of one message of a chosen kind, lane
and pair as it is registered in the network. The receiver then sees exactly
the lost message of the list above.

Unit boundaries
---------------

Signal names below are the port names of the units. Arrays of ports are
indexed by local port (0 to n-1), by OM (0 to k-1), or by link.

Ingress port to input buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ingress port presents one whole cell (``rsf_ib_cell_t``) on
``cell_valid``/``cell_ready``. A multicast cell carries the port map of its
group, looked up once at ingress with the OMs and direct links out of service
removed. The cell is held until the input buffer takes it.
The input buffer takes at most one cell per port per slot and takes a valid
cell within one slot, unless the queue tails that the cell would enter are
full (see "Buffers"). The ingress port decides on a cell once it is complete
and checked, and pulses ``admit`` when it admits a cell that it will hand on.
The input buffer counts the cell against the port from that cycle
(``rsf_ib_occupancy_t``). Admission allows for all n ports admitting in one
cycle and for occupancy that lags by two cycles, so a taken cell always finds a
free row. A multicast cell is admitted only while ``mcast_cells`` of the
occupancy (multicast cells linked and not yet freed) is below
``ib_cells / 8 - 2n - 8``, so an IM never holds more than ``ib_cells / 8``
multicast cells and the page RAM has room for their markers. In the packet
build ``mcast_cells`` counts the cells of a multicast packet from the cycle
the packet closes, not the cells of open packets, because an open packet
whose cells counted could fill the limit and never be admitted to its close.
The n open packets can then add up to nM cells beyond the limit. The
admission rule is in "Ingress ports, multicast table and egress ports".

Input buffer and input arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``enq_counts`` (``rsf_queue_counts_t``): entries linked into each queue
  during the slot, valid in phase 3 only. Queue q is OM * 2 + class for
  unicast and 16 + class for multicast. A unicast queue's count includes the
  markers of multicast cells. The input arbiter keeps no PV for the multicast
  queues.
- ``plan_valid``, ``plan`` (``rsf_plan_t``): one cycle at phase 1 of slot T-3,
  the plan for slot T. ``direct_valid[j]`` with ``direct_cls[j]`` says the
  direct link to OM j carries one cell of that class, or a multicast copy when
  the head of that queue is a marker. With ``direct_drop[j]`` the head is
  discarded instead (OM out of service). ``direct_mcast`` is always zero. ``bulk_valid`` with
  ``bulk_om`` and ``bulk_count`` says how many cells of each class go on the
  CMs.
- ``credit_valid``, ``credit`` (``rsf_queue_counts_t``): one cycle at phase 3
  of slot T-3, the cells of the slot T plan that the read plan cut.

The read plan binds, for each OM, the run of the class 0 queue first and then
class 1. A run is the direct cell (when the fill took that class), then the CM
cells, on the CMs in service at the read plan in index order. The run is cut at
its first cell that cannot be read (bank group without a free start, or no link
left in service). A cut cell stays at the head and is credited back.

Input buffer to transfer
~~~~~~~~~~~~~~~~~~~~~~~~

The bank read stream and the transmit buffers lie between these two units
inside the IM and are described in "Input buffer" and "Transfer stage".

Transfer to links
~~~~~~~~~~~~~~~~~

Each IM drives k direct links (``rsf_link_beat_t``, by OM) and one link to each
CM. Beat 0 carries the tag (``rsf_tag_t``) in ``side``, beat 3 carries the
CRC-32 in ``side[31:0]``, and beats 1 and 2 carry zero side. An idle beat has
``kind`` = ``LINK_IDLE``, ``data`` = ``IDLE_DATA`` and ``side`` = ``IDLE_SIDE``.
Any other combination is a link error. In phase 3 of slot T-1 each CM link also
carries a setup message (``rsf_cm_setup_t``) naming the OM of the cell it will
carry in slot T. The setup is sent only when a cell is bound to that link.

A multicast copy's tag has ``mcast`` = 1, ``dest_om`` = the OM of its direct
link, ``dest_ports`` = that OM's n bits of the stored port map (local port l in
bit l), ``cls``, ``src_port``, ``group``, ``epoch`` and ``seq`` from the
multicast stamp of its source port, OM and class. Every other field is as for
unicast.

The CRC is zlib's crc32 over the 8 tag bytes (low byte first) followed by the
128 cell bytes (beat 0 to beat 3, each low byte first). It is made once, at the
transfer stage.

Central module
~~~~~~~~~~~~~~

A CM registers its inputs and its outputs, so a beat leaves two cycles after it
arrives. The direct links are delayed by two registers in the top level, so
the OM sees beat b of slot T's arrivals in phase (b + 2) mod 4 on every link.
The CM sets its crossbar for slot T from the setup messages. A setup with bad
parity drops that input's cell. Two setups for one output drop both cells.
Either drop is counted and the output carries idles. Every setup with bad
parity, sent with a cell or not, is also counted and reported to the fault
manager as a message event. The CM checks the CRC and
the tag's ``dest_om`` against the setup, and a cell that fails either leaves
with its CRC inverted, so the OM drops it as a CRC error.

Links into an output buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each OM has k + CMs input links: index 0 to k-1 are the direct links from IM
0 to k-1, and index k + c is CM c. The OM takes a slot's arrivals per source
IM (from the tag's ``src_port``), in link order: direct first, then CMs by
index.

A unicast tag must name this OM and exactly one of its local ports. A
multicast tag must name this OM and at least one local port, and it must come
on the direct link of the IM that holds its ``src_port``. A cell with a good
CRC that breaks these rules is dropped and counted as a wrong-OM drop.

Output buffer to egress port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each OM feeds its n egress ports with beats on ``beat_valid``/``beat_ready``:
256 data bits, 64 side bits (tag on beat 0, CRC on beat 3) and ``beat_last``
on beat 3. The output buffer keeps a four-cell transmit FIFO per port and reads
ahead. Four cells are needed because a read takes 9 to 12 cycles from its plan
to its first beat and a FIFO entry frees only when its last beat leaves. Every
copy of a multicast cell is read separately into its port's FIFO, and its tag
keeps the full local port set.

Output buffer to arbiters
~~~~~~~~~~~~~~~~~~~~~~~~~

``xoff[class]`` from each output buffer goes to its output arbiter and, through
the control network, to every input arbiter. It applies to unicast and
multicast cells of that class alike.

Settings and masks
~~~~~~~~~~~~~~~~~~

``rsf_regs`` drives ``rsf_ctrl_t`` and the fault manager drives ``rsf_mask_t``.
Both change only at phase 0. Units sample them where their step runs. The fill
and requests use the mask of slot T-5, the read plan the mask of slot T-3.
The fault manager clears a mask bit on its own for a link trip and for the
length of a CM or OM restart. It also drives one service bit per IM
(``im_active``), which is 0 while that IM is being restarted. An IM out of
service is given its own copy of the mask with no OM, direct link or CM in
service, and every other unit gets the mask as it is.

Register bus
~~~~~~~~~~~~

Each unit with registers has a slave port of type parameters ``reg_req_t``
and ``reg_rsp_t`` (default ``rsf_reg_req_t`` and ``rsf_reg_rsp_t``).
``rsf_regs`` raises ``valid`` for one cycle and the unit answers with
``ready`` exactly one cycle later. The multicast table is the one exception.
It holds an access that arrives during its clear after reset and answers in
the cycle after the clear ends. A unit held in its own reset does not
answer, so the access ends with ``pslverr``. A counter is 32 bits, saturates at all
ones, and is cleared by a write of any value. A read returns the value before
any increment in the same cycle. A clear and an increment in the same cycle
leave the counter at one.

Port timing
~~~~~~~~~~~

Every unit is synthesized and timed on its own at the 2.2 ns clock. An output
that feeds another unit must arrive within 440 ps of the clock edge, and the
receiver has the remaining 1,760 ps, setup included, for its input cone. The
output must also hold its old value until 100 ps after the edge, which is what
every receiver's hold repair assumes. The unit constraints check both after
layout, against the launching flops' real clock. Outputs that leave the die
(the cell and packet ports, APB and interrupt) have no receiver on the die and
are timed to the interface instead: valid 440 ps before the next edge.

The ingress port's tready follows the input buffer's take in the same cycle
and is timed as a die output, which it is in the cell build. In the packet
build the segmenter takes two flopped parts of that ready and the take
instead, and forms the ready in its own input cone.

The messages of the arbitration round are split differently. An arbiter
works out its request, grant, accept or confirm in the cycle the message it
answers arrives, and the one register of each hop is in the control network.
A register in the arbiter would add a cycle to every hop, and the round would
no longer fit in one slot. We therefore split the path from a network
register through an arbiter to the next network register as below. An
arbiter has 1,250 ps from a message input to a message output.

.. list-table::
   :header-rows: 1

   * - sender ports
     - receiver ports
     - sender budget (arrival after the edge)
     - receiver budget
   * - control network ``om_req_o``, ``im_gnt_o``, ``om_acc_o``,
       ``im_cnf_o``, ``im_xoff_o``
     - output arbiter ``req_i``, ``acc_i``, input arbiter ``gnt_i``,
       ``cnf_i``, ``xoff_i``
     - 350 ps
     - 1,850 ps
   * - input arbiter ``req_o``, ``acc_o``, output arbiter ``gnt_o``,
       ``cnf_o``
     - control network ``im_req_i``, ``im_acc_i``, ``om_gnt_i``,
       ``om_cnf_i``
     - 1,600 ps
     - 600 ps

Every other port of these three units keeps the 440 ps budget, the input
arbiter's ``plan_valid_o`` and the phase inputs included.

The link injection (``rsf_link_inject``) is an XOR on the wire of every link
and has no register, so it gets 200 ps of the sender's 440. The link outputs
of the transfer stage (``direct_o``, ``cm_o``) and of the central module
(``out_o``), and the link controls of the fault injection (``link_*_o``,
``cm_fail_o``, ``cm_silent_o``), must arrive within 240 ps, and the link
injection's inputs are timed from 240 ps.

The fault manager also gives the ingress ports the value its masks and
``im_active`` take at the next edge (``mask_next_o``, ``im_active_next_o``),
so that an ingress port can register its path and usable sets and keep the
service mask out of its ``admit_o``. That value depends on the phase and on a
restart written in the same cycle, and the ingress port only registers it,
so this boundary is split at 1,300 ps: the fault manager's output delay is
900 ps and the ingress port's ``mask_next_i`` has an input delay of 1,300 ps.

Buffers
-------

Both buffers use one organization. A cell address is a group and a row. Each
group is four single-port banks (``rsf_ram_sp``), one per beat. An access in a
group starts on any cycle and walks banks 0 to 3 on four consecutive cycles, so
a group takes one start per cycle. A bank row holds the beat, a 64-bit
sideband and SECDED over both (``ROW_W`` bits). The IM sideband is the cell
meta in bank 0 and the multicast port map in bank 1. The OM sideband is the tag
in bank 0 and the CRC in bank 3.

Reads are planned first and writes take the remaining starts. A write goes to
the group with the most free rows among those with a free start. Queues are
linked lists of pages of eight cell addresses, with the head page, the tail
page and a prefetched next page of every queue in registers. The IM has one
page RAM for its 18 queues and writes one page a cycle. In the full build eight
multicast cells to every OM bring 72 queue entries a slot, more than the 32
that the page RAM takes, so the IM takes a cell only while the tails of its
queue and of its marker queues have room, and holds it at the ingress port
otherwise. The OM has one page RAM and free list per port and class, each sized
for the whole buffer, because both classes of a port can complete a page in the
same cycle. A queue takes at most one copy of a row, so it never needs more
pages than the buffer has cells, and it writes at most two pages a slot (15
arrivals), also under multicast overload.

The OM stores a multicast cell once, links its address into the queue of
every port in its tag, and gives the row a reference count equal to the
number of those ports. Each copy is read on its own, and the row returns to
its free list at the start of the read that takes the count to zero. A
unicast row has a count of one. Pointers carry parity, and a pointer parity
error freezes the buffer and raises a fatal error. A queue head whose address
fails parity is not read.

In every buffer free rows plus rows in use equal the capacity, at every slot
boundary. In the IM a row in use is a queued cell. In the OM the rows in use
are the queued copies plus the copies dequeued and not yet read, less the
copies beyond the first of every row in use. Markers are queue entries, not cells. The IM page RAM holds
``ib_cells / 8 + 36 + (ib_cells / 8) * k / 8`` pages, the last term for the
markers of the multicast cells it may hold. The packet build adds ``nMk / 8``
pages for the markers of the multicast cells counted beyond the limit (20 in
the layout build, 664 in the full build).

Integrity and order
-------------------

Stamps are applied at the transfer stage, 16 bits per source port, output port
and class for unicast, and per source port, OM and class for multicast copies.
The tag carries a four-bit epoch per IM (``EPOCH_W``), an input of the IM kept
by the fault manager outside the IM's own reset, which advances on each IM
restart. The egress port checks unicast per source and class (2 x 64 contexts): a stamp
ahead of the expected one counts the gap as lost, a stamp behind it counts one
reordered cell, and a change of epoch resynchronizes the context without a
count. The first cell of a context after reset sets it.

Every cell leaves exactly once on the right ports, or is counted as dropped
with its reason. Order holds per source port, output port and class. No link
carries two cells in a slot.

OM xoff and headroom
--------------------

xoff per class asserts when class occupancy reaches ``OB_XOFF_ON`` or any
port's occupancy reaches ``OB_PORT_XOFF_ON``, and clears when class occupancy
falls to ``OB_XOFF_OFF``. Class occupancy counts rows, so a multicast cell
counts once, from its write until the read of its last copy starts. Port
occupancy counts the copies in that port's two queues. Its reset values leave headroom for every cell that
can still arrive after it asserts. A cell is counted in the occupancy once it
is linked to its port queue, two slots after its link slot. When the count
reaches a threshold in phase 1 of slot S-2, xoff rises in phase 3, and
decisions made in phase 0 of S-1 still miss it. Counting from the decision
that missed it to the last linked arrival gives a window of nine slots, so 135
cells in the full build (15 a slot) and 63 in the layout build (7 a slot). The
output buffer also forces xoff on both classes when its free rows fall to the
window's cells or any group has four free rows or fewer per slot of the window
(36 rows), so no threshold setting can overflow it. The unit section gives the
reset values of the thresholds.

Multicast
---------

The ingress port looks up the group's 64-bit port map once, removes the OMs
and direct links out of service, and stores the map with the cell in bank 1's
sideband. The OM set of the cell is the OMs with a port in the map. Each copy's
tag carries the local ports of its OM in ``dest_ports``, so the OM needs no
table of its own and a group rewritten while a cell waits changes nothing for
that cell. Multicast copies travel only on direct links.

Order per source port, output port and class holds for unicast and multicast
together. A multicast cell is linked into the multicast queue of its class
(queue 16 + class) and leaves a marker in the unicast queue of every OM in its
set, in the same cycle and in arrival order. A marker carries the address of
its cell and the cell's arrival number in its class. Markers are counted in PV
like cells, so the fill, xoff and class priority treat a copy exactly like a
unicast cell of that queue.

Every multicast cell owes a copy to each OM of its set until that copy is sent
or given up. The copy toward OM j is read when its marker reaches the head of
queue (j, class), whatever the other copies of the cell and the other
multicast cells of the class are waiting for. The read plan handles a marker
at a queue head as follows.

- The copy is still owed and the direct link and the OM are in service (live).
  When the marker is the first item of the class run on the direct link of
  that OM (a fill, or the first bulk item with the direct link in service),
  the copy is read from the cell's row and sent on that link, and the marker
  leaves the queue.
- The direct link or the OM is out of service at this read plan, or the copy
  was given up, or its cell has left (stale). As the first item of a run the
  marker leaves the queue with nothing sent. A copy that was still owed is
  given up then and counted in ``MC_NO_PATH``.
- Otherwise, or when it is not the first item of its run, the run is cut
  before it.

A marker that is taken ends its run, and the cells after it are credited. A
copy of a cell that does not head its multicast queue is a bank read of its
own, placed in its run like a unicast cell and cut like one when its group has
no start left. Its row is not freed.

The multicast queue keeps the cells for their release, in arrival order. Its
head leaves, and its row is freed, once it owes no copy. The copies that the
head still owes and sends in a slot share one bank read, which also frees the
row when they are the last, and a head whose last copies were sent earlier
takes a read that only frees its row. That read is placed first in the read
plan, before any other, so it never lacks a start (at most one per class, two
per slot).

The OM checks multicast stamps per source port and class at its input, on
every copy with a good CRC and tag, before placement. Every stamp of such a
sequence reaches the OM on one direct link, so the check does not depend on
which ports a copy names. With d = (stamp - expected) mod 2^16, d from 1 to
2^15 - 1 counts d lost cells, d of 2^15 or more counts one reordered cell and
leaves the context, and a change of epoch resynchronizes the context without
a count. The OM then stores the cell once, with a reference count, and
appends its address to the queue of every port in its tag. The egress port
checks CRC and route of every copy but not its stamp. A copy lost after the
OM input (placement, uncorrectable row, egress CRC, stall) is counted only
by the counter of its reason.

At every read plan the OMs of a head whose direct link or OM is out of service
(mask of that slot) are removed from its owed set, each removed copy is counted
in ``MC_NO_PATH`` of the input buffer, and its marker becomes stale. So a head
waits only for copies toward OMs in service, and each of those is sent once
its marker reaches the head of that OM's class queue. A copy is given up and
counted once, either at its marker or at the head, never both.

Paths that leave service are counted in one of two places, never both.

- At the ingress lookup, OMs and direct links out of service are taken out of
  the map without a count. Only a cell whose map becomes empty is counted, once
  per cell, in the ingress port's ``NO_PATH``.
- At the read plan, ``MC_NO_PATH`` counts one per cell and OM whose copy is
  given up, at its marker or at the head, whatever the number of that OM's
  ports in the map.

A scoreboard that follows copies per output port must therefore count a
removed copy once per cell and OM. Both counters are reason counters for the
no-path drops of the fabric.

A copy toward an OM in xoff for its class waits, because its marker is not
taken while that class is in xoff, like unicast. Copies of the same cell and
of later multicast cells to other OMs go on in their own slots, and unicast to
other OMs is not held back. Only the rows wait: the cell, and the multicast
cells of its class behind it in the multicast queue, keep their rows until its
copy is sent. They count against the multicast admission limit, so a long
xoff can stop multicast intake at the ingress ports, and it does not stop
unicast intake. The wait lasts as long as the xoff and no longer, because xoff
clears when the OM drains, a stalled egress port is dropped after
``STALL_SLOTS``, and an OM taken out of service is removed from the set.

Loss accounting
---------------

Cells dropped before the stamp (header, destination, framing, no path,
uncorrectable ECC in the IM, a discard toward an OM out of service) are counted
only by their reason counters. The multicast copies removed at the read plan
(``MC_NO_PATH``) are counted the same way. A cell
lost after the stamp shows as a gap at its checker, and the gap count is the
single count of such losses. The per-hop counters (CM CRC, OM CRC, link
errors) say where a loss happened and are not added to it.

A gap is counted only against a context the checker holds. The first cell
of a context after a reset sets it without a count, so cells a flow loses
ahead of its first checked cell after that reset show no gap and are counted
only at the hop that dropped them. The gap counts therefore add up to the
losses after the stamp only for flows that had a cell checked before each
loss.

An injected error is lost or counted like the real error it stands for, so
the same rule holds under injection. The injector's own count (``INJ_DONE``)
says how many hits were made. A link hit shows in the per-hop counters of
the links it crosses, ``LINK_ERRORS`` and ``CRC_DROPS`` of the OM input link
and, for an IM to CM link, ``LINK_ERRORS`` and ``CHECK_FAILS`` of the CM
input. The counts of each hit are given under Error injection in
"raspberry-sf interface".

A gap is seen only when a later stamp of the flow arrives. To count a trailing
loss, the transfer stage sends a sync marker with the flow's next stamp on the
idle direct link, and the stamp counters are kept through an IM restart
(``keep_rst_ni``).

- A unicast flow (source port, output port, class) is pending from the slot
  in which one of its cells is sent on a CM link until one of its cells is
  sent on the direct link or its sync marker is sent. A CM cell sent in the
  same slot as a direct cell of its flow has the later stamp, so the flow
  stays pending.
- A flow is owed a marker when it is pending in the slot in which a CM
  leaves the service mask, or when one of its cells is sent on a CM link in
  that slot or in the four slots after it. Those are the slots in which cells
  already bound to the CM can still be sent. A flow is also owed a marker
  when it stays pending through a whole age period of 1,024 slots with no
  cell of it sent on a CM link. The periods follow each other from the IM's
  own reset. Both builds follow this rule. In the packet build the
  reassembly timeout also discards and counts a packet whose last cells
  were lost. A cell of the flow on the direct link, or its marker, ends the
  debt.
- In a slot in which direct link j carries no cell and no copy, and the
  direct link and OM j are in service, the IM sends one sync marker for a
  flow toward OM j that is owed one. The flows of OM j are numbered by source
  local port, then destination local port, then class, and the marker goes to
  the first owed flow after the one that had the last marker on that link. A
  cell withheld for an uncorrectable error leaves its link free for a marker.
- The pending and owed flows are cleared by the IM's own reset. A marker sent
  after it would carry the new epoch and change nothing at the egress.
- A sync marker is four beats of kind ``LINK_SYNC`` (``2'b11``) with
  ``data`` = ``IDLE_DATA``. Beat 0 carries the flow's tag in ``side`` with
  ``seq`` = the stamp its next cell will take (the counter is not advanced),
  ``mcast`` = 0 and ``group`` = 0. Beats 1 and 2 carry zero side, and beat 3
  carries the CRC-32 over the tag and the four data beats, as for a cell.
- The OM drops a sync marker with a bad CRC or a bad route like a cell and
  counts it by the same reason. A good one is stored in a row and linked into
  the queue of its port and class behind the cells already there, like a
  unicast cell with the marker bit set, and leaves nothing on the egress
  stream. It needs no headroom of its own, because a direct link carries a
  marker only in a slot in which it carries no cell.
- When it reaches the egress port, a stamp ahead of the expected one counts
  the gap as lost and sets the expected stamp, and any other stamp changes
  nothing.

A marker follows every CM cell of its flow in the OM queue, because it is sent
in a later slot and the OM links each slot's arrivals in order. A trailing
loss inside a CM that leaves service is counted once the direct link has had a
free slot for the flow's marker, at most one for each flow of that OM owed a
marker ahead of it. A flow whose direct link is out of service stays owed
until the link returns. A trailing loss on a CM that stays in service (a
single link error) is counted when a later cell of the flow arrives, or else
through the age rule, 1,024 to 2,048 slots after the flow's last CM cell and
once the direct link has had a free slot for the marker.

Markers are limited to the CM removals and to flows that went a whole age
period without a CM cell, because each one takes an OM row read and an
egress cell slot of its port. Sent for every pending flow whenever the
direct link is idle, they lowered delivered / offered at Bernoulli 0.9
uniform load from 0.9995 to 0.970 on the layout build. A flow sends at most
one age marker a period, so only flows slower than about one cell a period
send them. With the age rule, ``throughput_uniform`` (``make targets``, full
build, 20,000 slots at 0.9) delivers 0.99995 of the offered cells, as it does
without it.

Resets
------

The fabric reset (``rst_ni``, synchronized once) clears every unit. Besides
it, every CM, IM and OM has its own reset, which the fault manager holds
during a restart of that module. A module's own reset clears everything in
it, including its counters. The multicast table copy and the stamp counters
of an IM are kept through the IM's own reset, and so is the IM's epoch, which
the fault manager holds. An egress port keeps the cells in its two slots
through its OM's own reset (see "OM restart"). Each restart takes the module out of
service at a slot boundary, lets what is committed to it pass, drains or
discards what it holds with counting, holds it in reset for two slots,
releases it and puts it back in service at the next slot boundary. The slot tables are in the fault
manager section of "Top level, registers and fault manager".

A module's own reset comes from a reset gate, which asserts it in the cycle in
which the fabric reset or the fault manager's run bit falls and releases it on
the first clock edge after both are high. A module therefore leaves its reset
one cycle after the fault manager lets it go, three cycles before the slot
boundary that puts it back in service, and one cycle after the fabric reset
ends for the other units. The restart steps are unchanged by this cycle.

No port accepts a transfer while the logic behind it is in reset. While an IM
is in its own reset its ingress ports hold ``s_axis_tready_o`` low. While an
OM is in its own reset it takes no link beat and its egress ports offer no new
cell. A register access to a unit of a module held in reset ends with
``pslverr``.

CM restart
~~~~~~~~~~

- The CM leaves the service mask at the next slot boundary, so no read plan
  binds a cell to it from then on.
- Its mask stays cleared for four slots, the time the cells already bound to
  it need to leave it.
- It is held in its own reset for two slots. The reset clears its routes,
  counters and error outputs and drives idles on all its outputs.
- It is released, and it is back in the mask at the slot boundary after the
  release.

A CM reset acts on the CM alone. The IMs see only the mask change, exactly as
for a software mask write, and the OMs see idle beats on the CM's links, which
are not link errors. The CM has no port to the line cards.

IM restart
~~~~~~~~~~

An IM restart discards the cells the IM holds and counts each of them.

- From the first slot boundary the IM is out of service (``IM_ACTIVE``). Its
  ingress ports take no new cell, so ``s_axis_tready_o`` goes low once the
  cell in progress has ended, and it stays low until the IM is back in
  service. The IM itself sees a mask with no OM, direct link or CM in
  service. The rest of the fabric sees the usual masks.
- The IM then works by the existing rules for an OM out of service. It makes
  no requests, and cells already bound to its links still go out. Every fill
  takes a discard, one cell a slot per OM, counted in ``OM_DROPS``.
  Multicast copies are removed from their cells and counted in
  ``MC_NO_PATH``. Cells that wait in the ingress ports are dropped as no path
  and counted in ``NO_PATH``.
- This drain lasts ``ib_cells + ib_cells / 8`` slots (2,304 in the full
  build, 288 in the layout build). A full buffer of cells toward one OM
  needs ``ib_cells`` slots, and the rest is margin, so the IM holds no cell
  when its reset starts.
- The IM is held in its own reset for two slots. Its links carry idles, it
  sends no control message and no CM setup, and its epoch advances by one
  (modulo 16) when the reset starts.
- It is released, and it is back in service at the slot boundary after the
  release.

Software must read the IM's counters before its reset if it needs the
discard counts, because the reset clears them. The OMs and the egress ports
take the first cell of each flow from the restarted IM with its new epoch and
resynchronize their stamp contexts without a count, so the restart is never
seen as loss or reordering. Cells the IM discarded never got a stamp and show
no gap.

OM restart
~~~~~~~~~~

An OM restart loses no cell unless its buffer is frozen. The OM sends
everything it holds before its reset, and its egress ports keep the cells in
their slots through it.

- From the first slot boundary ``mask_o.om`` of the OM is 0, whatever
  software writes. The IMs then discard the cells queued toward it (counted
  in ``OM_DROPS`` per IM), the ingress ports drop new unicast cells to it as
  no path, and multicast copies toward it are removed (``MC_NO_PATH``).
  Cells already filled or matched for it are sent up to four slots later.
- The OM keeps writing what arrives and sending its queued cells to its
  egress ports. The drain ends at the first slot boundary, eight slots or
  more after the first, that follows a whole slot in which the OM was empty.
  The OM is empty in a cycle when no link brings it a cell beat, its buffer
  holds no row and no read, and its transmit FIFOs and egress ports hold no
  cell. An egress port stalled by its line card drops its cells after
  ``STALL_SLOTS``, as in normal operation, and counts as empty once declared
  stalled. The cells it still holds for the line (at most two) are kept
  through the reset. With ``STALL_SLOTS`` at 0 and a port held by its line
  card, the drain does not end. A slot in which the buffer is frozen by a
  pointer parity error also ends the drain, and the cells still in the OM,
  but those in the slots of its egress ports, are then lost.
- The OM is held in its own reset for two slots. Its egress ports offer no
  new cell in it. A cell on the line when the reset starts (its beat offered
  with ``m_axis_tvalid_o`` high, from beat 0 on) stays there: its beat is held
  until the line card takes it, in the reset or after it, and the cell leaves
  whole. The cell waiting behind it in the port is offered after the reset
  and leaves next, and both leave before any cell that reaches the port after
  the reset. A port declared stalled stays declared until
  ``m_axis_tready_i`` is seen high, and the wait it is in counts as one wait
  through the reset.
- It is released, and it is back in service at the slot boundary after the
  release.

The reset clears the OM's multicast stamp contexts and the egress stamp
contexts. The first cell of every context after the reset sets the context,
so nothing is counted.

Packet variant
--------------

The packet variant (``rsf_fabric_pkt``) is the same core
(``rsf_fabric_core``, which the cell top instantiates too) behind 64 packet
ports of 128 bits each way, carrying packets of 64 to 9,216 bytes at 50 Gb/s.
A segmenter at each ingress port cuts a packet into cells of 112 payload
bytes and feeds them to the port's cell ingress logic. Reassembly at each
egress port rebuilds the packets. The layout build carries packets of up to
1,024 bytes, so that its small output buffer holds the partial packets below.
M is the largest packet in cells, 83 in the full build and 10 in the layout
build.

Every cell header carries the segment fields (``rsf_seg_info_t``): a 16-bit
packet number per source port, the cell index, a last flag, the
payload bytes of the last cell and an abort flag. Order per source port,
output port and class already holds for unicast and multicast together, so
the cells of one packet reach each of its egress ports in index order unless
one is lost.

The IM sends a packet toward an OM only once the whole packet is in the IM.
Its input buffer keeps one open packet per ingress port outside the queues
and links all of its cells into their queue when the last cell arrives, with
the cells of one packet contiguous in the queue. A queue toward an OM then
holds whole packets, so between one IM and one OM at most one packet per
class is partly sent, unicast and multicast together. An OM therefore holds
at most 2k partial packets, packets with some but not all of their cells in
the OM, and at most 2kM cells of them (1,328 in the full build, 80 in the
layout build).

An OM keeps the cells of a partial packet in its buffer. The egress port
holds them as addresses in 128 contexts (source port and class) and reads
them by address when the packet is complete. A missing or repeated cell, an
index or length outside the limits, a cell that failed a check, the partial
bound or the timeout discards the whole packet, which is counted once with
its reason, and the next packet of the context starts clean. A cell that
fails its CRC at the OM input or a CM is dropped there and shows as a missing
cell. So a lost cell never yields a short packet. The egress port still
checks unicast stamps, so a cell lost after its stamp is counted as a gap
there as well, as "Loss accounting" asks.

A context is open from the descriptor of a packet's first cell to that of
its last, and an egress port takes one descriptor a slot while the OM writes
up to k + CMs cells a slot. A packet whose cells have all arrived can
therefore still be open at its port. The bound on partial packets above is
the one the xoff rules below rely on. It does not bound the cells in open
contexts, which are bounded per port instead. The OM keeps arrivals from one
IM in link order, so the queue of one port and class holds the packets of
each IM in the order they were sent. Without faults a port then has at most
one open packet per IM and class, at most 2k(M - 1) cells. The open contexts
of all n ports of an OM together can hold more than 2kM cells.

A held row counts in the class occupancy of the OM until its last copy is
read or released. The OM xoff cannot then deadlock on partial packets if
two conditions hold.

- The class occupancy at which xoff clears (``OB_XOFF_OFF``) is above the
  partial cells of one class (kM). The reset values give 1,785 against 664
  in the full build and 65 against 40 in the layout build.
- The occupancy at which the OM's own reserve forces xoff is above the
  partial cells of both classes (2kM). With the groups filled evenly the
  group reserve of 36 rows acts first, at about 1,760 rows against 1,328 in
  the full build and about 112 rows against 80 in the layout build.

Sixty-four sources each sending one packet of M cells to the ports of one OM
then all deliver, because whenever xoff is on the OM holds complete packets
that drain.

"Packet ports" gives the segmenter, the reassembly, their registers and the
interfaces of the input and output buffers in the packet build.

Error outcomes
--------------

.. list-table::
   :header-rows: 1

   * - error
     - outcome
   * - malformed header, bad destination, framing
     - dropped at ingress and counted per reason, before any buffer space is
       taken
   * - no path in service
     - dropped at ingress and counted
   * - single-bit error in a bank row (IM or OM)
     - corrected on read and counted
   * - uncorrectable bank row in the IM
     - the cell is dropped at the transfer stage before its stamp and
       counted, its link carries idles and its CM setup is not sent. When it
       heads a bulk run, the rest of the run still goes on its links, because
       the run was bound at the read plan
   * - uncorrectable bank row in the OM
     - the cell is dropped at the read and counted. For unicast its stamp gap
       is counted as a loss at the egress. A multicast copy is checked at the
       OM input, before the read, so its loss is counted only by this drop
       counter
   * - pointer parity error in either buffer
     - the buffer freezes, raises a fatal error and counts it. Recovery is a
       restart of that module (see "Resets"). An IM restart discards and
       counts what the IM holds. A frozen OM cannot drain, so its restart
       resets it without waiting, and the cells still in it, but those in the
       slots of its egress ports, are lost without a count of their own (the
       fatal event stands for them)
   * - control message with bad parity
     - discarded and counted by the receiving arbiter, and reported to the
       fault manager as a message event. A bad xoff reads as xoff on every
       class
   * - CM setup with bad parity, or two setups for one output
     - the CM drops the cells concerned and counts them. A bad setup is also
       counted with or without a cell and logged as a message event
   * - CRC or tag failure at a CM input
     - the cell leaves with its CRC inverted and is dropped by the OM as a
       CRC error, counted at both hops
   * - CRC failure at the OM or egress
     - dropped and counted per hop. The stamp gap is the loss count
   * - link beat that is neither a cell beat, a sync marker beat on a direct
       link, nor an exact idle
     - counted per link and reported to the fault manager, whose error-rate
       threshold can take the CM or direct link out of service
   * - flipped bit in a cell beat on a direct link or a CM to OM link
     - the OM drops the cell and counts it on that link as a CRC drop, as
       link errors, or both, by the bit hit. A side bit of beat 1 or 2 is a
       link error only, and the cell goes on. The stamp gap is the loss count
   * - flipped bit in a cell beat on an IM to CM link
     - the CM counts a check failure and inverts the CRC for a data, tag or
       CRC bit, or link errors for a kind or side bit. The OM then drops the
       cell as after a hit on a CM to OM link, except for a side bit of beat
       1 or 2, which the CM clears, so the cell goes on
   * - CM removed by software
     - it keeps forwarding the slots already read for it, so nothing is lost
   * - CM failing under load
     - its links show errors in every slot, so with the default window and
       threshold it trips at the end of its fourth errored slot s and is out
       of service from s + 2. The cells bound to it until then are lost and
       counted as gaps at their checkers, a trailing loss through the sync
       marker
   * - CM restarted by software
     - taken out of service first and reset only after its last committed
       slot, so nothing is lost
   * - IM restarted by software
     - intake stops, the cells it holds are discarded and counted by reason
       (``OM_DROPS``, ``MC_NO_PATH``, ``NO_PATH``), and its epoch advances
   * - OM restarted by software
     - the IMs discard and count the cells queued toward it, and the OM sends
       everything it holds before its reset, so nothing already in it is lost.
       An egress port its line card holds keeps its cells through the reset
       and sends them in order (see "OM restart")
   * - direct link taken out of service while its OM still gets bulk unloads
     - the pair requests with any backlog and its cells go over the CMs.
       Cells already bound to the link are sent
   * - multicast cell whose outputs include one in xoff
     - the copy toward that OM waits at the head of that OM's class queue,
       like unicast, and copies to other OMs go on (see "Multicast")
   * - multicast copy toward an OM or direct link out of service
     - given up when its marker is taken or when the cell heads its
       multicast queue, whichever comes first, and counted as a no-path drop
       (``MC_NO_PATH``)
   * - cells queued toward an OM out of service
     - discarded from the queue head one a slot per IM and OM, counted in
       ``OM_DROPS`` (see "Arbitration")
   * - egress port stalled by its line card
     - declared stalled after ``STALL_SLOTS``, and its cells are dropped and
       counted until tready is seen high
