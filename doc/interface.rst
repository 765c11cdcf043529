Lifford-PPS interface specification
====================================

Lifford-PPS is a 16-port parallel packet switch core. Every port carries one 64-byte cell per cycle in and out on a 512-bit AXI4-Stream interface, packets are spread over four switching planes inside the core, and the egress delivers each flow's packets in the order they arrived. This page specifies everything seen at the ports of ``lpps_top`` and in its registers. It is written so that a testbench and a reference model can be built from it alone.

A flow is the triple (input, output, class). Every ordering and counting rule below is per flow.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``NUM_PORTS``
     - 16
     - 4
     - input and output ports
   * - ``NUM_PLANES``
     - 4
     - 4
     - switching planes
   * - ``NUM_CLASSES``
     - 4
     - 4
     - traffic classes
   * - ``IBUF_CELLS``
     - 2,048
     - 256
     - cells in each input buffer
   * - ``EBUF_CELLS``
     - 2,048
     - 256
     - cells in each output buffer
   * - ``LMAX``
     - 144
     - 48
     - longest packet in cells (9,216 bytes in the full build)

The layout build is selected with the ``LPPS_LAYOUT`` define (``rtl/lpps_layout.f``). Three defines remove features: ``LPPS_NO_MCAST`` (multicast), ``LPPS_NO_DRAIN`` (plane drain, all planes then stay enabled) and ``LPPS_NO_FLOWSTATS`` (per-flow counters). The ``BUILD`` register tells software which build it talks to.

The ``LPPS_32`` define selects the 32-port family, which has eight planes and fields one bit wider wherever they hold a port. Everything on this page applies to it at its own sizes, and `32-port build`_ lists what differs.

Ports
-----

All vectors are flattened. Port ``p`` of a per-port signal of width ``W`` sits in bits ``[p*W +: W]``. Per-class signals of port ``p`` sit in bits ``[p*NUM_CLASSES + c]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width per port
     - Description
   * - ``clk``
     - in
     - 1
     - core clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - ingress beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - ingress beat accepted when high with ``tvalid``
   * - ``s_axis_tdata``
     - in
     - 512
     - one cell, byte 0 in bits [7:0]
   * - ``s_axis_tkeep``
     - in
     - 64
     - byte enables
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``s_axis_tuser``
     - in
     - 24
     - packet header, read on the first beat only
   * - ``s_pause``
     - out
     - 4
     - per-class pause request to the sender
   * - ``m_axis_tvalid``
     - out
     - 1
     - egress beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - egress beat taken
   * - ``m_axis_tdata``
     - out
     - 512
     - one cell
   * - ``m_axis_tkeep``
     - out
     - 64
     - byte enables
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``m_axis_tuser``
     - out
     - 8
     - source port, class and error flag
   * - ``m_xoff``
     - in
     - 4
     - per-class transmit-off from the receiver
   * - ``s_apb_*``
     - in/out
     - see below
     - APB4 slave, 12-bit address, 32-bit data
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set

The APB signals are ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr[11:0]``, ``s_apb_pwdata[31:0]``, ``s_apb_pstrb[3:0]``, ``s_apb_pprot[2:0]`` (ignored), ``s_apb_prdata[31:0]``, ``s_apb_pready`` and ``s_apb_pslverr``.

Ingress packets
---------------

A packet is a run of beats ending with ``s_axis_tlast``. Each beat carries one cell of 64 bytes. The header sits in ``s_axis_tuser`` on the first beat, and ``tuser`` of later beats is ignored.

.. list-table:: Ingress TUSER, first beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - dest
     - output port of a unicast packet
   * - [5:4]
     - class
     - traffic class 0 to 3
   * - [13:6]
     - length
     - declared length in cells, 1 to ``LMAX``
   * - [14]
     - mcast
     - 1 for a multicast packet
   * - [20:15]
     - group
     - multicast group, 0 to 63, used when mcast is 1
   * - [23:21]
     - reserved
     - ignored

``s_axis_tkeep`` is all ones on every beat but the last, where it is contiguous from byte 0. The byte count of the last cell is one plus the index of the highest set ``tkeep`` bit. ``tkeep`` of other beats is ignored, and a last beat with ``tkeep`` all zero counts as a full cell. The core stores the byte count with the packet and reproduces it at the egress.

A header is malformed when its length is 0 or above ``LMAX``, when a unicast dest is ``NUM_PORTS`` or above, when a multicast packet names a group whose destination bitmap is zero, or when mcast is set in a build without multicast. A malformed packet is accepted at full rate, discarded whole, counted in ``MALFORMED_COUNT`` of its input and reported in ``INT_STATUS.MALFORMED``. It reserves nothing and is never dispatched.

The declared length is checked against ``tlast``. When ``tlast`` comes on beat ``k`` before the declared length ``L``, the packet is short: it keeps its ``k`` cells, releases the ``L - k`` cells it reserved and is marked errored. When beat ``L`` arrives without ``tlast``, the packet is long: it is cut at ``L`` cells with a last-cell byte count of 64, the following beats are accepted and discarded up to ``tlast``, and it is marked errored. Both cases count in ``LENERR_COUNT`` of the input and set ``INT_STATUS.LENERR``. An errored packet is still switched and delivered with the error flag.

The ingress stores whole packets. A packet is dispatched to a plane only after its last stored cell has been written.

Admission
---------

Each input keeps a free count ``F`` and an occupancy ``Q[j][c]`` for every output ``j`` and class ``c``. ``F`` is the number of buffer cells that hold no data and are not reserved. ``Q[j][c]`` is the number of cells reserved or stored at this input for output ``j`` in class ``c`` that have not yet left for a plane. A multicast packet counts in the ``Q`` of every destination and once in ``F``.

When the first beat of a packet of ``L`` declared cells is accepted, the packet is admitted or refused at once:

* A lossless class (``CLASS_CFG.LOSSLESS`` set) needs only ``L <= F``. If the cells are not free, ``s_axis_tready`` goes low after the first beat and stays low until they are. A lossless packet is never dropped.
* A lossy class needs ``L <= F_lossy`` and ``Q[j][c] + L <= alpha_c * F_lossy`` for its destination (for every destination of a multicast packet), where ``F_lossy = max(0, F - R)``. A refused lossy packet is accepted at full rate, discarded whole and counted in ``DROP_COUNT`` of its input and class. It sets no interrupt.

``R`` is the lossless reserve: ``LMAX`` plus the sum of ``CLASS_CFG.HEADROOM`` over the lossless classes, or 0 when no class is lossless. Lossy traffic cannot use the reserve, so a sender that obeys pause always finds room for the packets it has in flight. ``alpha_c`` is ``2^(ALPHA - 4)``: code 0 is 1/16, code 4 is 1 and code 7 is 8. The product is taken as a shift of ``F_lossy`` and truncated.

Descriptors. Every packet copy needs a descriptor, and an input has ``IBUF_CELLS`` of them. Each (output, class) queue keeps a copy count: it rises by one for each copy of a packet at the packet's last stored cell, and when a cell leaves the queue it is cut to the queue's cells that do not belong to the packet still arriving, so it never falls below the copies actually queued. A packet needs the sum of the copy counts plus its own number of copies to be at most ``IBUF_CELLS``. A lossless packet waits for this, and a lossy packet is dropped. The rule never binds for unicast traffic, because every copy then holds at least one cell.

On admission ``F`` drops by ``L`` and ``Q[j][c]`` rises by ``L``. A short packet gives back ``L - k`` to both at its ``tlast``. A cell gives back one to ``Q`` of its (output, class) when it leaves for a plane, and one to ``F`` when its buffer cell is free again (for multicast, after its last copy left).

Pause. For a lossless class ``c`` the pause threshold is ``P_c = alpha_c * max(0, F_lossy - 2 * LMAX) - HEADROOM_c``, or 0 if that is negative. ``s_pause[c]`` of an input rises when any ``Q[j][c]`` of the input is above ``P_c``, and falls when every ``Q[j][c]`` is at most ``P_c / 2``. Pause is a request to the sender and never drops or blocks anything by itself. ``s_pause`` of a lossy class is always low.

