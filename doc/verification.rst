Verification
============

The fabric is verified at the top level against a C reference model that is
written from the specification alone. The testbench (``dv/top``) drives all
64 cell ports, reads and writes registers over APB, and watches every internal
link. The model (``dv/model``) holds a slot-accurate arbitration model, a
shadow output-queued switch and the end-to-end scoreboard, and is called over
DPI. Random numbers come from the C side (splitmix64) or from ``$urandom``,
both on fixed seeds, so every run repeats exactly.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - file
     - job
   * - ingress drivers
     - ``tb_rsf_fabric.sv``
     - one per port, take cells from a line-card queue in C and present them
       beat by beat, holding each beat until ``s_axis_tready_o``
   * - traffic generator
     - ``rsf_tb_model.c``
     - Bernoulli or on-off arrivals per slot and port, destination by pattern
   * - egress monitors
     - ``tb_rsf_fabric.sv``
     - collect cells on the 64 ``m_axis`` ports, with ``tready`` always high,
       random, or held low per port, and check the AXI4-Stream hold rule
   * - link monitors
     - ``tb_rsf_fabric.sv``
     - bound by name to ``direct_tx``, ``direct_rx``, ``cm_in`` and ``cm_out``
       in ``rsf_fabric``
   * - clock, APB driver and run arguments
     - ``rsf_tb_harness.svh``
     - tasks for read and write, addresses from ``include/rsf_regs.h`` through
       ``rsf_tb_regs.c``
   * - scoreboard and shadow switch
     - ``rsf_tb_model.c``
     - every cell from ingress to egress
   * - arbitration model
     - ``rsf_arb_model.c``
     - matchings, plans, PV and pointers slot by slot, for the ``arb_model``
       and ``arb_match`` tests and the arbiter unit bench

Test cells
~~~~~~~~~~

Every cell has a valid header (version 1, ``tc``, ``dest``, reserved bits zero,
check byte the XOR of bytes 0 to 14) unless a test asks for a fault. Payload
bytes 16 to 23 carry the cell number, source port, destination, traffic class
and fault kind, and the other bytes, including the user field of the header,
are pseudo-random from the seed and the cell number. The model rebuilds the
whole cell from the cell number, so only a short record is kept per cell in
flight.

Traffic patterns
~~~~~~~~~~~~~~~~

The four destination patterns are those of "Packet Dispatching Scheme
Employing Distributed Arbiters for Modified MSM Clos Switching Fabric"
(Kleban), section IV, applied to the 64 fabric ports. Input port i at load p
sends to output port j with these probabilities.

.. list-table::
   :header-rows: 1

   * - pattern
     - rule
   * - uniform
     - every output, own port included, with p/64
   * - trans-diagonal
     - its own port number with p/2, each of the other 63 with p/126
   * - bi-diagonal
     - its own port number with 2p/3, the next port (i + 1 mod 64) with p/3
   * - spread
     - each of the other 63 outputs with p/63, never its own port number

In Bernoulli arrivals a cell arrives at each port in each slot with
probability p, and each cell draws its own destination. In bursty arrivals a
port alternates between bursts and idle gaps. A burst sends one cell a slot to
one destination drawn from the pattern, and its length is geometric with a
mean of 16 cells. An idle gap is geometric with mean 16(1 - p)/p slots, so
that the load is p.

Offered load is counted when a cell is generated at the line card, before
any backpressure, and delivered load when a cell leaves an egress port.

Scoreboard
~~~~~~~~~~

A cell is accepted when ``s_axis_tready_o`` takes its last beat. From then on
it must leave exactly once or be counted as dropped. For every cell that
leaves, the scoreboard checks:

- the port is the cell's destination,
- all 128 bytes are the bytes that entered, and zlib's ``crc32`` over them
  equals the value taken at ingress,
- ``m_axis_tuser_o`` is ``{0, class, source port}`` on every beat,
- ``tlast`` is on beat 3 and no other,
- the cell is the oldest one still expected for its source port, output port
  and class. Older cells of that flow are marked lost, and a lost cell that
  leaves later is reported as out of order.

At the end of a test the testbench stops new arrivals and waits until every
accepted cell has left or nothing has moved for 400 slots (2,000 slots under
egress backpressure). Cells still missing are lost. The drop and loss
counters are then read over APB and summed per reason (header, destination,
framing, no path, other). Each sum must equal what the scoreboard expects: the
faulty cells the test sent, and its lost cells under "other". A test without
faults expects every sum to be zero.

Link monitors
~~~~~~~~~~~~~

Every beat on a monitored link is either an exact idle (``LINK_IDLE`` with
``IDLE_DATA`` and ``IDLE_SIDE``) or part of a cell. A cell is four
``LINK_CELL`` beats in one slot, starting in phase 0 on ``direct_tx`` and
``cm_in`` and ``CM_LATENCY`` cycles later on ``direct_rx`` and ``cm_out``. The
slot phase is taken from the first cell seen on a transmit link. Beats 1 and
2 carry a zero side, and beat 3 carries zlib's ``crc32`` over the 8 tag bytes
and the 128 cell bytes. So no link can carry two cells in one slot unnoticed.
The monitors count cells per link, and at the end of a test every direct link
must have delivered what it sent and every CM must have sent what it took.

Shadow switch
~~~~~~~~~~~~~

The yardstick is an FCFS output-queued (OQ) switch fed the same cells, as
the paper on the Central-stage Buffered Clos-network (CBC) defines OQ switch
emulation (section II.A, "Some definitions"). It takes the accepted cells at
their arrival slot (the slot of the ingress last beat) and sends at most one
cell per output port per slot, in arrival order, with cells of one slot taken
in port order. A cell that finds its output idle
leaves in its arrival slot. Its departure slot less its arrival slot is the
ideal delay.

The fabric delay of a cell is measured from its ingress last beat to its
egress first beat. The fixed pipeline latency is the mean fabric delay of 16
lone cells sent at the start of the same run.

Arbitration model
-----------------

``rsf_arb_model.c`` implements ``rsf_arb_model.h`` from the sections "Counter
pipeline", "Arbitration" and "Control network" of the specification. The
testbench calls the setters with what the arbiters see for a slot, then
``arb_model_slot()``, then reads the plan, PV and the pointers. Inside one
call the model runs these steps in order.

- Phase 0. Lane 1 and lane 2 accepts of the last slot are committed by their
  confirms. The fill for slot S+5 takes one cell per OM, class 0 first. Lane 1
  requests for S+5 and lane 2 requests for S+4 are made on the counts after
  the fill.
- Phase 1. Every OM grants on each lane from its grant pointer. The plan for
  slot S+3 is handed out.
- Phase 2. Every IM accepts lane 2, then lane 1 against what remains, and
  reserves the cells from PV.
- Phase 3. Every OM confirms the accepted grant. A confirmed lane 1 match
  moves the grant pointer.

``arb_model_check()`` runs directed traces whose expected values were worked
out by hand from the specification: a single bulk, the threshold wait, both
lanes granting one IM in one cycle (with the lane 1 accept declined or
supported), round-robin grants and accepts, the three eager grant cases, y
moving with the CM mask and y = 0, a direct link out of service, xoff of one
and of both classes, class 0 first in a reservation, credit, and one
iteration only. It runs as the ``arb_model`` test.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the reading below.
A difference from the arbiters on one of these points is a question for the
specification before it is a design bug.

- A match keeps the settings of the slot of its iteration 1 (T-5): request
  mode, iteration count, y, and the CM, direct-link and OM masks. Lane 2 in
  slot T-4 therefore uses the settings of slot T-5. Counts and xoff are those
  of the current slot.
- An IM takes part in lane 2 for slot S+4 when it made no lane 1 accept for
  S+4. An OM grants on lane 2 for S+4 when it sent no lane 1 confirm for S+4.
- At accept, a grant is supported when the counts left after any lane 2
  reservation still meet the request rule (at least y in threshold mode with
  the direct link in service, at least one otherwise). Grants that are not
  supported are removed before the round-robin pick, so the IM accepts the
  next supported grant from its pointer.
- An accept reserves min(count, y) cells, counted over the classes not in
  xoff, which is exactly y in threshold mode with the direct link in service.
  Class 0 is taken first. The count is read at the accept, so it may be
  larger than the one sent with the request.
- In eager mode the count sent is min(PV, y), so "a full count first, else
  the largest" is the same as "the largest count, round-robin tie-break".
- An OM out of service gets no requests and grants nothing. The fill follows
  the direct-link mask only.
- One xoff value per OM and class holds for the whole slot and is seen by
  both the input and the output arbiters.
- A plan is handed out only when it carries a direct cell or a bulk.
  ``arb_model_plan()`` returns -1 otherwise.
- The accept pointer moves in phase 0 of the next slot, when the confirm
  reaches the IM. The grant pointer moves in phase 3 of the same slot.
- Enqueue and credit reports are added to PV when they are given, which is
  the end of phase 3.
- The model has no message loss, so every accept is confirmed and no
  reservation is returned. Multicast queues are counted in PV but never
  filled, and ``direct_mcast`` is always zero.

Readings in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

- A cell whose ``tlast`` is missing on beat 3 is one framing drop. The good
  cell after it, eaten up to its ``tlast``, is counted under no reason.
- A CM taken out of service by a mask write loses nothing, because every cell
  already bound to it is still sent. The test expects no loss at all.
- Throughput is measured over whole slots of the testbench clock. Offered
  cells are those generated in the window, delivered cells those whose first
  egress beat falls in it.
- The ``arb_match`` lines expect a bulk whose OM has no fill in the slot on
  the CMs only, as the read plan sends it.
- The busy model of ``class_priority`` feeds the input buffers through the
  line cards and the class-blind admission rule, because that is where the
  ports of the overloaded OM lose busy time.

Tests
-----

Each test is one line of ``dv/top/runs``. ``make top-layout`` runs every line
on the layout build with ``+quick``, which divides the measured lengths by
ten, and ``make test`` runs it after the unit benches. ``make top`` runs the
same lines at full length on the full build, and ``make targets`` runs only
the fabric target lines there (also reached through ``make test FULL=1``).
A line marked ``KNOWN`` is a listed known failure, recorded and not fatal,
and no line carries that mark. A line marked ``FULL`` or ``LONG`` is left out
of the layout run. The two ``FULL`` lines are ``cover_arb_sweep`` and
``cover_mcast_fanout``, which ``make coverage`` runs. Every run also gets
``+verilator+rand+reset+2``, so flops without reset start random.

The testbench builds the full configuration. Defining ``RSF_TB_LAYOUT``
builds it around the layout configuration instead (k = 4, n = 4, three CMs),
which compiles much faster. The targets hold for the full build.
``dv/top/tb_rsf_fabric.vlt`` keeps the RAM, SECDED and CRC leaf blocks as
shared classes in the generated model, which changes nothing in behaviour.

Basic tests
~~~~~~~~~~~

These tests are dispatched from ``tb_rsf_fabric.sv``.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
     - checks
   * - ``arb_model``
     - none
     - the arbitration model against its hand-worked traces
   * - ``smoke``
     - one cell from every port
     - every cell on its port, scoreboard, links, counters
   * - ``zero_load``
     - 64 lone cells, 8 to the own port number
     - latency from ingress last beat to egress first beat at most 16 slots
   * - ``throughput_uniform``
     - Bernoulli 0.9 uniform, threshold mode, one iteration
     - delivered equals offered within 0.5% over 20,000 slots after 2,000
       slots of warm-up, no drop
   * - ``throughput_trans_diagonal``
     - as above, trans-diagonal
     - as above
   * - ``throughput_bi_diagonal``
     - as above, bi-diagonal
     - as above
   * - ``delay_shadow``
     - Bernoulli 0.8 uniform
     - mean delay less the pipeline latency within 3 slots of the shadow
       switch's mean delay
   * - ``backpressure``
     - Bernoulli 0.6 uniform, random ``tready`` at 75%
     - nothing lost, order, AXI hold rule at egress
   * - ``bursty_spread``
     - bursty 0.6, spread pattern
     - nothing lost, order
   * - ``reset_traffic``
     - Bernoulli 0.6, reset in mid-traffic, then traffic again
     - no ``tready``, ``m_axis_tvalid`` or ``pready`` while in reset, a fresh
       scoreboard after reset, one cell per port waiting through reset
   * - ``reset_first_cycle``
     - one cell
     - APB read of ``ID`` with its setup phase in the first cycle after reset,
       and a cell presented through reset and taken in the first cycle
   * - ``header_errors``
     - Bernoulli 0.3 and 48 faulty cells
     - each header fault, a bad destination and both framing faults are
       dropped and counted per reason
   * - ``direct_mask``
     - Bernoulli 0.6 uniform, direct link from IM 2 to OM 5 masked
     - the masked link carries nothing, its pair crosses the CMs, nothing lost
   * - ``cm_out``
     - Bernoulli 0.9 uniform, CM 3 masked
     - the CM takes no cell after removal, nothing lost, and every 64-slot
       window from removal + 64 on delivers its share (below)

Both CM removal tests take the removal slot from ``CM_ACTIVE``, read every
slot, and judge consecutive windows of 64 slots from removal + 64 on. In
``cm_out`` the reads start in the slot after the mask write, and the CM must
already be out there, because a mask write is in force from the first phase
0 at or after its ``pready``. A
window counts only the unicast cells generated in it. The model also feeds
each of them to an ideal output-queued switch at its generation slot, and a
window passes when the fabric delivers, by 20 slots after the window's end,
at least 98% of the window's cells that the ideal switch delivers inside it.
The 20 slots are the zero-load latency limit, the slot that takes the cell in
and the 3-slot delay limit. Backlog from before a window therefore never
counts for it. A testbench argument ``+late_recovery=D`` holds every line card
for D slots from the first window: with D = 12 both tests fail on every run
we tried (lowest window 0.93 on the layout build), with D = 8 they pass.

The lines ``zero_load_eager2``, ``throughput_uniform_eager2``,
``throughput_trans_diagonal_eager2``, ``throughput_bi_diagonal_eager2`` and
``delay_shadow_eager2`` repeat their tests in eager mode with two iterations.
The fabric targets are the lines ``zero_load``, ``throughput_*``,
``delay_shadow``, their ``_eager2`` lines, ``fault_failover`` and ``cm_out``.

Port tests
~~~~~~~~~~

