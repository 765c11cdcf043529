========================
Lifford-PPS architecture
========================

Lifford-PPS is a three-stage parallel packet switch. Every input stores whole packets in its own buffer and spreads them, one packet at a time, over four switching planes that each run at a quarter of the port rate. A plane is a 16x16 crossbar with a two-cell buffer at every crosspoint. At every output the four plane streams are reassembled into packets and merged back into sequence order per flow. The core runs on one 600 MHz clock with one synchronous reset.

A flow is (input, output, class), and every ordering and counting rule below is per flow. What is seen at the ports and registers, including the build parameters, is specified in ``doc/interface.rst``. This page describes the units behind the ports and how they work together.

.. list-table:: Internal quantities
   :header-rows: 1

   * - Quantity
     - Full build
     - Layout build
   * - VOQs per input (plane x output x class)
     - 256
     - 64
   * - Flow lists per input (output x class)
     - 64
     - 16
   * - Reassembly contexts per output (plane x input x class)
     - 256
     - 64
   * - Flows
     - 1,024
     - 64
   * - Crosspoints per plane
     - 256
     - 16
   * - Sequence number per flow
     - 12 bits
     - 12 bits
   * - Request FIFO depth ``W`` per (output, class, input)
     - 4
     - 4

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``lpps_ing``
     - one per input
     - AXI4-Stream slave, TUSER header check, length check against TLAST, admission, per-class pause
   * - ``lpps_ibuf``
     - one per input
     - cell store, free lists, packet descriptors, 64 flow lists and 256 VOQ lists, egress credit requests and grant frontiers, the four plane serializers
   * - ``lpps_disp``
     - one per input
     - plane choice by credit offsets, sequence stamp
   * - ``lpps_isch``
     - one per input and plane
     - DWRR over classes, quota dual-pointer round robin over outputs, crosspoint credits
   * - ``lpps_plane``
     - four
     - 16x16 crossbar of two-cell crosspoints (``lpps_xpoint``), one output scheduler per output (``lpps_osch``), credit return; deep crosspoints in the die build
   * - ``lpps_ecred``
     - one per output
     - request FIFOs, shared egress store accounting per class, grant choice and pacing
   * - ``lpps_reasm``
     - one per output
     - plane gearboxes, egress cell store, reassembly contexts
   * - ``lpps_reseq``
     - one per output
     - completed-packet lists, sequence merge, DWRR over classes with XOFF, AXI4-Stream master, cell return
   * - ``lpps_csr``
     - one
     - APB4 slave, configuration, counters, error log, interrupt, drain status
   * - ``lpps_top``
     - one
     - wiring only

The leaf modules in ``rtl/lib`` are shared by every unit: the RAM wrappers (single-port and 1R1W), the SECDED encoder and decoder, the SECDED side table that the input and output buffers use for their links, rings and counts, a round-robin arbiter, a round-robin search without a pointer of its own, a FIFO, the memory error log of a buffer, the slot phase counter and the saturating event counter of the register blocks. The FIFO can keep its head entry in a register of its own (``HEAD_REG``), so that its outputs come straight from flops. In that form it writes the entry at the write pointer and loads the head register whenever they are free, and a push only moves the pointers, which suits a push that is decided late in the cycle. The ingress uses it for its cell FIFO. The error log (``lpps_errlog_select``) picks one of the side tables of a buffer, ranks it against the cell store, uncorrectable before corrected and a table before a cell, and holds the strobes and the logged event in registers. The input and output buffers share it. The event counter (``lpps_sat_counter``) adds several events a cycle and stops at all ones, and a clearing write leaves the events of its own cycle counted. A RAM wrapper maps an array of more than 4,096 bits onto the ASAP7 SRAM macros and keeps smaller arrays in flops. Both wrappers pick their macro with the same cost rule, which is kept in ``lpps_macro_select.vh``. The 1R1W wrapper chooses only between the 32x46 and 64x64 register files, because the router cannot reach the pins of the 128x64 one (see the layout section of ``doc/implementation.rst``). Every input, plane and output slice has its own slot phase register, and synthesis is told to keep the copies apart so that each one only drives its own slice.

::

   s_axis[i] --> ing[i] --> ibuf[i] <--> disp[i]
                              |   ^
                     requests |   | grants
                              v   |
                            ecred[j] <---------------------------------+
                                                          pool returns |
   ibuf[i] --cells--> plane p: crosspoint (i, j) --> osch[j] --> reasm[j] --> reseq[j] --> m_axis[j]
      ^                            |
      +---- isch[i][p] <-----------+ crosspoint credits

A packet enters ``lpps_ing``, which checks its header and decides admission on the first beat. Its cells are written to the input buffer as they arrive, and once the last cell is stored the buffer offers the copy to the dispatcher, which picks a plane and a sequence number. The copy is then queued twice: on its flow list, which the requester walks to ask the output for egress space, and on its VOQ, which the input scheduler of its plane serves once the space has been granted. The plane carries the cell to the output, where ``lpps_reasm`` rebuilds the packet and ``lpps_reseq`` releases the flow's packets in sequence order and hands the space back to ``lpps_ecred``.

The input buffer and the egress buffer each use two single-port banks, because the PDK macros are single-port and we need one write and one read every cycle. At the input the read is fixed in time by the slot schedule, so the read wins its bank and the write is steered to the other bank, taking a cell from that bank's own free list. If the other bank has no free cell the write waits a cycle and ``s_cell_ready`` falls. At the egress it is the other way round. The write from the gearboxes always wins, because space was reserved and the planes cannot be stopped, and the resequencer read yields a cycle when it must.

Data formats
============

A cell is 64 bytes (512 bits). In both cell stores a cell word is 512 data bits and 11 SECDED check bits. On a plane port a cell takes four beats of 128 bits, with the 39-bit cell header beside beat 0. The header fields are listed under `Plane ports`_ and in ``rtl/lpps_defs.vh``.

Each copy of a packet queued at an input is a descriptor. The buffer never keeps a whole descriptor in one place. Every list entry holds the successor's index and the fields that the list's own walker needs, and the head entry of each list sits in flops. Popping a head and appending a tail then cost one read and one write of one link RAM per cycle.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Field
     - Bits
     - Held in
   * - length in stored cells
     - 8
     - flow list, VOQ list
   * - plane
     - 2
     - flow list
   * - first cell address
     - 11
     - VOQ list
   * - byte count of the last cell, minus one
     - 6
     - VOQ list
   * - sequence number
     - 12
     - VOQ list
   * - errored
     - 1
     - VOQ list
   * - fan-out less one (multicast builds)
     - 4
     - VOQ list

A request to ``lpps_ecred`` carries (output, class, length, plane) of the copy at the head of the walk. A grant names no copy. It is a strobe for (output, class) at one input, and the input assigns it to its oldest ungranted copy of that flow.

At the egress, ``lpps_reasm`` reports each packet whose last cell was written with its plane, source, class, sequence number, first cell address, length, byte count and error flag. ``lpps_reseq`` keeps these per (plane, source, class) in arrival order.

Slot phases and the plane port
==============================

Each plane takes one cell per four-cycle slot from each input. The four planes are staggered by one cycle, so at every input one plane uses the read port of the cell store in each cycle, and at every output one plane completes a cell in each cycle. ``slot_phase`` counts from 0 after reset, and the table shows which plane does what in each phase.

.. list-table:: Work per phase
   :header-rows: 1

   * - ``slot_phase``
     - Input scheduler decides
     - Cell store read issued
     - Beat 0 on the plane input
     - Beat 0 on the plane output
     - Last beat at the gearbox
   * - 0
     - plane 0
     - plane 3
     - plane 1
     - plane 3
     - plane 0
   * - 1
     - plane 1
     - plane 0
     - plane 2
     - plane 0
     - plane 1
   * - 2
     - plane 2
     - plane 1
     - plane 3
     - plane 1
     - plane 2
   * - 3
     - plane 3
     - plane 2
     - plane 0
     - plane 2
     - plane 3

A crosspoint holds two cells. The output scheduler decides one phase after the cell's beat 0 is written, so it can pick a cell as soon as its first beat is in, and it reads the cell one beat per cycle two cycles behind the writer. The crosspoint credit goes back to the input scheduler when the cell is picked, before the cell has been read out. This is safe because the next cell that can use the credit is written three cycles after the last beat of the old one has left.

.. list-table:: Crosspoint credit loop, decision in cycle t0
   :header-rows: 1

   * - Cycle
     - Credit
     - Crosspoint half
   * - t0
     - taken by the decision
     - empty
   * - t0+3
     -
     - beat 0 written
   * - t0+4
     -
     - cell picked by the output scheduler
   * - t0+5
     - strobe on ``m_credit``
     - beat 0 read
   * - t0+6
     - counted at the input scheduler
     - beat 3 written
   * - t0+8
     - next decision can use it
     - beat 3 read
   * - t0+11
     -
     - earliest write of the next cell

The loop is eight cycles, two slots, so two credits per crosspoint let one flow keep its plane port busy. Cycles t0+6 and t0+7 are spare.

.. include:: unit_interfaces.rst

Latency
=======

The budget below is for an unloaded single-cell packet, from the first beat accepted at the ingress to the first beat valid at the egress. It is planned at 39 cycles against the 48-cycle requirement, so units may spend the 9 spare cycles on timing. The test ``top_latency`` measures the total.

.. list-table:: Unloaded latency budget
   :header-rows: 1

   * - Step
     - Cycles
   * - Ingress register, header decode, admission
     - 3
   * - SECDED encode and cell write
     - 2
   * - Offer register, dispatch and sequence stamp, result registered at the input buffer
     - 4
   * - Flow list append and request issue (the list is bypassed when empty)
     - 2
   * - Request, grant, grant strobe at the input
     - 3
   * - Eligibility, wait for the plane slot (up to 3), decision
     - 5
   * - Cell store read with SECDED, plane input register
     - 3
   * - Crosspoint write, output pick, four beats, column multiplexer
     - 7
   * - Gearbox, SECDED encode, egress write, context update
     - 3
   * - Done register at the resequencer, readiness, class pick, egress read with SECDED, read data register, output register
     - 7
   * - Total
     - 39

Unit boundaries
===============

Every boundary between two units is a timing boundary, so a unit that meets the clock alone also meets it inside the core. A unit output that feeds another unit leaves a register through at most a few gates and its port buffer, and the receiving unit has the rest of the cycle. ``syn/lpps.sdc`` states this as port budgets that add up to one period less the setup uncertainty at the two ends of every boundary, and the same file times a unit alone in ``make synth UNITS=...`` and ``make pnr``.

