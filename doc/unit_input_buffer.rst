Input buffer
============

Each IM holds one ``rsf_input_buffer``. It stores the cells of its n ingress
ports in n bank groups, links them into 2k + 2 queues, reports what it linked to
the input arbiter, and turns each slot plan into bank reads for the transfer
stage (see Transfer stage). The buffer and the transfer stage are one
pair, and their interface is internal to the IM.

The RTL is split by job:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``rsf_input_buffer``
     - top of the buffer, occupancy, freeze, registers
   * - ``rsf_input_buffer_write``
     - intake, write placement, free-row lists
   * - ``rsf_input_buffer_queues``
     - the 2k + 2 queues, page RAM, page free list, enqueue counts
   * - ``rsf_input_buffer_queue``
     - one queue
   * - ``rsf_input_buffer_plan``
     - read plan, top of its two stages
   * - ``rsf_input_buffer_plan_items``
     - plan stage 1, multicast heads, planned items and their pairs
   * - ``rsf_input_buffer_plan_accept``
     - plan stage 2, acceptance, read-start table, link plan, dequeue counts and credits
   * - ``rsf_input_buffer_banks``
     - bank groups, write data stages, SECDED encoders

Storage
-------

A cell address is a group and a row (``{group, row}`` in
``CELL_ADDR_W`` bits). A group is four ``rsf_ram_sp`` banks of
``CFG.ib_cells / n`` rows, one per beat, each row ``ROW_W`` bits: the beat in
bits 255:0, a 64-bit sideband in bits 319:256 and the SECDED check bits above.
The sideband of bank 0 holds the cell meta without the port map (bits 23:0 of
the sideband, ``{src_port, cls, mcast, dest_om, dest_lport, group}``), bank 1
holds the 64-bit port map and banks 2 and 3 hold zero.

An access started in cycle t uses bank b in cycle t + b, so a group takes one
start every cycle, read or write, in any mix.

Slot timing
-----------

The buffer runs on the phase from the slot timer. Its read window for slot T
is the four cycles from phase 3 of T-3 to phase 2 of T-2, so window cycle k
falls in phase k - 1. The same four-cycle frame is used for intake.

The start table is read through two one-hot window selects, one for the
starts of the current cycle and one for the next cycle's, which blocks
writes. Both are decoded from the phase a cycle ahead, which relies on the
phase stepping by one every cycle (``a_window_ahead``). In the first cycle
after reset the selects are not yet valid, but the start table is empty
then.

.. list-table::
   :header-rows: 1

   * - slot
     - phase
     - step
   * - T-3
     - 1
     - the plan for T arrives, stage 1 of the read plan (items of every run, multicast reads)
   * - T-3
     - 2
     - stage 2 (runs cut at full groups, starts of every run), start table written
   * - T-3
     - 3
     - ``credit`` out, link plan to the transfer, first read starts, dequeue
   * - T-2
     - 0 to 2
     - remaining read starts
   * - T-1
     - 2
     - last bank read returns to the transfer

The read plan takes phases 1 and 2 only. Stage 1
(``rsf_input_buffer_plan_items``) looks up the planned entries in the fronts
and registers them with their links and marker classes, together with the
multicast reads. Stage 2 (``rsf_input_buffer_plan_accept``) cuts the runs at
full groups and fills the start table, so ``plan_i`` only has to reach the
stage 1 registers. The pair flags registered with the items (which earlier
reads share a bank group, which singles copy one cell) are computed by
``plan_pairs`` in ``rsf_im_pkg``, and both stages take the group of an address
from ``group_of`` there. The per-OM arrays of both stages have k entries. We
start the reads one phase earlier
than the specification's pipeline table shows, because the transfer needs the
last beat decoded by phase 2 of T-1 to send or withhold the CM setup in phase
3.

Write placement
---------------

Intake
~~~~~~

