Transfer stage
==============

Each IM holds one ``rsf_transfer``. It decodes the bank rows that the input
buffer reads for a slot, assembles each cell in the transmit buffer of its
link, stamps and tags it, adds the CRC and drives the k direct links and the C
CM links. Link l is direct link l for l < k and CM l - k above.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``rsf_transfer``
     - decoders, transmit buffers, CM setups, CRC, link outputs and registers
   * - ``rsf_transfer_buffer``
     - the pair of transmit buffers of one link
   * - ``rsf_transfer_stamps``
     - link keys, stamp counters and tags
   * - ``rsf_transfer_sync``
     - pending, owed and quiet flags, age counter and marker pick

Transmit buffers
----------------

Every link has two transmit buffers, chosen by the parity of the slot the cell
is sent in, so slot T is sent while the cells of T+1 and T+2 arrive. A buffer
holds the data of four decoded beats, the meta bits of beat 0 side, a bound
flag, a bad flag and the beats seen. The buffer of direct link j also keeps
bits j*n to j*n + n - 1 of the port map from beat 1 side. No other side bits
leave the stage, so they are not stored.

The buffer sends the link plan of slot T in phase 3 of T-3 (the links with a
cell, the bulk OM and the slot parity), which clears the buffer. Each bank
read returns a row one cycle after the bank access with a tag (link, slot
parity). Every row passes its own SECDED decoder (one per group and bank) and
is written into the buffer of its link. A multicast read carries a set of
direct links in its tag (``copies``) and is written into the buffer of each. A
corrected beat is stored corrected. A double error marks the cell bad. The
single-error flags of the valid rows are registered before they are summed,
so ``ECC_CORRECTED`` and ``err_o`` bit 15 of the IM follow the read by one
cycle. The decoder and the sum do not fit into one cycle after the bank read.

Every access of bank b in a cycle was started in the same window cycle, so the
rows that return together all belong to one slot (``a_bank_one_slot``), and at
most one group returns a row for a given link and beat (``a_one_row``). The
rows are merged once per link and beat with an AND-OR over the groups, and the
slot parity only chooses the buffer that loads. Each link's pair of buffers is
a ``rsf_transfer_buffer``, so synthesis maps the links one at a time.

.. list-table::
   :header-rows: 1

   * - slot
     - phase
     - step
   * - T-3
     - 3
     - link plan, buffers of slot T cleared
   * - T-2
     - 0 to 3
     - rows return and are decoded into the buffers
   * - T-1
     - 0 to 2
     - last rows return, every cell is complete by the end of phase 2
   * - T-1
     - 3
     - CM setups on the wire, stamps and tags, beat 0 loaded, CRC over beat 0
   * - T
     - 0 and 1
     - beats 0 and 1 on the links, CRC over beats 1 and 2
   * - T
     - 2
     - beat 2 on the links, CRC over beat 3 and the tag, beat 3 loaded
   * - T
     - 3
     - beat 3 on the links

Links
-----

The link outputs are registered. A cell that is bound and not bad is sent.
Beat 0 carries the tag in ``side``, beats 1 and 2 carry zero side, and beat 3
carries the CRC in ``side[31:0]`` with zero above. A direct link with no cell,
or with a bad cell, carries a sync marker when one is due (see below). Any
other link without a cell carries ``LINK_IDLE`` with ``IDLE_DATA`` and
``IDLE_SIDE`` on all four beats.

The CM setup for slot T is on ``cm_setup_o[c]`` in phase 3 of T-1 and is zero
in other phases. It is valid with ``dest_om`` = bulk OM and even parity
exactly when CM link c carries a cell in T. The verdict of a beat decoded in
phase 2 of T-1 goes straight into the setup, so an uncorrectable cell never
has its setup sent.

Tag and CRC
-----------