.. list-table:: Port budgets at 1,667 ps
   :header-rows: 1

   * - Port
     - Outside the unit (ps)
     - Inside the unit (ps)
     - Minimum delay outside (ps)
   * - unit output
     - 1,217
     - 400
     - 50
   * - unit input
     - 450
     - 1,167
     - -40
   * - late unit output (``late_outputs``)
     - 450
     - 1,167
     - 50
   * - late unit input (``late_inputs``)
     - 1,217
     - 400
     - -40
   * - early unit output (``early_outputs``)
     - 1,417
     - 200
     - 50
   * - early unit input (``early_inputs``)
     - 250
     - 150 to a unit output
     - -40
   * - core input or output
     - 500
     - 1,117
     - 50

The 50 ps between the two ends of a boundary are the route to the neighbour, and every port drives or is driven as if by such a route (10 fF on an output, a ``BUFx2_ASAP7_75t_R`` on an input). For hold both ends meet 40 ps before the clock edge, and the receiving unit carries the margin (``doc/implementation.rst``, How synthesis is run).

The 400 ps on the output side hold the clock-to-output time, a few gates and the port buffer, and also the spread of the unit's own clock tree. Layout times a port against a copy of the clock that follows the tree, with the earliest arrival at the BC corner as its early latency and the latest arrival at WC as its late one. The spread a port sees is therefore the skew of the tree plus about half of its whole delay, and in the input and output buffers and the planes it came to about 130 ps. The flow keeps the tree shallow for that reason (see the layout section of ``doc/implementation.rst``). Core ports keep a third of the cycle outside the core, because every one is registered on the far side.

The rule changed these outputs from logic to registers:

- ``lpps_ing`` hands cells over from the head register of its cell FIFO. A cell enters it in the cycle it arrives when the FIFO is empty, so cells leave on the same cycles as before.
- ``lpps_disp`` drives ``m_plane_busy`` from a register. A copy is now busy in its result cycle and the cycle after, and the drain wait of the register block covers the later start (see Plane drain).
- ``lpps_ibuf`` offers copies to the dispatcher from an offer register, which is loaded when it is empty or handed over in the same cycle, so back-to-back copies still go one per cycle. Its drain status, its free strobe, its plane valid flags and its error reports also come from registers. The error reports come one cycle later than before. For the free strobe of a multicast cell the read count is compared with the fan-out as it is read, and for ``m_plane_valid`` each serializer keeps a valid register beside its beat register.
- ``lpps_reasm`` and ``lpps_reseq`` exchange only registered read signals, as described below.

One output keeps a little logic behind its register and meets the 400 ps with room: ``s_req_ready`` of ``lpps_disp`` (an OR of the four plane enables). ``s_axis_tready`` of ``lpps_ing`` follows the AXI4-Stream handshake and is timed as a core port.

The egress read was the one path through two units. The resequencer used to put the link returned by the output buffer back on its read address in the same cycle, and the output buffer's readiness depended on that address and on the slot phase. Now the chase from one cell to the next stays inside ``lpps_reasm``. The resequencer only says whether a read is the first of its packet and gives the head address, and the output buffer reads either that address or the link it read last. Readiness is given per bank from registers: the gearbox registers the write strobe a cycle ahead, from the plane on beat 3, and the free cell queues are flops. The resequencer picks the bit of its read's bank, which it knows from the head address or from the bank bit of the link, and counts the cells read and not yet out of its output FIFO in ``committed_reg``, so ``m_rd_valid`` is an AND of registers.

The bank bit of the link came straight from the link table macro and its SECDED decoder, which takes about 635 ps before buffering in the full build, so the output buffer now keeps the bank of every cell's successor apart from the link table. Two flop arrays of one bit per cell are written together with the link: one holds the bank of the next cell at the address of a cell, and the other the bank of the cell after that at the address of the cell before. A third flop array keeps the cell before the last of every reassembly context for that write. A first read looks up its head address in the first array, and every later read looks up the address of the read before it, which is a register, in the second. Both arrays have registered read data, so ``m_rd_next_bank`` is a two-way select of registers, and it is valid in the same cycles as before. The output buffer also takes the bank of a read that follows a link from the arrays, so the read and write bank choices no longer wait for the macro. Only the index bits of the link go from the macro to the banks and the free lists. The arrays carry no check bits. Where a link has a double-bit error its read already hits an arbitrary cell and is dropped, and the arrays only pick a bank for that read.

The SECDED decoder of the read data does not fit into the 400 ps of an output, so the corrected cell is registered once more in the output buffer. This costs one cycle of latency, counted in the last step of the budget above. The output FIFO of the resequencer grows from four to five cells, three in flight and one queued, so one read per cycle still fits with the sink taking a beat per cycle. A failed cell link is flagged a cycle ahead of its cell and registered in the resequencer, so two reads follow the bad link instead of one, and both cells are dropped.

None of the loops with a cycle budget lost a cycle. The dispatcher still returns its result exactly two cycles after the dispatch and takes a copy every cycle. The egress credit changes stay within the cycle of the grant decision, so the grant pipeline and the loop from one grant to the next are as before. The crosspoint credit loop is unchanged at eight cycles.

One port is a late boundary, where the receiving unit registers the signal and the driving unit may use most of the cycle:

.. list-table:: Late boundaries
   :header-rows: 1

   * - Port
     - Driving unit
     - Registered at
     - Reason
   * - ``m_empty`` (``s_plane_empty`` at the register block)
     - ``lpps_plane``
     - ``drained_reg`` of ``lpps_csr_regs``, through the AND with the busy flags of the inputs
     - It is an OR over every crosspoint and output column of the plane. Registered in the plane, it would be a cycle older than the busy flags it is combined with, and we have not checked that the drain status would then still cover a copy as it passes from an input buffer into the plane.

Two ports are early boundaries, where the driving unit sends a register out with no logic and the receiving unit passes the signal on, through a little logic, as one of its own outputs. The driving unit must have the signal out by 200 ps, and after the 50 ps route the receiving unit has the rest of the 400 ps of an output for its logic:

.. list-table:: Early boundaries
   :header-rows: 1

   * - Port
     - Driving unit
     - Receiving unit and its outputs
     - Reason
   * - ``m_lane_state`` (``s_lane_state`` at the lane group)
     - ``lpps_link_rx``, from ``state_reg``
     - ``lpps_lane_group``, decoded into ``m_lane_up``
     - The lane group decodes the state of every lane of a plane without a register, and the lane up flags leave it for the port side and the lane glue of the plane.
   * - ``m_down`` (``s_down`` at the lane group)
     - ``lpps_link_rx``, from ``down_reg``
     - ``lpps_lane_group``, ORed into ``m_any_down``
     - The forced down of a plane's lanes goes back to every receiver of the plane in the next cycle, so the OR of the down strobes has no register.

Under the plain budgets these two paths through the lane group would have no time at all. The link transmitter also reads ``m_lane_state`` as ``s_lane_state``, and there the early input only leaves it more time.

Inside the ingress and the input buffer a few loops are cut the same way, by values worked out a cycle ahead, and none of them moves a cycle at a port:

- The ingress keeps its settings per input, the reserve included, so synthesis cannot join the four or sixteen equal copies into one register that drives every input. The reserve and headroom term of each class's pause level is summed from the settings as they arrive and registered beside the alpha codes, so the free count meets one subtraction on its way to the pause register.
- The header registers of the ingress load only with a first beat, so they always hold the header of the beat in decision. The queue and slack updates read the packet's class and outputs from them without a select on the first beat, the copy count of a packet is counted when its first beat arrives, and a later beat adds to the counters from registers of the packet's cells so far. A leave enters the queue update as a carry or a third term of a single adder.
- Each flow of the input buffer's requester keeps whether it may be picked in a register of its own, worked out from the next cycle's append, pick and grant. An append to an empty flow replaces that flow's head before the flow select, so the pick is not followed by a second select.
- The input buffer decodes the output of each scheduler decision in two halves, so each scheduler port drives a few gates.

Dispatcher
==========

``lpps_disp`` keeps, for every (output, class) group of its input, four plane offsets in [0, ``LMAX``], a 12-bit sequence number and a stale bit per plane. The rule is the credit dispatch of "A Scheduling Algorithm Based on Credit in Variable-length Packet Parallel Switching Network", Section 2, and it is stated exactly under Plane dispatch in ``doc/interface.rst``. The copy goes to the enabled plane with the largest offset (lowest index on a tie) and its length ``L`` is taken off that offset. When the offset would go negative, it becomes 0 and the shortfall is added to every other enabled plane.

What the proof, the assertions and the scoreboard check is an identity, counted from reset:

   for every enabled plane ``p`` of a group, ``cells sent to p + offset of p`` is the same value.

The update keeps it, because the chosen plane's count rises by exactly what its offset loses, and in the negative case every plane gains the same shortfall. Theorems 1 and 4 of the same paper keep the offsets in [0, ``LMAX``], so the cells sent to any two enabled planes of a group differ by at most ``LMAX``. Note that the bound holds from reset and not over an arbitrary interval. An example with ``LMAX`` = 144: starting from offsets (0, 0, 0, 144), 144 single cells go to plane 3 and then one cell to each of planes 0 to 2, after which a 144-cell packet also goes to plane 3. Over that interval plane 3 got 288 cells and plane 0 got one, yet the identity holds throughout.

A short example of the update: offsets (0, 0, 0, 0) and a 3-cell copy go to plane 0, and the shortfall of 3 makes the offsets (0, 3, 3, 3). A 1-cell copy then goes to plane 1, giving (0, 2, 3, 3). The cells sent are (3, 1, 0, 0), and sent plus offset is 3 on every plane.

The same-group update must close in one cycle, because a flow can dispatch a packet every cycle. Before an update the smallest enabled offset is normally 0, so we only need the sign of (chosen offset - ``L``) to renormalize. The pairwise compares and the new offsets for every possible leader are computed in parallel, and the leader's results are selected at the end. The dispatcher reads the group when the request is taken, updates it in the next cycle with a bypass for a copy of the same group right behind, and returns the result two cycles after the request. The new offsets go only into the update stage and a write-back register, and the group table is written from that register a cycle later, with a second bypass for a copy two cycles behind. The loop from one update to the next therefore drives two registers and not the 64 words of the table.

Disabled planes keep their offsets and take part in nothing. After a plane whose offset was 0 is disabled, the smallest enabled offset can be above 0 for a while. The rule is applied as stated even then, and the offsets still stay in [0, ``LMAX``], because a raised plane ends at most ``L`` above 0. A plane is stale in a group when it has been disabled since the group was last used. The first time the group is used with the plane enabled again, the stale plane takes the largest offset of the group's current planes (enabled and not stale), and it ties with that leader, so it can be chosen at once. Its count is rebased so that the identity holds again. If no enabled plane of the group is current, all enabled planes start again from 0. If every plane is disabled, ``m_disp_ready`` is low and dispatch waits.