The buffer takes at most one cell per port per frame (phase 3 to phase 2).
Placement decisions are made in phases 3, 0 and 1, each for a start in the
next cycle. ``cell_ready`` is the registered decision, so a port sees ready in
phase 0, 1 or 2, one cycle after its cell was placed. No write starts in phase
3, because the read starts of that cycle are written to the start table only
at the end of phase 2.

The placement does not read ``cell_i`` in the decision cycle. The queue,
class and multicast OM set of every presented cell are registered, together
with the tail flags that the cell needs (see Tail room), and a cell takes part
in decisions from the cycle after it is first presented. This relies on the
ingress port holding a cell until it is taken (``a_cell_held``). A cell
presented in phase 1 therefore waits for phase 3, and the next cell of a port
is seen one cycle after the previous one was taken. We accept that cycle
because the path from ``cell_i`` through the placement into the row counts did
not fit the clock.

A placed cell takes its row from the group's free list in the next cycle,
when its write starts, and its entry is linked into its queue in that same
cycle. The decision itself only claims a row of the group. We keep the row
hand-out and the enqueue out of the decision cycle because the placement of
four cells already fills it. The decision enable (phases 3, 0 and 1, buffer
not frozen) is registered a cycle ahead for the same reason.

In a decision cycle up to four pending cells move. Cells that have already
waited a decision cycle go first, then new ones, each group in port order.

Tail room
~~~~~~~~~

A pending cell takes part in a decision only when the tail of its queue is
open and, for a multicast cell, the tail of every unicast queue that gets its
marker is open too. Otherwise it is held. A held cell is not a mover, and the
decision cycle does not count toward its drop. It goes with the cells that have
waited once its tails open.

A tail is open when its entry count plus the entries linked in that cycle is
at most ``TAIL_CELLS - 2 * WRITES_PER_CYCLE`` (16). The flag is registered, so
a decision sees the tail as it was one cycle earlier, and its cells are linked
one cycle later, behind at most one more decision cycle of entries. The write
stage looks the flags up for the registered meta one cycle early, from the
queues' next flags (``tail_open_next``), which gives the same result as a
lookup in the decision cycle (``a_tails_ahead``). Each of
those adds at most four entries to a queue, so a tail never exceeds 24
(``a_tail_bound``).

The hold is needed for multicast. The page RAM takes one page a cycle, 32
entries a slot, and eight multicast cells to every OM bring 72 entries a slot
(eight cells and 64 markers). Once their fronts are full, the nine queues of
that class fill their tails faster than pages are written, so the intake of
such cells falls to about 3.5 a slot while the queues are backlogged. They
leave far more slowly than that, at most one a slot toward each OM, so over a
longer burst the admission limit still stops them first. Unicast alone brings
at most eight entries a slot and is held only when markers have filled the
tail of its queue. A held cell stays at its ingress port, which stops its line
card once both of its cell buffers are full.

Group choice
~~~~~~~~~~~~

A group is available when it has no read start in the target cycle and has a
free row. Movers are placed in order:

1. A mover takes the group after the one used by the previous cell of its
   queue, if that group is available, not taken by an earlier mover of the
   cycle, and has at most 8 rows fewer than the emptiest available group.
2. The remaining movers take the remaining available groups in order of free
   rows, most first, lower index first on a tie. The i-th such mover gets the
   i-th group.

A mover that finds no group waits. A cell that still finds no group in its
fifth decision cycle is taken and dropped (``cell_ready`` with no write). The
drop is counted, it releases the port's occupancy, and it happens only when
every available group was used in that cycle or all four movers were placed
(``a_drop_last_resort``). Admission keeps the buffer from running out of rows,
so a drop needs free rows bunched in groups that are busy with reads. Note
that with every group free of reads, any four consecutive decision cycles
offer at least eight starts.

Free rows
~~~~~~~~~

Each group hands out rows 0 to ``rows - 1`` from a counter after reset and
then rows from a FIFO of freed rows (``rsf_fifo``, each entry with even
parity). A row is freed in the cycle its read starts. A write in the next
cycle may reuse it, because the write reaches every bank one cycle after the
read.