The ``2 * LMAX`` cells are left to the lossy classes of the input. A lossless class whose output is paused cannot drain, and with a large alpha it would otherwise hold nearly all of ``F_lossy`` at its pause level. The lossy traffic of the same input to other outputs then has no room for a long packet being stored while the one before it still waits to leave. For example, take the full build with class ``c`` the only lossless class, ``alpha_c`` = 8 and ``HEADROOM_c`` = 288, so ``R`` = 432. When only ``LMAX``-cell packets of class ``c`` arrive, for one output, the class pauses once it holds 1,152 cells instead of 1,440, and ``F_lossy`` keeps 464 cells instead of 176.

Timing of the counters. A packet whose first beat is accepted in cycle ``t`` is decided against counters that include the reservations and releases of every earlier packet of the input, and every cell whose beat 0 was on its plane input (see `Observation points`_) in cycle ``t`` or earlier. A waiting lossless packet is decided again in every later cycle by the same rule, and ``s_axis_tready`` rises in the cycle after the first cycle whose counters fit. ``s_pause`` in cycle ``t + 2`` is computed from the same counters that a first beat accepted in cycle ``t`` is decided against. Class settings written in an access that completes in cycle ``t`` apply to first beats accepted from cycle ``t + 2``, and the reserve and the pause thresholds change in step with them. A packet that has started waiting stays lossless even if its class is made lossy meanwhile. Only admitted packets are checked for length errors, so a dropped or malformed packet never counts as one.

Plane dispatch
--------------

Each input keeps, per (output, class), four plane offsets in [0, ``LMAX``] and a 12-bit sequence number, all zero after reset. A packet copy for that (output, class) goes to the plane with the largest offset among the enabled planes, the lowest plane index on a tie. Its length ``L`` is then subtracted from that offset, and if the result is negative, ``L`` minus the old offset is added to every other enabled plane's offset and the chosen plane's offset becomes 0. This keeps the smallest enabled offset at 0, except after a plane whose offset was 0 has been disabled. The rule is applied as stated even then, and the offsets stay in [0, ``LMAX``]. The copy takes the sequence number, which then rises by one modulo 4,096. This is the credit-based dispatch of "A Scheduling Algorithm Based on Credit in Variable-length Packet Parallel Switching Network", Section 2, and its Theorems 1 and 4 keep the offsets in [0, ``LMAX``].

The length used is the number of stored cells (the declared length for a long packet, ``k`` for a short one).

For every enabled plane ``p`` of a group, cells sent to ``p`` since reset plus the offset of ``p`` is the same value. A plane that is enabled again enters each group the first time the group is used afterwards, with the largest offset among the group's enabled planes that have not been disabled since the group was last used, and its count is rebased so that the identity holds again. If every enabled plane of the group has been disabled since the group was last used, they all start from offset 0. Disabled planes take no new copies. If every plane is disabled, dispatch waits.

A write to ``PLANE_EN`` whose access phase completes in cycle ``t`` applies to every copy dispatched in cycle ``t + 2`` or later (see `Observation points`_ for the dispatch cycle).

Egress packets
--------------

Every admitted packet copy leaves exactly once at its output, with its cells in order and its flow's packets in sequence order. Packets of different flows may interleave only at packet boundaries: a packet is sent as consecutive beats with no beat of another packet between them, although ``tvalid`` may drop between beats.

.. list-table:: Egress TUSER, every beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - src
     - input port of the packet
   * - [5:4]
     - class
     - traffic class
   * - [6]
     - error
     - on the ``tlast`` beat, 1 when the packet is errored, 0 on other beats
   * - [7]
     - reserved
     - 0

``m_axis_tkeep`` is all ones on every beat but the last, where it holds the stored byte count contiguous from byte 0. Bytes outside ``tkeep`` are undefined. A packet is errored when its length did not match, or when a cell of it was read with an uncorrectable memory error.

The output picks among classes that are not under ``m_xoff`` by deficit-weighted round robin with the ``RESEQ_WEIGHT`` quantum in cells, and among inputs of a class round robin. ``m_xoff[c]`` high in cycle ``t`` stops the choice of new packets of class ``c`` from cycle ``t + 1``. A packet already started is finished, and at most seven further packets of the class that were chosen before ``t + 1`` can still start (first beat taken) after ``t``: two chosen packets wait ahead of the cell read, and the five-cell output buffer can hold the cells of up to five more single-cell packets. A receiver must keep room for them.

Egress space and credits
------------------------

A packet copy enters a plane only after its output has reserved buffer space for all its cells. The egress store of an output (``EBUF_CELLS`` cells) is shared by the four classes. Each class ``c`` has a guaranteed minimum ``POOL_MIN[c]`` and a cap ``POOL_CAP[c]``. We call the cells granted to a class and not yet returned its cells in use, ``used[c]``, and the larger of ``used[c]`` and the applied minimum its claim. A grant of a copy of ``L`` cells to class ``c`` fits when both hold:

* ``used[c] + L`` is at most ``POOL_CAP[c]``.
* The four claims, with ``used[c] + L`` in place of ``used[c]``, sum to at most ``EBUF_CELLS``.

So every class can always reach its minimum, and the space that an idle class leaves above the minimums can be used by the others. For example, with the reset values of the full build and classes 1 to 3 idle, class 0 can hold 2,048 - 3 x 144 = 1,616 cells, which is also its cap.

Grants follow the flow's sequence order and go round robin over inputs within a class. A copy that does not fit keeps its place, so a 144-cell copy is not starved by short ones. Cells are returned one at a time as the egress reads them out. A grant decided in cycle ``t`` is counted in ``used`` from ``t + 1``, and a return in cycle ``t`` is counted from ``t + 1``. An output's grants in total are paced to one cell per cycle and shared between its backlogged classes in the ``RESEQ_WEIGHT`` ratio, so the class shares hold even when the classes arrive from different inputs.

Changes in service. Each output samples ``POOL_MIN`` and ``POOL_CAP`` into registers of its own. For a write whose access phase completes in cycle ``t``, a lower ``POOL_MIN`` and any change of ``POOL_CAP`` govern the grant decisions from cycle ``t + 3``, and a decision in ``t + 2`` or earlier still uses the old value. A cap below a class's cells in use stops grants to that class until enough cells have been returned.

A higher ``POOL_MIN`` is first pending, and the output applies it in steps, so it never has to find the whole raise free in one cycle. An output works on the lowest class with a pending raise. In a cycle ``k`` from ``t + 2`` on in which no step is under way, a step starts when either holds:

* The four claims of cycle ``k``, counting the grant being presented, sum to less than ``EBUF_CELLS``.
* The new minimum is at most the class's cells in use without the grant being presented.

The output then makes no grant decision in ``k`` and ``k + 1``, as if the pacing were closed. The applied minimum of the class becomes the smaller of the new minimum and its claim in ``k`` plus the spare cells of ``k`` (``EBUF_CELLS`` less the claims), and it governs the decisions from ``k + 2``. A raise that fits is therefore applied in one step whatever the grant traffic: with no other raise pending, a raise written in cycle ``t`` whose claims fit in ``t + 2`` governs the decisions from ``t + 4``, even when a single-cell copy is granted in every cycle before. Raises of several classes that fit together take one step each, back to back, so the last of ``n`` governs the decisions ``2n`` cycles after the first step starts. A raise that does not fit takes the spare cells it finds and then starts a further step whenever a returned cell lowers a claim, so the other classes cannot grow above their minimums into the cells it waits for. Every class can still be granted within its own minimum meanwhile, because those cells are claimed already. A raise can wait indefinitely while other classes hold the space (a paused class above its minimum, for example), and software reads back the register value, not the applied one. The claims of an output never exceed ``EBUF_CELLS``, which a bound assertion checks in every cycle. After reset every applied minimum is ``LMAX``.

As an example, take class 1 paused at 1,516 cells, class 0 single cells at 244 cells (its minimum of 144 and the last 100 spare cells), and classes 2 and 3 at their minimums of 144. Software raises ``POOL_MIN[2]`` and ``POOL_MIN[3]`` to 244. The claims with both would be 2,148, so they can never be applied together, and the raise of class 2 goes first. Each class-0 cell returned above its minimum frees a claimed cell, which the next step adds to the minimum of class 2, so after 100 such returns the applied minimum of class 2 is 244 and class 0 is back within its 144 cells. The raise of class 3 then waits for class 1 to give back cells.