A multicast packet is dispatched as one copy per destination, one copy per cycle, and each copy takes the sequence number of its own flow.

Egress credit
=============

A copy may enter a plane only after its output has reserved egress space for all of its cells, and every flow reserves strictly in sequence order. This is what makes the egress store lossless and the resequencer deadlock-free.

Requests and the frontier
-------------------------

``lpps_ibuf`` walks each flow list in sequence order and issues at most one request per cycle, round robin over the flows that have an unrequested copy and fewer than ``W`` requests outstanding. ``lpps_ecred`` keeps a FIFO of ``W`` requests per (class, input), and because the input never has more than ``W`` outstanding, the FIFO needs no ready. ``W`` = 4 comes from the request loop in the table below. The requester can count a grant four cycles after it picked the request, so a flow of single-cell packets needs four requests in flight to be granted one packet every cycle.

.. list-table:: Request loop
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - requester picks the flow and counts the request as outstanding
   * - 1
     - request on ``m_req_valid``, written into its FIFO
   * - 2
     - fit check and class arbitration on the FIFO heads
   * - 3
     - grant strobe at the input, frontier and outstanding count updated
   * - 4
     - next pick that can use the freed slot

The input keeps a grant frontier ``G`` per flow, the count of grants modulo 4,096. A VOQ head copy with sequence number ``s`` is credited when (``G`` - ``s``) mod 4096 lies in [1, 2048]. A head whose first cell has already left stays credited. Requests, grants and VOQs are all in sequence order within a flow, so no other bookkeeping is needed.

Shared store
------------

The egress store of an output (``EBUF_CELLS`` cells) is shared by the four classes. Each class has a guaranteed minimum and a cap, and its claim is the larger of its cells in use and its applied minimum. A grant of ``L`` cells to class ``c`` fits when ``used[c] + L`` is at most the cap of ``c`` and the four claims, with ``used[c] + L`` for class ``c``, sum to at most ``EBUF_CELLS``. Because the claims never exceed the store, every class can always reach its minimum, and an idle class leaves everything above its minimum to the others. A fixed split cannot do this. With four 512-cell pools one class of 144-cell copies can hold only three copies, which bounds it near 0.66 of line rate (``top_plane_balance`` on the fixed pools), while it needs about 4 x 144 = 576 cells to keep four planes busy.

``lpps_ecred_store`` keeps, per class, the settled cells in use, the applied minimum and two headrooms for the next cycle:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - ``used_reg``
     - cells granted and not returned, without the grant being presented
   * - ``applied_reg``
     - minimum used by the fit check
   * - ``lowered_reg``
     - the applied minimum lowered by the configured one sampled with it, worked out a cycle ahead
   * - ``headroom_reg``
     - the part of the lowered minimum above the settled cells in use, 0 when the class is at or above it
   * - ``cap_room_reg``
     - cap less cells in use
   * - ``store_room_reg``
     - ``EBUF_CELLS`` less the other classes' claims less own cells in use
   * - ``delta_reg``
     - growth of the granted class's claim when the presented grant is counted
   * - ``spare_reg``
     - ``EBUF_CELLS`` less the four claims, without the grant being presented
   * - ``step_reg``, ``step_class_reg``, ``step_min_reg``
     - a raise step in its second cycle, its class and the minimum it applies

In the decision cycle the fit check takes the presented grant off both headrooms and compares. The granted class loses the grant's length from both. Every other class loses only ``delta_reg`` from its store room, because the granted class's claim grows by the part of the grant above its unused minimum. So the loop from one grant to the next is one subtraction and two compares in parallel, and the claim sums are computed a cycle ahead from registers. A return is counted at the end of its cycle as a carry into the last adder of the headrooms.

The store room of the next cycle is a sum of the settled claims, which come from ``used_reg``, ``lowered_reg`` and ``headroom_reg`` through one select each, and one last term. That term is the presented grant's length for its own class and its claim growth for the others. The growth is the grant's length less ``headroom_reg``, when positive, so the grant's length meets one subtraction before it joins the sum. For example, a class holding 100 cells under a minimum of 144 has a headroom of 44, and a 50-cell grant grows its claim by 6. In the second cycle of a raise step no grant is presented, and the last term is the step's claim change instead.

The configuration arrives from the register block on long wires to every output, so minimums, caps and weights are sampled on entry. A cap change or a lower minimum reaches the fit check two cycles after it appears on the port. A lower minimum only makes more room and a cap only limits its own class, so neither needs more care than that.

A raise needs more. Take class 1 paused holding 1,516 cells under a cap of 1,616, classes 0, 2 and 3 at their minimums of 144, and the claims at 1,948. Software raises ``POOL_MIN[2]`` from 144 to 244 in the cycle where class 1's 100-cell head is decided. Each check alone sees 2,048 and passes, and together they claim 2,148 cells. So a raise must never be applied in a cycle that decides a grant against the old minimum.

We apply a raise in steps, one class at a time, lowest class first. A step starts in a cycle where the store has spare cells (``spare_reg``, less ``delta_reg`` while a grant is presented) or where the new minimum is within the class's settled cells in use, and no step is under way. The output decides nothing in that cycle and the next, which ``lpps_ecred`` treats like a closed pace. The step's minimum is the class's claim plus the spare cells, up to the configured value. It waits in ``step_min_reg`` and is applied at the end of the second cycle, when ``applied_reg``, ``store_room_reg`` and ``spare_reg`` take the values computed with it. The second cycle is needed because the step's minimum is known only late in the first, and feeding it into the headrooms of the same cycle would lengthen the room update by two adders. In the second cycle the step's claim change enters the room sums as their last term, selected by the registered ``step_reg``, and the hold itself comes from registers and enters the grant as one more gate, so neither touches the grant-to-grant loop.

The first version applied all pending raises together, in a cycle without a grant decision, when the claims with every pending minimum fit. That waited forever in two ways, both seen in ``top_min_raise``. Two raises that fit only one after the other never fit together: with class 1 paused at 1,516 cells, raising classes 2 and 3 from 144 to 244 claims 2,148 cells. And a raise that has to find its whole size free loses every freed cell to a class that is granted next, so class 0 single cells took the last 100 spare cells as they came back (class 0 reached 236 cells while classes 2 and 3 stayed at 144). A step takes whatever is spare, and while its raise is incomplete each freed claim cell starts another step before a grant can reach it. One class at a time keeps the step's check to a single claim.

A raise that fits is applied in one step, two cycles without a decision. A raise that waits for returns can take every decision cycle until it is complete, if a claimed cell comes back in every cycle. In ``ecred_raise_stream`` a 72-cell raise with the store full was complete after 76 returns, one per cycle. Classes below their minimums are still granted in the cycles between steps.

Choosing a grant
----------------

An output makes at most one grant per cycle, on ``m_grant_valid[class]`` with ``m_grant_input[class]``. In one cycle the rules apply in this order:

#. Each class picks one candidate input. A class that holds an input takes it. Otherwise the candidates are the inputs with a head request, narrowed to those whose head uses the lowest-ranked short plane if any head does, and the class takes the first of them in round-robin order from its pointer.
#. The candidate fits when its length passes both checks of the shared store. A class whose candidate does not fit grants nothing and holds that input from the next cycle. The hold is not started in a cycle where the class is presenting a grant of its own, because the plane ranks do not count that grant yet, and the class tries again in the next cycle.
#. Pacing: no grant is made in a cycle where the output's grant debt, counting the presented grant, is ``LMAX`` or more. The debt rises by each grant's length and falls by one every cycle, so grants average one cell per cycle with a burst allowance of ``LMAX``. The two cycles of a raise step count as closed in the same way.
#. A class that has the turn but whose candidate does not fit keeps the turn, and the output grants nothing, as long as the class has had a cell returned within the last 8 x ``LMAX`` cycles. Such a class also takes its quantum in a new round. A class with no recent return (one stopped by XOFF) gives up the turn, so the other classes keep flowing. Without this rule the store fills when the output delivers less than one cell per cycle, and every grant then goes to whichever class has just had a cell returned, which follows the planes' class-blind round robin over inputs instead of the weights.
#. Among the classes whose candidate fits, the class is picked by deficit-weighted round robin with the ``RESEQ_WEIGHT`` quantum in cells, and each grant takes its length off the class deficit. The class last granted keeps the turn while its deficit is positive, and the turn then passes in round-robin order to the next class with a positive deficit. When no such class is left, a new round adds the quantum to every class that can be granted, and a class with no request loses the credit it had left.
#. The granted class clears its hold and moves its pointer one past the granted input, and the grant is presented on the strobe in the next cycle.

Reserved cells per plane are counted at the output as cells granted on the plane less cells returned from it (``m_ret_plane``). The return is registered before it is counted, so the ranks lag the returns by one more cycle, which costs nothing for a preference and keeps the return port off the rank compares. Only the ranks and the short flags are needed, so we keep the difference of the reserved cells of every pair of planes (six for four planes) instead of the counts. The grant and the return of a cycle then go into one add per pair, and both the rank and the short flag are compares of its result with 0 and with ``LMAX`` / 4. Planes are ranked by that count, 0 for the least reserved, and a plane is short when it trails the most reserved plane by ``LMAX`` / 4 cells or more. Preferring short planes is needed for long packets: with every input backlogged to output 0 with ``LMAX``-cell packets in one class, every flow's first packet goes to plane 0, and plain round robin would fill the class's cells with plane-0 packets, so the output would run at a quarter of its rate.

Pacing is there for the class shares. The output scheduler of a plane is round robin over inputs and blind to class, so when classes come from different inputs, the mix leaving the planes follows the mix of inputs and not the weights. With grants paced to the output rate, ``lpps_ecred`` becomes the point where the shares are decided.

Returns
-------

``lpps_reseq`` returns one cell with ``m_ret_valid``, ``m_ret_class`` and ``m_ret_plane`` for every cell it reads out. The return is counted in the settled in-use count and the headrooms at the end of its cycle and is not seen by a fit check in the same cycle. A grant and a return of the same class in one cycle both apply.

Input scheduler
===============

Each input has one scheduler per plane. The scheduler of plane ``p`` decides in cycles with ``slot_phase`` = ``p`` and presents the decision in the next cycle. A VOQ (output, class) is eligible when ``m_voq_ready`` is set (cells queued and the head credited) and the scheduler holds a crosspoint credit for the output. Every scheduler starts with two credits per output.