These tests are in ``tests_port.svh``. They hold one egress port with its
line card, watch its AXI4-Stream rules and the cells it completes, and read
``STATUS``, ``STALLS`` and ``STALL_DROPS`` of the port. Every one of them
also checks the scoreboard, the link monitors and the drop counters.

No port of the fabric shows ``stalled_o``, so the declaration is timed to its
slot from ``STATUS``. A read of ``STATUS`` whose setup phase is in phase 2 of
slot s is sampled by the port in phase 3 or in phase 0 of slot s + 1, before
a declaration in that phase 0 can show. After a ``STALL_SLOTS`` write the
test reads ``STATUS`` this way in every slot from the slot of the write, so
the port must read stalled from exactly the slot of its declaration. The
stall timer holds s - f in phase 0 of slot s of a wait, where f is the first
slot whose phase 0 falls in the wait.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``stall_limit_lowered``
     - four ports wait on tready under ``STALL_SLOTS`` 40, and after 12 slots
       the limit goes to 2, to 0 for 50 slots and then to 2, to the timer's
       value in the slot it takes force, and to one above that value. The
       port is declared in the slot the new value takes force, or a slot
       later in the last case, and ``STALLS`` is 1. On the first port the
       limit then goes to 0 and to 1 while the port is declared, and no
       second declaration is counted. Cells that reach the stalled port are
       dropped and counted, the held cells leave in order when tready rises,
       and the port then works again
   * - ``om_restart_line_hold``
     - an OM restarts while the line card holds a port after taking b = 0
       to 3 beats of a cell, with the port declared, the cell behind it in
       the port and the next one dropped. The reset slots come from
       ``MODULE_RESET``. In four rounds the card holds tready until eight
       slots after the reset, and the port must still be declared with
       ``STALLS`` at 0. In four more it takes one beat in the second slot of
       the reset. With b = 3 that beat ends the cell, which is then not
       counted in ``CELLS``. Otherwise the card holds again under a limit of
       40 while three later cells of the flow reach the port. In every round
       the begun cell keeps its beat offered and leaves whole, first, the
       cell behind it is not offered in the reset and leaves whole right
       after it, and ``CELLS`` counts the cells finished after the reset

Arbitration tests
~~~~~~~~~~~~~~~~~

These tests are in ``tests_arb.svh``. Every one of them checks the scoreboard,
the link monitors and the drop counters as above.

.. list-table::
   :header-rows: 1

   * - lines
     - traffic
     - checks
   * - ``traffic_{thr1,thr2,eag1,eag2}_{uniform,trans,bi,spread}_{bernoulli,bursty}``
       (32 lines of test ``arb_traffic``)
     - every request mode and iteration count with every pattern, Bernoulli
       0.9 over 1,000 slots or bursty 0.8 over 1,500 slots
     - no drop, order and exactly-once delivery, one bulk per IM and per OM
       in a slot, at most y CM cells, a direct link carries only its own OM,
       match counters of both arbiters agree with the links
   * - ``arb_match_thr1``, ``arb_match_eag1``, ``arb_match_thr2``,
       ``arb_match_eag2``
     - cells held in the IMs by xoff on every OM, then released at once
     - every slot plan of the arbitration model shows on the links from the
       release on
   * - ``arb_sweep_y0`` to ``arb_sweep_y3``; ``cover_arb_sweep`` (full build)
     - y held at one value with the CMs in the mask chosen at random (on the
       full build y steps from 7 to 0), every pattern under each mode and
       iteration count for 40 slots at Bernoulli 0.9
     - CMs out of the mask take no cell, y = 0 gives no grant, commit or CM
       cell, no lane 1 commit with one iteration, cells keep leaving, match
       counters agree
   * - ``mode_change``
     - load, with every ordered pair of the four mode and iteration settings
       written at a random APB phase
     - every change is made, no lane 1 commit with one iteration, match
       counters agree, no drop
   * - ``class_priority``
     - class 0 at half and class 1 at full line rate into every port of one
       OM, measured after a warm-up of 2 x ``ib_cells`` slots in which the
       input buffers fill with class 1 up to the admission limit
     - class 0 keeps its throughput, class 1 xoff from its own occupancy, port
       busy time at least the OM model figure less 0.01
   * - ``admission``, ``admission_shift3``
     - hot ports of IM 0 flood one output port, one cold port sends elsewhere
     - the cold port is never held back, every hot port gets its reservation,
       no hot port exceeds the dynamic threshold, refused cycles counted in
       ``STALL_CYCLES`` (the second line with a threshold shift of 3 and a
       reserve of 8)
   * - ``om_xoff``, ``om_xoff_eager2``
     - every source sends to the stalled ports of one OM
     - xoff rises, the OM grants nothing and nothing moves toward it, xoff
       falls after the release and every cell leaves with no OM drop

Multicast tests
~~~~~~~~~~~~~~~

These tests are in ``tests_mcast.svh``. The scoreboard checks that every copy
leaves once on every port of its map or is written off by the rule of its
test, and that the egress reorder counts stay zero.

In ``mcast_mix`` and ``mcast_rewrite_load`` the load is that of the output
ports. With a multicast share s of the copies and a mean fan-out F of the
groups in use, a port offers unicast cells at (1 - s) times the load and
multicast cells at s times the load over F. Taken at the ingress instead, a
fifth of the cells as multicast at load 0.6 would offer several times the
output rate at every port, and the runs would show admission under overload
only.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``mcast_replicate``
     - random groups of fan-out 1 to 64, every port sending to every group,
       unicast behind
   * - ``mcast_order``
     - unicast A behind 50 queued cells, then multicast B of the same class,
       and interleaved traffic toward one port, all leaving in ingress order
   * - ``mcast_im_burst``
     - every port of one IM sends a multicast cell in the same slot, twenty
       times
   * - ``mcast_sparse``
     - a long run to sparse groups of two ports on different OMs, with unicast
   * - ``mcast_overload``
     - every source sends multicast into the ports of OM 0 above their rate
   * - ``mcast_direct_mask``
     - a direct link leaves service with multicast queued behind it. Cells
       bound before the mask still go, removed copies are counted once per
       cell and OM, and cells with no path are ingress no-path drops
   * - ``mcast_xoff``
     - copies to an OM in xoff wait and leave within the zero-load limit of
       the xoff fall, and unicast to the other OMs keeps moving. The fill of
       the stalled OM goes in under the reset thresholds, which are lowered
       once the IMs are empty, and no stalled port may be declared stalled
   * - ``mcast_xoff_queue``
     - as ``mcast_xoff`` with several multicast cells queued behind the head
       of every IM and unicast of the same class from every port. Copies to
       the other OMs leave during the xoff, the unicast stays within 3 slots
       of the shadow switch, and the copies toward the stalled OM leave once
       the xoff falls
   * - ``mcast_admission``
     - admission stops at the multicast limit with no drop, refused cycles are
       counted, and a unicast port of the same IM is never held back
   * - ``mcast_rewrite``
     - a group rewritten while its cells wait leaves every cell on the map it
       was looked up with, and the OM rows return after the drain
   * - ``mcast_table_access``
     - table reads after reset and among lookups wait and answer, never with
       ``pslverr``
   * - ``mcast_mix_{uniform,trans,bi,spread}_{bernoulli,bursty}_{60,80}``
       (16 lines of test ``mcast_mix``)
     - unicast by pattern mixed with multicast to 32 random groups of 2 to P
       ports, at output loads of 0.6 and 0.8 of which a fifth are multicast
       copies, over 4,000 slots. Traffic classes alternate between the two
       classes. Every copy leaves once, the OM input stamp checks and the
       egress reorder counts stay zero, and the OMs wrote exactly the cells
       and copies of the scoreboard
   * - ``mcast_fanout``; ``cover_mcast_fanout`` (full build)
     - three cells to a group of every fan-out from 2 to P ports. The egress
       count of copies by fan-out equals fan-out times cells, and the OM
       input stamps and egress order stay clean
   * - ``mcast_all_groups``
     - all 1,024 groups written with random maps of 1 to P ports, 64 of them
       read back, and each used by one cell, with unicast behind
   * - ``mcast_stamp_wrap``
     - one source port sends 66,048 multicast cells at line rate to a port on
       each of two OMs, with unicast to one of those ports after every 128th,
       so both multicast stamp counters of the flow wrap. The OM input counts
       no loss, reorder or resync, and the egress no loss
   * - ``mcast_rewrite_load``
     - one of two groups, under a mean output load of 0.7, is rewritten 16
       times while its cells wait in the fabric. A port in both groups can be
       offered slightly more than its line rate, so cells of the group back
       up behind it. The cells of the group are held at their line cards
       around each rewrite, so each is looked up on a known map.
       ``ROWS_ACCOUNTED`` of every OM reads the capacity after each rewrite,
       and free rows plus queued cells return to the capacity in every buffer
       after the drain

At full size ``mcast_xoff`` meets its limit of 16 slots on the last copy
after the xoff fall with no margin, because the cells already in the
stalled ports' transmit FIFOs and egress ports leave first.

``mcast_stamp_wrap`` is not shortened by ``+quick``, because the wrap needs
2^16 copies of one flow at one cell a slot. It simulates about 269,000 cycles
and prints its progress every 8,192 cells. Its line raises the watchdog with
``+watchdog``, and at full size it needs a ``SIM_TIMEOUT`` above the default
of 1,200 s.

Fault tests
~~~~~~~~~~~

These tests are in ``tests_fault.svh``. They drive the error-injection
registers, the masks and the restarts, and every one of them ends with the
same reconciliation. Every per-hop drop and error counter is compared with a
receiver check of the beats on the links and with the injections made. The
IM discard and multicast no-path counters and the OM multicast loss counters
are compared with what the test caused, and the scoreboard losses with the
drops that lose a cell. The drop counters are then summed by reason as in
every other test.

The fault tests also follow the sync markers. A model of the pending flags
is fed by the cells on the transmit links, and every marker on a direct link
must name a flow that a CM cell left pending and carry the stamp that the
flow's next cell will take. The ``SYNC_MARKERS`` counter of every IM must
equal the markers seen on its links. A dropped marker is counted by its OM
like a cell but is not a lost cell.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``fault_failover``
     - every link of a CM fails under uniform 0.9. Its error rate takes it out
       of service, losses are only inside it and counted, and every 64-slot
       window from removal + 64 on delivers its share (below)
   * - ``fault_cm_remove_match``
     - CM mask writes at each APB phase under load meet accepted matches, and
       nothing is lost
   * - ``fault_y_steps``, ``fault_y_steps_eag1``, ``fault_y_steps_eag2``
     - y steps down one CM at a time to C - 2 and back, and bulks follow it,
       in threshold mode and in eager mode with one and two iterations
   * - ``fault_restart_idle``
     - an OM, a CM and an IM are restarted on an empty fabric, then traffic
       crosses each. The OM's reset starts 8 slots after it leaves service,
       the CM answers ``pslverr`` in its reset and counts from zero after it,
       nothing is discarded, and the IM's epoch advances by one
   * - ``fault_direct``
     - a direct link fails by injection and trips, and the pair keeps
       unloading to its OM over the CMs
   * - ``fault_ecc_head``
     - an uncorrectable row under the head cell of a bulk drops that cell
       alone and counts it, and the rest of the run still goes on the CMs
   * - ``fault_ecc_mcast``
     - an uncorrectable row under a multicast cell of five ports on three
       OMs, first in its IM and then in one of its OMs, with unicast from the
       other IMs. The IM sends no copy and counts one drop per link, the OM
       drops both of its copies at their reads while the other OMs deliver
       theirs, and every other cell and copy leaves
   * - ``fault_classes``
     - every injection class once under traffic (links, control messages,
       RAMs, a CM out of service), each counted where it is detected, with
       first error, log, event counts and interrupt causes. Every flow
       carries one cell before the first injection, because the first cell
       of a flow sets its egress stamp context and a loss ahead of it shows
       no gap
   * - ``fault_reset_mcast``
     - reset in mid-traffic with multicast, then unit and table access in the
       first cycles after it
   * - ``fault_im_restart``
     - IM 0 restarts twice under traffic. Its held cells are discarded and
       counted, its epoch advances, and its ports stay closed while it is out
   * - ``fault_om_restart``
     - OM 2 restarts twice under traffic. Cells queued toward it are
       discarded and counted, new ones are no-path drops, and what it holds
       still leaves. Its links carry nothing from its reset until the first
       fill after it is back in service (b + 8), and it takes and sends cells
       soon after that
   * - ``fault_cm_restart``
     - a CM restarts twice under uniform 0.9, the second time with a mask
       write and a second restart write, and nothing is lost
   * - ``fault_y_restarts``
     - restarts of the last two CMs overlap, so y steps from C to C - 2 and
       back and the threshold follows it
   * - ``fault_trailing_loss``
     - a CM fails and the sources stop two slots later, so the cells lost last
       in their flows are counted at the egress only through sync markers.
       Egress ``LOST`` must equal the scoreboard's losses
   * - ``fault_messages``
     - request, grant, accept, confirm and xoff are each lost once on lane 0
       and, with two iterations, on lane 1, under uniform load, in four lines
       (threshold and eager, one and two iterations). Each loss is counted by
       its receiving arbiter and by ``INJECTED`` of its kind, with first
       error, log, event count and interrupt cause. With one iteration a lane
       1 hit must wait armed (``INJECT_REMAINING`` stays 1) and land once two
       iterations are enabled. No half match: the confirms the OMs sent equal
       the lane 0 and lane 1 commits plus the confirms lost, the links carry
       no more bulks than commits, no CM drops a collision, and every cell
       leaves in order
   * - ``fault_link_bits``
     - each link kind (direct, IM to CM, CM to OM) is hit once on each bit the
       injector offers (data bit 0, side bit 0, kind bit 0, data bit 255), in
       a different phase each time. Exactly one beat differs, every receiver
       that sees an error raises one link event, and the CRC and link-error
       counters match the receiver check
   * - ``fault_age_marker``
     - cells of one flow are held behind xoff and released together, so the
       last one crosses a CM. A probe release on another flow gives the slot
       of the bulk, and the second release has one CRC error injected on beat
       1 of its last cell on the IM to CM link. The CM stays in service
       (``CM_TRIPPED`` stays 0) and no cell follows, so the egress must count
       the loss through an age marker, between one and two age periods
       (1,024 to 2,048 slots) after it
   * - ``fault_log_clear``
     - one link error on an idle direct link into OM 1 per trial, with a
       write of ``LOG_COUNT`` and then of ``FIRST_ERROR`` placed from two
       cycles before to two cycles after the cycle in which the event is
       logged, the timing taken from ``irq_o``. A clear taken at or before the
       event leaves a count of 1 and the new event in ``LOG[0]``, a later
       clear leaves an empty log, ``FIRST_ERROR`` keeps the earlier event
       through a log clear and a ``FIRST_ERROR`` write in the cycle of the
       event captures it with ``CAPTURE`` set. The test fails if no trial
       hits the same cycle
   * - ``fault_rate_saturation``
     - with ``ERR_WINDOW`` 0 and ``ERR_THRESHOLD`` 255, 254 errored slots do
       not trip the link and the 255th does, 300 more in the same window do
       not trip it again once it is put back (a counter that wraps would),
       and a new window trips at 255 again