Reset values. The reset minimum of every class is ``LMAX``, the smallest minimum the register block accepts. A head copy of up to ``LMAX`` cells then always fits within its class's minimum once the class's own cells are back, whatever the other classes hold, so no class can be starved by the others. The reset cap of every class is ``EBUF_CELLS - 3 x LMAX``, the largest cap that leaves the other three classes their minimums, so any one class alone gets as much of the store as the minimums allow. A copy holds its cells from its grant, through its wait in the VOQ and its crossing of a plane at a quarter of the port rate, until its last cell is read out, so a class that is to carry ``r`` cells per cycle needs about ``r`` times that hold time in use. One class of 144-cell copies alone needs about 4 x 144 = 576 cells just to keep the four planes busy, and more under load, which the reset cap of 1,616 cells gives, so ``LMAX``-cell packets from every input reach line rate at one output (a mix of shorter long packets carries less, with no figure).

Choosing the cap of a class that can be paused. A class stopped by ``m_xoff`` keeps being granted until it reaches its cap and then holds its cells for the whole pause, so the other classes keep only ``EBUF_CELLS`` less that cap, together with their own minimums. Set the cap of such a class to ``EBUF_CELLS`` less what the other classes need at their shares, each about its share of the output rate times the hold time. With classes 0, 2 and 3 sharing one output at weights 2:1:1 and a hold time near 330 cycles, class 0 needs about 0.5 x 330 = 165 cells and the others about 83 each. A cap of 1,024 for the paused class leaves them ample room, while the reset cap of 1,616 leaves class 0 only its 144-cell minimum, below what it needs. Note that the cap governs only the egress store. A paused lossless class also keeps its copies waiting at the inputs, up to its pause level under `Admission`_, and no pool setting changes that level, so the lossy classes of those inputs keep what the pause level leaves them at any cap.

In the layout build (``EBUF_CELLS`` = 256, ``LMAX`` = 48) the reset cap is 256 - 3 x 48 = 112 cells. One class of 48-cell copies needs about 4 x 48 = 192 cells for line rate, which cannot be given while the other three minimums of 48 are kept, so that build does not reach line rate with one class of ``LMAX`` packets. This is a property of the layout build's sizes.

Reset
-----

``rst_n`` is synchronous and active low and must be held low for at least two cycles. Reset clears all control state, all counters and the register file to their reset values, and empties every buffer. Packets inside the core at reset are lost.

* ``s_axis_tready`` is low while ``rst_n`` is low and rises no later than 16 cycles after the first cycle with ``rst_n`` high. A beat offered before then is not accepted.
* ``m_axis_tvalid`` and ``irq`` are low during reset and in the first cycle after it.
* ``s_pause`` is low during reset.
* ``s_apb_pready`` is low while ``rst_n`` is low and in the first cycle after it, and high from the second cycle on, so no access completes during reset. An access whose setup or access phase falls in reset or in the first cycle after it completes in the second cycle with ``rst_n`` high. It then acts on the reset register file: a read returns the reset value, and a write takes effect like any other write. An access whose setup phase is in the first cycle after reset completes in the second, with no wait state.

Registers
---------

Registers are 32 bits wide at word addresses. Outside reset ``s_apb_pready`` is always high, so every access takes exactly two cycles. Reads of reserved bits return 0, and writes to them are ignored. Byte lanes with ``s_apb_pstrb`` low keep their value. ``s_apb_pslverr`` is raised, and the write has no effect, for an address outside the map, a write to a read-only register, and the value checks listed in the table. A read outside the map returns 0, and reads never fail inside the map.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C505053
     - ASCII "LPPS"
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] ports, [11:8] planes, [15:12] classes, [16] multicast, [17] drain, [18] flow statistics, [19] port die of the die build, [31:24] version 1
   * - 0x008
     - ``LIMITS``
     - RO
     - build
     - [11:0] ``IBUF_CELLS`` / 8, [23:12] ``EBUF_CELLS`` / 8, [31:24] ``LMAX``
   * - 0x010
     - ``PLANE_EN``
     - RW
     - 0xF
     - [3:0] plane enables; fixed at 0xF in a build without drain
   * - 0x014
     - ``PLANE_STATUS``
     - RO
     - 0xF0
     - [3:0] drained, [7:4] enabled. Drained bit ``p`` reads 1 in a cycle when ``PLANE_EN[p]`` reads 0 in it and read 0 in each of the four cycles before it, and plane ``p`` was idle in the last of those.
   * - 0x020 + 4c
     - ``CLASS_CFG[c]``
     - RW
     - 0x01200008
     - [0] lossless, [3:1] alpha code, [27:16] headroom in cells (reset 288, 96 in the layout build)
   * - 0x030 + 4c
     - ``ISCH_WEIGHT[c]``
     - RW
     - ``LMAX``
     - [15:0] input scheduler quantum in cells; 0 is refused
   * - 0x040 + 4c
     - ``RESEQ_WEIGHT[c]``
     - RW
     - ``LMAX``
     - [15:0] egress quantum in cells; 0 is refused
   * - 0x050 + 4c
     - ``POOL_MIN[c]``
     - RW
     - ``LMAX``
     - [11:0] guaranteed egress cells of class ``c``; refused below ``LMAX``, above ``POOL_CAP[c]``, or when the four minimums would sum above ``EBUF_CELLS``
   * - 0x060
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] LENERR, [1] MALFORMED, [2] ECC_CORR, [3] ECC_UNCORR, [4] FATAL, [5] DRAINED, and in the port die [6] LINK_DOWN, [7] LINKS_UP
   * - 0x064
     - ``INT_ENABLE``
     - RW
     - 0x3B
     - same bits as ``INT_STATUS``
   * - 0x070
     - ``ECC_CORR_COUNT``
     - RC
     - 0
     - [31:0] corrected single-bit errors, all memories. Every error of a cycle counts, also in the cycle of a clearing write.
   * - 0x074
     - ``ECC_UNCORR_COUNT``
     - RC
     - 0
     - [31:0] uncorrectable errors, all memories, counted like ``ECC_CORR_COUNT``
   * - 0x080
     - ``ERRLOG0``
     - RC
     - 0
     - [0] valid, [3:1] kind (0 cell corrected, 1 cell uncorrectable, 2 table corrected, 3 table uncorrectable), [4] egress side, [11:8] port, [27:16] address (the cell for a cell store, the entry for a table)
   * - 0x084
     - ``ERRLOG1``
     - RO
     - 0
     - [10:0] syndrome, [15:12] table (0 for a cell store, codes below), cleared together with ``ERRLOG0``
   * - 0x090 + 4c
     - ``POOL_CAP[c]``
     - RW
     - ``EBUF_CELLS - 3 x LMAX``
     - [11:0] most egress cells class ``c`` may hold; refused below ``POOL_MIN[c]`` or above ``EBUF_CELLS``
   * - 0x100 + 4(4i + c)
     - ``DROP_COUNT[i][c]``
     - RC
     - 0
     - [31:0] lossy packets dropped at input ``i`` in class ``c``
   * - 0x200 + 4i
     - ``MALFORMED_COUNT[i]``
     - RC
     - 0
     - [31:0] malformed packets at input ``i``
   * - 0x240 + 4i
     - ``LENERR_COUNT[i]``
     - RC
     - 0
     - [31:0] length mismatches at input ``i``
   * - 0x300
     - ``FLOW_SEL``
     - RW
     - 0
     - [3:0] input, [7:4] output, [9:8] class; a write starts a fetch, and a port number of ``NUM_PORTS`` or above fetches zeros
   * - 0x304
     - ``FLOW_STATUS``
     - RO
     - 0
     - [0] fetch busy
   * - 0x308
     - ``FLOW_PKTS``
     - RO
     - 0
     - [31:0] packets delivered on the selected flow
   * - 0x30C
     - ``FLOW_BYTES_LO``
     - RO
     - 0
     - [31:0] bytes delivered, low word
   * - 0x310
     - ``FLOW_BYTES_HI``
     - RO
     - 0
     - [15:0] bytes delivered, high bits
   * - 0x400 + 4g
     - ``MCAST_GROUP[g]``
     - RW
     - 0
     - [15:0] destination bitmap of group ``g``

A build with fewer ports keeps one ``MCAST_GROUP`` bit per port (bits 3:0 in the 4-port layout build), and the bits above read 0. In a build without multicast the ``MCAST_GROUP`` addresses are outside the map, and in a build without flow statistics the ``FLOW_SEL`` to ``FLOW_BYTES_HI`` addresses are.