The scheduler first picks a class by deficit-weighted round robin with the ``ISCH_WEIGHT`` quantum, where every decision costs one cell. Within the class it picks an output by the quota dual-pointer round robin of the quota-based dual-pointer round-robin scheduling paper for CICQ switches, Section 3. Pointers and quota are kept per class, and the rule is:

* The primary pointer stays on its VOQ while the quota is above 0. When the quota is 0, the primary pointer moves on to the next eligible VOQ in round-robin order, serves it, and loads the quota with half that VOQ's length in cells, rounded up. The length counts every queued cell, credited or not (``m_voq_cells``).
* When the primary VOQ is eligible, it is served and the quota falls by one.
* When the primary VOQ cannot send for any reason (no crosspoint credit, head not credited, empty), the secondary pointer serves the next eligible VOQ in round-robin order and moves one past it.
* When the primary VOQ is empty, its quota is cleared, so the primary never parks on an empty VOQ.

So no slot goes unused while any VOQ is eligible. As an example take uniform single-cell traffic: the primary moves to a VOQ holding one cell and gets a quota of 1, it sends that cell, and the VOQ is empty. Without the last two rules the primary would wait there, and the plane port would idle for many slots.

The exact order, which the unit testbench's model follows, is this. In the cycle before its decision (``slot_phase`` = ``p - 1``) the scheduler samples ``m_voq_ready`` and ``m_voq_cells``, and a VOQ counts as eligible when it is ready and its output has a credit or a credit strobe arrives in that cycle. In the decision cycle:

#. Every class whose primary VOQ showed 0 cells has its quota cleared.
#. If no VOQ is eligible, no decision is made.
#. The class stays on the current class while it has an eligible VOQ and its remaining quantum is above 0, and the remaining quantum falls by one. Otherwise the first class after it with an eligible VOQ is taken, and its remaining quantum is loaded with ``ISCH_WEIGHT`` less one. After reset the current class is the last one and the remaining quantum is 0.
#. With a quota of 0, the primary pointer moves to the first eligible VOQ after it (the old primary comes last in that search), the cell is sent from there, and the quota becomes half that VOQ's length rounded up, counting the cell being sent.
#. With a quota above 0 and the primary VOQ eligible, the primary VOQ sends and the quota falls by one.
#. Otherwise the secondary pointer sends the first eligible VOQ at or after it and moves one past it.
#. The crosspoint credit of the chosen output is taken. Credits reset to 2, and pointers and quotas to 0.

The class of step 3 and both searches are worked out in the sample cycle and registered. The class state, the pointers and the quotas only change in the decision cycle, which follows the sample cycle, so the result is the same as if they were worked out in the decision cycle. The pointers are also kept as port masks (the primary as one-hot, the ports after it, and the ports from the secondary on), which are loaded with the pointers, so the searches start from registers.

An empty primary VOQ therefore moves the primary pointer in the next decision instead of handing the slot to the secondary pointer. The secondary pointer serves while the primary VOQ has cells but no crosspoint credit or no egress credit.

In the die build (``LIVE_TAKE`` = 1) the credit count is replaced by live counts. The scheduler counts the cells it sends to each output modulo 16, and registers the take count of each output as it comes from the port die's receive lane. An output has a credit in the sample cycle when ``(sent - taken) mod 16 < XP_CELLS`` and the transmit lane has room. The compare is a 4-bit subtract per output in front of the searches, in place of the credit test, and both counts are cleared while the lane pair is not up. Everything after the sample is the same in both builds, so the single-die tests of the class and output choice cover the die build's choice too.

Ordering, losslessness and deadlock
===================================

Sequence numbers are stamped per flow in dispatch order. Requests and grants go in sequence order, each plane carries a flow's copies in sequence order, and the resequencer releases only the expected sequence number ``E``. Every admitted copy therefore leaves exactly once and in order.

Nothing is lost inside the fabric. Every copy in a plane or in the egress store owns reserved egress space, the crosspoints are credit-controlled, and the egress store never refuses a write.

The resequencer cannot deadlock. The copy it waits for was granted before every later copy of its flow, so it is either in the egress store already or is a credited VOQ head that the input scheduler will send, since that scheduler serves every eligible VOQ. A class that holds a large request grants nothing else in its class, and its cells in use only fall as cells are read out. The held request then fits within the class's minimum once enough of its own cells have come back, whatever the other classes hold, because the claims never exceed the store and every minimum is at least ``LMAX``. With a minimum of 0 this fails: a class paused at its cap and single cells of another class can keep the store full, and a 144-cell head of a third class would wait for the whole pause. A paused class keeps its cells within its own cap and its uncredited copies in the input buffer, where admission limits it, so other classes and outputs keep flowing. Its cap decides how much of the store the other classes keep above their minimums, and the interface specification says how to choose it.

A 12-bit sequence number does not alias. At the input, a credited head ``s`` is at most the class's cells in use behind ``G``, because every copy between them holds at least one granted cell, and an uncredited copy is at most ``IBUF_CELLS`` - 1 ahead of ``G``. Both stay inside their half of the 4,096 values because no class can hold more than the 2,048-cell store and no input buffer exceeds 2,048 cells. At the egress, the copies of a flow between ``E`` and ``G`` all hold granted cells, so at most 2,048 of them are present at once, and only equality with ``E`` is tested. The message model below shows that the bound is tight, because with more granted cells than half the sequence space the frontier test misreads a granted head.

Memories
========

The table counts reads and writes per cycle for each port of the full build. Every array over 4,096 bits is a macro behind a RAM wrapper and carries SECDED, and no array sees more than one read and one write in a cycle. Arrays marked flops stay under 4,096 bits or need many ports. In the layout build most side tables fall under 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Size, full build
     - Kind
     - Reads per cycle
     - Writes per cycle
   * - Input cell store
     - ``lpps_ibuf``
     - 2 banks x 1,024 x 523
     - single-port macros
     - 1, the slot read
     - 1, the ingress cell, in the other bank
   * - Input free lists
     - ``lpps_ibuf``
     - 2 x 1,024 x 10
     - 1R1W
     - 1, allocation
     - 1, the cell freed by the read
   * - Input cell links
     - ``lpps_ibuf``
     - 2,048 x 11
     - 1R1W
     - 1, the read path walk
     - 1, linking the new cell
   * - Read counts (multicast)
     - ``lpps_ibuf``
     - 2 banks x 1,024 x 4
     - flops, 1R1W each
     - 1, at each cell read
     - 1, the new count, or 0 at a cell's first use after reset
   * - Dispatch offer queue
     - ``lpps_ibuf``
     - 2,048 x 45 (256 x 30 in the layout build)
     - 1R1W, with a four-entry flop queue in front of the dispatcher
     - 1, toward the dispatcher
     - 1, the stored packet
   * - Descriptor free list
     - ``lpps_ibuf``
     - 2,048 x 11
     - 1R1W
     - 1, at dispatch
     - 1, when a copy has left
   * - Flow list links
     - ``lpps_ibuf``
     - 2,048 x 21
     - 1R1W
     - 1, requester pop
     - 1, append after dispatch
   * - VOQ list links
     - ``lpps_ibuf``
     - 2,048 x 49
     - 1R1W
     - 1, head pop
     - 1, append after dispatch
   * - List heads, VOQ counts, frontiers
     - ``lpps_ibuf``
     - 256 VOQs, 64 flows
     - flops
     - any
     - any
   * - Dispatcher groups
     - ``lpps_disp``
     - 64 x 48
     - flops
     - 1 group
     - 1 group
   * - Crosspoint buffers
     - ``lpps_plane``
     - 256 per plane x (8 x 128 + 2 x 39)
     - flops
     - 1 beat per output
     - 1 beat per input
   * - Request FIFOs and pools
     - ``lpps_ecred``
     - 64 x 4 x 10 per output
     - flops
     - any
     - 1 per input
   * - Egress cell store
     - ``lpps_reasm``
     - 2 banks x 1,024 x 523
     - single-port macros
     - 1, the resequencer read
     - 1, the gearbox write, in the other bank
   * - Egress free lists
     - ``lpps_reasm``
     - 2 x 1,024 x 10
     - 1R1W
     - 1, allocation
     - 1, the cell freed by the read
   * - Egress cell links
     - ``lpps_reasm``
     - 2,048 x 11
     - 1R1W
     - 1, the resequencer walk
     - 1, linking the new cell
   * - Banks one and two cells ahead
     - ``lpps_reasm``
     - 2 x 2,048 x 1
     - flops
     - 1 each, the resequencer walk
     - 1 each, linking the new cell
   * - Cell before the last, per context
     - ``lpps_reasm``
     - 256 x 11
     - flops
     - 1, the plane in phase
     - 1, the plane in phase
   * - Reassembly contexts
     - ``lpps_reasm``
     - 256 x 23
     - 1R1W
     - 1, the plane in phase
     - 1, the plane in phase
   * - Completed-packet links
     - ``lpps_reseq``
     - 2,048 x 49
     - 1R1W
     - 1, head pop
     - 1, append on done
   * - Expected sequence numbers, list heads
     - ``lpps_reseq``
     - 64 x 12, 256 heads
     - flops
     - any
     - any
   * - Flow packet and byte counters
     - next to ``lpps_reseq``
     - 64 x 32 and 64 x 48 per output
     - flops
     - the register fetch
     - 1, at each TLAST
   * - Multicast groups
     - ``lpps_csr``
     - 64 x 16
     - flops
     - 1 per input
     - 1 register write

Sizes are data bits. Check bits are added where the array is a macro. The flow counters are split into two arrays so that each stays in flops, which lets reset clear them and lets a register fetch read them in any cycle.

Errors
======

An errored packet is still delivered whole and in order, and no other packet is touched.

.. list-table::
   :header-rows: 1

   * - Event
     - Detected in
     - Action
   * - Single-bit error in a cell-store read
     - ``lpps_ibuf``, ``lpps_reasm``
     - corrected, counted, logged
   * - Double-bit error in a cell-store read
     - ``lpps_ibuf``, ``lpps_reasm``
     - data passed on unchanged. At the input the header error bit is set on this and every later cell of the packet, and at the egress the read flags it. The packet is errored on its TLAST beat, counted and logged, and ``INT_STATUS.ECC_UNCORR`` is set.
   * - Single-bit error in a side table
     - the owning unit
     - corrected, counted, logged
   * - Double-bit error in a side table
     - the owning unit
     - counted, logged, ``INT_STATUS.FATAL``. A link or count that cannot be trusted cannot be contained to one packet, so the core must be reset. Until then an output whose buffer or resequencer tables failed stores and starts nothing more, and a packet whose cell link failed is cut at that cell and errored (see ``doc/interface.rst``).
   * - Length mismatch
     - ``lpps_ing``
     - packet cut or ended early, ``m_cell_err`` set, errored at egress, counted
   * - Malformed header
     - ``lpps_ing``
     - packet dropped and counted
   * - Lossy admission refused
     - ``lpps_ing``
     - packet dropped and counted per input and class