``fault_age_marker`` and the packet line ``age_marker`` allow up to two age
periods for the loss to be counted, because a flow becomes pending at any
point of a period and is owed its marker only at the end of the first whole
period without a CM cell.

Error injection
~~~~~~~~~~~~~~~

Every kind the injection registers offer, where it is detected and how it is
counted. The unit counters are those of the unit documents, and ``INJECTED``
is the control network's count per message kind. Each injection also sets
``FIRST_ERROR`` and one error-log entry of the kind shown, with the unit and
module that detected it, and raises the capture cause (``IRQ_STATUS`` bit 2)
with the first one. A top-level test checks the counter, the ``EVENTS`` count
of the kind, the log entry and the interrupt causes of every row.

.. list-table::
   :header-rows: 1

   * - injection
     - detected by
     - counters
     - log entry (kind, unit)
     - interrupt cause
     - top-level tests
   * - 1, direct link, data bit 0, side bit 0, kind bit 0 or data bit 255
     - OM input of the link
     - OM ``CRC_DROPS`` or ``LINK_ERRORS`` of link i
     - link, OM
     - 3 link error, 0 link trip at the threshold
     - ``fault_classes``, ``fault_link_bits``, ``fault_direct``
   * - 2, IM to CM link, each bit
     - CM input, then the OM for a cell
     - CM ``CHECK_FAILS`` or ``LINK_ERRORS``, OM ``CRC_DROPS`` of link k + c
     - link, CM
     - 3 link error
     - ``fault_classes``, ``fault_link_bits``, ``fault_age_marker``
   * - 3, CM to OM link, each bit
     - OM input of the link
     - OM ``CRC_DROPS`` or ``LINK_ERRORS`` of link k + c
     - link, OM
     - 3 link error
     - ``fault_classes``, ``fault_link_bits``
   * - 4, CM setup
     - CM
     - CM ``SETUP_PARITY_ERRORS``, and ``SETUP_PARITY_DROPS`` with a cell
     - message, CM
     - 6 message
     - ``fault_classes``
   * - 5 request and 7 accept, lane 0 or 1
     - output arbiter of the OM
     - OA ``MSG_PARITY_ERRORS``, ``INJECTED`` of the kind
     - message, OM
     - 6 message
     - ``fault_classes`` (lane 0), ``fault_messages_*``
   * - 6 grant and 8 confirm, lane 0 or 1
     - input arbiter of the IM
     - IA ``MSG_PARITY_ERRORS``, ``INJECTED`` of the kind
     - message, IM
     - 6 message
     - ``fault_classes`` (lane 0), ``fault_messages_*``
   * - 9, xoff
     - input arbiter of the IM
     - IA ``MSG_PARITY_ERRORS``, ``INJECTED_XOFF``
     - message, IM
     - 6 message
     - ``fault_classes``, ``fault_messages_*``
   * - 10, IM buffer RAM, one bit
     - transfer stage
     - TX ``ECC_CORRECTED``
     - ECC corrected, IM
     - 4 ECC corrected
     - ``fault_classes``
   * - 10, IM buffer RAM, two bits
     - transfer stage
     - TX ``ECC_DROPS``
     - ECC uncorrectable, IM
     - 5 ECC uncorrectable
     - ``fault_classes``, ``fault_ecc_head``, ``fault_ecc_mcast``
   * - 10, IM buffer RAM, pointer parity
     - input buffer, which freezes
     - IB ``PARITY_ERRORS``, ``STATUS`` frozen
     - fatal, IM
     - 1 fatal
     - ``fault_classes``
   * - 11, OM buffer RAM, one bit
     - output buffer read
     - OB ``ECC_CORRECTED``
     - ECC corrected, OM
     - 4 ECC corrected
     - ``fault_classes``
   * - 11, OM buffer RAM, two bits
     - output buffer read
     - OB ``ECC_DROPS``, and egress ``LOST`` for unicast
     - ECC uncorrectable, OM
     - 5 ECC uncorrectable
     - ``fault_classes``, ``fault_ecc_mcast``
   * - 11, OM buffer RAM, pointer parity
     - output buffer, which freezes
     - OB ``PARITY_ERRORS``, ``XOFF`` frozen bit
     - fatal, OM
     - 1 fatal
     - ``fault_classes``
   * - ``INJ_CM_FAIL``
     - CM inputs and the OM inputs of its links
     - CM ``LINK_ERRORS`` and ``CHECK_FAILS``, OM ``CRC_DROPS`` and
       ``LINK_ERRORS`` of link k + c, ``CM_TRIPPED`` at the threshold
     - link, CM or OM
     - 3 link error, 0 link trip
     - ``fault_classes`` (CM out of service), ``fault_failover``,
       ``fault_trailing_loss``
   * - ``INJ_CM_SILENT``
     - CM inputs and the OM inputs of its links
     - CM ``LINK_ERRORS``, OM ``LINK_ERRORS`` of link k + c
     - link, CM or OM
     - 3 link error
     - ``fault_classes``

Kind 0 hits nothing, and an index beyond the build hits nothing while the
slot still counts in ``INJ_DONE``. Neither has a test of its own, but every
fault test checks ``INJ_DONE`` against the injection slots it asked for.

Cover points
~~~~~~~~~~~~

- every port sends and receives (``smoke``)
- a queue filled to a bulk at y = 7, and a direct cell alone (``zero_load``,
  throughput runs)
- all seven CMs and every direct link carry cells (link counts)
- y moves from 7 to 6 under load (``cm_out``), and down to 5 and back
  (``fault_y_steps``, ``fault_y_restarts``)
- a direct link out of service with its pair served by the CMs
  (``direct_mask``, ``fault_direct``)
- egress backpressure reaching ingress (``backpressure``)
- reset with cells on every path, and access in the first cycle after reset
  (``reset_traffic``, ``reset_first_cycle``, ``fault_reset_mcast``)
- every one of the 1,024 multicast groups carries a cell (``mcast_all_groups``)
- the multicast stamps of one flow wrap past 65,535 at two OM inputs
  (``mcast_stamp_wrap``)
- the reset of one CM, IM or OM alone under traffic, with a register access
  in the first cycle after it ends and one during it (``fault_cm_restart``,
  ``fault_im_restart``, ``fault_om_restart``)
- an uncorrectable row under a multicast cell in the IM and in the OM
  (``fault_ecc_mcast``)

Functional coverage
~~~~~~~~~~~~~~~~~~~

The covergroups are in ``tests_cover.svh``. They are sampled from what the
testbench sees: the APB bus (settings written, ``OB_XOFF`` read, restart
writes), the link-beat probes, the egress ports with the scoreboard's record
of each cell, and the checks of the fault tests. A bin of
``cg_top_inject`` and ``cg_top_message`` is sampled only after the test has
seen the injection detected and counted, with no failed check in that step.
The crosses are plain crosses, and the data are written only by a binary built
with ``--coverage-user``.

.. list-table::
   :header-rows: 1

   * - covergroup
     - coverpoint or cross
     - bins
     - sampled
   * - ``cg_top_arb``
     - ``cp_mode``
     - ``threshold``, ``eager``
     - every slot with generated traffic, from the last ``CTRL`` and
       ``CM_MASK`` writes and the generator's pattern
   * -
     - ``cp_iters``
     - ``one``, ``two``
     -
   * -
     - ``cp_y``
     - ``y[0]`` to ``y[7]``, the CMs left in the mask
     -
   * -
     - ``cp_pattern``
     - ``uniform``, ``trans_diagonal``, ``bi_diagonal``, ``spread``
     -
   * -
     - ``x_mode_iters_y_pattern``
     - all 128 combinations
     -
   * - ``cg_top_corner``
     - ``cp_corner``
     - ``removed_at_accept``, ``y_down_threshold``, ``y_up_threshold``,
       ``y_down_eager``, ``y_up_eager``, ``bulk_direct_down``, ``ecc_head``,
       ``mcast_xoff``
     - see below
   * - ``cg_top_inject``
     - ``cp_target``
     - ``request_lane0``, ``request_lane1``, ``grant_lane0``,
       ``grant_lane1``, ``accept_lane0``, ``accept_lane1``,
       ``confirm_lane0``, ``confirm_lane1``, ``xoff_lane0``, ``xoff_lane1``,
       ``direct_``, ``cm_in_`` and ``cm_out_`` each with ``data_low``,
       ``side_low``, ``kind`` and ``data_high``, ``setup``,
       ``im_ram_single``, ``im_ram_double``, ``im_ram_pointer``,
       ``om_ram_single``, ``om_ram_double``, ``om_ram_pointer``, ``cm_fail``,
       ``cm_silent``
     - once per injection detected and counted
   * - ``cg_top_message``
     - ``cp_kind``
     - ``request``, ``grant``, ``accept``, ``confirm``, ``xoff``
     - once per lost control message detected and counted
   * -
     - ``cp_lane``
     - ``lane0``, ``lane1`` (the ``INJ_TARGET`` lane field)
     -
   * -
     - ``cp_iters``
     - ``one``, ``two``
     -
   * -
     - ``cp_kind_lane_iters``
     - the 20 values of kind, lane and iteration count taken as one number,
       16 reachable; request, grant, accept and confirm on lane 1 with one
       iteration are ignore bins, because the second lane carries iteration 2
       only (Counter pipeline)
     -
   * - ``cg_top_xoff``
     - ``cp_edge``
     - ``class0_rise``, ``class0_fall``, ``class1_rise``, ``class1_fall``
     - a read of ``OB_XOFF`` of an OM whose class bit differs from the last
       read of that OM
   * - ``cg_top_mcast``
     - ``cp_fanout``
     - ``one``, ``two``, ``three_to_4``, ``five_to_8``, ``nine_to_16``,
       ``seventeen_to_32``, ``thirty_three_to_63``, ``all_64``
     - every multicast copy at its egress port, with the ports its cell was
       looked up with
   * - ``cg_top_restart``
     - ``cp_module``
     - ``im``, ``om``, ``cm``
     - every restart write
   * -
     - ``cp_load``
     - ``idle``, ``loaded`` (traffic on or cells inside the fabric)
     -
   * -
     - ``x_module_load``
     - all 6 combinations
     -

The corner cases are taken as follows.

- ``removed_at_accept``: a ``CM_MASK`` write that clears a bit is taken in
  slot S, and an IM sends a bulk in slot S + 5 or S + 4, so a match was
  accepted in S.
- ``y_down_*`` and ``y_up_*``: a ``CM_MASK`` write changes the number of CMs
  in the mask while traffic runs or cells are inside, by request mode.
- ``bulk_direct_down``: a bulk toward an OM whose direct link from that IM
  the test has taken out of service.
- ``ecc_head``: ``fault_ecc_head`` saw the head cell of a bulk dropped with
  its uncorrectable event while the rest of the run went on the CMs.
- ``mcast_xoff``: ``mcast_xoff`` or ``mcast_xoff_queue`` saw a multicast
  cell deliver its copies to the other OMs while one of its OMs stayed in
  xoff and got none.

The lines ``arb_sweep_y0`` to ``arb_sweep_y3``, ``mcast_fanout``,
``fault_restart_idle`` and ``fault_y_steps_eag1`` and ``_eag2`` are there to
reach the crosses and the restart bins. The tables above give their checks.

The layout build has 3 CMs and 16 ports, so y above 3 and fan-out above 16
are reached only on the full build. ``make coverage`` therefore also builds
the full cell top with coverage and runs the lines marked ``FULL`` whose
label starts with ``cover_``: ``cover_arb_sweep`` steps y from 7 to 0 with
every mode, iteration count and pattern at each step, and
``cover_mcast_fanout`` runs the fan-out test with 64 ports.

Requests, grants, accepts and confirms on lane 1 with one iteration are
ignore bins. The specification rules them out (Counter pipeline), because
the second lane carries only iteration 2. Verilator 5.052 drops ``binsof``
in a cross together with every explicit cross bin, so ``cg_top_message``
samples kind, lane and iteration count as one coverpoint
(``cp_kind_lane_iters``, value kind x 4 + lane x 2 + iterations) with those
four values as ``ignore_bins``, which the coverage data keeps with the bin
type ``ignore``. ``fault_messages_thr1``
and ``fault_messages_eag1`` check that a hit aimed there waits armed and is
counted once two iterations run. An xoff has no lane, so its lane 1 bin is
reached.

Unit benches
------------

Each folder of ``dv/unit`` holds a testbench ``tb_NAME.sv``, its file list and
a ``runs`` file with one line of plusargs per run. ``make unit-NAME`` builds
and runs one bench, and ``make test`` runs them all before the top-level
suite. A bench with ``+build=layout`` or ``+layout`` lines checks both the
full and the layout configuration.

The two output-buffer benches draw the cells of every slot and the port
readiness in always blocks with generators of their own, which ``+seed`` did
not reach, so their lines differed only through the draws made at start-up.
In the cell bench each block now seeds its generator from ``+seed`` on its
first edge when ``+seed_traffic`` is given. With Verilator 5.052 the
seeding code changes the draws of every line, with or without the option:
``full`` with seeds 1 and 2 sent the same 33,615 cells before and sends 33,675
and 33,690 now. Every older line of the cell bench passes with its new
traffic. Eight lines run with the option: ``full_seeded``,
``mcast_seeded``, ``side_seeded``, ``inject_seeded`` (seeds 101 and 104),
``pointer_seeded`` (seeds 12, 101 and 102) and ``errors_seeded`` (seed 108).
The packet bench seeds its blocks the same way, and 21 lines run it, three
for each of its seven modes.

Seeded traffic showed four faults of the benches, and none of the design:

