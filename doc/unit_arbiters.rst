Arbiters and control network
============================

Each IM has an input arbiter (``rsf_input_arbiter``) and each OM an output
arbiter (``rsf_output_arbiter``). One control network
(``rsf_control_network``) joins all of them. The arbiters keep the per-queue
counters, fill the direct links, run request, grant, accept and confirm on two
lanes, and hand each input buffer the plan of every slot. Lane 0 carries
iteration 1 and lane 1 iteration 2. The rules follow the specification
sections "Counter pipeline", "Arbitration" and "Control network" and the rules
R1 to R8 of the protocol models.

Every message goes through one register in the network, so a message sent in
phase p is seen in phase p + 1. A slot S therefore runs like this.

.. list-table::
   :header-rows: 1

   * - phase
     - input arbiter
     - output arbiter
   * - 0
     - Commit or return the reservations of slot S-1. Fill for S+5. Lane 0
       requests for S+5, lane 1 requests for S+4
     - Sample ``ctrl_i`` and ``mask_i``
   * - 1
     - Hand out the plan for S+3. Work out the cells each accept would take
     - Grant on both lanes
   * - 2
     - Accept lane 1, then lane 0, and reserve the cells
     -
   * - 3
     - Add ``enq_counts_i`` and ``credit_i`` to PV
     - Confirm. Sample the own ``xoff_i``

Input arbiter
-------------

PV is 12 bits per queue. Queue q is OM * 2 + class for unicast and 16 + class
for multicast, as in ``rsf_queue_counts_t``. PV changes only at these points.

- Phase 0: every returned reservation is added and the fill is taken.
- Phase 2: the accepted cells are taken.
- Phase 3: ``enq_counts_i`` and, when ``credit_valid_i`` is set,
  ``credit_i`` are added. Both inputs are ignored in other phases.

Multicast cells reach PV through their markers in the unicast queues, so the
multicast queues keep no PV (their offsets read zero) and their reports are
not read. ``mc_head_valid_i`` and ``mc_head_oms_i`` are present and not read,
and ``plan_o.direct_mcast`` is always zero.

Settings
~~~~~~~~

In every phase 0 the arbiter samples the request mode (``ctrl_i.eager``), the
iteration count (``ctrl_i.two_iter``), y (the CMs in service among the
``CFG.cms`` built), its row of ``mask_i.direct`` and ``mask_i.om``. Lane 0
uses the settings of its own slot. Lane 1 for slot T runs in slot T-4 under
the settings sampled in slot T-5, and runs only if ``two_iter`` was set then.

xoff from OM j arrives as ``xoff_i[j]`` and is sampled in phase 0. The sample
holds for the requests and the accepts of the slot. A message with bad parity
reads as xoff on both classes. A class in xoff is left out of the fill, the
request counts and the reservations, and keeps its PV.

Fill and requests
~~~~~~~~~~~~~~~~~

Returned reservations are added before the fill and the requests read PV
(rule R6), so returned cells go out without losing a slot.

For each OM j whose direct link and OM are both in service, the fill takes one
cell from class 0, or from class 1 when class 0 is empty or in xoff. For an OM
out of service the fill takes a discard in the same way, whatever its xoff and
direct link, and the plan marks it in ``direct_drop``. The fill for slot T is
handed out in the plan of slot T-3.

The sum of both classes' PV of each OM is registered at the end of phase 3
(``sum_q``). The phase 0 request selects it, one class or zero by the xoff of
that cycle, and adds the returned reservations of the classes not in xoff.
This keeps the class-sum adder off the path from the confirm to the request.
Each count is clipped at 8 before the select, because the request only
compares it with y, so the add of the returns and the fill is six bits wide.
A returned reservation is worked out whenever a reservation is held (phases 3
and 0) without waiting for the phase decode, and only phase 0 reads it.

The open count of OM j is the PV of its classes not in xoff, less the fill.
Requests are made on it as below, and none is made with y = 0 or toward an OM
out of service.