Access kinds: RO is read only, RW read and write, W1C clears the bits written as 1, and RC is read only, with any write, whatever its ``s_apb_pstrb``, clearing the whole register.

When a write takes effect. A write whose access phase completes in cycle ``t`` is seen by the logic from cycle ``t + 1``, with these exceptions: ``PLANE_EN`` as given under `Plane dispatch`_, ``POOL_MIN`` and ``POOL_CAP`` as given under `Egress space and credits`_, ``ISCH_WEIGHT`` and ``RESEQ_WEIGHT``, which the input and egress schedulers use from cycle ``t + 2``, and ``CLASS_CFG``, which the ingress uses from cycle ``t + 2`` as given under `Admission`_. A write that is refused changes nothing.

Pool writes are checked against the register values, one register per write, so software raises a cap before the minimum under it, and lowers one class's minimum before raising another's.

Counters and events meeting an access. Counters saturate at all ones. A read returns the value before any increment of the same cycle. A clearing write in the same cycle as an increment leaves the counter at 1, so no event is lost. A ``INT_STATUS`` bit written with 1 in the same cycle as a new event of that bit stays set. ``ERRLOG0`` and ``ERRLOG1`` capture the first error after reset or after the last clearing write of ``ERRLOG0``. When two errors arrive in the same cycle, the one from the lower port number is logged, ingress before egress, and at one egress port the output buffer before the resequencer's packet links.

.. list-table:: Table codes in ``ERRLOG1``
   :header-rows: 1

   * - Code
     - Side
     - Table
   * - 0
     - either
     - cell store
   * - 1
     - ingress
     - cell links
   * - 2
     - ingress
     - multicast read counts
   * - 3
     - ingress
     - ring of freed cells or freed descriptors
   * - 4
     - ingress
     - flow list links
   * - 5
     - ingress
     - VOQ list links
   * - 6
     - ingress
     - copies waiting for dispatch
   * - 8
     - egress
     - reassembly contexts
   * - 9
     - egress
     - egress cell links
   * - 10
     - egress
     - ring of freed egress cells
   * - 11
     - egress
     - resequencer completed-packet links

A table that fits in flops at a build's size has no check bits and reports nothing.

Flow statistics. After a write to ``FLOW_SEL``, ``FLOW_STATUS.BUSY`` is high until ``FLOW_PKTS`` and ``FLOW_BYTES`` hold a snapshot of the selected flow, at most 8 cycles. The counters count packets and bytes as their ``tlast`` beat leaves the egress. Reset clears every flow counter.

Multicast. A multicast packet is copied to every output of its group's bitmap read in the cycle its first beat is accepted, excluding no port (a packet can be sent back to its own input port). Each copy is a separate packet of the flow (input, output, class) and takes that flow's next sequence number. The copies are dispatched one per cycle, lowest output first, and each is a dispatch of its own at the observation point.

Interrupt. ``irq`` is the OR of ``INT_STATUS & INT_ENABLE``. LENERR, MALFORMED, ECC_CORR and ECC_UNCORR are set by the events named. FATAL is set by an uncorrectable error in a control table of a buffer, after which the core must be reset. DRAINED is set when a ``PLANE_STATUS.DRAINED`` bit rises.

Plane drain
-----------

Clearing a ``PLANE_EN`` bit stops new copies going to that plane. Copies already assigned to it are still switched. ``PLANE_STATUS.DRAINED[p]`` is set while plane ``p`` is disabled and no cell or copy for it is anywhere in the core: no copy in a dispatcher, no cell in a VOQ of the plane at any input, nothing between the input buffers and the plane, no cell in a crosspoint and no beat on its way to an output buffer. Setting the enable again clears the bit and returns the plane to service at its groups' largest offsets.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Single-bit error in a cell-store read
     - corrected, counted in ``ECC_CORR_COUNT``, logged, ``INT_STATUS.ECC_CORR``
   * - Double-bit error in a cell-store read
     - cell passed on unchanged, packet errored at egress, counted in ``ECC_UNCORR_COUNT``, logged, ``INT_STATUS.ECC_UNCORR``
   * - Single-bit error in a control table
     - corrected, counted, logged
   * - Double-bit error in a control table
     - counted, logged, ``INT_STATUS.FATAL``; the core must be reset
   * - Length mismatch
     - packet cut or ended early, errored, counted, ``INT_STATUS.LENERR``
   * - Malformed header
     - packet dropped, counted, ``INT_STATUS.MALFORMED``
   * - Lossy admission refused
     - packet dropped, counted per input and class

No other packet is touched by an error.

After an uncorrectable error in the resequencer's packet links, that output starts no further packet until reset. It still finishes the packets it chose before the error, at most seven, and a packet already started leaves whole.

An uncorrectable error in a control table of an output buffer (table codes 8, 9 and 10) also stops that output until reset. The output stores no further cell, and at most nine packets begin on its ``m_axis`` (first beat taken) after the cycle in which the failed word is read. These packets leave whole and unchanged, with one exception. When the failed word is the cell link of a cell of the packet being sent, other than its last cell, that packet ends at the cell whose link failed. Its cells up to that one leave unchanged, the last of them with ``tlast``, ``tkeep`` all ones and the error flag, and no further beat leaves the output. The flow counters count the cut packet with the bytes that left.

The cell link of a packet's last cell is never written for that packet, so after a reset or at power-up it can hold any value. It is therefore not checked: an error in it is neither counted nor logged, and the packet and the output go on as usual.

Observation points
------------------

The reference model predicts planes and drops from times seen at the ports and at two internal points of ``lpps_top``. A testbench may read these nets by hierarchical name. They are part of this specification and keep their names and meaning.

.. list-table::
   :header-rows: 1

   * - Net in ``lpps_top``
     - Width
     - Meaning
   * - ``disp_req_valid``, ``disp_req_ready``
     - ``NUM_PORTS``
     - a copy of input ``i`` is dispatched in a cycle where both bits ``i`` are high
   * - ``disp_res_valid``, ``disp_res_plane``, ``disp_res_dest``, ``disp_res_class``, ``disp_res_seq``
     - per input
     - the dispatch result, two cycles after the dispatch cycle
   * - ``pin_valid``, ``pin_sop``
     - ``NUM_PLANES * NUM_PORTS``
     - plane input beat of input ``i`` on plane ``p`` at index ``p*NUM_PORTS + i``; ``sop`` marks beat 0 of a cell
   * - ``pin_hdr``
     - 39 per index
     - the cell header beside beat 0 (fields in ``rtl/lpps_defs.vh``)
   * - ``pin_data``
     - 128 per index
     - the cell's bytes 16b to 16b+15 on beat b

A cell "leaves for a plane" in the cycle its beat 0 is on the plane input. The VOQ occupancy of the stability tests is the count of cells admitted to a VOQ and not yet left for a plane.

Cycle figures for the tests
---------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
   * - Unloaded latency, single-cell packet, ingress first beat accepted to egress first beat valid
     - at most 48 cycles
   * - Ingress, egress and dispatch throughput
     - one beat, one cell and one copy per cycle per port
   * - Back-to-back single-cell packets of one flow
     - leave on consecutive cycles with ``m_axis_tready`` high

32-port build
-------------

The 32-port family is selected with the ``LPPS_32`` define. ``rtl/lpps_32.f`` is its full build and ``rtl/lpps_32_layout.f`` its 4-port layout build, and ``rtl/lpps_32_nomcast.f``, ``rtl/lpps_32_nodrain.f`` and ``rtl/lpps_32_noflowstats.f`` remove one feature each as in the 16-port family. Cells are still 512 bits and every port still takes one cell per cycle, but the core spreads them over eight planes, each with 64-bit plane ports, so a cell takes eight beats on a plane port and a slot is eight cycles. The ports of ``lpps_top`` keep their widths. Only the fields that hold a port, a plane or a plane map change, and they are listed below.

.. list-table:: Build parameters of the 32-port family
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
   * - ``NUM_PORTS``
     - 32
     - 4
   * - ``NUM_PLANES``
     - 8
     - 8
   * - ``NUM_CLASSES``
     - 4
     - 4
   * - ``IBUF_CELLS``, ``EBUF_CELLS``
     - 2,048
     - 256
   * - ``LMAX``
     - 144
     - 48
   * - Flows (input, output, class)
     - 4,096
     - 64