- The pointer case polled the injection's pending flag in the cycle in which
  it asked for the flip, before the flag rose, and so stopped its sources at
  once. The flip waited for the next write start (Error injection), which came
  after the fixed wait, and landed on the first cell for the buffer meant to
  be frozen. The case now stops the sources, holds the ports, asks for the
  flip, sends one unicast cell to take it, and polls the frozen bit every slot
  up to a limit set by the largest backlog of a port. The case therefore no
  longer flips the entry of a multicast cell.
- The packet bench ended a wait in the step in which a port took a copy off
  its list and scheduled the read, so every side case of seed 8 failed its
  check before the cell was delivered. The waits now count reads and
  releases issued.
- The injection case could end with a double flip still pending when both
  classes were in xoff during the drain, so the drop count was one short. It
  now keeps sending until a cell has followed every request.
- The error case could flip one stored word twice (2 bits and then 1 bit in
  group 6, bank 2, row 91 for seed 108), which is beyond what SECDED is
  specified to handle. A row is now flipped at most once in a run.

We ran seeds 101 to 110 of every mode but ``sparse`` in the cell bench and of
every mode in the packet bench with ``+seed_traffic``, and after these fixes
all of them pass except the error case of seed 108, whose fix was made after
the sweep and checked on that seed and a few others only.

.. list-table::
   :header-rows: 1

   * - bench
     - runs
     - reference and checks
   * - ``arbiters``
     - 8
     - input and output arbiters with the control network against the
       arbitration model, directed and random, with message loss
       (``+inject``), and the arbiter and network checkers compiled in
   * - ``central_module``
     - 4
     - a slot model of routes, drops, marked cells, link errors and counters,
       and a side bit on beat 1 or 2 of a cell on every input, one case at a time
   * - ``crc32``
     - 2
     - zlib ``crc32()`` over random cells and byte strings
   * - ``egress_port``
     - 17
     - every section, then stall, sequence, faults, reset, multicast and
       sync marker sections alone, a stall limit lowered in a wait, and an
       OM reset with the line held after 0 to 3 beats
   * - ``fifo``
     - 3
     - a reference queue, with resets in mid-traffic
   * - ``ingress_port``
     - 11
     - header errors, no-path drops, reset and line rate, and a packet
       build with class map and group rewritten while packets enter
   * - ``input_buffer``
     - 18
     - input buffer and transfer stage with an arbiter model and a link
       scoreboard: ECC, masks, conflicts, drops, reset, parity, multicast, OM
       removal, RAM injection and multicast xoff, with the input-buffer
       checker bound in
   * - ``mcast_table``
     - 2
     - a reference map array
   * - ``output_buffer``
     - 23
     - a flow scoreboard under full link load, with multicast, overload,
       order, a 34,000-slot sparse run, injection, pointer parity, sync
       markers and side bits on beats 1 and 2 of cells and markers, with the
       buffer, reference-count and free-list checkers bound in
   * - ``protocol_replay``
     - 12
     - the Murphi counterexample traces of ``dv/tests/cases`` replayed on the
       arbiters and the network, each also with one message flipped. A trace
       line that cannot be mapped onto the arbiter ports fails the trace
   * - ``regs``
     - 2
     - register and fault-manager tests on the full and the layout build side
       by side, including CM, IM and OM restart and the IM epoch
   * - ``rr_pick``
     - 1 (no runs file)
     - exhaustive against a serial reference for several sizes
   * - ``secded``
     - 2
     - every single flip and random double flips

Packet benches
~~~~~~~~~~~~~~

The packet units have two benches each. The bring-up benches
(``pkt_segmenter``, 11 runs, and ``pkt_reassembly``, 22 runs) test each unit
from its own section. The check benches (``pkt_seg_check``, 15 runs, and ``pkt_reasm_check``,
22 runs) are written from the packet section of the specification and draw
their traffic with the helpers of ``rsf_tb_common.c``. They cover
errors, size limits, line rate, reset, multicast, packet number wrap, cuts,
timeouts, stalls, slow reads and the read rates of 64 and 113 cells.
``output_buffer_pkt`` (29 runs, 21 of them with seeded traffic) checks the output buffer of the packet build
against a scoreboard of descriptors, reads and releases, and counts side bits
on beats 1 and 2 of a cell as link errors of its link. ``input_buffer_pkt``
(13 runs) checks complete-packet queueing in the input buffer and transfer
stage of the packet build, with broken packets counted in ``PKT_DISCARDS``.
All six run in ``make test`` through their ``make unit-NAME`` targets.

Packet top-level suite
~~~~~~~~~~~~~~~~~~~~~~

The packet testbench (``dv/pkt/tb_rsf_fabric_pkt.sv``) drives
``rsf_fabric_pkt`` through its ports and the APB4 bus only. Its model
(``rsf_pkt_model.c``) queues the packets of every line card, decides the
verdict of every frame at ingress and keeps one queue of expected copies per
source port, output port and class, unicast and multicast together. A packet
taken at an egress port must match by its bytes a packet of its queue, and
the packets ahead of it are written off as lost. So a packet that leaves
twice, short, reordered or on a port outside its map is an error.

A packet that ends with the error bit must carry whole cells and be the
start of a copy its flow still expects, and the ``mcast`` bit of a packet
must be that of its copy. A packet cut by an IM restart is known to the model
from the test and expects no copy.

At the end of every test we check, for every port:

- the six segmenter counters against the model, and in the IM restart line
  ``RESTART_DISCARDS`` too
- ``PACKETS`` against the packets the monitor saw leave without the error bit
- ``ABORTED`` against the packets that ended with the error bit
- the discard counters plus ``ABORTED`` against the copies written off at
  that port
- ``LOST`` and ``REORDERED`` at zero
- ``PKT_DISCARDS`` of every IM against the abort cells of its ports

The lines that lose cells after their stamp (``cm_fail``, ``age_marker``)
keep ``REORDERED`` at zero and check the rest as bounds. A copy can then lose
every cell and show only in ``LOST``, so the discards plus ``ABORTED`` of a
port must not exceed the copies written off there, and each copy written off
without the error bit must have lost a cell that ``LOST`` counts.

The monitors check that ``s_axis_tready_o`` and ``m_axis_tvalid_o`` stay low
in reset, that an egress beat holds until it is taken, that ``m_axis_tuser_o``
is the same on every beat of a packet, that ``tkeep`` follows the rule of the
interface, that the error bit comes only with ``tlast``, and that no packet
leaves longer than the largest or shorter than 64 bytes. On the APB4 port they
check that ``prdata_o`` changes only in a cycle with ``pready_o``, that
``pready_o`` comes only in an access phase and that ``pslverr_o`` comes only
with ``pready_o``.

``make top-pkt-layout`` runs every line of ``dv/pkt/runs`` on the layout build
(packets of 64 to 1,024 bytes) with ``+quick``, and it is part of
``make test``. ``make top-pkt`` runs the same lines at full length on the full
build, where packets go up to 9,216 bytes.

.. list-table::
   :header-rows: 1

   * - line
     - traffic
     - checks beyond the common ones
   * - ``model_check``
     - none
     - the model's segmentation and reassembly against hand-built cells
   * - ``smoke``
     - Bernoulli 0.3 uniform, 64 to 1,518 bytes
     - nothing lost
   * - ``traffic_uniform``, ``traffic_trans_diagonal``, ``traffic_bi_diagonal``,
       ``traffic_spread``
     - Bernoulli 0.9, 64 bytes to the largest packet, one line per pattern
     - nothing lost
   * - ``traffic_spread_bursty``, ``traffic_uniform_bursty``
     - bursts of mean 16 packets to one output, load 0.8
     - nothing lost
   * - ``backpressure``
     - Bernoulli 0.7, line cards ready 40% of cycles, two ports not ready for
       a quarter of the run
     - nothing lost
   * - ``stall``
     - Bernoulli 0.6, one line card not ready for 384 slots with
       ``STALL_SLOTS`` at 64
     - at least one copy lost, every loss counted at its port
   * - ``multicast``, ``multicast_bursty``
     - 30% multicast over 16 random groups, Bernoulli or bursty 0.6
     - every copy leaves whole on every port of its map
   * - ``ingress_errors``
     - good packets between short, long, bad-destination, broken-tkeep and
       unterminated frames
     - every drop counted under its reason, the good packets all leave
   * - ``size_min``, ``size_max``
     - Bernoulli 0.9 of 64-byte or of largest packets
     - nothing lost
   * - ``size_edges``
     - 64, 111, 112, 113, 224, 225 bytes and the largest packet less one and
       whole, from every port
     - nothing lost
   * - ``reset_traffic``
     - reset while packets are on the wire at both ends, then traffic again
     - traffic after the reset clean
   * - ``reset_first_cycle``
     - a packet from every port held valid through reset
     - no beat taken before the third rising edge after ``rst_ni`` rises,
       every packet leaves
   * - ``review_uncorrectable``
     - three double-bit row flips in every IM under packets of 400 bytes and
       more, timeout at 128 units
     - every packet that lost a cell is discarded and counted, none leaves
       short
   * - ``review_interleave``
     - three rounds of largest packets from every port to the ports of OM 0
     - cells of packets partly arrived at OM 0, counted on its input links,
       never above 2kM, the open contexts of each port (``STATUS``) never
       above 2k(M - 1), no ``PARTIAL_DISCARDS``, all leave
   * - ``lost_middle``
     - a ten-cell unicast packet losing cell 4 and a multicast packet to
       three ports losing cell 6, each followed by a packet of the same
       context
     - the packet is missing at every port it reaches with one
       ``MISSING_DISCARDS`` each, the next packet leaves, ``ECC_DROPS`` of
       the IM counts one for the unicast cell and one per copy of the
       multicast cell (three OMs)
   * - ``lost_last``
     - a ten-cell packet losing its last cell, then one losing its first
     - no discard until the next packet of the context arrives, then one
       ``MISSING_DISCARDS`` per lost packet and the next packet leaves, one
       ``ECC_DROPS`` per lost cell
   * - ``timeout``
     - a ten-cell packet losing its last cell, ``TIMEOUT`` at 4 units
     - ``TIMEOUT_DISCARDS`` still 0 just before 64 slots after the last cell
       reached OM 0 and 1 by 219 slots, the next packet leaves
   * - ``partial_bound``
     - ``PARTIAL_MAX`` at 5, packets of six, seven and two cells
     - six cells leave, seven are discarded with ``PARTIAL_DISCARDS``, two
       leave, the partial count returns to 0
   * - ``cm_restart``
     - Bernoulli 0.8, 64 bytes to the largest packet, a restart of the middle
       CM and later 200 slots with its mask bit cleared
     - nothing lost, the CM back in service after its restart
   * - ``cm_fail``
     - one single-cell packet on every flow, then Bernoulli 0.8 while the
       middle CM fails (``INJ_CM_FAIL``) and trips, ``TIMEOUT`` at 128 units
     - the ``LOST`` counts of all ports add up to the cells the OMs dropped
       on the CM's links, no drop on another link, the loss bounds above
   * - ``age_marker``
     - a flow whose only cell after its first packet crosses a failing CM
       while its direct link is out of service, ``ERR_THRESHOLD`` at 0
     - no CM leaves service, ``LOST`` of the port still 0 1,000 slots after
       the cell and 1 within 2 x 1,024 + 64 slots of it, ``SYNC_MARKERS`` of
       the IM not 0, no discard, the next packet leaves
   * - ``im_restart``
     - every port of IM 1 stopped after four cells of a ten-cell packet, then
       an IM restart, packets of the other IMs across it
     - ``QUEUED_CELLS`` counts the held cells, each cut packet counted once
       in ``RESTART_DISCARDS`` of its port, ``PKT_DISCARDS`` of the IM 0
       after the restart, the next packet of every port leaves
   * - ``timeout_late``
     - a class 1 packet of the largest size, then 840 single-cell class 0
       packets from four sources to the same port, ``TIMEOUT`` at 32 units
     - the class 1 packet discarded once in ``TIMEOUT_DISCARDS``, no
       ``MISSING_DISCARDS`` for its late cells
   * - ``seg_first_beat``
     - on every port, three rounds of one-beat frames (short, broken
       ``tkeep``, bad destination), frames dropped on their first beat,
       frames broken on the first beat of their second cell (one of them on
       a ``tlast`` beat) and good packets of 64, 113 and random bytes
     - the model's drops and aborts match what was sent, all 144 good
       packets leave, every segmenter counter and ``PKT_DISCARDS`` match the
       model
   * - ``desc_head_parity``
     - a pointer flip of the descriptor queue head of OM 1 (injection area
       7), one 64-byte packet to it, then an OM restart
     - OM 1 frozen with ``PARITY_ERRORS`` 1 there only, its fatal event in
       ``FIRST_ERROR`` and the log, the packet lost and counted once in the
       model, traffic to other OMs and to OM 1 after its restart delivered
   * - ``stall_limit_lowered``
     - a largest packet to a port whose line card holds, ``STALL_SLOTS``
       lowered from 100 to 2 after 60 slots with ``pready_o`` in phase 0,
       then a second one with ``STALL_SLOTS`` set from 0 to 3 after 30 slots
       with ``pready_o`` in phase 3
     - each wait declared in the first phase 0 under the new limit, neither
       a slot early nor a slot late, one ``STALLS`` per wait, both packets
       end with the error bit once the line card takes beats again
   * - ``class_map_write``
     - six largest packets back to back from one port, ``CLASS_MAP``
       rewritten a quarter, a half and three quarters through each, the last
       write giving the traffic class the other class
     - every packet leaves whole in the class in force when its first cell
       reaches the ingress port,
       so the classes alternate, no discard
   * - ``mcast_map_write``
     - two largest multicast packets to one group, the group rewritten in
       two writes 32 cycles after each first beat, ``TIMEOUT`` at 16 units
     - the first packet whole on every port of the first map, the second on
       every port of the second, no copy elsewhere, no discard
   * - ``class_map_beat``, ``class_map_beat_ahead``
     - one packet of five cells at a time from one port, each with a
       ``CLASS_MAP`` write that moves its traffic class to the other class and
       is in force 1 to 12 cycles after its first beat, or in
       ``class_map_beat_ahead`` 3 to 0 cycles before it
     - every packet leaves whole in one class, seen in ``m_axis_tuser_o`` and
       by the model. A write in force by the first beat applies. A later
       write may apply or not, but never again once an earlier offset kept
       the old class, and never at 12 cycles
   * - ``mcast_map_beat``, ``mcast_map_beat_ahead``
     - the same with one multicast group switched between two maps that share
       some ports, the write in force for lookups 1 to 12 cycles after the
       first beat, or 3 to 0 cycles before it, every first beat of a run in
       one slot phase
     - every packet leaves whole on every port of one of the two maps and on
       no other port, under the same rules as ``class_map_beat``
   * - ``apb_hold``
     - reads of the packet area, the global registers, an IM counter, the
       group table and addresses that end with ``pslverr_o``, first with 24
       idle cycles after each and then back to back
     - every value and error as expected, ``prdata_o`` held through the
       idle cycles
   * - ``rate_113``, ``rate_113_long``
     - 113-byte packets from every port at line rate to the next port, every
       line card ready, a window of 20,000 cycles (60,000 in
       ``rate_113_long``, full build only) after 4,000 cycles of warm-up
     - ``tvalid`` high in every cycle of the window, at least 50 Gb/s of
       packet bytes at every port, and on a window of 60,000 cycles at least
       the interface figure of 50.6 Gb/s
   * - ``om_frozen_mid``, ``om_frozen_held``, ``om_frozen_free``
     - four packets of 1 to M cells from every port to the ports of OM 2, a
       quarter of them multicast to groups that also reach other OMs, then
       traffic to the other OMs. A pointer flip freezes OM 2, and software
       restarts it once ``FATAL`` shows in ``IRQ_STATUS``: at once, with one
       port held by its line card, or 100 slots later
     - the fatal event logged and ``PARITY_ERRORS`` 1 before the restart, the
       restart over within 12 slots of its write, losses only at the ports of
       OM 2 and counted at most once, a packet from every source in both
       classes to every port of OM 2 after the restart delivered, OM 2 empty
       with no open context at the end. Known failure, see below
   * - ``om_drain_mid``, ``om_drain_held``, ``om_drain_free``
     - the same traffic and timings on a drained restart, without the flip
     - the restart over once the open contexts of OM 2 time out and the held
       port is declared stalled, ``LOST`` at 0, the cells the IMs discarded
       within those of the lost packets, the rest as in the frozen lines