.. list-table::
   :header-rows: 1

   * - mode
     - direct link (i,j)
     - request when
     - count sent
   * - threshold
     - in service
     - open >= y
     - y
   * - threshold
     - out of service
     - open >= 1
     - min(open, y)
   * - eager
     - either
     - open >= 1
     - min(open, y)

Lane 1 uses the same open count. The IM requests on lane 1 for slot T only if
it made no lane 0 accept for T, whether or not that accept was confirmed
(rule R1).

Accept and reservation
~~~~~~~~~~~~~~~~~~~~~~

PV does not change between the end of phase 0 and the accept, so in phase 1
the arbiter works out, for every OM, the cells a lane 1 accept would take, a
lane 0 accept would take, and a lane 0 accept would take after a lane 1 accept
of the same OM. Each is the bulk size that the request rule of its slot gives
on the open count at that point (y in threshold mode with the direct link in
service if at least y remain, else nothing, and min(open, y) otherwise).
Class 0 is taken first, and only classes not in xoff are taken.

In phase 2 the arbiter considers only grants from OMs it asked on that lane
and whose parity checks.

1. Lane 1 picks from the accept pointer among its grants with a bulk of at
   least one cell. A lane 1 grant is always supported, because the open count
   cannot shrink between the request and the accept.
2. Lane 0 drops a grant whose bulk after the lane 1 accept would be empty,
   counts it as declined, and picks from the accept pointer among the rest.
   Only the OM taken by lane 1 can be dropped.
3. Both accepts are sent and their cells leave PV in the same cycle.

An accept reserves the bulk size on the count left at the accept, so in eager
mode it can carry more cells than the count it asked for. The OM does not use
the count after its grant.

Each lane keeps one reservation register (OM and cells per class). In the next
phase 0 a valid confirm from that OM on that lane commits it, and otherwise its
cells are returned. A lane 0 commit moves the accept pointer one beyond its OM.

Plan
~~~~

``plan_valid_o`` is set in phase 1 of slot T-3 when the plan for T carries a
direct cell or a bulk. ``direct_valid`` and ``direct_cls`` come from the fill
made in slot T-5. The bulk comes from the lane 0 commit of slot T-4 or the
lane 1 commit of slot T-3, and there is never both. ``bulk_count`` holds the
committed cells per class and adds up to at most y.

``plan_valid_o`` leaves a flop, which is loaded at phase 0 from the fill and
bulk that the plan registers take at the same edge. The phase steps by one
every cycle, so the flop is high exactly in the phase 1 that follows. A reset
or an IM restart clears it together with the plan registers, and the port
stays low until the first plan after the release, as with a decoded phase.

Output arbiter
--------------

In phase 1 the arbiter grants at most one request per lane. A request counts
only if its parity checks. Lane 0 grants while the OM is in service. Lane 1
grants for slot T only if ``two_iter`` was set in slot T-5, the OM was in
service then, and its lane 0 sent no confirm for T. Neither lane grants while
both classes of the own ``xoff_i`` are set, as sampled in phase 3 of the slot
before, which is the value the input arbiters see in phase 0.

- Threshold mode picks round-robin from the grant pointer among all requests.
- Eager mode caps each count at y and picks round-robin among the requests
  with the largest capped count. A full load (count y) is the largest
  possible, so it wins first.

Both lanes use the one grant pointer and may grant the same IM. In phase 3 the
arbiter confirms each lane's grant when the accept from that IM arrives with
good parity. A lane 0 confirm moves the grant pointer one beyond the IM.

The eager pick runs seven round-robin picks in parallel, one per count level,
and a final select of the highest level that has a request. The cone from the
network register to the grant register is the parity check, the level compare,
one pick and a seven-way priority select.

Control network
---------------

The network registers every request, grant, accept and confirm of both lanes
and every IM and OM pair once, and delivers them as sent. It adds the even
parity to each OM's raw xoff and sends a copy to every IM. All registers reset
to zero, which is an idle message with good parity and no xoff.

Error injection
~~~~~~~~~~~~~~~

