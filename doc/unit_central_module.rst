Central module
==============

``rsf_central_module`` is a bufferless k x k crossbar. Input i comes from IM
i and output j goes to OM j. It registers its inputs and its outputs, so a
beat leaves exactly two cycles after it enters (``CM_LATENCY``). The crossbar
is set once per slot from the setup messages that the IMs send in phase 3 of
the slot before. The CM checks each cell it forwards and watches every input
link for errors.

Slot timing
-----------

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - phase 3 of T-1
     - setups for slot T registered, one per input
   * - phase 0 of T
     - setups decoded, routes for T registered at the end of the cycle
   * - phase 0 to 3 of T
     - beats 0 to 3 of T on ``in_i``
   * - phase 1 of T to phase 0 of T+1
     - beats 0 to 3 in the input register, routed through the crossbar
   * - phase 2 of T to phase 1 of T+1
     - beats 0 to 3 on ``out_o``

Crossbar setup
--------------

A setup is good when its even parity over ``valid``, ``dest_om`` and
``parity`` holds, ``valid`` is 1 and ``dest_om`` is below k. Output j is routed
from input i when i is the only input with a good setup naming j. Every other
output carries the idle code (``LINK_IDLE``, ``IDLE_DATA``, ``IDLE_SIDE``) for
the whole slot. A routed output carries the input's four beats unchanged,
whatever their kind, with two exceptions. Beats 1 and 2 of kind ``LINK_CELL``
leave with zero side (see "Link monitor"), and beat 3 of a cell can have its
CRC inverted (see "Cell checks").

Each input whose beat 0 is a cell beat is counted once per slot:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
     - counter
   * - good setup, alone on its output
     - forwarded
     - ``CELLS_FORWARDED``
   * - setup parity fails
     - dropped
     - ``SETUP_PARITY_DROPS``
   * - good setup, another good setup names the same output
     - both cells dropped, the output idles
     - ``COLLISION_DROPS`` (one per cell)
   * - parity holds but ``valid`` is 0, or ``dest_om`` is k or more
     - dropped
     - ``NO_SETUP_DROPS``

Parity is checked before anything else, so a cell is counted under exactly
one of the drop counters. Every setup with bad parity is also counted in
``SETUP_PARITY_ERRORS``, once per slot and input, whether a cell came or not,
because the injector and a failing IM can hit a setup that is not sent. A good setup on an input without a cell still
routes that input, and the output then carries the input's beats as they are.

Cell checks
-----------

Each input runs a CRC over the tag and the four beats in zlib ``crc32`` order
and compares it with ``side[31:0]`` of beat 3. The tag's ``dest_om`` is
compared with the setup. A forwarded cell that fails either check leaves with
``side[31:0]`` of beat 3 inverted, so the OM drops it as a CRC error. It is
counted in ``CHECK_FAILS`` and pulses its input's check bit on ``err_o``. The
inversion is applied only to a beat 3 of kind ``LINK_CELL``.

Link monitor
------------

A beat on an input is a link error in any of these cases:

- its kind is neither ``LINK_IDLE`` nor ``LINK_CELL``
- it is an idle beat without ``IDLE_DATA`` and ``IDLE_SIDE``
- beat 1, 2 or 3 is an idle inside a cell
- beat 1, 2 or 3 is a cell beat after an idle beat 0
- beat 1 or 2 is a cell beat with a nonzero ``side``

A beat that matches several cases is one error. Each error counts once in
that input's ``LINK_ERRORS`` counter and pulses its link bit on ``err_o``. A
dead link shows errors on most beats, so the fault manager sees it within a
slot.

Link errors do not change the cell checks or the route. The CRC covers the
tag and the data only, and a cell with a bad side on beat 1 or 2 and a good
CRC is forwarded as good. We send beats 1 and 2 of every forwarded cell with
zero side. The error is then charged to the input link it hit, and the OM
does not count it again on the CM output link.

Out of service
--------------

``mask_i.cm[CM]`` does not change the datapath. The IMs stop sending from the
read plans made after the mask change, and the CM forwards whatever was set up
before. Cells forwarded while the mask bit is 0 are also counted in
``FORWARDED_MASKED``, and the bit reads in ``STATUS``.

Reset and restart
-----------------

In the fabric ``rst_ni`` of each CM is its own reset: the fabric reset ANDed
with the fault manager's ``cm_rst_no[c]``, which is low during a restart. The
reset clears the routes, the link monitor, the counters and ``err_o``, and
sets every output register to the idle code, so the OMs see clean idles from
the first cycle of the reset. The register port does not answer in reset, and
the access ends with ``pslverr``. The fault manager takes the CM out of
service four slots before the reset, so no cell is inside it when the reset
starts.

Registers
---------

Offsets are inside the CM window (area 5). Counters are 32 bits, saturate,
and are cleared by a write of any value. A write to ``STATUS`` is ignored. Any
other offset answers with ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x00
     - ``CELLS_FORWARDED``
     - counter
     - 0
     - cells routed to an output
   * - 0x04
     - ``SETUP_PARITY_DROPS``
     - counter
     - 0
     - cells dropped for a setup with bad parity
   * - 0x08
     - ``COLLISION_DROPS``
     - counter
     - 0
     - cells dropped because two good setups named one output
   * - 0x0C
     - ``NO_SETUP_DROPS``
     - counter
     - 0
     - cells that arrived without a good setup
   * - 0x10
     - ``CHECK_FAILS``
     - counter
     - 0
     - forwarded cells that failed the CRC or the tag check
   * - 0x14
     - ``FORWARDED_MASKED``
     - counter
     - 0
     - cells forwarded while the CM was out of service
   * - 0x18
     - ``STATUS``
     - status
     - mask bit
     - bit 0 is ``mask_i.cm[CM]``
   * - 0x1C
     - ``SETUP_PARITY_ERRORS``
     - counter
     - 0
     - setups with bad parity, with or without a cell
   * - 0x20 + 4 i
     - ``LINK_ERRORS[i]``
     - counter
     - 0
     - link errors on input i

Error outputs
-------------

``err_o`` has 2k + 1 bits of one-cycle pulses, one cycle after the event. Bit
i is a link error on input i. Bit k + i is a failed check of the cell from
input i, in the cycle after its beat 3 is routed. Bit 2k is a setup with bad
parity on any input, in phase 1 of the slot the setup is for.

Verification
------------

``make BUILD=build/om unit-central_module`` runs ``dv/unit/central_module``
with three seeds of 6,000 slots each on the full build, and a ``side`` run. The testbench plans
each slot as a random permutation with 75% of the inputs sending, then injects
collisions, bad setup parity (with and without a cell), missing setups,
flipped data bits, a wrong tag
``dest_om`` with a correct CRC, dead links (random kinds and data) and damaged
idles. Its model predicts every output beat two cycles after the input beat,
which checks the latency, the routes, the idles and the inverted CRC in every
cycle. It also predicts every counter, including ``SETUP_PARITY_ERRORS``, and the ``err_o``
pulse counts of all three kinds, toggles
the service mask, resets in mid-traffic and checks clear-on-write and
unmapped offsets. The ``side`` run sets one side bit (0, 32 or 63) on beat 1,
beat 2 or both of a cell on every input, each in a quiet window, and checks
exactly one link error per hit beat on that input, its ``err_o`` pulses, no
other counter, and the cell leaving intact with a good CRC and zero side on
beats 1 and 2.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``seed1``, ``seed2``, ``seed3``
     - pass, about 45,000 cells compared per run
   * - ``side``
     - pass, 72 cases