A cell is lost on purpose by stopping the source at the end of the cell
before it and arming one double-bit flip of the next bank row its IM writes.
The cell is then dropped at the transfer stage before its stamp. The IM sends
a packet only once it is whole, so its cells leave after the source resumes.
The timeout bounds are therefore counted from the link slot of the packet's
last cell into OM 0, seen on the links. The late bound of 16 x (4 + 1) + 128
slots gets two more for the cell to reach its port queue and nine, one for
each cell of the packet, because the port takes one descriptor a slot.

The timeout of ``review_uncorrectable`` must still exceed the longest gap
between the descriptors of one packet at its port. That gap is at most the
time one port needs to take a full output buffer at one descriptor a slot,
2,048 slots in the full build, so the line uses 128 units and waits
16 x 129 + 128 slots after the drain before it reads the counters. At 8
units a hot port of the full build times out class 1 packets still arriving
behind class 0, and their later cells count again as missing.
``+ra_timeout=N`` sets another value for that line.

A gap is counted only against a stamp context the port already holds, so
``cm_fail`` first sends one single-cell packet on every flow. Its cells are
lost inside the failing CM after their stamp, so the sum of ``LOST`` over the
ports must equal the CRC drops of the OMs on that CM's links, the trailing
losses included through the markers sent when the CM left service.
``age_marker`` takes the flow's direct link out of service and fails every CM
with ``INJ_CM_FAIL`` for 40 slots while the flow's next single-cell packet
crosses, with ``ERR_THRESHOLD`` at 0 so that no CM leaves service. The lost
cell is then the flow's last, and only an age marker can count it.

``timeout_late`` relies on the strict class priority of the descriptors. The
class 0 packets are sent so that they reach the port when about half of the
class 1 packet is described, and the port then takes their 840 descriptors,
one a slot, before the rest of the class 1 packet. With ``TIMEOUT`` at 32
units the packet is discarded at most 16 x 33 + 128 = 656 slots after its
last described cell, and its dropping context can go idle no earlier than
2 x 16 x 32 = 1,024 slots after it, so the late cells fall between the two.

``im_restart`` stops every port of IM 1 after four cells of a ten-cell packet
and reads ``QUEUED_CELLS`` (the held cells) before the restart. The model
marks the packets on the wire at those ports as cut, so they expect no copy
and count in ``RESTART_DISCARDS``. That offset of the segmenter window is
read only in this line, through the one constant ``SEG_RESTART_DISCARDS``
of the packet testbench package.

``stall_limit_lowered`` learns the phase from four reads of ``SLOT`` nine
cycles apart and places the ``pready_o`` of each ``STALL_SLOTS`` write in a
chosen phase. A ``STATUS`` read started two cycles after that ``pready_o``
samples ``stalled_o`` in the cycle after its setup phase. After a write in
phase 0 this is the cycle before the new limit is in force, where the port
must not be stalled yet, and after a write in phase 3 it is the cycle after
the declaration. The first wait reads ``STATUS`` again at once, and that
read samples ``stalled_o`` no later than the next phase 0, so a declaration
one slot late fails as well.

In an idle fabric the segmenter offers a packet's first cell in the cycle
after its seventh beat, and the ingress port takes the header beat at once.
The class is mapped in that cycle, and the group is looked up one to four
cycles later in the port's lookup phase (Packet ports). ``class_map_write``
and ``mcast_map_write`` write well after that point, so the setting of each
packet is known.

``class_map_beat`` and ``mcast_map_beat`` put the write inside that window.
The model is given both settings for a packet written after its first beat,
and the first copy out fixes the one that every copy must follow. Because
the setting is taken at one moment, once a packet keeps the old setting every
later offset must keep it too. A write in force 12 cycles after the first
beat comes after the header beat and the lookup, so it must never apply.
Both lines print the last offset at which the new setting applied. On this
build it is 7 cycles for ``CLASS_MAP`` and 9 cycles for the group. The group
cut-off depends on the slot phase of the first beats, which
``mcast_map_beat`` keeps fixed for a run.

The OM restart lines put ``TIMEOUT`` of the ports of OM 2 at ``ob_cells / 8``
units (32 in the layout build), because a drained restart waits for every
copy that reassembly holds. In ``om_drain_mid`` the IMs discard the tails of
the packets partly sent to OM 2. The ports first take the descriptors
still queued in OM 2, one a slot, and the open contexts time out within
16 x (``TIMEOUT`` + 1) + 128 slots of the last of them. Each port then
releases the cells of its open contexts, at most 2k(M - 1), one a slot.
The drained lines therefore count their bound from the last descriptor
taken at the ports of OM 2, seen on the descriptor handshakes in the top,
and expect the restart over within that sum plus 64 slots (792 slots in
the layout build, 5,616 in the full build), with ``STALL_SLOTS`` added in
``om_drain_held``. The last descriptor comes about 30 slots after the
write in the layout build and up to about 530 slots after it in the full
build, where ``om_drain_mid`` ends its restart about 4,900 slots after the
write.

Every packet must be taken at ingress before the flip is armed, so that the
IMs hold only whole packets toward OM 2 and no cell meets the OM out of
service at an ingress port. The losses at the ports of OM 2 are then
bounded by the documents.

- A port counts at most one discard or abort per copy it lost.
- The cells the IMs discarded (``OM_DROPS``), with the placement drops read
  before a frozen restart, are at most the cells of the packets lost at OM 2.
- After a drained restart, a copy that reassembly did not count had every
  cell discarded in the IMs, so ``OM_DROPS`` is at least the cells of the
  lost unicast copies less M per discard.
- After a frozen restart, ``LOST`` of a port is at most the cells of the
  unicast copies lost there. The documents do not say whether reassembly
  keeps its stamp contexts through an OM restart.

The three frozen lines fail. In the first cycles after OM 2 leaves its
reset, the output buffer assertion that a port reads or releases only a row
it was handed and still holds (``a_held_before_return``, port 0) fires, and
the run stops there. With the stop ignored (``+verilator+error+limit``) the
line cards of OM 2 take packets joined from two (``tuser`` changing inside a
packet, a packet of 1,040 bytes, payloads that match no packet of their
flow), ``REORDERED`` counts and ``FREE_ROWS`` of OM 2 ends above its 256
rows. Of the 256 copies sent to OM 2 after the restart none leaves in the
mid and held lines, and 148 are lost in the free line. "Packet ports" lists
an OM restart with copies held by reassembly as not built.

The group table is written only after its clear of 1,024 cycles after
reset, because the APB driver does not wait that long for ``pready``. A drain
ends when every expected copy has left or been written off, or when nothing
has left for 5,000 cycles.

Results
-------

The rows come from one ``.ci/run`` of fedc951 in a clean clone on two
cores (``taskset -c 0,1``, empty HOME), whose RTL, tests and checks are
those of this revision (later commits change documents and comments). The
top-level suites ran on the layout builds with ``+quick``. The run took
155 minutes (9,311 s): lint 4, test 63, elab and mutants 55 and formal 33.
The full packet top compiled on two other cores during the first 40 minutes
of the test step, and its suite ran there for 20 minutes at the end of the
test step and for the last 50 minutes of the run. The other cores were idle
otherwise.

.. csv-table:: Test runs, ``make test`` inside ``make ci``
   :header: "part", "runs", "result"

   "unit benches (19 benches)", 217, "all pass"
   "``make top-layout``", 124, "all pass, the two ``cover_`` lines left to ``make top``"
   "``make top-pkt-layout``", 47, "44 pass, the 3 ``KNOWN`` lines of the frozen OM restart fail as listed, ``rate_113_long`` left to ``make top-pkt``"
   "``make elab``, both layout tops", 2, "pass"
   "``make mutants``", 34, "31 killed, 2 waived, 1 proved equivalent"
   "``make formal``", 37, "35 pass (12 of them bounded only) and 2 are left to ``make formal``, see Formal"

The full-build results of ``make targets`` and ``make top-pkt`` are in the
README with the revision each describes.

Full-build suite
~~~~~~~~~~~~~~~~

On fac96d0, whose cell RTL differs from this revision's only in the packet
build's held count and in assertions, every one of the 126 lines of
``dv/top/runs`` passed on the full build with ``+quick`` (``make top`` with
``SIM_ARGS=+quick``, ``SIM_JOBS=2``, ``SIM_TIMEOUT=4000``), and so did the
12 target lines at full length (``make targets``).

We ran every line of ``dv/top/runs`` on the full build of adc9b01, before the
output timing changes, the 121 lines with ``+quick``
(``scripts/run_sims`` on the ``make top`` binary, ``SIM_TIMEOUT=4000``,
three at a time) and, in a second call, the 12 target lines and
``fault_link_bits`` with seeds 99 and 1007 at full length.

.. csv-table:: Cell top-level suite on the full build, adc9b01
   :header: "lines", "run", "pass", "fail"

   "121, ``+quick``", 121, 121, 0
   "12 target lines and ``fault_link_bits`` twice, full length", 14, 14, 0

``fault_messages_thr1`` sends a second burst to the pair from IM 1 to OM 2
once two iterations are enabled, because the first burst has left by then and
background traffic at 0.5 load rarely fills the pair to y = 7. It passes at
full size with seeds 95, 201 to 203, 207 and 208. ``fault_y_steps`` loads one
pair well past y in every step, so that ``fault_y_steps_eag2`` sees a bulk of
y cells within the 150 slots of a ``+quick`` step. Both lines pass on the
full build with ``+quick`` and at full length, and on the layout build with
``+quick``.

``fault_link_bits`` (seed 99) hits side bit 0 on beat 1 of a cell on the
link from IM 1 to OM 2 at full size (cycle 1448). OM 2 counts it as a link
error, and so does the receiver check of the fault tests, which counts a
nonzero side on beats 1 and 2 of a cell or marker like the specification
(Links). On the layout build the same seed lands on an idle beat, so the
layout suite has ``fault_link_bits_side`` (seed 1007), whose hit lands on
beat 1 of a cell there. With the receiver check still lacking the rule, both
lines failed on the RTL with the side check, so both reach it.

C model files
-------------

.. list-table::
   :header-rows: 1

   * - file
     - used by
     - contents
   * - ``rsf_tb_model.c``
     - top
     - traffic generator, scoreboard, shadow switch, multicast groups and path
       masks
   * - ``rsf_tb_regs.c``
     - top
     - register numbers and addresses from ``include/rsf_regs.h``, shared
       with the testbench and its fault tests
   * - ``rsf_arb_model.c``, ``rsf_arb_model_check.c``
     - top, ``arbiters``
     - the arbitration model and its directed traces
   * - ``rsf_tb_common.c``
     - top, ``pkt_seg_check``, ``pkt_reasm_check``, ``dv/pkt``
     - splitmix64, uniform and geometric draws, destination by pattern and
       class draws, the queues of cell numbers, the class map and group map
       words

Mutants
-------

``dv/mutants.tsv`` holds 33 rows, each naming a file, the exact text of the
line it changes, the new text and the unit bench that must kill it. Row 42
was written by hand, not drawn: it takes the side check of beats 1 and 2 out
of the central module's link monitor, and the ``side`` run of the central
module bench kills it.
``make mutants`` runs every row and is part of ``make ci``. Rows 8 and 19 are
waived with their reasons in ``dv/mutants_waived.txt``, and row 12 is proved
equivalent on every run by ``scripts/mutant_equiv``. Row numbers are not
reused. A row whose line is gone leaves the table, and rows from 34 on come
from later draws.

Coverage
--------

``make coverage`` builds the suite of ``make test`` again in
``build/coverage`` with Verilator's line and user coverage
(``--coverage-line --coverage-user``) and runs it, then builds the full cell
top with coverage and runs its two ``cover_`` lines. ``scripts/coverage``
merges the data of every run with ``verilator_coverage`` and reports line
and branch coverage of ``rtl/`` against 90%. A point counts once over all
instances of its module, and if and else arms and case items count as
branches. Test failures in the coverage build are printed, and the verdict is
the coverage figure. The target fails when lines or branches are below 90%,
when a module under ``rtl/`` has no data, when the full build does not
compile, or when ``dv/top/runs`` has no ``cover_`` line.

Excluded points are listed with their reasons in
``dv/coverage_exclusions.txt``:

- the constant functions of ``rsf_crc32``, ``rsf_secded_enc``,
  ``rsf_secded_dec``, ``rsf_rr_pick``, ``rsf_transfer``,
  ``rsf_output_buffer_desc`` and ``rsf_fault_manager``, each called only in a
  parameter or localparam