``inject_i`` is a type parameter ``inject_t``, by default ``rsf_msg_inject_t``
of ``rsf_pkg``. In the fabric the error injector drives it with a count of one
at phase 0 of each injection slot (interface document, error injection).

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``load``
     - 1
     - one-cycle pulse that takes the other fields and restarts the count
   * - ``kind``
     - 3
     - 1 request, 2 grant, 3 accept, 4 confirm, 5 xoff, 0 nothing
   * - ``lane``
     - 1
     - lane of a request, grant, accept or confirm
   * - ``im``, ``om``
     - 3 each
     - the pair whose wire is hit
   * - ``count``
     - 16
     - events to inject, 0 stops

An event flips the parity bit of the chosen message as it is registered. A
request, grant, accept or confirm is hit only when it carries a valid message,
so each event loses exactly one message. xoff has no valid bit and is hit once
per cycle. Each injected event is counted by kind.

Registers
---------

Every counter is 32 bits, saturates and is cleared by a write of any value. A
read of an unlisted offset, or of a PV offset not aligned to four bytes,
answers ``error``. A write to a read-only register is ignored. Offsets are
bits 11:0 of ``addr``.

Each of the three units decodes its offsets into a counter index or another
readable word and leaves the rest to ``rsf_reg_window``, which the central
module and the output buffer use as well. The window clears the counter named
by a write, selects the read data, and registers ``ready``, ``error`` and
``rdata`` one cycle after ``valid``.

Input arbiter (IM window, unit 1):

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - LANE0_MATCHES
     - counter
     - 0
     - lane 0 commits
   * - 0x004
     - LANE1_MATCHES
     - counter
     - 0
     - lane 1 commits
   * - 0x008
     - DECLINED_GRANTS
     - counter
     - 0
     - slots with a lane 0 grant dropped for lack of cells
   * - 0x00C
     - MSG_PARITY_ERRORS
     - counter
     - 0
     - grants, confirms and xoff messages that failed parity, one per message
       and cycle
   * - 0x010
     - ACCEPT_PTR
     - RO
     - 0
     - accept pointer
   * - 0x100 + 4q
     - PV(q)
     - RO
     - 0
     - PV of queue q (0 to 17)

Output arbiter (OM window, unit 1):

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - GRANTS
     - counter
     - 0
     - grants sent, both lanes
   * - 0x004
     - CONFIRMS
     - counter
     - 0
     - confirms sent, both lanes
   * - 0x008
     - MSG_PARITY_ERRORS
     - counter
     - 0
     - requests and accepts that failed parity
   * - 0x00C
     - GRANT_PTR
     - RO
     - 0
     - grant pointer

Control network (area 2):

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - INJECTED_REQ
     - counter
     - 0
     - requests corrupted
   * - 0x004
     - INJECTED_GNT
     - counter
     - 0
     - grants corrupted
   * - 0x008
     - INJECTED_ACC
     - counter
     - 0
     - accepts corrupted
   * - 0x00C
     - INJECTED_CNF
     - counter
     - 0
     - confirms corrupted
   * - 0x010
     - INJECTED_XOFF
     - counter
     - 0
     - xoff messages corrupted (cycles)
   * - 0x014
     - INJECT_REMAINING
     - RO
     - 0
     - events still to inject

The counters take the events of a cycle two cycles later.

Error cases
-----------

A message whose parity fails is discarded and counted by its receiver.

.. list-table::
   :header-rows: 1

   * - lost message
     - input arbiter
     - output arbiter
   * - request
     - PV keeps the cells
     - no grant, pointer unchanged
   * - grant
     - no accept, PV keeps the cells
     - no confirm, pointer unchanged
   * - accept
     - returns the reservation in the next phase 0, no bulk in the plan
     - no confirm, pointer unchanged
   * - confirm
     - returns the reservation in the next phase 0, no bulk in the plan,
       accept pointer unchanged, no lane 1 for that slot
     - reserved and idle for the slot, pointer moved, no lane 1 grant for that
       slot
   * - xoff
     - both classes of that OM in xoff for the slot
     -

Parity errors to the fault manager
----------------------------------