Queues
------

The buffer has 2k + 2 queues: queue OM * 2 + class for unicast, then the
multicast queue of each class at 2k + class (``mq_place``). That is 18 queues
at full size and 10 in the layout build. Between units a queue keeps the
arbiter's number (``uq_index``, ``mq_index``), so ``enq_counts``, ``credit``
and the queue numbers of the write stage put multicast class c at 16 + c at
every size, and the counts of OMs that the build does not have are zero. An entry
is ``rsf_queue_entry_t``: cell address, source local port, multicast OM set
(zero for unicast), a marker flag and even parity. A multicast cell is linked
into its multicast queue and, in the same cycle, a marker goes into the unicast
queue of its class for every OM in its set. A marker holds the address of its
cell in its address field and the arrival number of the cell (11 bits,
counted per class) in its OM set and port fields. Up to
four entries enter one queue in a cycle, cells or markers. A queue holds:

- the front, 16 entries in registers (the head page and the prefetched next
  page), from which the read plan takes up to eight entries,
- the tail, up to 24 entries in registers,
- full pages in the page RAM between them, as a linked list.

The page RAM (``rsf_ram_1r1w``) has ``CFG.ib_cells / 8 + 4k + 4`` rows, plus
``CFG.ib_cells / 8 * k / 8`` rows for the markers of the at most
``CFG.ib_cells / 8`` multicast cells that admission lets in, each row eight
entries and a next-page pointer with parity. Every queue owns one spare page
(pages 0 to 2k + 1 after reset). A full tail page is written into the spare with
the next pointer set to a freshly allocated page, which becomes the new spare.
So a page is written once and never patched.

Entries move as follows, all from registered counts:

- With no page in the RAM and no refill in flight, tail entries move straight
  into the front as far as it has room.
- A tail with eight or more entries is written to the RAM when the RAM already
  holds pages of the queue or the front is full. One page is written per cycle,
  tails of 16 or more first, then round-robin.
- A front of eight or fewer entries with pages in the RAM reads one page (one
  read per cycle, round-robin) and appends it in the next cycle. The page goes
  back to the page free list.

Every update of a queue appends at the end of the front and tail, so the
entries that the read plan reads in phase 1 stay in place until the dequeue
at the end of phase 3.

Enqueue counts
~~~~~~~~~~~~~~

A cell is linked in the cycle after its decision. ``enq_counts`` in phase 3
of slot S holds the entries linked from phase 3 of S-1 to phase 2 of S, which
are the cells taken in phases 0 to 2 of S and their markers. It is zero in
other phases.

Read plan
---------

The plan for slot T arrives in phase 1 of T-3 and the read plan uses
``mask_i`` of that cycle.

Bulk OM
~~~~~~~

When ``bulk_valid`` is set, the bulk OM b has two runs: class 0, then class 1.
The run of class c is the direct cell, when ``direct_valid[b]`` is set with
``direct_cls[b]`` = c and ``direct_drop[b]`` clear, followed by
``bulk_count[c]`` cells. The direct cell is bound to direct link b when
``mask.direct[IM][b]`` is set. Every other cell of both runs, class 0 first,
takes the next CM with ``mask.cm`` set, by index, and the direct cell takes
the first CM when its link is out of service. A cell with no link left is cut.
Without a direct cell in the plan no unicast cell of b goes on the direct link.

Other OMs
~~~~~~~~~

Each OM j other than b with ``direct_valid[j]`` has a run of one cell of class
``direct_cls[j]`` on direct link j. It is cut when ``mask.direct[IM][j]`` is
clear. With ``direct_drop[j]`` set the head is read without a link and only
frees its row (OM out of service), whatever the mask.

Markers and multicast reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The head of multicast queue c carries the set of OMs it has served or given
up (``sent_q``), and its arrival number is the count of class c cells that
have left (``departed_q``). For every OM j and class c, ``passed_q`` holds one
more than the number of the last marker taken from queue (j, c), and it is
kept at ``departed_q`` or above, so the head's copy toward j was taken at its
marker exactly when the two differ. In phase 1 the OMs of the head's remaining
set whose direct link or OM is out of service (``mask_i``) are removed and
counted in ``MC_NO_PATH``.