- the ASAP7 macro wrappers, which only synthesis reads
- ``rsf_fabric_layout`` and ``rsf_fabric_pkt_layout``, port wrappers whose
  testbenches build ``rsf_fabric`` and ``rsf_fabric_pkt`` at the layout
  configuration instead

The covergroups of the testbenches are read from the same data, because
Verilator's ``get_coverage()`` returns 0. The script counts the reachable
bins only and lists the ignore bins with their hits. It fails when a
reachable bin is not hit, when an illegal bin is hit, when a run log has no
data file beside it and the run is not a listed known failure of its build's
results file, on any data line it cannot read, and when a build whose
generated model holds a covergroup wrote no bin of it in any run.
``make coverage`` removes the run logs of an earlier pass first.

.. csv-table:: Coverage of 454d52f, ``make coverage``
   :header: "measure", "result"

   "runs", "381 unit and layout runs passing, the 3 ``KNOWN`` lines of the frozen packet OM restart failing as listed, and the 2 ``cover_`` lines passing"
   "lines of ``rtl/``", "2,554 of 2,564 (99.6%)"
   "branches of ``rtl/``", "1,577 of 1,586 (99.4%)"
   "``cg_top_arb``", "144 of 144"
   "``cg_top_corner``", "8 of 8"
   "``cg_top_inject``", "31 of 31"
   "``cg_top_mcast``", "8 of 8"
   "``cg_top_restart``", "11 of 11"
   "``cg_top_xoff``", "4 of 4"
   "``cg_top_message``", "25 of 25 reachable, the 4 ignore bins not hit"
   "verdict", "pass, with the 3 ``KNOWN`` runs named and left out"

Both figures are above the limit and every reachable bin is hit. The three
``KNOWN`` lines ``om_frozen_mid``, ``om_frozen_held`` and ``om_frozen_free``
stop at the output buffer's ``a_held_before_return`` assertion and write no
coverage data. The script names them and leaves them out, so their cycles
count toward no point. The verdict was taken by running the script of
8fb9e34 over the data of the 454d52f run. Every exclusion still matches its
point. Exclusions are keyed by line, so each RTL change needs its exclusions
checked.

Ten line points and nine branch points are open. Each is reachable by the
specification unless noted:

- saturation of ``rsf_counter``, of the input buffer's written count
  (line 584) and of the fault manager's log count (line 514), which takes
  about 2^32 events. The 8-bit rate counter of the fault manager saturates in
  ``fault_rate_saturation``.
- a packet unit that does not answer the packet register area in time
  (line 106), which no top-level port or register can cause, so it needs a
  unit bench of the register area
- the default arm of the control network's message kind (line 87) and the
  else arms of the input buffer's plan accept (line 540), the transfer stage
  (line 151) and the output queue (line 262), whose reachability the
  specification does not settle
- the context-load arm of the egress port's verdict (line 440). The context
  is loaded in the cycle after a cell's first beat and the verdict is taken
  at its fourth beat, so no cell reaches this arm. Its forward case is open.
  The outer arm is counted once in each full-build run, but that count comes
  from the random initial state of ``+verilator+seed+1`` and not from a cell
  (a full-build run with ``+verilator+seed+7`` leaves it at 0).
- the multicast arm of a small function of the input buffer's write stage
  (line 79), which multicast tests pass through, so the count looks like a
  miss of the tool

Coverage build and test build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We keep the coverage build apart from the test build. The counters slow every
run, and Verilator 5.052 handles deferred assertions differently when
coverage is on. It evaluates an ``assert final`` at once and does not flush
it when its process runs again in the same time step, as IEEE 1800 requires.
With coverage on, Verilator keeps the input of the lane 0 pick of the input
arbiter as a net of its own and settles the two lanes' picks in a loop
(``UNOPTFLAT``), so a deferred check can see ``valid_o`` and ``onehot_o``
from different inputs. ``rsf_rr_pick`` therefore computes its outputs and
checks them in one process.

``dv/tests/cases/deferred_assert_run`` shows the tool behaviour on a two-lane
pick of 20 lines. It builds the case with and without ``--coverage-line`` and
fails while the coverage build reports the assertion (170 failures in 1,000
cycles with Verilator 5.052, none without coverage). The same rule sampled
half a cycle later never fails.

Formal
------