Each unit that detects a memory error reports the memory, port, address and syndrome to ``lpps_csr``, which keeps the counters and logs the first error since the log was last cleared.

Plane drain
===========

Clearing a ``PLANE_EN`` bit stops new copies going to the plane from the dispatch cycle given in ``doc/interface.rst``. Copies already assigned to the plane still go through it, because their order and their egress space depend on it. The plane is drained when all of these hold:

* no copy for the plane is in a dispatcher or on its way from the dispatcher to its VOQ,
* no VOQ of the plane holds a cell at any input (ungranted copies included),
* no cell is between an input buffer read and the plane input,
* the plane reports ``m_empty`` (every crosspoint empty and no beat on its way to a gearbox).

``PLANE_STATUS.DRAINED`` rises only while the plane is disabled and all four terms hold. The register block counts the terms only once the enable has been low for four cycles, because a copy can still be given the plane in the second cycle after the enable falls, and the dispatcher shows it busy from a register one cycle after its plane choice. Setting the enable bit again clears it, and the plane rejoins each group as described under `Dispatcher`_. In a build without drain all planes stay enabled.

Register block
==============

``lpps_csr`` is the APB4 slave. It keeps the handshake, the address decode and the read mux, and four submodules hold the state:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lpps_csr_regs``
     - class settings, egress pool minimums and caps with their value checks, plane enables and drain status, multicast groups
   * - ``lpps_csr_counters``
     - drop, malformed and length error counters per input, the two memory error counters
   * - ``lpps_csr_errlog``
     - the register stage of the memory error reports, the error log, ``INT_STATUS``, ``INT_ENABLE`` and ``irq``
   * - ``lpps_csr_flow``
     - the flow statistics select and fetch

APB holds the address, direction and write data from the setup phase to the end of the access phase, so we decode in the setup phase and keep the result in registers: a one-hot register select, the class index, one-hot selects of the counter and multicast group entries, and two flags that say whether the access fails and whether the write may go ahead. The value checks of the weights and pools run in the setup phase as well, against the register values of that cycle. For a ``POOL_MIN`` write that compare is against a room per class, ``EBUF_CELLS`` less the other three minimums, which the block keeps in a register and moves with every accepted ``POOL_MIN`` write, so an access right after a pool write already sees the new minimums. The change of the written minimum (old less new) is worked out in the setup phase and registered with the decode, so the access phase only adds it to the other three rooms. The address is decoded page by page, each select from at most six address bits, and the write data and strobes are registered in the setup phase with the decode, so every register is written from registers. That is safe because these registers change only by an APB write, and no write can complete between a setup phase and its access phase. In the access phase ``s_apb_pslverr`` comes straight from a register, ``s_apb_prdata`` from a one-hot select of register values, and the write enables and counter clears from the registered selects, so no APB input reaches them in that cycle.

The pool check needs the sum of the other classes' minimums, and an adder behind the address and data inputs would not fit in the setup cycle. The block therefore keeps, for every class, the highest minimum it may take: the smaller of its cap and ``EBUF_CELLS`` less the other three minimums, computed from the registers alone. A write of ``POOL_MIN[c]`` then only compares the new value with the limit of class ``c`` and with ``LMAX``. For example, with the full build's reset values and ``POOL_CAP[1]`` raised to 2,048, class 1 may take up to 2,048 - 3 x 144 = 1,616.

``s_apb_pready`` comes from a register that is low in reset and in the first cycle after it. The decode registers load again in every cycle an access phase waits, so an access that meets a reset is decoded and checked in the first cycle after the reset against the reset register file, and completes in the second. The ready, pending and decode registers take their reset from ``s_apb_presetn``, which the core ties to the pin ``rst_n``, while the rest of the block takes its own reset register like every other unit (see `Reset`_). The register file therefore still holds its reset values in the first cycle after reset and leaves reset in the second, so the access reads the reset values and a write takes effect. In the first cycle of a reset the ready register still holds its old value, so ``s_apb_pready`` is masked with ``s_apb_presetn`` and ``irq`` with the block's own reset. These are the only paths from an input to an output of the block.

The memory error reports of all buffers are registered in ``lpps_csr_errlog`` before they are counted or logged, because they come from every corner of the die. To choose the error to log, each port first picks among its input buffer, its output buffer and its resequencer links in that order, and then the lowest port with an error wins.

Reset
=====

There is one clock and one synchronous active-low reset, and every unit resets all of its control state. RAM contents are not cleared. Every entry is written before it is used, and the valid state (free list counters, list heads, counts) lives in flops, so no RAM is walked after reset. The one word that is read without having been written is the cell link of a packet's last cell at the egress, which is read with the cell and is never used or checked. The free lists start as a never-used counter per bank plus a FIFO of returned cells, which lets ``m_buf_ready`` rise within the 16 cycles allowed for ``s_axis_tready``. The flow counters are flops and are cleared by reset. The port behaviour during and after reset is given in ``doc/interface.rst``.

Every unit takes ``rst_n`` through a register of its own (``lpps_reset_reg``), which the module that instantiates the unit places beside it. The pin then drives one flop per unit instead of every flop of the core. All these registers sample the pin at the same edge, so every unit enters reset one cycle after ``rst_n`` falls and leaves it one cycle after ``rst_n`` rises, and the units keep their timing relative to each other (the slot phase copies still count in step, for example). A reset of two cycles on the pin is a reset of two cycles in every unit.

The interface ties some ports to the pin itself, and there we make exceptions:

* The outputs that must be low whenever ``rst_n`` is low are masked with ``rst_n`` at the top: ``s_axis_tready``, ``s_pause``, ``m_axis_tvalid`` and ``irq`` in ``lpps_port_side``, and ``valid`` of every transmit lane and the plane die's ``irq`` in the die tops. The units still run in the first cycle with ``rst_n`` low, which the mask covers. In the first cycle after reset the units are still in reset, which keeps these outputs low without a mask.
* The APB handshake of ``lpps_csr`` and ``lpps_plane_csr`` takes ``s_apb_presetn``, tied to ``rst_n``, as described under the register block above, so ``s_apb_pready`` keeps its timing.

A beat offered in the first cycle of reset is refused at the port. The ingress may still take it inside in that cycle, and it is cleared with everything else one cycle later. At power-up the reset registers hold any value until the first clock edge with ``rst_n`` low, so some units may run once from their power-up state before they are reset, which is harmless for the same reason.

Die build and the link
======================

In the die build the sixteen port slices and the register block sit on a port die, and each plane on a fabric die of its own. Every (port, plane) pair of plane ports crosses the die boundary as a lane pair, served on each die by ``lpps_link_tx`` and ``lpps_link_rx``. The dispatch, ordering and egress credit rules are those of the single die. A cell still enters a plane only with a crosspoint credit and reserved egress space, so the link must deliver every cell exactly once and in order, and it may only add latency. The lanes, frames and protocol rules are specified under "Die build and the die-to-die link" in ``doc/interface.rst``. This section explains why they are as they are and gives the cycle budgets.

Why go-back-N
-------------

A lane carries one frame per slot, the same rate as a plane port, and all link overhead rides in the 40-bit sideband of each flit. There is no speedup to spend on retransmission, so we keep it simple: a receiver takes cells only in order, and the transmitter resends everything from the first missing frame. At the error rates of a die-to-die channel a replay is rare, and go-back-N needs no reordering store at the receiver, which would have to hold a full ack loop of cells per lane (64 lanes on the port die). The acknowledgement is cumulative and rides in every frame, so a lost acknowledgement is repaired by the next one without any timer.

Two details keep one error from costing more than one replay. A receiver sends exactly one NAK per error episode. Without that rule, a receiver that NAKs in every frame until the replay arrives sends about eight NAKs at a channel latency of 8, and each one rewinds the transmitter. The replay timer only covers the cases the NAK cannot: a lost NAK, and a replay whose first frame was itself hit while the receiver was already in the NAK state. The timer is twice the longest acknowledgement loop, so it never fires while an acknowledgement is on its way.

The live part of a frame (acknowledgement, NAK, take counts, empty bit) is filled in at each transmission and never stored. A replayed frame therefore carries fresh values, and the receiver can use the live part of every good frame, duplicates included.

Credits as counts
-----------------

A credit strobe that rode in a frame would be lost with the frame, or counted twice by a replay. The plane die instead sends, in every frame toward port ``i``, the running take count of each crosspoint of row ``i``, and the input scheduler compares it with its own running send count. Both counts are 4 bits, which is enough because ``sent - taken`` never exceeds ``XP_CELLS`` = 11. A lost frame delays a credit by a slot, and a replayed frame carries the count as it is when the replay is sent.

Sessions, bring-up and flush
----------------------------

A session is the time a lane pair spends up, and every number and count starts from 0 with it. The hazards are all about a frame from one session being taken as part of another. Inits carry a seen bit for that reason. With a two-way exchange, each end would go up on the far end's first init and then see the far end's later inits, all sent before the far end had seen anything, as a new reset, and both ends would go down again forever when both dies leave reset together. With the seen bit, an end goes up only on evidence that the far end has heard it, and because the channel keeps order every stale init is behind it by then.

The seen bit alone is not enough after a reset, because the far end may be answering the inits of the die's previous life. If the port die is reset just as a plane die lane goes up on the port die's last normal frame, the plane die's last init (seen bit set) and then its first normal frames are still on the lane. The reset die would go up on that init and take the old session's acknowledgements and cells as its own. The Murphi model found this case. We therefore make every down, and every reset, start with a quiet time in which the receiver ignores all frames. It lasts until everything the far end sent before it heard the first new init has arrived, which takes at most 32 cycles at a channel latency of 8, and we reuse the 64-cycle timer value for it.

The model found a second case of the same kind, across lanes. The port die is reset while the plane die has lane 1 up and lane 0 still in its bring-up, with a cell from input 1 in crosspoint (1, 0). Lane 0 completes a new bring-up before the port die's first init on lane 1 has arrived, the plane die never goes down, and the old cell leaves through lane 0 into the new session. A lane pair therefore goes up only while every lane pair of its plane on its die has heard an init since the plane last went down. A far lane pair that is still up in an earlier session sends no init, so the die waits until the far die has taken that lane down too, and for the plane die that means after its flush.