The heads are updated in phase 3, from the markers that stage 2 took in phase
2 (``marker_taken_q``, ``marker_next_q``) and from the stage 1 registers, which
hold their fields until the next phase 1. Loading ``passed_q`` straight from
stage 2 in phase 2 missed setup at full size. The heads are next read in phase
1, so the extra cycle is not visible (``a_heads_move_in_phase_3``).

A marker at the front of queue (j, c) with number m is classified against its
class:

.. list-table::
   :header-rows: 1

   * - marker
     - direct link j and OM j in service
     - either out of service
   * - m older than the head
     - stale
     - stale
   * - m is the head, j in the remaining set
     - live, the copy rides the head read
     - stale (removed at the head)
   * - m is the head, j not in the remaining set
     - stale
     - stale
   * - m newer than the head
     - live, a copy read of its own
     - given up, ``MC_NO_PATH`` + 1

A marker is taken only as the first item of its run, and ends the run. A live
marker is taken on direct link j (single run, or the first bulk item with the
direct link in service), and the copy goes on that link. A stale or given-up
marker is taken with nothing sent. A marker further down a run, or a live one
without its direct link, cuts the run before it.

The copies of head c in a slot form one read with a set of direct links,
placed before every other read (``a_mc_read_placed``). The head leaves its
queue when its remaining set, less the copies taken at their markers and those
of this slot, is empty. Its read then frees the row, and a head with no copy
left to send takes a start that only frees its row. A copy of a newer cell is
a read with its direct link in the copy set, placed with the run like a
unicast cell, and it frees nothing. Copies of one newer cell taken on several
direct links in a slot share the read of the first of them, so they never
need a start of their own.

Starts
~~~~~~

A cell is readable when its entry is in the front of its queue with good
parity and its group has a free start left in the window (four per group). The
multicast reads are placed first, then the bulk runs, then the other OMs in
index order. A run is cut at
its first cell that has no link or is not readable, and every later cell of
that run is cut too. The cells read by a group take its window cycles in the
order they were placed.

The entries of a unicast queue that were planned and not taken are credited
back in ``credit`` in phase 3 of T-3, with ``credit_valid`` set in every phase
3. The multicast queues are never credited.

Dequeued cells leave the front at the end of phase 3, from counts registered
at the end of phase 2, and stay counted as queued until their read starts. The
register keeps the plan logic off the queue inputs, and the next plan reads
the fronts only in phase 1. A queue decides its moves in phase 3 on the front
less that count, so its refill is requested as early as before. The last read of a cell frees its row and
releases one cell of the occupancy of its source port. A multicast read that
leaves copies owed frees nothing.

Occupancy
---------

``occupancy_o`` is registered. ``port_cells[p]`` adds ``admit_i[p]`` and drops
a cell when its row is freed or when the cell is dropped at intake, ``used`` is
their sum, ``min_group_free`` is the fewest free rows of any group not yet
claimed by a placement, and
``mcast_cells`` counts multicast cells from their link to the freeing of their
row (``a_mcast_bound`` holds it to ``CFG.ib_cells / 8``). Ports beyond n read
zero.

Conservation
------------

Free rows plus queued cells equal ``CFG.ib_cells`` in every cycle after reset,
where free rows are the sum over groups of the counter rows not yet handed out
and the free FIFO entries, and queued cells are the entries of all queues
(front, tail, RAM pages and refills in flight) less the markers among them,
plus dequeued cells whose freeing read has not started. ``a_conservation`` checks this, and ``FREE_ROWS`` and
``QUEUED_CELLS`` report the two sides. A dropped cell never takes a row.

Pointer parity and freeze
-------------------------