The tag is ``rsf_tag_t`` with ``src_port``, ``dest_om``, ``cls`` and
``group`` from the cell meta, ``dest_ports`` one-hot on the destination local
port, ``mcast`` zero, ``epoch`` from ``epoch_i`` and ``reserved`` zero. A
multicast copy on direct link j has ``mcast`` set, ``dest_om`` = j and
``dest_ports`` = bits j*n to j*n + n - 1 of the stored port map.

The CRC covers the 8 tag bytes (low byte first) and then the 128 data bytes,
beat 0 to beat 3, low byte first, with zlib's polynomial, start value and final
inversion. It is built in two parts, because the CRC register is linear in its
state and input.

- The data part runs over the beats as they are loaded into the link register,
  one 32-byte ``rsf_crc32`` step a cycle from phase 3 of T-1 to phase 2 of T.
  It starts from the state that eight zero bytes leave after ``0xFFFFFFFF``.
- The tag part is the state that the tag followed by 128 zero bytes leaves
  from zero, a fixed map of the 64 tag bits. It is taken from the registered
  tag in phase 2 of T, so the stamp read stays off the CRC path.

The XOR of the two parts, inverted, goes into beat 3 side.

Stamps
------

``seq`` comes from 16-bit counters per source local port, destination OM,
destination local port and class, held in flops and banked by OM. Within a
bank a counter is found by its flow number {source local port, destination
local port, class}. In phase 3 of T-1 every cell that is sent takes the counter
of its key plus the number of cells with the same key on lower-numbered links
in this slot, and the counter moves on by that number. Link order is the order
in which the OM enqueues the cells, so stamps follow queue order. A bad cell
takes no stamp. The counters reset to zero and wrap.

Direct link j reads and writes only bank j, and the CM links only the bank of
the bulk OM (``a_direct_bank``, ``a_bulk_bank``). The new values of the bulk
bank are formed once, as the old value plus the cells of each flow on the CM
links and the direct link of the bulk OM. Every other bank takes at most the
one write of its direct link, the stamp of that cell plus one.

We keep the counters in flops. The bulk bank can take eight stamps in one
slot, a direct one and seven from the CMs, which is more than the four reads a
slot that a one-port RAM gives.

A multicast copy takes its stamp from a 16-bit counter per source local port,
OM and class. A copy goes only on the direct link of its OM, so each counter
moves by at most one a slot and needs no prefix count. An uncorrectable copy
takes no stamp.

The epoch comes from ``epoch_i``.

Sync markers
------------

Each direct link j has a pending flag and an owed flag per flow of OM j. A
cell sent on a CM link sets the pending flag of its flow, and a cell or a
marker sent on the direct link clears both flags. When a set and a clear
happen in one slot the flag stays set, because the CM cell has the later
stamp.

``cm_up_i`` (``mask_i.cm``) is registered in every phase 3. When a CM bit
falls, every pending flag is copied into its owed flag, and for that slot and
the next four (``OWE_SLOTS``) a CM cell sets the owed flag as well as the
pending one.

A third flag per flow, quiet, ages the pending flows. An age counter counts
slots modulo ``AGE_SLOTS`` (1,024). In the last slot of each period every
quiet flag with no CM cell of its flow in that slot is copied into its owed
flag, and the quiet flags are then loaded with the pending flags. Within the
period a CM cell of the flow, or the clear of its pending flag, clears its
quiet flag. A flow is thus owed a marker once it has been pending for a whole
period without a CM cell. Both builds follow the same rule. In the packet
build reassembly takes a marker for what it is (see "Sync markers" under
Reassembly in the packet section), so the two builds account for trailing
loss in the same way.

The flags and the age counter are updated in phase 3 with the stamps and are
cleared by ``rst_ni``.

A round-robin pick (``rsf_rr_pick``) over the owed flags of each OM is
registered every cycle. The flags and the pointer change only at the end of
phase 3, so the registered pick is current in phase 3. In phase 3 of T-1,
direct link j sends the picked marker in slot T when it has no cell to send,
the pick is valid and ``direct_up_i[j]`` is set. The pointer then moves to the
flow after the one sent.