A plane is one unit, so every lane pair of a plane goes down together on a die, and the plane die empties the whole plane before its lanes can come up again. Otherwise a port die reset alone would meet crosspoints that still hold cells of the earlier session, with take counts that no longer match the new send counts. While the plane die flushes, its transmitters keep sending inits with the seen bit clear, which takes the port die's lanes down at once and keeps them from coming up until the flush is done. The port die has nothing to flush in the plane itself. Its link endpoints empty themselves, and a down while the plane was in use is fatal anyway. After such a fatal down the port die keeps the plane's lanes down until it is reset. If they came up again, the input side would go on sending the copies that the down cut, and an output buffer would chain their remaining cells to the cells from before the down, so the resequencer would read past the end of the shortened packet.

The port die's effective enable keeps the dispatcher off a plane whose lanes are not all up, and lane room keeps the schedulers off a lane that is down, so no cell is ever handed to a transmitter that would drop it while the plane is in use.

Drain across dies
-----------------

A cell that left the port die is visible there only as an unacknowledged transmit frame until the plane die acknowledges it. From then on only the plane die's empty bit covers it. The empty bit in a frame describes the plane no earlier than the acknowledgement in the same frame, so a frame that acknowledges a cell either reports the plane not empty or the cell is already through the plane and acknowledged on the port die's receive side. The port die keeps one empty bit per receive lane and needs all sixteen. A single bit for the plane is not enough: take a cell sent on a lane with a channel latency of 1 and a frame on another lane with a latency of 8 whose empty bit was sampled just before the cell arrived. That stale bit would arrive after the cell's acknowledgement and report the plane empty while the cell sits in a crosspoint.

Link budgets
------------

The budgets below are at a channel latency ``L`` of ``LINK_LAT_MAX`` = 8 cycles, counted from a flit on ``m_phy_*`` to the same flit on ``s_phy_*`` of the far die. The phases of the two dies are unrelated, so every wait for a phase or a frame start on the far die is taken at its worst, 3 cycles. On its own die the transmitter's frames are aligned by ``FRAME_PHASE`` to start one cycle after the cell's beat 0, and the receiver checks the CRC as flit 3 arrives and registers the result.

.. list-table:: Crosspoint credit loop, decision in cycle t0, ``L`` = 8
   :header-rows: 1

   * - Cycle
     - Step
   * - t0
     - the input scheduler decides and counts the cell as sent
   * - t0+3
     - beat 0 reaches the transmitter and is written to the replay buffer
   * - t0+4 to t0+9
     - frame starts, flit 3 with the CRC on the lane in t0+9
   * - t0+17
     - flit 3 at the plane die, CRC checked, cell accepted
   * - t0+18 to t0+21
     - released into the crosspoint at the row phase (wait up to 3)
   * - t0+22
     - picked by the output scheduler
   * - t0+23
     - take count updated
   * - t0+24
     - the frame of the reverse lane starts and takes the count
   * - t0+29
     - flit 3 on the reverse lane
   * - t0+37
     - flit 3 at the port die, live fields registered in t0+38
   * - t0+39
     - counted at the input scheduler
   * - t0+40
     - next decision of the plane that can use the credit

A credit is back 40 cycles after it was taken, ten slots, so ten crosspoint cells let one input keep its lane busy toward one output. ``XP_CELLS`` = 11 leaves one slot for a register that layout may need on either die. The single-die build keeps two cells, with its 8-cycle loop.

.. list-table:: Acknowledgement loop, frame started in cycle f, ``L`` = 8
   :header-rows: 1

   * - Cycle
     - Step
   * - f to f+5
     - flits 0 to 3, flit 3 on the lane in f+5
   * - f+13
     - flit 3 at the far receiver, frame accepted, expected number updated
   * - f+14
     - ``s_rx_expect`` of the reverse transmitter shows it
   * - f+15 to f+18
     - the reverse frame that carries it starts (taken the cycle before, wait up to 3)
   * - f+23
     - its flit 3 on the lane
   * - f+31
     - flit 3 at the transmitter's side, CRC checked
   * - f+32
     - ``m_far_ack`` registered, the entry freed

A frame is acknowledged at most 32 cycles after it started, so at most nine frames are sent and unacknowledged at full rate. With the cell written and not yet sent, the one decided and not yet written, and the one being decided, about eleven entries are in use. ``m_room`` needs at most 14, so the 16-entry buffer keeps the lane at full rate with room to spare. After an error, cells queue behind the replay until the first replayed frame is acknowledged, so a replay costs about two acknowledgement loops of lane time. The window never holds more than 16 numbers, so an 8-bit frame number tells duplicates (up to 16 behind the expected number) from frames ahead (up to 15) with a wide margin. A NAK reaches the transmitter no later than 32 cycles after the start of the bad frame, and a replayed frame is acknowledged no later than 36 cycles after the replay starts, so the 64-cycle timer fires only when a NAK or a replay was lost.

.. list-table:: Latency added per hop, beat 0 at the transmitter in cycle c
   :header-rows: 1

   * - Cycles
     - Step
   * - 1
     - wait for the next frame start (aligned by ``FRAME_PHASE``)
   * - 5
     - buffer read, output register and four flits, flit 3 on the lane in c+6
   * - ``L``
     - channel
   * - 1
     - CRC check and acceptance registered
   * - 0 to 3
     - wait for ``RELEASE_PHASE`` of the far die
   * - ``L`` + 7 to ``L`` + 10
     - total, from beat 0 at the transmitter to beat 0 released where the single die would have written it

An unloaded cell crosses two hops, so the die build adds between 2 x (``L`` + 7) and 2 x (``L`` + 10) cycles, and the sum is a whole number of slots because the cell starts and ends on the port die. At ``L`` = 8 that is 32 or 36 cycles, depending on the phase of the plane die, against the target of 2 x (``L`` + 10) = 36. The budget has no spare cycle in the worst phase, so any register added on the link path must be taken from one of these steps.

Link endpoint pipelines
-----------------------

Both endpoints are built around the hop budget above, so each of them holds a frame for as few cycles as the protocol allows. The transmitter is ``lpps_link_tx`` with its replay buffer (``lpps_link_tx_store``) and serializer (``lpps_link_tx_frame``). The receiver is ``lpps_link_rx`` with its deserializer (``lpps_link_rx_frame``) and alignment FIFO (``lpps_link_rx_align``).

The replay buffer keeps the cell body as 64 words of one beat each (16 entries of four beats), each word a 128-bit beat with 9 SECDED check bits, in a 1R1W table behind the RAM wrapper. The header and frame number of each entry sit in a second 1R1W table of 16 words with 7 check bits of their own, which stays in flops. Because the body is stored beat by beat, a frame can start one cycle after beat 0 of its cell was written. Beat ``f`` is read in the cycle after its own write, so the first transmission of a cell reads the buffer like any replay and needs no bypass.

.. list-table:: Transmitter pipeline, frame starting in cycle s (``slot_phase == FRAME_PHASE``)
   :header-rows: 1

   * - Cycle
     - Step
   * - s - 1
     - ``s_rx_expect`` and the NAK request are registered
   * - s
     - frame type chosen from the lane state and the pointers, beat 0 and the header of entry ``R`` read, ``R`` advanced, ``s_live_take`` and ``s_live_empty`` registered
   * - s + 1 to s + 4
     - beat ``f`` corrected, flit ``f`` assembled and folded into the CRC on its way into the output register, beat ``f + 1`` read
   * - s + 2 to s + 5
     - flits 0 to 3 on ``m_phy_*``, the CRC in flit 3

A cell whose beat 0 reaches the transmitter in cycle c = s - 1 therefore has flit 3 on the lane in c + 6, as in the hop budget. A frame that starts while ``s_phy_up`` is low can never reach the lane, so the transmitter starts it as an idle frame and keeps the cell for the next one, rather than sending the cell into a gap that only a replay would fill. The acknowledgement path is also short. ``s_far_*`` is applied to the pointers in the cycle it arrives, and ``m_room`` is registered from the pointers of the cycle before.

The error flag of a cell is bit 38 of its header, which travels in flit 1. The correction of beats 1 to 3 comes too late for it, so a double-bit error in those beats is handled in two steps. The transmitter inverts bit 0 of the frame's CRC, so the far end discards the frame and sends a NAK, and it marks the entry. Every later transmission of the entry, the replay included, carries the error flag from the start. A double-bit error in beat 0 sets the flag directly. A double-bit error in a stored header is fatal (``m_ecc_fatal``) and its frame always leaves with an inverted CRC, so a header that may be wrong never reaches the far die, and the lane goes down by ``REPLAY_LIMIT``.

The plane die uses the same mark for a late error of its crosspoints. ``s_beat_err`` comes with beats 1 to 3 from the plane's ``m_ecc_uncorr`` and sets the mark of the entry being written. The mark is read again with every beat of a frame, so a frame that is already sending the cell sees it by the time the marked beat is read, one cycle after its write, and is poisoned. A frame that starts after the write carries the flag. For example, with the lane idle, beat 0 arrives in c, the frame starts in c + 1 and beat 2 comes with the error in c + 2. The frame reads beat 2 and the mark in c + 3, inverts its CRC in flit 3, and the replay after the NAK delivers the cell with its flag.

A frame whose header already went out with the flag is never poisoned, whatever its later beats hold. Otherwise a beat whose stored word stays bad would poison every replay of its entry until ``REPLAY_LIMIT`` took the lane down. The packet is errored either way, and the far end takes the beat as it was read.

.. list-table:: Receiver pipeline, flit 3 of a frame arriving in cycle x
   :header-rows: 1

   * - Cycle
     - Step
   * - x - 3 to x - 1
     - flits 0 to 2 registered, running CRC registered after each
   * - x
     - flit 3 folded into the CRC straight from the lane and compared, lane state, acceptance, NAK state and expected number decided, the cell written to the free FIFO entry, ``m_far_*``, ``m_live_*`` and ``m_rx_nak`` registered
   * - x + 1 to x + 4
     - beat 0 leaves at the first ``RELEASE_PHASE``, beats 1 to 3 follow

The alignment FIFO drives ``m_data`` and ``m_hdr`` from an output register that it loads a cycle ahead with the beat the die will see next, and ``m_valid`` and ``m_sop`` from its state registers, with the phase test registered a cycle ahead. When no other cell remains, the output register takes beat 0 of the frame that is ending, before its check is known, so a cell accepted in cycle x can leave in x + 1, and ``m_valid`` stays low over the beat if the frame is not accepted. It writes the cell of every four flits that the receiver counts into the free entry and counts it only when the frame is accepted. Two entries are enough, because frames end at most once every four cycles and a cell leaves within seven cycles of its write. When the lane leaves up, the waiting cells are dropped and a cell that has begun to leave finishes, so the die never sees part of a cell. The frame that takes a lane from seen to up is accepted in the same cycle, into the emptied FIFO.