Parity is checked where a pointer is used: a free-row entry when it is popped,
a spare page when it is written, a RAM head page when it is read, a next-page
pointer when it returns, a page free-list entry when it is popped, and a queue
entry when the read plan looks at it for a planned cell. A mismatch pulses
``parity_error_o`` (``err_o`` bit 17 of the IM) and counts in
``PARITY_ERRORS``, and the buffer freezes until reset. A frozen buffer still
sees the bad pointer, so only the cycle that freezes it is counted and
reported.

The checks of the free rows and the page pointers (spare, RAM head, next page,
page free list) are registered, so their pulse, count and freeze come one
cycle after the use. They sit behind the write starts and the flush and refill
picks, which leave no time for the output in the cycle of use. Every one of these pointers is sealed by the buffer itself where it is
made, and no injection reaches them, so only a flop or RAM upset can fail
these checks and the ports behave the same in every test. The queue entry
checks, which the ``pointer`` injection does reach, keep their timing. The
read plan registers its own check and freezes a cycle after the look-up, and
the packet hold checks a freed entry in the cycle it frees it.

``frozen_o`` and ``parity_error_o`` come from a copy of the freeze flop
(``frozen_port_q``), because ``frozen_q`` drives the enables of every queue.
``write_drop_o`` comes from a flop of its own in the write placement. Both
copies are checked against the originals (``a_frozen_port``,
``a_write_drop_port``).

A frozen buffer makes no placement decisions (ports see no ready and hold
their cells), plans no reads and credits every planned cell, and moves no
entries between queue parts. Reads and writes already started finish, so the
conservation rule still holds. Recovery is a reset of the IM.

Multicast
---------

``mc_head_valid_o`` and ``mc_head_oms_o`` give whether each multicast queue
has a head in its front and that head's stored OM set. The rules are under
"Markers and multicast reads" above.

Multicast cells with wide OM sets bring more queue entries than the page RAM
can take, and they are held at intake as described under "Tail room".

Note that a stale marker is recognised by its 11-bit number. A marker that
stays unread while 1,024 later cells of its class leave (a direct link out of
service with no CM in service for that long) could be taken for a newer one.
The numbers of the cells in a multicast queue span at most
``CFG.ib_cells / 8``, or ``CFG.ib_cells / 8 + nM`` (920 at full size) in the
packet build, where open packets close on top of the admission limit. Both
are inside that range, and ``a_passed_ahead`` checks the span against them.

A multicast queue releases its cells in arrival order, so a head that waits
for an OM in xoff keeps the rows of the multicast cells of its class behind
it, even when all their copies have been sent. Those rows count against the
multicast admission limit.

Error injection
---------------

``ram_inject_i`` (``rsf_ram_inject_t``) carries one-cycle requests from the
injector. Each request is held until the next cell it can hit.

- ``row_single`` flips bit 0 of the bank 0 row of the next write start, in the
  lowest group that starts a write in that cycle. The transfer stage corrects
  it and counts it in ``ECC_CORRECTED``.
- ``row_double`` flips bits 0 and 1 of that row. The cell is dropped at the
  transfer stage before its stamp and counted in ``ECC_DROPS``, once per copy
  for a multicast cell.
- ``pointer`` inverts the parity of the first queue entry linked after the
  request. The read plan finds it when the entry is planned (unicast) or heads
  its multicast queue, so the buffer freezes then, counts one parity error
  and raises ``err_o`` bit 17.

A double request and a single request taken by the same write leave the
single pending for the next write.

Test input
----------

``write_hold_i[g]`` keeps group g from taking write starts from the next
cycle on. It is registered to keep it off the write placement. The input
module ties it to zero. The unit testbench uses it to bunch writes into a few groups
and to force the drop case.

Registers
---------

The buffer is unit 0 of the IM window and decodes ``addr[11:0]``. Counters
are 32 bits and saturate, a write of any value clears them, a read returns the
value before a same-cycle increment, and a clear with an increment leaves the
increment. Writes to status registers are ignored. Any other offset answers
``error``. ``ready`` follows one cycle after ``valid``.