We prove the arbitration rules and the buffer accounting with SymbiYosys on
small configurations of 4 modules and 3 CMs. The arbiters and the network use
4 ports per module. The buffer proofs use 2 ports per module, because their
bounded checks do not reach a useful depth at 4 ports. The output buffer has
16 cells there (two groups of 8 rows) and the input buffer 8 cells (two
groups of 4 rows). The output buffer there has its four direct links
and no CM links. Each proof has a harness (``formal/*_fv.sv``) that drives the
unit from free inputs, starts in reset and states at its assumptions what it
assumes of the environment. The properties are in checker modules
(``formal/*_sva.sv``) that are bound into the RTL, so a unit testbench can
compile the same properties and Verilator runs them as concurrent
assertions. Every property is one clocked expression, which is the form Yosys
proves. ``make formal`` runs ``scripts/formal``, which prints one line per
proof with its status, method and time, counts the proofs that are bounded
only, and fails on any proof that fails, is undecided, did not run or runs
past ``FORMAL_TIMEOUT`` (1,800 s). Proofs named in ``FORMAL_SKIP``
(``NAME:TASK``) are left out and reported as skipped. A name there that
matches no proof fails the run before any proof starts.

.. list-table::
   :header-rows: 1

   * - property
     - proof file and task
     - method and depth
     - assumptions
     - requirement
   * - at most one grant per lane, only in phase 1 and only to a request with
       good parity. A confirm goes only to the IM granted on that lane in the
       same slot and only after its accept passed parity. Lane 1 never
       confirms for a slot that lane 0 confirmed. The grant pointer moves
       only on a lane 0 confirm, to one beyond its IM, and the round-robin
       bound below
     - ``output_arbiter.sby prove``
     - k-induction, depth 12
     - reset first, every other input free
     - exclusive ownership (one IM per OM and slot), progress within a bound
   * - per unicast queue, the cells reported by the input buffer, less those
       planned and plus those credited back, equal PV plus the cells held in
       reservations, fills and committed bulks. PV never goes below zero and
       no cell is planned that was not queued. A bulk enters the plan only
       after a good confirm from its OM on its lane, at most one bulk per
       slot. Accepts go only to granted, requested OMs, one per lane
     - ``input_arbiter.sby prove``
     - k-induction, depth 6
     - credits only of the same slot's plan, at most 64 cells in a queue
     - nothing lost or duplicated (cell counts), exclusive ownership
   * - a message that passes its parity check is exactly the message sent one
       cycle before, and at most one message is corrupted per cycle
     - ``control_network.sby``
     - k-induction, depth 3
     - every message sent with good parity
     - nothing lost or duplicated (no half-match)
   * - the head is never an item the user holds, and the count is exactly the
       number of items not held (8 items all free, and 8 items with two taken
       at reset)
     - ``free_list.sby rows``, ``free_list.sby pages``
     - k-induction, depth 4
     - the user gives back only items it holds and pops only when an item is
       available. The checker also asserts that every free item except the
       two given back in the last two cycles can be taken at once
     - exclusive ownership, conservation of rows and pages
   * - a read never finds a count of zero, the row is freed by the read of
       its last copy and by no other, and the stored count of every row in
       use equals its copies left (4 ports, 8 rows)
     - ``output_buffer.sby refs``
     - k-induction, depth 6
     - writes only to rows with no copy left, one to n copies, each read
       announced a cycle ahead for a copy still owed
     - nothing lost or duplicated (multicast copies)
   * - free rows plus queued copies plus pending reads, less the copies
       beyond the first of every row in use, equal the capacity, and the
       same sums per group and port. A write takes a row with no copy left
       and joins exactly the queues of its tag, a read takes a copy its port
       holds, and only the last copy's read frees the row. The buffer never
       freezes. Every copy is tied in both directions to its queue entry
       (class, page and slot) or to a pending read
     - ``output_buffer.sby rows``
     - bounded, depth 16 (induction missed, see below)
     - tag rule of a good verdict, injection tied off
     - buffer conservation, exclusive ownership of rows
   * - the same sums in the packet build, where a copy may also be held by
       a descriptor of reassembly
     - ``output_buffer.sby packet``
     - bounded, depth 14
     - as ``rows``, and reassembly reads or releases only a copy it was
       given and still holds, never both at once, with valid and address
       held until the grant
     - buffer conservation, exclusive ownership of rows
   * - every page of a port queue from the head to the tail's successor has
       a rank one above the page it follows, so the pages form one acyclic
       chain, and every page before the tail links to the next with good
       parity. The head, prefetched and in-flight pages match their RAM
       words, and every live entry has good parity
     - ``output_buffer.sby queue``
     - k-induction, depth 2
     - a dequeue only of a ready head, never more entries than cells, no
       injected flip
     - exclusive ownership, nothing lost or duplicated (queue entries)
   * - rows held from their link until they return to the free list equal
       the capacity less the free rows, per group too. A row is linked only
       when free and returned only when held
     - ``input_buffer.sby cells`` (cell build), ``input_buffer.sby packet``
       (packet build), ``input_buffer.sby cells_rows`` and ``packet_rows``
     - bounded, depth 7 each, and depth 12 each in the ``_rows`` tasks
       (induction missed, see below)
     - a port holds its cell until taken, cells name existing ports and OMs,
       a multicast cell has a nonempty port map, a plan comes in phase 1 and
       names existing OMs
     - exclusive ownership of rows
   * - free rows plus queued cells plus cells dequeued and not yet freed
       equal the capacity, the cells entered less those dequeued match the
       queues' own count, and the buffer never freezes
     - ``input_buffer.sby cells``, ``input_buffer.sby packet``,
       ``input_buffer.sby cells_counts`` and ``packet_counts``
     - bounded, depth 7 each, and depth 10 each in the ``_counts`` tasks
     - as above
     - buffer conservation
   * - every page is exactly one of never handed out, free, a queue's spare
       or in use, and a page in use links to the next page of its queue.
       Every word of a front, a tail, a page in use or the read in flight has
       good parity. Every row the checker holds is in exactly one queue, read
       start or (packet build) open-packet store. The plan items match the
       front entries they name, and the cells dequeued in phase 3 are exactly
       the rows of the reads that free them
     - ``input_buffer.sby cells``, ``input_buffer.sby packet`` (stated in the
       harness)
     - bounded, depth 7 each
     - as above
     - the structure an induction proof of conservation needs
   * - the stage 1 pair flags of the input buffer's read plan equal
       ``plan_pairs`` of the registered plan items, the function of
       ``rsf_im_pkg`` that the plan itself calls
     - ``input_buffer.sby cells``, ``input_buffer.sby packet``
     - bounded, depth 7 each
     - as above
     - the plan's registered state is consistent with its items
   * - covers: the round-robin wait reaches k - 1 slots, both lanes grant,
       accept and commit. A multicast cell is written once for two port
       queues, a group takes two writes in a window, a freed row is written
       again (output buffer, depth 22). A multicast cell of the input buffer
       is linked with its markers, and a freed input-buffer row is written
       again, at step 11 in both builds (depth 12)
     - ``output_arbiter.sby cover``, ``input_arbiter.sby cover``,
       ``output_buffer.sby reuse``, ``input_buffer.sby reuse``,
       ``input_buffer.sby packet_reuse``
     - cover
     - as the proofs of the same unit
     - reachability of the proofs above

Order is not proved formally. The scoreboards check it in simulation per
source port, output port and class.

The free-list and network harnesses assume what their neighbours do: the
output buffer gives back only rows it holds (checked in the bounded
output-buffer proof and in simulation) and the arbiters send every message
with good parity (proved in the arbiter proofs). The input-arbiter harness
assumes that the input buffer credits back only cells of the plan of the same
slot and that a queue never holds more than the 64 cells of the input buffer,
which keeps PV from wrapping. Settings, masks, xoff, grants and confirms are
free in every cycle, so both lanes can accept in one cycle, also for one OM.
The free-list harness also holds the induction invariants, which name the
RAM words, and the check that a recycled item never fails its parity.

Two IMs never send a bulk to one OM for one slot. This follows from three of
the proofs together: the OM confirms one IM per slot over both lanes, the
network delivers a confirm with good parity only when the OM sent it, and the
IM commits a bulk only on such a confirm. A confirm lost to parity leaves the
OM reserved and idle and the IM returning its cells, which the input-arbiter
count covers. We have not run the arbiters and the network together in one
proof.

Round-robin bound. In threshold mode, an IM that requests on lane 0 in every
slot in which its OM grants is granted within k such slots (4 here), provided
every lane 0 grant of those slots is confirmed. Each slot that passes the IM
over moves the grant pointer at least one IM closer to it. A slot in eager
mode, or with a lane 0 grant that is not confirmed, starts the count again,
because eager mode ranks requests by count and an unconfirmed grant leaves the
pointer where it was. The checker counts the slots waited and asserts the
bound, and a second assertion (the pointer distance plus the wait stays below
k) makes it inductive.

In the output-buffer proof the input links, the bank RAMs and the transmit
FIFOs are replaced by cut points (``formal/cut``). The cut link block writes
its rows on the schedule of the real block with free data, and draws each
link's verdict together with its tag in the beat-0 cycle. The verdict waits
one slot, as in the real block, and is then held through the write window,
because the buffer registers each link's tag and port count when the slot
parity flips. A bank returns zero, and a transmit FIFO has room whenever its
ready input is high. The row accounting does not
depend on cell data. The harness assumes only the tag rule of a good verdict:
a unicast cell names one local port, a multicast cell a nonempty set of local
ports and only on a direct link. Error injection is tied off, which is why the
buffer must never freeze. The checker keeps its own bit per row and port, set
when a write joins the row to that port's queue and cleared when that port's
read of the row starts, and takes every count it compares from these bits or
from its own count of reads planned and not started.

Buffer conservation of the whole buffer is not proved by k-induction in
either buffer. With the whole invariant of the table the induction step stays
undecided in bitwuzla, yices and boolector, and no solver has returned a
counterexample. The output buffer is therefore also proved by hand-off
contracts (below), which closes its ownership and capacity sum by
induction. The input buffer is split the same way
(see Input buffer by hand-off contracts). Four ports per module have
not been tried.

With the held verdict the first writes reach the output buffer in cycle 10.
At depth 16 the ``rows`` proof covers every write, multicast join and
free-list handout up to cycle 15. The cover task shows that the first read
starts and frees a row in cycle 18 and that a freed row is first written
again in cycle 21, so reads are outside the bound. Reads and frees are
covered instead by the reference-count proof, which holds by induction for
any sequence of writes and reads that the buffer can issue, by the free-list
and queue proofs, and by simulation. The packet task at depth 14 reaches the
first grant of a read or release by address but not its start. The per-entry
checks are generated only at the small sizes of the proofs (at most 64
cells, 16 pages or 64 items), so the testbenches run the rest of the
checkers. The buffer checkers are compiled into both output-buffer
testbenches, and all 13 and 7 of their runs pass with them, with rows reused
throughout.

Output buffer by hand-off contracts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We split the output buffer at its hand-offs: free lists, write placement,
port queues, read plan, descriptors and reference counts. Each hand-off has
a contract that states what the block takes, what it gives and which rows or
copies it owns between the two. A block is proved against its own contract
with only its takes assumed. Conservation is then proved on the buffer with
every block cut to its contract (``formal/cut``), where the gives are assumed
and every take is asserted. Both directions use one set of checkers
(``formal/rsf_output_buffer_*_contract.sv``), and ``chformal`` turns the
chosen side into assumptions before ``prep``, so an assertion is never merged
with an identical assumption. The ``free``, ``queue`` and composed tasks run
the harnesses of the block proofs (``rsf_free_list_fv``,
``rsf_output_buffer_queue_fv`` and ``rsf_output_buffer_fv``) with
``CONTRACT`` set. The contract's takes then replace what the harness assumes
of the block's neighbours, and the free-list and queue harnesses check that
the block checker and the contract agree on ownership.

.. list-table::
   :header-rows: 1

   * - block
     - takes
     - gives
     - owns
   * - free list, rows and pages
     - a push only of an item it does not have, a pop only when one is
       available
     - the head is not held, count plus held equals the items, the count
       moves by pushes less pops, no parity error
     - the items not held
   * - port queue
     - an appended address is not owned, appends of one cycle are distinct, a
       dequeue only of a ready head
     - the count equals the copies owned, a ready head is owned and stays
       until dequeued with its parity verdict, parity is good unless a flip
       was injected
     - copies appended and not dequeued
   * - reference counts
     - one start a cycle, a write only to a row with no copy left and with 1
       to n copies, a read only with a copy left and announced a cycle ahead
     - the last-copy flag exactly when the read takes the last copy
     - the copies left per row
   * - read plan
     - the phase steps by one (one jump after reset), the read start is the
       window of the phase, a head stays until dequeued, a copy taken is not
       already pending
     - reads pending equal copies pending, every start names a pending copy
       and is announced with its row, windows change only after phases 1
       and 3. In the cell build a dequeue takes only a ready head
     - copies planned and not started
   * - descriptors (packet build)
     - the phase steps by one (one jump after reset), no head is ready in the
       first cycle after reset, the head stays with its parity verdict, a
       dequeued copy is not already given, reassembly reads or releases only
       copies it was given
     - the held count equals the copies given in the cycle before, a dequeue
       takes only a ready head, a parity error exactly on a bad head
     - copies with descriptors
   * - write placement
     - the free-list and read-plan gives
     - a write start only when a row is available and not on a read start,
       a nonempty tag with as many copies as ports, joins exactly the queues
       of its tag
     - none

The composition checks ``a_one_owner`` (every row off the free list has as
many copies left as it has owners, a free row has none, and each copy has at
most one owner), ``a_extra_copies`` and ``a_conservation`` (free rows plus
queued copies plus pending reads, less the copies beyond the first, equal
the capacity).

.. list-table::
   :header-rows: 1

   * - task of ``output_buffer_contracts.sby``
     - what it proves
     - method
   * - ``free``
     - the free-list contract on the free list alone
     - k-induction, depth 4
   * - ``refs``
     - the reference-count contract on its block alone
     - k-induction, depth 6
   * - ``plan``
     - the read-plan contract on the read plan of the cell build
     - k-induction, depth 4
   * - ``desc``
     - the descriptor contract on the descriptor block and the read-plan
       contract on the packet plan, the two blocks wired as in the buffer
     - k-induction, depth 2
   * - ``queue``
     - the queue contract on one port queue with its page free list and
       free injected flips, with the invariant that every owned address sits
       in the entry it was appended to
     - k-induction, depth 2
   * - ``place``
     - the write-placement contract on the buffer with the other blocks cut,
       with the tag rule of a good verdict restated on the drawn row and the
       tag register
     - k-induction, depth 8
   * - ``owners``, ``owners_packet``
     - ``a_one_owner``, ``a_extra_copies`` and every take, on the
       composition, in the cell and packet builds
     - k-induction, depth 3
   * - ``sum``, ``sum_packet``
     - ``a_conservation`` on the composition, with the read plan's bound on
       pending reads (2n in the cell build, 4n in the packet build) among its
       gives
     - k-induction, depth 4

Ownership of every row and copy and the capacity sum are therefore proved by
induction in both builds, on the condition that each block keeps its
contract. Every block contract is proved on its block (placement in the
cell build only). The sum needs the read plan's bound on pending reads
(``a_pending_bound``, which the buffer also asserts), or its induction step
starts from a state in which the pending-read count wraps. The bound is
proved on both plan blocks with invariants on their windows.

The ``desc`` harness (``rsf_output_buffer_desc_contract_fv``) feeds the
grants of the packet plan to the descriptor block as the buffer does, so the
reassembly takes of the descriptor contract are proved rather than assumed.
Reassembly requests only copies it was given and still holds, never reads and
releases one copy at once, and holds valid and address until the grant. The
queue heads are free apart from the descriptor takes. The copies of each port
are also counted in parts of four addresses, so that the induction step
relates small counts rather than one count over every address.

The packet plan's take that a copy taken is not already pending is proved
in this harness as well. Of the two fresh-copy takes, only the descriptor
contract's is assumed. The plan's take does not follow from the given copies
alone, because a copy read or released in one slot can be dequeued again in
phase 1 of the next slot while its start is still pending for phase 2 or 3.
The harness therefore asserts two invariants:

- ``a_pending_listed`` states that every pending copy is listed in the plan
  window or the active window.
- ``a_given_pending`` states that a copy both given and pending is in the
  active window at or after the current phase, and that the phase is 2 or 3.
  Its start then comes before the next grant in phase 1.

The harness has two ports, and each group starts up to four reads or
releases a slot. A group therefore never sees more requests than it can
start, so neither block refuses one, and a latched request that is not
granted is not explored by this proof.

Three of the descriptor takes exist because the block picks a head with its
parity verdict in phase 0 and dequeues it in phase 1:

- The phase steps by one from the second cycle after reset. The read-plan
  contract takes the same of its own phase. In the composition the buffer's
  local copy of the phase gives it, because the slot timer counts by one.
- No queue head is ready in the first cycle after reset. The queue gives
  this, because a ready head is owned and a queue owns nothing then.
- A head left in place keeps its parity verdict as well as its address. The
  queue gives this as ``a_gives_kept_parity``, because it stores the parity
  bit in the entry with the address. The ``queue`` task injects flips
  freely, since with good parity on every ready head the give would follow
  from ``a_gives_head_parity``.

The composed packet tasks assert all three takes. Their harness ties
injection off, so there the kept verdict already follows from the good
parity of every ready head, and ``a_gives_kept_parity`` is needed only on
the block. With any one of the takes left out and only the contract gives
checked, a bounded run of the ``desc`` harness breaks a descriptor give
(steps as ``sby`` reports them). The phase row leaves out both phase takes,
because the two blocks of the harness run on one phase.

.. list-table::
   :header-rows: 1

   * - take left out
     - step
     - check
     - expected
     - seen
   * - kept parity verdict
     - 4
     - ``a_gives_parity_error``
     - a parity error, because the head picked in phase 0 with a good
       verdict is dequeued in phase 1 with a bad one
     - no parity error, and the copy is counted as held
   * - phase steps by one
     - 5
     - ``a_gives_parity_error``
     - a parity error, because the class 0 head of port 0 that is dequeued
       has a bad verdict
     - no parity error. Phase 0 lasts three cycles, so the head is picked
       again in the cycle of its dequeue, and the second dequeue takes the
       next head with the verdict of the first
   * - no head in the first cycle
     - 4
     - ``a_gives_parity_error``
     - a parity error, because the class 0 head of port 0 that is dequeued
       has a bad verdict
     - no parity error. The head is ready in the first cycle and phase 0
       lasts two cycles, so it is picked twice, and the second dequeue takes
       the next head with the verdict of the first

We checked that the proofs can fail. With the bound at 2n - 1 the ``plan``
task fails, and without the bound the sum's induction fails. In scratch
copies of the RTL, which are not committed, a descriptor block that counts a
head with a bad verdict as held fails the ``desc`` induction, and a bounded
run breaks ``a_gives_held`` and ``a_gives_held_owned`` at step 6. A packet
plan that leaves the releases out of its pending count fails
``a_gives_pending_count`` at step 9. One that leaves the releases out of its
plan window breaks ``a_pending_listed`` and ``a_pending_in_windows`` at
step 9, and a descriptor contract that keeps a released copy as given breaks
``a_given_pending`` and ``a_part_given`` at step 9. Without
``a_given_pending`` the ``desc`` induction fails on the plan's
``a_takes_fresh_copy``.

A queue that flips the parity bit of the head entry when it loads the head
page from a completed tail page fails the ``queue`` induction on
``a_gives_kept_parity`` and ``a_head_page``, and a bounded run breaks
``a_head_page`` at step 6. A queue that recomputes the parity of the entries
held in its tail page every cycle turns a flipped head good while it is
kept. It breaks only ``a_gives_kept_parity``, in the induction and at step 4
of a bounded run, where the head appended with a flip shows a bad verdict and
then a good one. In the composition, a descriptor block fed the local phase
with its low bit inverted fails the ``owners_packet`` induction on
``a_takes_phase``, and one shown every head ready in the first cycle breaks
``a_takes_first_cycle`` and the queues' ``a_takes_dequeue_ready`` at step 2.

Run one at a time with ``sby`` on a heavily loaded shared machine, the ten
tasks took 16 minutes of wall time in all (10 minutes of CPU time),
``desc`` 35 s (35 s) and the longest ``sum_packet`` 432 s (239 s),
``queue`` 253 s (140 s) and ``sum`` 87 s (89 s). The CPU time is the process
time that ``sby`` reports, which adds up the base case and the induction
step, and these run side by side, so it can exceed the wall time.

The contracts are bound as assertions into both output-buffer testbenches and
both top-level testbenches, so every OM of a top-level run checks them. The
cell top also reads the two descriptor blocks of the packet build, which it
never instantiates, because the conservation checker names their contracts
in a branch that the cell build does not elaborate. All 14 runs of
``dv/unit/output_buffer``, all 8 of ``dv/unit/output_buffer_pkt``, the 119
of ``make top-layout`` and the 29 of ``make top-pkt-layout`` pass with them
in the CI run of 269900b, and so do the 121 lines and 14 full-length lines
of the full cell build (Full-build suite). No contract fired. The full
packet build reads the same file list, and ``make top-pkt`` passes with the
contracts on 002a7e2 but for the 3 ``KNOWN`` lines of the frozen OM restart.

The contracts add about a sixth to the generated C++ of each layout top and
leave its build time within the noise of a shared machine. The cell build
peaks at 4.5 GB with and without them. They slow the simulation by about a
tenth, which shows only when both binaries run side by side, one run each on
one core, because the load of the machine changed more than that between
whole suites. Times are wall time on two cores with CPU time in parentheses.

.. list-table::
   :header-rows: 1

   * - measure
     - without
     - with
   * - ``make build/top_layout/Vtb_rsf_fabric``
     - 350 s (454 s)
     - 351 s (396 s)
   * - ``make build/top_pkt_layout/Vtb_rsf_fabric_pkt``
     - 357 s (370 s)
     - 417 s (370 s)
   * - ``make top-layout``
     - 368 s (416 s)
     - 352 s (390 s)
   * - ``make top-pkt-layout``
     - 63 s (69 s)
     - 75 s (74 s)
   * - ``mcast_stamp_wrap`` of ``make top-layout``, side by side
     - 128 s (87 s)
     - 137 s (97 s)
   * - ``make top-pkt-layout`` one run at a time, side by side
     - 92 s (61 s)
     - 97 s (68 s)

The input-buffer proof cuts only the bank RAMs. The ports, the admission
pulses, the write hold, the mask and the slot plan are free, except that a
port holds its cell until it is taken, a cell names only ports and OMs of the
configuration, a multicast cell has a nonempty port map, and a plan comes in
phase 1 and names only existing OMs. In the packet build the segment field of
each cell is free as well and is held with the cell. The checker holds a bit
per row, set when the cell enters the queues and cleared when the row goes
back to the free list, either by its freeing read or, in the packet build,
as a row of a broken packet. It counts cells entered less cells dequeued and
less rows of broken packets, with the markers that the read plan reports
left out. The queues' own count includes the cells that the packet build
holds for open packets, so the same sums hold in both builds. Rows are not
counted from their link to their freeing read, because in the packet build
broken packets return rows without a read.

The proof runs at 4 modules with 2 ports per module and 8 cells. A group
hands out each of its four rows once before it takes a freed row again, and
the covers reach the first reuse at step 11. The ``cells`` and ``packet``
tasks check every property of the harness and the checker with yices and
reach depth 7, short of a row's return. A smaller buffer does not bring the
reuse closer. With 4 cells (two rows a group) the cell-build cover still
reaches it at step 11, because the first freeing read sets that step and
not the fill of a group.

Instead we split the checks by what they read. The ``_rows`` and
``_counts`` tasks remove the harness properties with ``chformal`` before
``prep``, so Yosys also drops the page owners and the other state that only
the harness reads, and run bitwuzla. The ``_rows`` tasks keep the checker's
row properties (rows held per group and in total, a row linked only when
free and returned only when held) and reach depth 12 in both builds, which
takes in the first reuse. The ``_counts`` tasks keep the three sums, the
bound on reads pending and the freeze check, and reach depth 10 in both
builds. Runs of the same tasks at depth 11 with ``sby`` alone passed in
688 s (cell build) and 565 s (packet build), which is over the CI budget, so
the files keep depth 10. Depth 12 of the sums has not been run, so the sums
still stop short of the first reuse. The capacity sum follows from the row
total, which is checked to depth 12, and the other two sums, so steps 10 and 11 lack the queues' count
(``a_queue_count``), the cells-to-rows count (``a_cells_hold_rows``), the
bound on reads pending and the freeze check. With every property in one
task, bitwuzla spent more than 5 minutes on step 8. On the reduced models
yices and abc ``bmc3`` were slower than bitwuzla, and boolector much slower.

A planted fault was run against the ``_rows`` tasks in a scratch copy of
the write stage, which is not committed: the free list of group 0 drops
every push of row 0. The cell build fails ``a_rows_held`` and
``a_group_rows_held`` at step 10, after the first freeing read, which the
depth-7 check cannot reach. The packet build fails the same two at step 6,
where a broken packet returns its row without a read.

The input-buffer checker is
compiled into the input-buffer testbench, and all 18 of its runs pass with
it. The packet input-buffer bench compiles it too, and all 13 of that
bench's runs pass with it, broken packets included.

The formal step of ``make ci`` (``scripts/formal`` with the two input-buffer
row-reuse covers left out by ``FORMAL_SKIP``) was run on b3530ee four tasks
at a time on a shared machine: 23 tasks passed (8 of them bounded only), none
failed, and 2 were reported as skipped. The tasks took 1,937 s of wall time
added up, so the step takes about 16 minutes at two at a time. The four
``_rows`` and ``_counts`` tasks of the input buffer were added later and
timed on their own with ``scripts/formal``, two at a time. All four passed
in 844 s added up, which adds about 7 minutes to the step. The rows of
``output_buffer_contracts`` give the times of its tasks run on their own,
one at a time with ``sby`` (Output buffer by hand-off contracts).

.. list-table::
   :header-rows: 1

   * - task
     - method
     - time
   * - ``control_network``
     - k-induction, depth 3
     - 7 s
   * - ``free_list rows``, ``free_list pages``
     - k-induction, depth 4
     - 166 s, 78 s
   * - ``input_arbiter prove``, ``input_arbiter cover``
     - k-induction, depth 6, and cover, depth 12
     - 143 s, 7 s
   * - ``output_arbiter prove``, ``output_arbiter cover``
     - k-induction, depth 12, and cover, depth 24
     - 3 s, 10 s
   * - ``output_buffer queue``, ``output_buffer refs``
     - k-induction, depth 2 and depth 6
     - 14 s, 1 s
   * - ``output_buffer rows``, ``output_buffer packet``,
       ``output_buffer reuse``
     - bounded, depth 16 and depth 14, and cover, depth 22
     - 392 s, 246 s, 112 s
   * - ``output_buffer_contracts`` ``free``, ``refs``, ``plan``, ``desc``,
       ``owners``, ``owners_packet``
     - k-induction, depth 4, 6, 4, 2, 3 and 3
     - 34 s, 1 s, 2 s, 35 s, 33 s, 57 s
   * - ``output_buffer_contracts`` ``queue``, ``place``, ``sum``,
       ``sum_packet``
     - k-induction, depth 2, 8, 4 and 4
     - 253 s, 25 s, 87 s, 432 s
   * - ``input_buffer cells``, ``input_buffer packet``
     - bounded, depth 7 each
     - 257 s, 246 s
   * - ``input_buffer reuse``, ``input_buffer packet_reuse``
     - cover, depth 12 each, in ``make formal`` only
     - 688 s, 1,399 s (single runs on a loaded machine)
   * - ``input_buffer cells_rows``, ``input_buffer packet_rows``
     - bounded, depth 12 each
     - 273 s, 275 s
   * - ``input_buffer cells_counts``, ``input_buffer packet_counts``
     - bounded, depth 10 each
     - 196 s, 100 s

A proof that runs past ``FORMAL_TIMEOUT`` is stopped and counted as
failed.

The input arbiter, output arbiter and network checkers are compiled into
``dv/unit/arbiters``. The buffer checkers (``rsf_output_buffer_sva``,
``rsf_output_buffer_refs_sva``, ``rsf_output_buffer_queue_sva``,
``rsf_output_buffer_request_sva``, ``rsf_free_list_sva`` and
``rsf_input_buffer_sva``) bind themselves into the RTL from the file lists of
``dv/unit/output_buffer``, ``dv/unit/output_buffer_pkt``,
``dv/unit/input_buffer`` and ``dv/unit/input_buffer_pkt``, so every run of
those benches checks them. The structure properties of the input-buffer
harness (``rsf_input_buffer_fv``) run only in the proofs.

Input buffer by hand-off contracts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We split the input buffer in the same way, at write placement with its
free-row lists (``rsf_input_buffer_write``), the queues with the page RAM and,
in the packet build, the open-packet store (``rsf_input_buffer_queues``), and
the read plan (``rsf_input_buffer_plan``). The top of the buffer keeps the
release of rows, which pushes the row of a freeing read or of a broken packet
back to its group. A row is owned by exactly one of three holders: the free
list of its group, the queues (from its link until its dequeue or its return
as part of a broken packet) or the read plan (from its dequeue until its
freeing read starts). Pages never leave the queues block, so they have no
contract of their own. The checkers are ``formal/rsf_input_buffer_*_contract.sv``
and are used in both directions, as in the output buffer.

.. list-table::
   :header-rows: 1

   * - block
     - takes
     - gives
     - owns
   * - write placement and free rows
     - a push only of a row off the free list
     - free rows plus rows held equal the rows of the group, a write starts
       only on a free row, each start is linked from exactly one slot with
       its own group and row, a linked entry is a cell with good parity, no
       parity error
     - the free rows
   * - queues
     - a linked cell is in range, not a marker, not already owned and
       distinct from the other links of the cycle, a dequeue takes at most
       one page from the front and reports its markers exactly
     - the cell count equals the cells owned, the cells in view at the front
       are owned and distinct, what a dequeue leaves keeps its place, a row
       of a broken packet is owned, not dequeued in the same cycle and never
       in a cycle with a freeing read of its group, no parity error unless a
       flipped entry was linked or seen
     - cells linked and not yet dequeued or freed
   * - read plan
     - the front cells are distinct and not pending, and keep their place
       until dequeued
     - a dequeue stays within the front and reports its markers exactly, a
       freeing read names a row of its own group that is pending or
       dequeued in the same cycle, no parity error unless a front entry in
       view has a bad parity
     - cells dequeued and not yet freed
   * - release (top of the buffer)
     - the gives above
     - checked through the takes of the free-row lists
     - none

The owners checker (``rsf_input_buffer_owners_contract``) asserts
``a_one_owner`` (a row off its free list is queued or pending and never both,
and a free row is neither), ``a_pending_count`` (the reads pending of the
buffer equal the cells the plan owns) and ``a_conservation`` (free rows plus
queued cells plus reads pending equal the capacity). The owners checker is
not disabled by a freeze, because a freeze stops new work but moves no row.

Where the testbench flips the parity of a front entry in place to test the
freeze, the front no longer matches what was dequeued. The checks that a
front keeps its place are therefore left out in a cycle in which an entry in
view has a bad parity.

The proofs run at 4 modules with 2 ports per module and 8 cells, as the
bounded input-buffer proof does. The composed tasks use the cut blocks of
``formal/cut`` with the real top of the buffer and its banks. The block
harnesses of the queues and the read plan take their set-up and invariants
from ``formal/rsf_input_buffer_fv.svh``, which the bounded harness
``rsf_input_buffer_fv`` includes as well. A harness names the blocks it
holds in macros before the include, and only the invariants of those blocks
are compiled, so an invariant added for one proof is checked in every
harness that holds its block. The times below are the process time of one
run of each task on one core, 15 minutes for the seven tasks added up.

.. list-table::
   :header-rows: 1

   * - task of ``input_buffer_contracts.sby``
     - what it proves
     - method
     - time
   * - ``write``
     - the write contract on write placement and its free-row lists alone.
       The harness also asserts that every row is exactly one of held, in
       the free FIFO once or not yet handed out by the counter
     - k-induction, depth 3
     - 3 s
   * - ``owners``, ``owners_packet``
     - ``a_one_owner`` and every take of the three contracts, on the
       composition, in the cell and packet builds
     - k-induction, depth 3
     - 39 s, 36 s
   * - ``sum``, ``sum_packet``
     - ``a_pending_count`` and ``a_conservation`` on the composition, with
       ``a_one_owner`` and the takes assumed from ``owners``
     - bounded, depth 5
     - 65 s, 67 s
   * - ``queues``
     - the queues contract on ``rsf_input_buffer_queues`` alone, with its
       takes and the facts below assumed, and invariants on the queue
       fronts, tails, page chains, page owners and open packets
     - bounded, depth 4 (cell build)
     - 578 s
   * - ``plan``
     - the read-plan contract on ``rsf_input_buffer_plan`` alone, with its
       takes and the facts below assumed, and invariants on the start
       addresses, windows and pending starts
     - bounded, depth 5 (cell build)
     - 112 s

Ownership of every row is therefore proved by induction in both builds, on
the condition that each block keeps its contract. The write contract is
proved on its block. The queues and read-plan contracts are bounded on their
blocks, so the ownership proof rests on them as assumptions, and they are
checked in every simulation run below. The queues task reaches links and
fronts up to step 3 and the plan task the first dequeue and release start
(step 4), both short of a row's return.

Neither block keeps its gives with only its contract's takes assumed, so
each block harness assumes facts that its neighbours keep but their
contracts do not give. The queues harness assumes that a link goes only to a
queue whose tail was open in the cycle before, that queue numbers and
multicast OM sets are those of the build, that a unicast entry has no OM set,
that a port links at most one entry a cycle and only with hold room, that a
linked entry is sealed, and that nothing is linked in the cycle after a
freeze. The plan harness assumes that at most ``FRONT_CELLS`` entries are in
view, that each is in range with good parity and that markers appear only in
unicast queues, so a front entry flipped in place is not covered there. These
facts belong among the gives of the write and queues contracts, which would
change checkers bound into every testbench, and they have not been moved
there.

Neither block contract is proved by induction on its block. On the queues
block the induction step at depth 2 with bitwuzla returned a counterexample
from an unreachable state, a page read returning to a queue number past the
last queue, which the page-owner invariant rules out. With that invariant the
step at depth 2 was undecided after 27 minutes with bitwuzla, and with the
harness invariants assumed the contract's gives alone were undecided after
15 minutes. Without it the step at depth 2 with yices was undecided after
15 minutes and the step at depth 3 with bitwuzla after 23 minutes. On the
plan block the step at depth 2, 3 and 4 was undecided after 15 to 21 minutes
with yices and with bitwuzla, and ``abc pdr`` proved one of its properties
in 20 minutes. With the harness invariants assumed, the plan contract's
gives follow by induction at depth 2 in 3 minutes, and so does
``a_plan_items`` with the other invariants assumed. The step that is missing
is an inductive form of ``a_dequeued_read`` and ``a_pending_reads``, which
tie the release starts that stage 2 registers in phase 2 to the cells
dequeued in phase 3. Neither was decided in 15 minutes with the others
assumed.

A bounded run one cycle deeper does not fit the formal step either. Step 4
of the queues task was undecided after 20 minutes with bitwuzla, which takes
3 minutes for step 3, and step 5 of the plan task after 10 minutes, so the
file keeps depths 4 and 5.

The capacity sum is bounded at 5 cycles, short of the row return at
step 11 that the row-reuse cover reaches. With ``a_one_owner`` assumed, its
induction step at depth 3 was undecided after 3 minutes with yices and after
7 minutes with bitwuzla, and a bounded run with bitwuzla spent more than
2 minutes on step 5, so the file keeps depth 5. The sum follows from
``a_one_owner``, the counts that the write and queues contracts give and
``a_pending_count``, so beyond step 4 it rests on the pending count, which has
no induction proof. Tried again on this revision, the induction step at depth 2 with yices
was undecided in its first step after 1.5 minutes, ``abc pdr`` did not
converge in 2 minutes, and a bounded run to depth 12 with bitwuzla was still
on step 5 after 15 minutes. We expect the step to need the distinctness of
the front entries stated pair by pair, or a map from cell to place in the
checker, which the checkers do not have yet.

The figures of the capacity sum were taken on RTL that did not yet register
the pointer parity checks or update the markers of the plan's item stage in
phase 3 (Synthesis, Unit boundaries). The task times and the induction
attempts on the blocks are of RTL with both changes, in which the write cut
has the drop flag as a port of its own. On it every task passes, and so do
the 31 runs of the two input-buffer benches with the contracts bound.

The contracts are bound as assertions into ``dv/unit/input_buffer``,
``dv/unit/input_buffer_pkt`` and both top-level testbenches (through
``formal/rsf_input_buffer_contracts.f``), so every IM of a top-level run
checks them. All 18 runs of ``dv/unit/input_buffer`` and all 13 of
``dv/unit/input_buffer_pkt`` pass with them, the parity and pointer-injection
runs included, and so do the 119 runs of ``make top-layout`` and the 29 of
``make top-pkt-layout``. No contract fired. The full builds read the same
file lists, and with these contracts ``make top`` passes on fac96d0 and
``make top-pkt`` on 002a7e2, but for the 3 ``KNOWN`` lines of the frozen OM
restart.

Not run
-------

- The fabric targets on the full build run only in ``make targets``,
  ``make top`` and ``make test FULL=1``, not in CI, because the full build
  takes about 40 CPU-minutes to compile and a 22,000-slot target run about
  400 CPU-seconds at about 240 cycles per CPU-second. Verilator 5.052 stops
  with an internal error when a hierarchical block has a struct type
  parameter, so the modules cannot be compiled once each.
- The packet suite at full size runs in ``make top-pkt`` and
  ``make test FULL=1``, outside CI.
- The rest of ``dv/top/runs`` runs on the full build in ``make top`` only,
  outside CI. It ran on this revision with ``+quick`` (see Full-build
  suite), not at full length, which would take about 21,000 CPU-seconds.
- Cover properties in the RTL. Coverage is read from the Verilator coverage
  data by ``make coverage``.
- A kind-bit flip inside a cell. ``fault_link_bits`` hits the kind bit on a
  quiet fabric only, so it lands on idle beats, because a kind flip inside a
  cell stops the link monitors from counting that cell and breaks the
  cell-count checks at the end of the test.
- The arbiters and the network together in one proof (see Formal).