The receiver counts the quiet time after a reset or a down with a counter of its own, loaded with ``LINK_TIMER`` in the cycle the lane goes down, and takes a lane up only while ``s_plane_seen`` is high.

The receiver counts flits from the first cycle with ``valid`` high, as the lane rules say. A die that leaves reset while the far end sends frames back to back sees no gap to start from, and its count can start in the middle of a frame. While its lane is not up and it does not know the far end's frame boundary, the receiver therefore hunts for the boundary: after two bad frames in a row it skips one flit, which moves its count by one flit, and it finds the boundary within a few frames. A receiver that knows the boundary does not skip, however many bad frames arrive in a row, so it stays on the boundary and counts each of them. An up lane never hunts, because it was aligned when it came up and a gap restarts the count.

A bad CRC is strobed on ``m_crc_err`` only while the receiver knows that its count sits on the far end's frame boundary, and only after the quiet time. The receiver learns the boundary from a good frame, from an up lane and from a gap with the PHY up, after which the far end's next flit is flit 0. It forgets it only at reset and while ``s_phy_up`` is low, because a PHY that comes back can still hand over the rest of a frame that was in flight; bad frames never make it forget. The receiver hunts only after such a PHY drop or a reset, and the windows of four flits that it reads across two frames while it walks back to the boundary are not counted. Frames hit in the quiet time are not counted either, and after the quiet time every bad frame on the boundary is counted once, whether the lane is up or not, so a burst of bad frames in a row on a lane that waits to come up counts as many errors as it has frames.

``m_empty`` is high when the FIFO holds no cell, none is leaving, and no cell frame is being gathered (flit 0 of a cell frame has arrived and flit 3 not yet). Idle frames are left out, because a lane that is up always has a frame on its way.

Deep crosspoints
----------------

``lpps_plane`` takes the crosspoint depth ``XP_CELLS`` as a parameter. At 2, the single-die value, a crosspoint is the pair of flop halves described under `Slot phases and the plane port`_, and nothing else changes. At 11, the die-build value, a crosspoint holds 44 beats of 128 bits, more than the 4,096 bits that a RAM wrapper keeps in flops, so it is a 1R1W table in register file macros. Each word is a beat with 9 check bits and, beside it, the cell header with 7 check bits. Only the header beside beat 0 is ever read. The words are 183 bits wide and the 44 of a crosspoint fit three 64x64 register files side by side, the cheapest tiling by the wrapper's rule. A 128-bit beat with its check bits would need three columns anyway, so the header costs no macro.

The check bits are made once per input row and checked once per output, after the column mux, rather than at each of the 256 crosspoints. The writer and the reader keep their slot pointers modulo 11, and the reader still runs one beat behind the writer, so a cell can be picked as soon as its beat 0 is in. The macro gives a word in the cycle after its read, and the output scheduler checks it on the way into its output register, so beat 0 leaves two cycles after its read phase instead of one. That is three cycles after the pick, which is the most that the lane room allows for.

A single-bit error is corrected and counted. A double-bit error in beat 0 sets the error bit of the cell's header, and the cell is delivered and counted like a cell store error. A double-bit error in beats 1 to 3 is found after the header has left the plane, so the output scheduler strobes ``m_ecc_uncorr`` beside that beat and leaves the marking to the link transmitter of its column (see Link endpoint pipelines). The cell then reaches the port die with its error bit, one lane replay later. Holding every beat until the last one is checked would mark the cell in the plane, but that adds four cycles between the pick and beat 0, which the lane room does not cover. A double-bit error in the header itself is fatal, because the header's fields may be wrong. The cell still leaves with its error bit set.

Each crosspoint of a deep plane also counts the cells taken from it, modulo 16, for the live fields of its row. Every output scheduler takes the lane room of its transmit lane as a condition of its pick, and when the room is low it picks nothing and its pointer stays put. A flush clears the cell counts, slot pointers, take counts, output schedulers and round-robin pointers in one cycle. A deep plane's empty output also counts a beat that is entering the plane, so the plane die's empty bit has no gap between a receive lane and the crosspoint it writes.

The plane die
-------------

``lpps_plane_die`` holds one deep plane, a receiver per input row, a transmitter per output column, its own slot phase counter and the register block ``lpps_plane_csr``. The receivers release beat 0 at the plane's row phase (``RELEASE_PHASE`` = p + 3). Because the deep plane sends beat 0 one cycle later than the single-die plane, the plane die's transmitters start their frames at ``FRAME_PHASE`` = p + 3, one cycle after beat 0 arrives. This puts one more cycle into the second hop of the latency budget above, which in the worst phase of the plane die can cost a slot. The transmitter of column ``i`` carries the take counts of row ``i`` and the plane empty bit, which we register once from the plane, the receivers and the transmitters' acknowledgement state.

When a receiver reports that its lane left up by a cause of its own, the flush starts. The other lanes are forced down, and every link endpoint and the plane are held (``s_hold``, ``s_flush``), from the next cycle in which the plane's outputs carry the last beat of a cell, so up to four cycles after the down. We wait for that cycle because a transmitter that leaves up in the middle of a cell drops its later beats but finishes the frame it has started, and that frame would carry stale beats under a good CRC to a far end that is still up. The hold lasts at least one slot, and then until the plane, the alignment FIFOs and the take counts are empty. The lanes then start their inits. The plane is seen (``s_plane_seen`` of every endpoint) when no lane pair of it is down, registered once. The register block counts the lane events and memory errors and raises its own interrupt, with the map in ``doc/interface.rst``.

The port die
------------

``lpps_port_die`` is ``lpps_port_side``, which ``lpps_top`` uses too, with one ``lpps_port_die_plane`` per plane in place of the planes. Each of these holds the sixteen lane pairs of its plane, its own slot phase counter and the glue between the lanes and the port side. The transmitters start their frames at ``FRAME_PHASE`` = p, one cycle after the input buffer sends beat 0, and the receivers release beat 0 at ``RELEASE_PHASE`` = p + 1, where the single-die plane would deliver it to the gearbox. The port die sends no live fields.

Both dies keep the lane states of a plane in ``lpps_lane_group``. It decodes which pairs are up, registers the seen term that every endpoint of the plane gets, and ORs the own-down strobes of the receivers. On the port die that OR is the force down of every receiver of the plane, so the other lanes go down one cycle after the strobe. The group also registers the plane's availability (every pair up) and strobes once when the plane leaves it. The register block turns these into the effective enable, the link interrupt causes and the fatal status of a down in use.

The glue passes each receive lane's take counts to the input schedulers of its row. A receiver clears its take counts whenever its lane is not up and loads them from every frame it uses, so the counts of a lane read 0 until the first frame of the session has arrived and whenever the lane is not up. They go from the receiver's register to the scheduler's entry register with no logic between, which keeps the credit loop of the link budget at 40 cycles and leaves the port of the glue a register output.

For the drain, each receive lane keeps the empty bit of the frame that carried its latest acknowledgement, cleared on a down. The plane counts as empty on the port die when every transmit lane is acknowledged, every receive lane is empty with no beat on its way to a gearbox, and all sixteen empty bits are set. We register that term once, and the register block combines it with the drain conditions of the input side.

A build without drain cannot take traffic off a plane, so in the die build its ingress holds ``s_axis_tready`` low until every plane is available.

Protocol models
===============

The egress credit and resequencing protocol and the die-to-die link were model-checked in Murphi before their RTL, at the smallest sizes where the cases of interest occur. ``make model`` generates each checker with rumur, compiles it with ``cc -O2 -mcx16`` and runs it, and fails if a model finds an error or a deadlock or runs past five minutes. In the last full run (``make model -j3``), on the shared eight-core machine with a load average near 50 from other jobs, the egress message model took 133 seconds and the grant pipeline model 212, the link message model 118, 140 and 22 seconds in its three settings and the link pipeline model 53. An earlier run of the three link settings under a heavier load took 265, 297 and 167 seconds. Under that load the compiler took several minutes for each link checker, and the whole run 42 minutes. ``make model`` is not part of CI.

.. list-table:: Models and results
   :header-rows: 1

   * - Model
     - Size
     - Checks
     - States
   * - ``model/ecred_msgs.m``
     - two inputs, one output, two planes, one class, a 2-cell pool and a 2-cell input buffer per input, packets of one and two cells, a 2-bit sequence number, six packets per input
     - per-flow delivery order, nothing lost or duplicated, reserved cells accounted for on every plane, egress store within the pool, a VOQ head credited exactly when granted, one head matching ``E``, no stuck state before the last packet is delivered
     - 1,010,497, no error
   * - ``model/grant_pipe.m``
     - one output, two inputs, two classes, a 5-cell shared store, ``LMAX`` = 2, minimums 2 or 3, caps of 3
     - claims within the store, no grant above a cap, a head within its class's applied minimum granted when its class has the turn, the held input is the only one granted, a head request passed at most once, every ready class granted when the output grants nothing else and holds no decision for a raise, every applied minimum at least ``LMAX``, a raise that fits waits at most three cycles
     - 476,280, no error

The grant pipeline model was first written for fixed pools, with 181,936 states, then rewritten for the shared store (143,340 states with whole raises applied together), and then for raises in steps. In the message model every transfer is a message: requests, grant strobes, cells on each plane in FIFO order with any interleaving between planes, the egress store, the resequencer and the returns. A message that a state does not expect stops the check. A checker-only packet index, which never wraps, tells apart two copies with the same sequence number. The pipeline model steps one cycle at a time with the registers of ``lpps_ecred``: settled in-use counts, the presented grant, configured and applied minimums, the raise step, holds, pointers and the class pointer. ``make model`` also runs the counterexample below, built from the same file with ``RAISE_FAULT`` set, and fails unless the checker stops on the property named.