The cells placed in a cycle reach the CELLS_WRITTEN counter one cycle later,
to keep its adder off the write placement. A read adds the step still in
flight, and a clear empties the counter but keeps that step, so the register
reads as if it were counted directly.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - CELLS_WRITTEN
     - counter
     - 0
     - cells placed into a group
   * - 0x004
     - WRITE_DROPS
     - counter
     - 0
     - cells taken and dropped for lack of a group
   * - 0x008
     - PARITY_ERRORS
     - counter
     - 0
     - parity mismatches that froze the buffer (one per freeze)
   * - 0x00C
     - FREE_ROWS
     - status
     - capacity
     - free rows over all groups
   * - 0x010
     - QUEUED_CELLS
     - status
     - 0
     - queued cells as defined under Conservation
   * - 0x014
     - STATUS
     - status
     - 0
     - bit 0: frozen
   * - 0x018
     - MC_NO_PATH
     - counter
     - 0
     - multicast copies given up for a direct link or OM out of service
   * - 0x01C
     - OM_DROPS
     - counter
     - 0
     - cells discarded toward an OM out of service

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - no group for a cell within five decision cycles
     - cell taken and dropped, ``WRITE_DROPS`` + 1, occupancy released
   * - planned cell not in the front, or its group full
     - run cut there, the rest credited, cells stay at the head in order
   * - planned cell bound to a link out of service
     - same as above
   * - pointer or entry parity mismatch
     - ``PARITY_ERRORS`` + 1, ``err_o`` fatal pulse, buffer frozen
   * - copy toward an OM or direct link out of service
     - removed from the head's set, ``MC_NO_PATH`` + 1, its marker stale
   * - head discarded toward an OM out of service
     - row freed, nothing sent, ``OM_DROPS`` + 1

Unit test
---------

``make unit-input_buffer`` builds ``dv/unit/input_buffer`` with the buffer and
the transfer stage. The testbench has its own ingress model (admission with
room for n cells, one cell per port per slot), an arbiter model that keeps its
own per-queue counts from ``enq_counts`` and ``credit`` and plans with the
mask of two slots before the read plan, and a scoreboard on the links. It
checks the data, tag, stamp and zlib CRC of every cell, order per queue and
source port, that no cell leaves ahead of an older one of its queue, the link
binding of bulk runs, the CM setups, exact idles, credits against links out of
service, conservation against its own count at every slot, that no queue tail
holds more than ``TAIL_CELLS`` entries, and the registers after a drain. The
drain plans every slot and lasts at least 400 slots and until the buffer is
empty, for at most one slot per row (``CFG.ib_cells``). A buffer held at the
multicast admission limit needs more than 400 slots, because each multicast
queue releases at most one head a slot and a head leaves only when the marker
of each of its OMs has reached the front.

A row monitor follows every write and read start. It fails a read of a row
that is not held and a write into a held row, and in runs without mask
changes it checks that a multicast row is freed only after a copy has been
read for every OM of the cell's map.

For the xoff case the arbiter model stops planning one OM (A) for a window of
slots, as if both its classes were in xoff. During the window the bench
checks that no queue of another OM is planned for more than 8 slots in a row
without a cell or marker taken, that at least 100 copies reach other OMs from
cells that still owe A a copy, and that A and the multicast queues still hold
a backlog when the window ends.

SECDED errors are injected into the bank models after the write. Requests on
``ram_inject_i`` are checked against a model of the rule under "Error
injection", which finds the hit cell from the write start and the cell number
in its first beat.

For multicast the scoreboard expects one copy per OM of the cell's map, in
the order of that OM's class queue together with its unicast cells, each
with the OM's ports in ``dest_ports`` and the next multicast stamp of its
source port, OM and class. A copy may be missing only for an uncorrectable
error or when the direct link or OM was out of service at a read plan since
the cell was taken, and those copies must equal ``MC_NO_PATH``. With an OM out
of service the arbiter model plans discards, a unicast cell toward that OM may
be missing only if it was queued while the OM was out, and those must equal
``OM_DROPS``. The count of queued cells is followed for unicast runs only,
because the model does not know which planned entries are markers.