A port number takes five bits in both builds of the family, so in its layout build a unicast dest from 4 to 31 is malformed (4 to 15 in the 16-port layout build).

.. list-table:: Ingress TUSER, first beat, by family
   :header-rows: 1

   * - Field
     - 16-port family
     - 32-port family
   * - dest
     - [3:0]
     - [4:0]
   * - class
     - [5:4]
     - [6:5]
   * - length
     - [13:6]
     - [14:7]
   * - mcast
     - [14]
     - [15]
   * - group
     - [20:15]
     - [21:16]
   * - reserved
     - [23:21]
     - [23:22]

.. list-table:: Egress TUSER, every beat, by family
   :header-rows: 1

   * - Field
     - 16-port family
     - 32-port family
   * - src
     - [3:0]
     - [4:0]
   * - class
     - [5:4]
     - [6:5]
   * - error
     - [6]
     - [7]
   * - reserved
     - [7]
     - none

Registers. The map keeps its addresses except for the counters indexed by input. ``DROP_COUNT`` needs 512 bytes at 32 inputs, so it moves to ``0x600``, and ``0x100`` to ``0x1FF`` are outside the map in this family. ``LENERR_COUNT`` follows 32 ``MALFORMED_COUNT`` words, at ``0x280``. Both layout builds keep the addresses of their family, and the entries of inputs from ``NUM_PORTS`` on are outside the map. ``sw/lpps_regs.h`` serves both families and takes the same ``LPPS_32`` define.

.. list-table:: Registers that differ between the families
   :header-rows: 1

   * - Register
     - 16-port family
     - 32-port family
   * - ``BUILD``
     - ports 16 (4 in the layout build), planes 4
     - ports 32 (4 in the layout build), planes 8
   * - ``PLANE_EN``
     - [3:0] plane enables, reset 0xF
     - [7:0] plane enables, reset 0xFF
   * - ``PLANE_STATUS``
     - [3:0] drained, [7:4] enabled, reset 0xF0
     - [7:0] drained, [15:8] enabled, reset 0xFF00
   * - ``ERRLOG0``
     - [11:8] port
     - [12:8] port
   * - ``DROP_COUNT[i][c]``
     - 0x100 + 4(4i + c)
     - 0x600 + 4(4i + c)
   * - ``LENERR_COUNT[i]``
     - 0x240 + 4i
     - 0x280 + 4i
   * - ``FLOW_SEL``
     - [3:0] input, [7:4] output, [9:8] class
     - [4:0] input, [9:5] output, [11:10] class
   * - ``MCAST_GROUP[g]``
     - [15:0] destination bitmap
     - [31:0] destination bitmap

Plane dispatch keeps eight offsets per (output, class), one for each plane. The observation points keep their names, with ``pin_hdr`` 41 bits wide and ``pin_data`` 64 bits wide per index, carrying bytes ``8b`` to ``8b+7`` of the cell on beat ``b`` (``b`` from 0 to 7).

Note that one class of ``LMAX``-cell copies needs about eight times ``LMAX`` egress cells to keep eight planes busy (1,152 cells in the full build). The reset cap of 1,616 cells covers that, and in the layout build of this family the reset cap of 112 cells does not, as in the 16-port layout build.

Die build and the die-to-die link
---------------------------------

In the die build each plane sits on its own fabric die (``lpps_plane_die``) and everything else on the port die (``lpps_port_die``). The two kinds of die are joined by one lane pair per (port, plane): a transmit lane that carries the cells of input ``i`` to plane ``p``, and a receive lane that carries the cells of plane ``p`` for output ``i``. The single-die core ``lpps_top`` is unchanged and stays the default build.

Each die has its own clock and its own synchronous reset. The clocks run at the same frequency from a common reference, so the link needs no clock crossing. The PHY below the link is outside the core. Per lane and direction it takes one flit per cycle from the transmitter and delivers it to the receiver a fixed number of cycles later, the channel latency, which is at most ``LINK_LAT_MAX`` = 8 cycles and does not change while the lane is up. The PHY may flip any bit of ``data`` and ``side``. It never flips ``valid``, which is its own framing.

.. list-table:: Lane signals, one set per lane and direction
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``phy_up``
     - 1
     - PHY status of the lane, given to each die in its own clock
   * - ``valid``
     - 1
     - a flit is present
   * - ``data``
     - 128
     - flit data, one beat of a cell
   * - ``side``
     - 40
     - flit sideband, 40 bits of the frame sideband

A frame is four flits with ``valid`` high in consecutive cycles. The receiver counts flits from the first cycle with ``valid`` high, and a low ``valid`` restarts the count, so a frame cut short by a low ``valid`` is discarded and not counted in ``CRC_ERR_COUNT``. A transmitter keeps ``valid`` low in reset and in every cycle after a cycle with ``phy_up`` low, and otherwise sends frames back to back. A frame that meets a low ``phy_up`` is therefore cut and not resumed, and the next frame starts at the frame phase. This is harmless, because the PHY delivers nothing while it is down and the far receiver discards the cut frame. Flit ``f`` carries cell bytes ``16f`` to ``16f + 15`` on ``data`` and bits ``[40f +: 40]`` of the frame sideband on ``side``.

.. list-table:: Frame sideband
   :header-rows: 1

   * - Bits
     - Field
     - Part
   * - [1:0]
     - type: 0 idle, 1 cell, 2 init, 3 reserved
     - live
   * - [2]
     - seen (init frames)
     - live
   * - [10:3]
     - acknowledgement: the frame number that the receiver of the opposite direction expects next
     - live
   * - [11]
     - NAK: replay from the acknowledged number
     - live
   * - [12]
     - plane empty (frames from a plane die; 0 from the port die)
     - live
   * - [13]
     - reserved, 0
     - live
   * - [21:14]
     - frame number (cell frames)
     - sequenced
   * - [60:22]
     - cell header (cell frames), as on a plane port
     - sequenced
   * - [124:61]
     - crosspoint take counts of the row, four bits per output ``j`` at ``[61 + 4j +: 4]`` (frames from a plane die; 0 from the port die and for outputs outside the build)
     - live
   * - [127:125]
     - reserved, 0
     - live
   * - [159:128]
     - CRC
     -

The CRC is CRC-32C (polynomial 0x1EDC6F41, reflected, initial value and final XOR 0xFFFFFFFF). It covers the 84 bytes of the frame in flit order, each flit as its 16 data bytes followed by its 5 sideband bytes, byte ``k`` of a flit being bits ``[8k +: 8]`` of ``{side, data}``, with the CRC field itself read as zero. The transmitter computes it at every transmission, first or replayed, and a receiver uses nothing of a frame whose CRC does not match.

Lane states and bring-up
~~~~~~~~~~~~~~~~~~~~~~~~

A lane pair (a transmit lane and the receive lane beside it, on one die) is in one of three states, kept by its receiver: down, seen or up. A lane pair leaves reset down. Bring-up is a three-way exchange of init frames. A pair is seen once it has received an init from the far die, and its plane is seen on a die (``s_plane_seen``) when every lane pair of the plane on that die is seen or up. The seen bit of an init says that the sender's pair and its whole plane are seen.

.. list-table:: What a lane pair sends and does with each good frame, by state
   :header-rows: 1

   * - State
     - Sends
     - Init, seen clear
     - Init, seen set
     - Idle or cell frame
   * - down
     - inits with the seen bit clear
     - goes to seen
     - goes to seen
     - ignored
   * - seen
     - inits with the seen bit equal to ``s_plane_seen`` (clear while ``s_hold`` is high)
     - ignored
     - goes up if ``s_plane_seen``, else ignored
     - goes up if ``s_plane_seen`` and is then used as in the up state, else ignored
   * - up
     - cell and idle frames
     - goes down
     - ignored
     - used

Each die drives ``s_plane_seen`` of a plane's endpoints as the AND over the plane's lane pairs of ``m_lane_state`` != down, and may register it once: a pair that has just gone down cannot go up before it is seen again, and a late rise only delays bring-up.