The marker takes the key of its flow in the stamp read, so its ``seq`` is the
counter value, and no counter moves. Its tag has ``src_port`` =
``im_index_i`` * n + source local port, ``dest_om`` = j, ``dest_ports``
one-hot on the destination local port, the flow's class, the epoch, and zero
``mcast``, ``group`` and ``reserved``. All four beats have kind ``LINK_SYNC``
and ``IDLE_DATA``. Beats 1 and 2 carry zero side, and beat 3 carries the CRC,
which runs over the tag and the idle data as for a cell.

Registers
---------

The transfer is unit 2 of the IM window and decodes ``addr[11:0]``. The
counter rules are those of the input buffer. Other offsets answer ``error``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x000
     - DIRECT_CELLS
     - counter
     - 0
     - cells sent on direct links
   * - 0x004
     - CM_CELLS
     - counter
     - 0
     - cells sent on CM links
   * - 0x008
     - ECC_CORRECTED
     - counter
     - 0
     - bank rows with a corrected single-bit error
   * - 0x00C
     - ECC_DROPS
     - counter
     - 0
     - cells dropped for an uncorrectable error
   * - 0x010
     - SYNC_MARKERS
     - counter
     - 0
     - sync markers sent on direct links

The drop pulse (``ecc_drop_o``, ``err_o`` bit 16 of the IM) is asserted in
phase 3 of T-1 when any bound link of slot T holds a bad cell, in the same
cycle as the ``ECC_DROPS`` count. It leaves a flop that is loaded in phase 2
from the verdicts already held and those of the beats decoded in that phase,
because the sum over the links from the slot parity took 890.3 ps. No link
plan is loaded in phase 2, so the bound flags do not change in between.
``a_drop_event`` checks the pulse against the count every cycle.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - single-bit error in a row
     - corrected, ``ECC_CORRECTED`` + 1, ``err_o`` bit 15 pulse of the IM
   * - double-bit error in any row of a cell
     - cell dropped before the stamp, link idle for the slot, no CM setup,
       ``ECC_DROPS`` + 1 per link (each copy of a multicast read),
       ``err_o`` bit 16 pulse
   * - bank read for a link with no plan
     - cannot happen; ``a_cell_complete`` checks every bound cell is complete

Input module
============

``rsf_input_module`` wires n ``rsf_ingress_port`` (``PORT`` = IM * n + p), one
``rsf_mcast_table``, the input buffer, ``rsf_input_arbiter`` and the transfer
stage. The ports and the buffer meet on ``cell_valid``/``cell_ready``,
``admit`` and ``occupancy``. The buffer's multicast head outputs go to the
arbiter. ``write_hold_i`` of the buffer is tied to zero. The transfer stage
gets ``direct_up_i[j]`` = ``mask_i.direct[im][j]`` and ``mask_i.om[j]``.

Register decode
---------------

``addr[15:12]`` selects the unit: 0 input buffer, 1 input arbiter, 2 transfer,
3 ingress ports with ``addr[10:8]`` the local port and ``addr[7:0]`` the
register. Each unit sees its own offset with the unit and port bits cleared.
A unit answers one cycle after its request and the module passes the answer
on. Unit 4 and above, unit 3 with ``addr[11]`` set and unit 3 with
a port of n or more answer ``ready`` with ``error`` one cycle later. The
multicast table has its own request port (``mc_reg_req_i``).

Error vector
------------

``err_o`` has ``MAX_LINKS`` + 4 bits, each a one-cycle pulse.

.. list-table::
   :header-rows: 1

   * - bit
     - meaning
   * - 14:0
     - zero (an IM has no input links)
   * - 15
     - a row with a corrected single-bit error was read
   * - 16
     - a cell was dropped for an uncorrectable error
   * - 17
     - a pointer or entry parity error, the input buffer is frozen
   * - 18
     - zero (control message parity errors are counted in the input arbiter)

Write drops and the frozen state are visible only in the input buffer
registers.