.. list-table::
   :header-rows: 1

   * - run
     - what it adds
     - cells delivered
     - cells credited
     - result
   * - sustained
     - 4,000 slots, 450-slot fill and 250-slot drain periods
     - 30,528
     - 368 of 30,896 planned
     - pass
   * - ecc
     - single-bit errors in 13 % and double-bit errors in 7 % of cells
     - 11,197 (803 dropped for ECC)
     - 112
     - pass
   * - masks
     - a CM or direct link changes service every 7 slots
     - 16,000
     - 332 (207 for links out of service)
     - pass
   * - slow_queue
     - one queue served once in 40 slots, admission limit reached
     - 6,896
     - 33
     - pass
   * - conflicts
     - writes held to groups 0 and 1 for 200 slots (355 cells dropped)
     - 11,095
     - 339
     - pass
   * - drops
     - all groups held for 4 slots (16 cells dropped)
     - 4,768
     - 37
     - pass
   * - reset
     - reset in mid-traffic, errors and mask changes
     - 10,961
     - 158
     - pass
   * - parity
     - parity of a queue head flipped, freeze, counter, status, reset
     - 6,178
     - 65
     - pass
   * - mcast
     - 30 % multicast cells, each OM of the map with probability 1/4 per port
     - 7,415 unicast cells and 6,568 copies, drained in 406 slots
     - 9,060 of 23,043 planned entries
     - pass
   * - mcast_ecc
     - multicast with single- and double-bit errors
     - 5,297 unicast cells and 4,940 copies (803 copies dropped for ECC), drained in 400 slots
     - 6,903
     - pass
   * - mcast_masks
     - multicast while a CM or direct link changes service every 7 slots
     - 7,272 unicast cells and 5,812 copies (423 given up), drained in 472 slots
     - 8,361
     - pass
   * - om_down
     - one OM out of service for 50 of every 100 slots, 20 % multicast
     - 7,277 unicast cells and 6,590 copies (169 given up, 140 cells discarded), drained in 402 slots
     - 9,760
     - pass
   * - mcast_xoff
     - OM 2 not planned from slot 200 to 699, 10 % multicast at 60 % load
     - 6,898 unicast cells and 3,089 copies, 339 copies of cells still owing OM 2 sent in the window,
       232 multicast cells held at its end, longest stuck run of another OM 5 slots
     - 6,479
     - pass
   * - mcast_wide
     - 90 % multicast, every multicast cell of class 0 and toward every OM
     - 3,235 unicast cells and 7,656 copies, drained in 400 slots
     - 7,047
     - pass
   * - ram_single
     - a single-bit request every 9 slots
     - 12,000, 167 rows corrected and counted
     - 149
     - pass
   * - ram_double
     - a double-bit request every 11 slots
     - 11,863 (137 dropped and counted in ``ECC_DROPS``)
     - 149
     - pass
   * - ram_pointer
     - a pointer request at slot 400, freeze, counter, status, reset
     - 9,508, frozen 98 slots after the request
     - 102
     - pass

The mcast_wide run fails if no slot brings eight entries, multicast among
them, into one queue. It had 84 such slots, its longest tail was 23 entries,
and a cell waited up to 24 cycles at intake. In the other runs no tail went
above 14 entries, and the longest wait at intake was 13 cycles, in the
conflicts run.

In the sustained run 1,636 of the 1,901 plans that asked for 15 cells were
read in full. Without mask changes a plan loses cells when more than four of
its reads fall in one group, which placement across different queues cannot
prevent, or when a queue's front has not been refilled in time. The cut cells are credited and read in a later slot, and they were 1.2 %
of the planned cells. In the multicast runs most credits come from bulk runs
cut after a marker, because a marker ends its run. Each run takes under 2 seconds. The build takes several
minutes because every bank has its own SECDED decoder.