A frame is good when all four of its flits arrived with ``valid`` high, its CRC matches and its type is not 3. Fields that the table does not use are sent as 0 and ignored on receipt: an init carries only its type and seen bit, and an idle frame carries no frame number or header. A transmitter decides what a frame carries in the cycle it starts the frame and finishes every frame as it started it, whatever happens to the lane state meanwhile.

A lane pair that goes down, and every lane pair leaving reset, first spends a quiet time of ``LINK_TIMER`` = 64 cycles, counted by its receiver from the cycle of the down or the first cycle after reset, in which it sends inits with the seen bit clear and its receiver ignores every frame. Ignored frames are not counted either, so a frame with a bad CRC that ends in the quiet time adds nothing to ``CRC_ERR_COUNT``. The far end has received the first of these inits and reacted to it, and its frames sent before that have arrived, within 16 + 2 x ``LINK_LAT_MAX`` = 32 cycles. So every frame taken after the quiet time reflects the far end's state after it heard this down. Without the quiet time, a die reset just as the far end went up would take the far end's last init, with the seen bit set, as a reply to its own new inits, and then take the frames of the far end's earlier session as the start of a new one.

Because the channel keeps order, every init with the seen bit clear that a die sent in one bring-up reaches the far end before anything that can take the far end up. An up lane that receives an init with the seen bit clear therefore knows that the far end has gone down or was reset since this session began. A lane pair goes up only while its whole plane is seen on its die, because a far lane pair that is still up in an earlier session sends no init: the die cannot go up on one lane while the far die still has another lane of the plane, and the cells behind it, in the earlier session. Both ends start a session at frame number 0 with empty replay buffers, and the take counts of the row and the matching send counts are 0 at the start of every session.

A lane pair goes down, from any state, when one of these holds:

* ``phy_up`` of its receive lane is low,
* its transmitter reaches ``REPLAY_LIMIT``,
* it is up and receives a good init with the seen bit clear,
* another lane pair of the same plane on the same die goes down by a cause of its own (``s_force_down``),
* its die holds the plane (``s_hold``): the plane die for a flush, the port die after a down of a plane in use (`A plane on the port die`_).

The first three are the lane's own causes, strobed on ``m_down`` when the lane was up. The fourth makes every lane pair of a plane go down together on a die, so the plane is one unit on both dies. A transmitter whose lane is not up holds no frame: its replay buffer is emptied in the cycle the lane leaves up, and a cell that reaches it while the lane is not up is dropped. A receiver whose lane is not up empties its alignment FIFO and drops the frame it is collecting.

The plane die flushes its plane whenever its lanes go down. It raises ``s_hold`` on every link endpoint of the plane from the first cycle after the down in which the plane's outputs carry the last beat of a cell, at most four cycles after the down, until every crosspoint, output scheduler and alignment FIFO is empty and every take count is 0. While ``s_hold`` is high the receivers stay down and the transmitters send inits with the seen bit clear, so the port die goes down too but cannot come up before the flush is done. The port die holds nothing for a flush: its endpoints empty themselves when they go down, and its cells for the plane stay in the VOQs.

Frame numbers and acknowledgements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only cell frames are numbered. The first cell frame of a session is number 0, and each new cell frame takes the next number modulo 256. A replayed frame keeps its number. Every frame of an up lane carries in its acknowledgement field the number that the receiver beside the transmitter expects next, which acknowledges every frame before it.

A receiver that is up (or goes up on the frame) handles each frame as follows, with ``E`` its expected number:

* A good cell frame numbered ``E`` is accepted: its cell enters the alignment FIFO and ``E`` rises by one. This ends the NAK state if the receiver was in it.
* A good cell frame numbered ``n`` with ``(E - n) mod 256`` in 1 to 128 is a duplicate of an accepted frame. It is dropped and changes nothing. Its acknowledgement is repeated simply because every frame carries ``E``.
* Any other good cell frame (a number ahead of ``E``) is discarded and puts the receiver into the NAK state.
* A frame that is not good is discarded and puts the receiver into the NAK state.

A receiver that enters the NAK state strobes ``m_rx_nak`` once, and its transmitter sets the NAK bit in the next frame it starts, with the acknowledgement ``E``. The NAK bit means "replay from the acknowledged number". No other NAK is sent until the receiver has left the NAK state by accepting frame ``E``, so one error episode costs exactly one NAK. The live part of every good idle or cell frame is used whether its cell is accepted, dropped or discarded: its acknowledgement and NAK go to the transmitter beside the receiver (``m_far_*``) and its take counts and empty bit to the die (``m_live_*``). This is safe because the live part is filled in at each transmission and the channel keeps order, so a replayed frame carries fresh values.

Transmitter and replay
~~~~~~~~~~~~~~~~~~~~~~