Each arbiter also reports what it discards on ``parity_error_o``, five bits in
the order of the injection kinds, so bit k-1 stands for kind k. A bit is set
for one cycle, the cycle after at least one message of that kind failed parity
at the arbiter's input. Several bad messages of one kind in one cycle give one
pulse, while ``MSG_PARITY_ERRORS`` counts each of them. The IM and the OM pass
the OR of the bits to the fault manager as a message event.

.. list-table::
   :header-rows: 1

   * - bit
     - message
     - driven by
   * - 0
     - request
     - output arbiter
   * - 1
     - grant
     - input arbiter
   * - 2
     - accept
     - output arbiter
   * - 3
     - confirm
     - input arbiter
   * - 4
     - xoff
     - input arbiter

The bits an arbiter does not drive are zero.

Assertions
----------

- PV never goes below zero at the fill or the accept, and never overflows.
- An IM commits at most one bulk per slot, and a lane 1 commit only follows
  iteration 2 being enabled.
- An OM never confirms two IMs for one slot, grants at most one IM per lane,
  grants only valid requests, and in eager mode grants the largest capped count.
- Requests and accepts leave an input arbiter only in phases 0 and 2, grants
  and confirms an output arbiter only in phases 1 and 3.
- ``plan_valid_o`` is set exactly in phase 1 of a slot whose plan carries a
  direct cell or a bulk.
- The network injects at most one event per cycle and counts it down.

Verification
------------

``make unit-arbiters`` builds ``dv/unit/arbiters``: eight input arbiters,
eight output arbiters and the network of the full build, and a second set of
the layout build chosen with ``+layout``. A model of the input buffers reports
arrivals at phase 3, drives other values in the other phases, binds every plan
to the cells it holds, and cuts random tails that it credits back. It checks
that no plan reads a cell that is not queued and that no two IMs plan a bulk
toward one OM for one slot.

Without message loss every plan, every PV and both pointers are compared slot
by slot with the arbitration model (``dv/model/rsf_arb_model.c``). The
directed cases check values worked out by hand: a single bulk, two accepts of
one queue in one cycle with lane 0 declined and supported, both lanes of one
OM busy for two IMs, the eager full load, largest count and tie, y moving and
y = 0, a direct link out of service, xoff of one class and of both, class 0
first, credit, lost request, grant, accept and confirm, a corrupt xoff (each
with its ``parity_error_o`` pulses), an OM out of service, and register reads
and clears. The random runs change mode, iteration count, CM and direct masks
and xoff, cut 5% of the runs, and reset once in mid-traffic. Each ends with a drain in which every queued cell must be
planned and every PV must return to zero. The loss runs corrupt a random
message about every 20 slots and are judged by the buffer checks, the
assertions and the drain, because the model does not lose messages.

.. list-table::
   :header-rows: 1

   * - run
     - build
     - traffic
     - result
   * - directed
     - full
     - directed cases
     - pass
   * - random_bernoulli
     - full
     - Bernoulli 0.9 per port, half to one hot OM, 3,000 slots
     - pass
   * - random_bursty
     - full
     - bursts of mean 16, 3,000 slots
     - pass
   * - random_light
     - full
     - Bernoulli 0.4, 2,000 slots
     - pass
   * - layout_directed
     - layout
     - directed cases
     - pass
   * - layout_random
     - layout
     - Bernoulli 0.9, 3,000 slots
     - pass
   * - random_loss
     - full
     - Bernoulli 0.9 with message loss, 3,000 slots
     - pass
   * - layout_loss
     - layout
     - bursty with message loss, 3,000 slots
     - pass

The OM out of service is checked by hand only (a discard a slot, class 0
first, ``direct_drop`` in the plan, no grants), and the random runs keep every
OM in service.

The eager grant cone, from the network register to ``gnt_o``, is 24 levels
of two-input gates after Yosys and ABC with a generic gate set. The deepest
cone of the input arbiter is the phase 0 request: confirm parity, the returned
reservation added to the clipped open count, the fill and the compare with y.
Its worst path at full size runs from ``cnf_i`` to ``req_o``. The message
ports of the arbiters and the network have the budgets given under "Port
timing" in the specification, and every other port has 440 ps. The figures of
both arbiters are under Results in "Synthesis".