Both models pass. The runs below, each with one rule changed, show which rules are needed, and each counterexample maps to a directed test.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Change
     - Model finds
     - Directed test
   * - pool of 3 cells with a 2-bit sequence number
     - three single-cell copies of one flow granted while the oldest waits at its VOQ head, which then reads as ungranted
     - ``ibuf_seq_half_granted``: a plane-0 VOQ head held back while its flow is granted until ``G`` - ``s`` = 2048, and the head stays ready
   * - input buffer of 3 cells with a 2-bit sequence number
     - three ungranted copies on two planes, and the newest reads as credited
     - ``ibuf_seq_ungranted``: 2,048 ungranted single-cell copies of one flow over four planes, and no head is ready before its grant
   * - size increase applied at once (fixed pools)
     - pool 0 holds 3 cells, software shrinks it to 2 and grows pool 1 to 3, and pool 1 grants 3 cells: 6 cells in a 5-cell store
     - ``ecred_poolmove``, ``top_pool_move``
   * - a grant decided in the second cycle of a raise step (``RAISE_FAULT`` = 1, run by ``make model``)
     - class 0 holds 2 cells and the claims leave 1 spare cell, software raises the minimum of class 1 from 2 to 3 and a step takes the spare cell, and in the step's second cycle a 1-cell head of class 0 is granted against the old minimum: claims of 6 cells in a 5-cell store
     - ``ecred_raise_grant``: class 1 paused a raise's size below its cap, and the minimum of class 2 raised a cycle before, with and a cycle after class 1's head of that size reaches the port
   * - fit check without the presented grant
     - two back-to-back 2-cell grants in a 2-cell pool
     - ``ecred_fit_presented``: two equal requests from different inputs in one cycle into an empty pool of ``LMAX`` cells, only one granted until cells return (pairs of ``LMAX`` / 2 + 1 cells, because pacing alone already separates two ``LMAX`` grants)
   * - no pointer hold
     - a 2-cell head passed twice by single-cell requests
     - ``ecred_hold``
   * - decrease not seen by the fit check of its own cycle (fixed pools)
     - a grant above a size just lowered, with the store still safe
     - ``ecred_shrink_race``: the cap is cut so that the decision in the cycle before, or in the cycle a request that fits only the old cap reaches its FIFO head, is the first to see it, and no grant goes above the new cap

These decisions came out of the models and are part of this specification: the fit check counts the presented grant, a raised minimum is applied in steps of one class that each hold the grant decision for two cycles, a class whose candidate does not fit holds it, a grant strobe is assigned to the oldest ungranted copy of its flow, and no class or input buffer exceeds half the sequence space. With fixed pools the models also required an increase to wait for every pool to be within its configured size, which the shared store replaces by the claims check. Starting a hold a cycle late after the class's own grant, as ``lpps_ecred`` does, was also checked and keeps every property.

The models leave out the following. The message model has one class, so it has no pacing or class arbitration and its store is one class's cap, its planes are FIFOs with any delay and no crosspoint credits, the plane of each copy is chosen freely instead of by the dispatcher, and multicast and drain are absent. The pipeline model has request FIFOs of one entry, one request per cycle, no register write in a cycle with a request or a return, a plain round robin over two classes in place of the DWRR and the pacing, and no plane preference. It takes the minimums as ``lpps_ecred`` sees them after its input registers, keeps every cap fixed, and has two classes only. With two classes and a 5-cell store the register block accepts only one raise at a time, so two raises pending together are covered by ``ecred_raise_pair`` and ``top_min_raise`` only. A model with three classes and an 8-cell store ran past five minutes before the steps were added. Cap changes are covered by ``ecred_shrink`` and ``ecred_shrink_race``. The message model does check the plane preference and the hold, in their untimed form.

Link models
-----------

The link has two models. ``model/link_msgs.m`` is a message model of one plane with two input lanes and their reverse lanes, and ``model/link_tx_pipe.m`` steps one transmitter and its far receiver cycle by cycle. ``make model`` runs the message model in three settings, built from the same file by setting its constants, because any two of them together ran far past five minutes. Every setting starts with both dies leaving reset together.

.. list-table:: Link models and results
   :header-rows: 1

   * - Model
     - Size
     - Checks
     - States
   * - ``model/link_msgs.m`` (with an error)
     - one plane, inputs 0 and 1 to output 0, one-cell crosspoints (``XP_CELLS`` = 1) with one-bit take counts, 2-frame replay buffers, frame numbers modulo 4, ``REPLAY_LIMIT`` = 1, one cell from each input, one frame in flight per lane, one frame of any lane corrupted or lost
     - every cell delivered once and in order per input, the crosspoint within ``XP_CELLS``, no acknowledgement outside the transmitter's window, no cell on the reverse lane that carries none, NAK replays never more than the errors on that lane, no cell of an earlier session delivered, no lane up while the plane holds a cell of an earlier session, an up lane goes down on an init only when the far die has gone down, and from every state the lanes come up and every cell is delivered unless the port die has raised fatal status
     - 564,372, no error, 118 s
   * - ``link_msgs_resets``
     - the same, with one reset of the port die, of the plane die or of both at any time instead of the error
     - the same
     - 680,774, no error, 140 s
   * - ``link_msgs_drain``
     - the same, with two cells from input 0, up to two frames in flight on the lane from input 0, and software free to disable and enable the plane at any time instead of the error
     - the same, and drained never reported while a cell of the plane is not yet delivered
     - 108,016, no error, 22 s
   * - ``model/link_tx_pipe.m``
     - one up lane, channel latency 1, 4-entry replay buffer, frame numbers modulo 8, a 24-cycle timer (the loop is 18 cycles and a replay's first frame starts within 4), ``REPLAY_LIMIT`` = 1, the reverse frame phase any of four, up to two errors (a corrupted frame or a lost reverse frame), a cell decided in any slot with room
     - no replay buffer overflow, every flit a frame reads belongs to the frame's own cell, no acknowledgement outside the window, the read pointer between the oldest and the write pointer, the timer fires only after an error, and from every state every cell written is acknowledged or the lane went down; cover points that must be hit: a NAK replay with an acknowledgement that frees in a cycle that writes beat 0, a NAK replay in a frame start cycle, a timer replay, an acknowledgement beyond the read pointer, no room at a decision slot, a down at the replay limit
     - 497,136, no error, every cover point hit, 53 s

In the message model every frame is a message on a lane that holds one frame in flight (two on the lane from input 0 in the drain setting), and a frame can wait any time, so the lanes have any latency relative to each other. The settings were cut down to these sizes because the error setting with two cells from input 0 had passed 890,000 states after three minutes on the shared machine and was still growing. The transmitters send a frame whenever their lane has room, a cell frame also behind another frame, an idle frame or an init only on an empty lane. Each die keeps its lane states, replay buffers, frame numbers, NAK state, take and send counts, the port die's empty bits, effective enable, in-use flag and fatal status, and the plane die's crosspoints, flush and hold. The replay timer is taken as longer than the acknowledgement loop: it may fire only when the far end is up and no frame, acknowledgement or NAK that would move the transmitter is on its way or waiting. The quiet time likewise ends only once the far die has heard an init of this down and everything still on the lane was sent after that. A message that a state does not expect stops the check. Checker-only fields tell sessions apart: a die's count of downs on every frame, and a flag on every cell in the plane when its die goes down.

The pipeline model holds the transmitter's registers as specified under Transmitter and replay in ``doc/interface.rst``: the three pointers, the replay buffer with the beats of each entry, the timer, the replay count and the room register. A scheduler decision at slot phase 0 writes beat 0 three cycles later, frames start at phase 0, and acknowledgements arrive at the phase set by the reverse frame. So a NAK replay, an acknowledgement, a write and the room register meet in one cycle, as the cover points show. With the room rule at ``DEPTH`` - 1, the model overflows the buffer; without the step of ``R`` to an acknowledgement beyond it, the read pointer falls behind the oldest; with a 16-cycle timer, the timer fires without an error. Those three runs were made by hand and are not part of ``make model``.

``make model`` also runs each fix of the link review taken out, and one fix that the model itself led to, and fails unless the checker stops on the property named.

.. list-table:: Link counterexamples
   :header-rows: 1

   * - Change (constant)
     - Model finds
     - Directed test
   * - inits without a seen bit: a lane goes up on any init and an up lane goes down on any init (``SEEN_FAULT``)
     - both dies leave reset together, and lane pair 1 of the plane die goes up on one of the port die's inits and down on the next, both sent before the port die had heard anything
     - ``link_dl1_both_reset``
   * - a NAK in every frame while the receiver is in the NAK state (``NAK_FAULT``)
     - one corrupted cell frame, the plane die sends a NAK in two frames, and the port die's transmitter replays on the first and reaches its replay limit on the second
     - ``link_dl2_one_error``, ``link_dl2_lost_nak``
   * - no flush: the plane die only empties its replay buffers when its lanes go down (``FLUSH_FAULT``)
     - the port die is reset with a cell in a crosspoint, and a lane of the plane die goes up again with that cell still there
     - ``link_dl3_hold``
   * - one empty bit for the plane on the port die, the latest of any lane (``EMPTY_FAULT``)
     - the plane disabled, a cell from input 1 acknowledged on lane 1, and an older empty bit on lane 0 arriving after it: drained is reported with the cell in a crosspoint
     - ``link_dl4_empty_per_lane``
   * - no quiet time after a down or a reset (``QUIET_FAULT``)
     - the port die is reset just after lane 1 of the plane die took a cell and went up. With no quiet time the reset port die takes the plane die's last inits, sent before the reset, as answers to its own, goes up on lane 1 on the plane die's next idle frame, and that frame acknowledges a cell that the new session never sent
     - ``link_quiet_reset``

The rule that a lane pair goes up only while its whole plane is seen, which the model also led to, has no faulted variant in ``make model``. The case it covers is described under Sessions, bring-up and flush, and its directed test is ``link_plane_seen_reset``.

These decisions came out of the link models and are part of this specification: a lane pair goes up only while its whole plane is seen on its die, a down pair goes to seen on any init and never straight up, every down and every reset starts with a quiet time, an acknowledgement beyond the read pointer moves the read pointer, a NAK with nothing unacknowledged starts no replay, an acknowledgement that frees an entry clears the replay count before a replay of the same cycle is counted, a frame start takes the registered pointers with no bypass, and a plane is in use from a rise of its effective enable until a drained reading.

The models leave out the following. The message model has one plane, two inputs and one output, one cell per crosspoint, and no class, packet, dispatcher or egress store. It has no PHY drop (a drop takes a lane down like the replay limit and loses the frames on it), no cut frame at a reset, and a flush that happens in one step. The three settings never combine an error, a reset and a drain in one run, so a reset during a replay or an error during a drain is not checked. Only the drain setting sends two cells on one lane and has two frames in flight on it, so go-back-N over several frames after an error is checked by the pipeline model alone. The take counts have one bit, so a count out of step by two would not show. A plane die reset while its plane is in use is allowed and ends with fatal status on the port die, which the models then treat as final. The pipeline model has no bring-up, down or flush, a channel latency of 1, a timer of 24 cycles and a reverse frame that is either good or lost. Neither model has ECC, the CRC itself or the live take counts' timing.