The transmitter keeps its cell frames in a replay buffer of ``LINK_DEPTH`` = 16 entries, a ring indexed by the low four bits of the frame number, with three 8-bit pointers: the oldest unacknowledged number ``A``, the next number to send ``R`` and the next number to write ``W``, in that order around the ring (``A`` <= ``R`` <= ``W`` <= ``A`` + 16, modulo 256). A cell takes entry ``W`` when its beat 0 arrives and ``W`` rises by one in that cycle. Flits 0 to 3 of a frame start in cycles with ``slot_phase == FRAME_PHASE`` (a parameter of ``lpps_link_tx``, counted by the transmitter's own flit counter from reset), so a cell whose beat 0 arrived in cycle ``c`` leaves in the frame that starts in ``c + 1``. When an up lane starts a frame with ``R`` != ``W`` it sends cell frame ``R`` and ``R`` rises by one. Otherwise it sends an idle frame. New cells written during a replay simply queue behind it in the same ring.

In every cycle the transmitter applies the acknowledgement of a good received frame (``s_far_valid``) as follows, with ``a`` the acknowledged number:

#. ``A`` becomes ``a``, which frees every entry before it. If ``a`` is beyond ``R`` (a replay is resending frames that were already received), ``R`` becomes ``a`` as well.
#. If the NAK bit is set and a sent frame is still unacknowledged (``R`` != ``A`` after step 1), a replay starts: ``R`` becomes ``a``.

An acknowledgement outside ``A`` to ``W`` cannot come from a correct far end and is ignored. A frame that starts in the same cycle is decided from the registered ``R`` and ``W``, with no bypass of that cycle's acknowledgement, NAK or write, and its own step of ``R`` is applied before steps 1 and 2. So a frame and a replay can start in one cycle: the frame is sent as decided, and ``R`` then takes the replay's value. An entry freed by an acknowledgement may be written again while a replayed copy of its old frame is still being read. That copy is already acknowledged, so the far end drops it as a duplicate whatever its flits hold.

The replay timer covers a NAK that was lost and a replay that was itself hit. It is loaded with ``LINK_TIMER`` = 64 in every cycle in which no sent frame is unacknowledged (``R`` == ``A``), in which an acknowledgement frees at least one entry, or in which a replay starts, and counts down by one in every other cycle. When it has counted down to 0, which is 64 cycles after its last load, a replay starts with ``R`` = ``A``. A replay, by NAK or by timer, strobes ``m_replay`` and counts one in a replay count, which is cleared by every acknowledgement that frees at least one entry (this is progress). A replay due while the count already stands at ``REPLAY_LIMIT`` = 4 is not made: the transmitter strobes ``m_limit`` and the lane goes down. So four replays in a row without progress take the lane down at the fifth cause.

``m_room`` tells the die's scheduler that it may decide one more cell for the lane. It is a register, high in cycle ``t`` when the lane was up in cycle ``t - 1`` and ``W - A`` <= ``LINK_DEPTH`` - 2 in that cycle. This covers the decision made in cycle ``t`` and one earlier decision whose beat 0 has not yet reached the transmitter, on the condition that a scheduler decides at most once per slot for a lane and that beat 0 of its cell reaches the transmitter at most three cycles after the decision. Both schedulers meet this: the input scheduler's cell arrives three cycles after its decision and the output scheduler's three cycles after its pick, with the deep crosspoints of the plane die. The schedulers take ``m_room`` as one more eligibility term of the whole lane. ``m_acked`` is high when ``A`` == ``W``.

Live fields
~~~~~~~~~~~

Frames from a plane die carry, for the row of their lane pair, the take count of every crosspoint ``(i, j)``: the number of cells the output scheduler of ``j`` has picked from it in this session, modulo 16. The input scheduler of ``(i, p)`` counts the cells it has sent to each output in the same way and keeps the latest take counts of each good frame. A crosspoint has room when ``(sent - taken) mod 16 < XP_CELLS``. The counts are taken at the start of each frame, so a lost or replayed frame only delays a credit. Both counts are 0 whenever the lane pair is not up.

The plane empty bit is high when every crosspoint and output column of the plane is empty, every transmit lane of the plane die is fully acknowledged and every receive alignment FIFO is empty. It must describe the plane no earlier than the acknowledgement in the same frame, so that a cell acknowledged by a frame is either counted by its empty bit or already through the plane. The transmitter therefore takes ``s_rx_expect`` and the NAK request in the cycle before the frame starts and ``s_live_empty`` and ``s_live_take`` in the cycle it starts, and the plane die may register the empty term once. The port die keeps the empty bit separately for each receive lane, from the same frame as that lane's acknowledgement, and clears it when the lane goes down. A single bit for the plane would not do, because lanes have different channel latencies and a bit from one lane can predate a cell that arrived on another.

A plane on the port die
~~~~~~~~~~~~~~~~~~~~~~~

The port die uses a plane only through its effective enable, which takes the place of ``PLANE_EN[p]`` in the dispatcher. It is clear from reset and after any down of the plane's lanes, and it rises only when every lane pair of the plane is up, from then on following ``PLANE_EN[p]``. Each rise is a re-enable, so the plane rejoins each group at the group's largest offset as after a drain. ``PLANE_STATUS.enabled`` reads the effective enable. In a build without drain the ingress ports keep ``s_axis_tready`` low until every lane pair of every plane is up.

Plane ``p`` is drained on the port die when the drain conditions of `Plane drain`_ hold for its input side, and also every transmit lane of ``p`` is fully acknowledged (``m_acked``), every receive lane of ``p`` is empty (``m_empty``) with no beat on its way to a gearbox, and the latest empty bit of each of the sixteen receive lanes of ``p`` is set.

A plane is in use from a rise of its effective enable until ``PLANE_STATUS.DRAINED[p]`` next reads 1. When the lanes of a plane go down on the port die, the port die sets the down status of the lanes and the link interrupt cause. If the plane was in use at that moment, cells may have been lost, so the port die also sets ``INT_STATUS.FATAL`` and the core must be reset. Until that reset the port die holds the plane's lane pairs down (``s_hold`` of its endpoints), so its receivers stay down and its transmitters send inits with the seen bit clear. Without the hold the lanes would come up again, the input side would send the rest of a copy that the down cut, and the output buffer would chain those cells to the ones that arrived before the down and read past the end of the shortened packet. A down during bring-up, or after a completed drain, is not fatal and holds nothing.

Reset of the dies
~~~~~~~~~~~~~~~~~

Each die has its own ``rst_n`` with the rules of `Reset`_, and no port takes a transfer while the logic behind it is in reset. A die in reset keeps ``valid`` low on every transmit lane and ignores its receive lanes. The plane die's APB port completes no access in reset or in the first cycle after it, as ``lpps_csr`` does.

* Reset of the port die: its lanes start down and send inits. The up lanes of the plane dies meet frames cut short by ``valid`` and then an init with the seen bit clear, go down, flush their planes and bring the lanes up again with new sessions. Cells that were in the planes are flushed, which is safe because the port die's own buffers and egress reservations were reset with it.
* Reset of a plane die alone: allowed only while its plane is drained and disabled. Its lanes go down on the port die without fatal status, come up by the same exchange, and the plane is used again once software sets ``PLANE_EN[p]``. If the plane was in use, the port die sets ``INT_STATUS.FATAL``.
* Reset of both dies at once: both ends send inits with the seen bit clear, then with the seen bit set, and the lanes come up once and stay up.

Memory errors of the die build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The deep crosspoints of a plane die and the replay buffers of both dies keep SECDED check bits. A cell with an uncorrectable error in its body is delivered with the error flag of its header, so its packet leaves errored at egress as after a cell store error, and no other packet is touched. Only an error in a stored header is fatal, because the header's fields may be wrong.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Single-bit error in a crosspoint word or a replay buffer word
     - corrected, counted (``XP_ECC_CORR_COUNT`` or ``REPLAY_ECC_CORR_COUNT`` on the plane die, ``ECC_CORR_COUNT`` on the port die), ECC_CORR
   * - Double-bit error in beat 0 of a crosspoint word
     - cell leaves the plane with its error flag, ``XP_ECC_UNCORR_COUNT``, ECC_UNCORR
   * - Double-bit error in beat 1, 2 or 3 of a crosspoint word
     - the transmitter of the output marks the cell, which reaches the port die with its error flag, ``XP_ECC_UNCORR_COUNT``, ECC_UNCORR
   * - Double-bit error in the header of a crosspoint word
     - cell leaves with its error flag, ``XP_ECC_FATAL_COUNT``, FATAL
   * - Double-bit error in a beat of a replay buffer entry
     - the entry is marked and the cell reaches the far die with its error flag, counted in ``REPLAY_ECC_UNCORR_COUNT`` or ``ECC_UNCORR_COUNT`` at every read of the word, ECC_UNCORR
   * - Double-bit error in the header of a replay buffer entry
     - counted in ``REPLAY_ECC_FATAL_COUNT`` or ``ECC_UNCORR_COUNT`` once at every read of the header (one read for each transmission of the entry), FATAL, and every frame of the entry leaves with an inverted CRC, so the lane goes down by ``REPLAY_LIMIT``

A marked entry is sent with the error flag by every frame that starts after the mark. The mark is set by a double-bit error read from the entry, or on the plane die by ``s_beat_err``, which the plane raises beside a beat 1 to 3 that it read with a double-bit error. A frame that is sending the entry when the mark is set, and whose header went out without the flag, leaves with bit 0 of its CRC inverted. The far end discards it, counts a CRC error and sends a NAK, and the replay carries the flag. A frame whose header carried the flag is never poisoned, so a stored beat that stays bad costs one replay at most.

With the lane idle, a late crosspoint error always meets the first frame of its cell in flight. It then costs one poisoned frame on the lane of output ``j``: ``CRC_ERR_COUNT[p]`` and ``NAK_COUNT[p]`` of the port die rise by one, and so do ``REPLAY_COUNT[j]`` of the plane die and its ``XP_ECC_UNCORR_COUNT``. ``XP_ECC_FATAL_COUNT`` and FATAL stay clear, and ``irq`` rises if ECC_UNCORR is enabled (it is from reset). A cell that waits behind a replay is marked before its first frame and costs no further replay.

Port die ports
~~~~~~~~~~~~~~

``lpps_port_die`` has the parameters of ``lpps_top`` and its ports (clock, reset, the AXI4-Stream ports with ``s_pause`` and ``m_xoff``, the APB4 slave and ``irq``), with the same behaviour, plus one lane pair per (port, plane). The cycle figures of ``lpps_top`` hold, except that the unloaded latency is at most 48 + 2 x (channel latency + 10) cycles, and back-to-back single-cell packets of one flow fill its plane ports with no promise of consecutive egress cycles. Lane ``(p, i)`` is index ``p x NUM_PORTS + i``: bit ``p x NUM_PORTS + i`` of the 1-bit signals and the matching 128-bit and 40-bit fields of ``data`` and ``side``. Transmit lane ``(p, i)`` carries the cells of input ``i`` to receive lane ``i`` of plane die ``p``, and receive lane ``(p, i)`` takes the cells for output ``i`` from transmit lane ``i`` of plane die ``p``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_tx_valid``, ``m_tx_data``, ``m_tx_side``
     - out
     - 64, 64 x 128, 64 x 40
     - transmit lanes, toward the plane dies
   * - ``s_tx_phy_up``
     - in
     - 64
     - PHY status of the transmit lanes
   * - ``s_rx_phy_up``, ``s_rx_valid``, ``s_rx_data``, ``s_rx_side``
     - in
     - 64, 64, 64 x 128, 64 x 40
     - receive lanes, from the plane dies

The widths are those of 16 ports and 4 planes, and a build with fewer ports has ``4 x NUM_PORTS`` lanes. The endpoints of plane ``p`` use ``FRAME_PHASE`` = ``p`` and ``RELEASE_PHASE`` = ``p + 1``, so a cell reaches the output buffer's gearbox of plane ``p`` in the cycles where the single-die plane would deliver it.

Port die registers
~~~~~~~~~~~~~~~~~~

The port die's register block is that of ``lpps_top`` with the changes below. ``BUILD[19]`` reads 1. ``PLANE_EN`` keeps its meaning for software, and ``PLANE_STATUS.enabled`` reads the effective enable of `A plane on the port die`_. ``INT_STATUS`` has two more bits, [6] LINK_DOWN, set when a lane pair of the port die leaves up by a cause of its own, and [7] LINKS_UP, set when every lane pair of a plane has come up. ``INT_ENABLE`` resets to 0x7B. FATAL is also set by a down of a plane in use and by a double-bit error in a header held in a replay buffer. Corrected and uncorrectable replay buffer errors count in ``ECC_CORR_COUNT`` and ``ECC_UNCORR_COUNT`` and set ECC_CORR and ECC_UNCORR, and they are not logged in ``ERRLOG0``. In ``lpps_top`` the addresses below are outside the map, and bits 6 and 7 of ``INT_STATUS`` and ``INT_ENABLE`` read 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x500 + 4p
     - ``LANE_UP[p]``
     - RO
     - 0
     - [15:0] lane pair ``(p, i)`` is up
   * - 0x510 + 4p
     - ``LANE_DOWN[p]``
     - W1C
     - 0
     - [15:0] lane pair ``(p, i)`` left up by a cause of its own
   * - 0x520 + 4p
     - ``CRC_ERR_COUNT[p]``
     - RC
     - 0
     - [31:0] frames discarded for a bad CRC on the receive lanes of plane ``p``
   * - 0x530 + 4p
     - ``NAK_COUNT[p]``
     - RC
     - 0
     - [31:0] NAKs sent on the transmit lanes of plane ``p``
   * - 0x540 + 4p
     - ``REPLAY_COUNT[p]``
     - RC
     - 0
     - [31:0] replays started on the transmit lanes of plane ``p``
   * - 0x550 + 4p
     - ``DOWN_COUNT[p]``
     - RC
     - 0
     - [31:0] downs of lane pairs of plane ``p`` by a cause of their own

The counters add every event of a cycle and count like the other counters of the block. ``LANE_UP`` shows the cycle before the access phase. A lane pair that goes down only because another lane pair of its plane went down is counted in neither ``LANE_DOWN`` nor ``DOWN_COUNT``. The plane die keeps its own counters per lane (`Plane die registers`_).

The strobes of the lanes are registered and counted per plane before they reach the registers, so an event in cycle ``t`` (a link strobe, a replay buffer error, a down of a plane in use or the last lane of a plane coming up) is seen in the counters, ``LANE_DOWN`` and ``INT_STATUS`` from cycle ``t + 3``. A read or a clearing write in cycle ``t + 2`` meets it as an event of its own cycle. The effective enable is a register too: a down strobed in cycle ``t`` clears it from ``t + 1``, and a plane whose last lane pair is up in cycle ``t`` is enabled from ``t + 2``, behind the register of ``s_plane_avail`` in ``lpps_port_side``. A double-bit error in a stored header counts in ``ECC_UNCORR_COUNT`` like one in a cell body, and sets FATAL rather than ECC_UNCORR. Because the effective enables are clear from reset, ``PLANE_STATUS`` reads 0 after reset on the port die, and 0xF0 once every lane is up.

Plane die ports
~~~~~~~~~~~~~~~

``lpps_plane_die`` has the parameters ``NUM_PORTS`` and ``PLANE_INDEX`` and the ports below. Lane ``i`` of each direction is bit ``i`` of the 1-bit signals and bits ``[128i +: 128]`` and ``[40i +: 40]`` of ``data`` and ``side``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - the die's own clock and synchronous reset
   * - ``s_apb_*``
     - 
     - 
     - APB4 slave, the signals of ``lpps_csr`` with a 12-bit address
   * - ``irq``
     - out
     - 1
     - interrupt of the plane die
   * - ``s_rx_phy_up``, ``s_rx_valid``, ``s_rx_data``, ``s_rx_side``
     - in
     - 16, 16, 16 x 128, 16 x 40
     - receive lanes, lane ``i`` from input ``i`` of the port die
   * - ``s_tx_phy_up``
     - in
     - 16
     - PHY status of the transmit lanes
   * - ``m_tx_valid``, ``m_tx_data``, ``m_tx_side``
     - out
     - 16, 16 x 128, 16 x 40
     - transmit lanes, lane ``i`` toward output ``i`` of the port die

Plane die registers
~~~~~~~~~~~~~~~~~~~

Each plane die has its own APB4 slave (``lpps_plane_csr``) with a 12-bit address and its own interrupt output ``irq``. It follows the rules of `Registers`_ and `Reset`_: ``s_apb_pready`` is low in reset and in the cycle after it and high otherwise, ``s_apb_pslverr`` is raised for an address outside the map and for a write to a read-only register, and such an access reads 0 and changes nothing. Lane pair ``i`` is the receive lane of input ``i`` and the transmit lane of output ``i``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C505044
     - ASCII "LPPD"
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] ports, [11:8] plane index, [19:12] crosspoint cells (11), [31:24] version 1
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - [0] plane empty, [1] flushing, [2] every lane up
   * - 0x014
     - ``LANE_UP``
     - RO
     - 0
     - [15:0] receive lane ``i`` up, [31:16] transmit lane ``i`` up (its pair up and its PHY up)
   * - 0x018
     - ``LANE_DOWN``
     - W1C
     - 0
     - [15:0] lane pair ``i`` left up by a cause of its own (PHY down, replay limit, or an init with the seen bit clear), [31:16] transmit lane ``i`` reached ``REPLAY_LIMIT``
   * - 0x020
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] LANE_DOWN, [1] LANES_UP (every lane came up), [2] ECC_CORR, [3] ECC_UNCORR, [4] FATAL (double-bit error in a stored header)
   * - 0x024
     - ``INT_ENABLE``
     - RW
     - 0x19
     - same bits as ``INT_STATUS``
   * - 0x040
     - ``XP_ECC_CORR_COUNT``
     - RC
     - 0
     - [31:0] corrected single-bit errors in crosspoint words
   * - 0x044
     - ``XP_ECC_UNCORR_COUNT``
     - RC
     - 0
     - [31:0] double-bit errors in crosspoint cell beats; the cell leaves with its error bit
   * - 0x048
     - ``XP_ECC_FATAL_COUNT``
     - RC
     - 0
     - [31:0] double-bit errors in crosspoint headers
   * - 0x04C
     - ``REPLAY_ECC_CORR_COUNT``
     - RC
     - 0
     - [31:0] corrected single-bit errors in the replay buffers
   * - 0x050
     - ``REPLAY_ECC_UNCORR_COUNT``
     - RC
     - 0
     - [31:0] double-bit errors in replay buffer cell bodies
   * - 0x054
     - ``REPLAY_ECC_FATAL_COUNT``
     - RC
     - 0
     - [31:0] double-bit errors in replay buffer headers
   * - 0x100 + 4i
     - ``CRC_ERR_COUNT[i]``
     - RC
     - 0
     - [31:0] frames with a bad CRC received on receive lane ``i``
   * - 0x140 + 4i
     - ``NAK_COUNT[i]``
     - RC
     - 0
     - [31:0] NAKs sent on transmit lane ``i``
   * - 0x180 + 4i
     - ``REPLAY_COUNT[i]``
     - RC
     - 0
     - [31:0] replays started on transmit lane ``i``
   * - 0x1C0 + 4i
     - ``DOWN_COUNT[i]``
     - RC
     - 0
     - [31:0] times lane pair ``i`` left up by a cause of its own

Counters saturate at all ones and count like those of the core's block: a read returns the value before the events of its cycle, and a clearing write keeps the events of its own cycle. The error counters add every report of a cycle, so sixteen outputs hit in one cycle add 16. A lane that goes down because another lane of the plane went down is not counted in ``DOWN_COUNT`` or ``LANE_DOWN``; the lane that caused it is. ``STATUS`` and ``LANE_UP`` are registered from the die and show the cycle before the access phase, and the LANES_UP event follows them. ``irq`` is registered and is high while any bit of ``INT_STATUS`` is set with its ``INT_ENABLE`` bit.
