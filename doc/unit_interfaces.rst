Unit interfaces
===============

This page fixes the signals between the units inside ``lpps_top`` and their timing. Port lists are in ``rtl/*.v`` and the field layouts in ``rtl/lpps_defs.vh``. All signals are synchronous to ``clk``. A strobe is high for one cycle per event.

Reset
-----

Each unit takes ``rst_n`` from a reset register of its own, ``lpps_reset_reg``, which the module that instantiates the unit places beside it. A unit is thus in reset one cycle after the pin, and "after reset" on this page means after the unit's own reset. Every reset register samples the pin at the same edge, so all units leave reset in the same cycle. ``lpps_csr`` and ``lpps_plane_csr`` also take the pin itself on ``s_apb_presetn``, for their APB handshake alone.

.. list-table:: ``lpps_reset_reg``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``
     - in
     - core clock
   * - ``rst_n``
     - in
     - the core's reset pin
   * - ``unit_rst_n``
     - out
     - ``rst_n`` delayed by one register, to the unit's ``rst_n``

Slot phase
----------

``slot_phase`` is a free-running count of ``LPPS_PHASE_W`` bits from ``lpps_slot_phase``, two in the 16-port family and three in the 32-port family. It is 0 in the first cycle after reset and rises by one every cycle. Plane ``p`` is served at each input in a fixed phase, so the planes use the input buffer's read port in turn and each plane port carries one cell per slot of ``NUM_PLANES`` cycles (four, or eight in the 32-port family). The count is kept in many copies to keep its wires short: one in every input and output slice of ``lpps_top``, and one in every input row and output column of each plane. The copies leave reset in the same cycle, so they always agree.

.. list-table:: Slot schedule of plane ``p``, for a decision in cycle ``t0``
   :header-rows: 1

   * - Cycle
     - Phase
     - Step
   * - ``t0``
     - ``p``
     - input scheduler of plane ``p`` decides (output, class)
   * - ``t0+1``
     - ``p+1``
     - ``m_sched_valid`` high; input buffer presents the cell address to its RAM
   * - ``t0+2``
     - ``p+2``
     - RAM data, SECDED correction, registered
   * - ``t0+3`` to ``t0+6``
     - ``p+3`` ...
     - beats 0 to 3 on the plane input, header beside beat 0; ``m_leave_valid`` and ``m_free_valid`` in the beat 0 cycle
   * - ``t0+4``
     - ``p``
     - output scheduler of the plane picks among cells whose beat 0 was written
   * - ``t0+5``
     - ``p+1``
     - crosspoint credit strobe to the input scheduler; beat 0 on the plane output
   * - ``t0+8``
     - ``p``
     - next decision that can use the returned credit

The table is for the 16-port family, with phases taken modulo 4. In the 32-port family phases are taken modulo 8 and a cell has eight beats on the plane input.

Ingress to input buffer
-----------------------

``lpps_ing`` hands stored cells to ``lpps_ibuf`` as a valid/ready stream, one cell per cycle. ``m_cell_first`` marks the first cell of a packet and ``m_cell_last`` the last cell that is stored (the declared last cell of a long packet, the ``tlast`` cell of a short one). On the last cell ``m_cell_dest``, ``m_cell_class``, ``m_cell_len`` (stored cells), ``m_cell_bcnt`` (bytes of the last cell minus one) and ``m_cell_err`` are valid. Dropped and malformed packets never appear here. ``s_cell_ready`` can fall when the write must wait for a free bank.

``m_buf_ready`` rises when the input buffer can take cells after reset. ``m_leave_valid`` with ``m_leave_dest`` and ``m_leave_class`` is strobed in the cycle a cell's beat 0 is on its plane input. ``m_free_valid`` is strobed in the cycle a buffer cell becomes free. For unicast both come together. Every output of the input buffer leaves a register through at most a few gates. For ``m_free_valid`` of a multicast cell, the read count is compared with the fan-out as it is read, a cycle before the strobe.

Input buffer to dispatcher
--------------------------

``lpps_ibuf`` offers each stored packet copy with ``m_disp_valid``, its (dest, class, len) and a tag, all from the offer register. A copy enters that register when it is empty or handed over in the same cycle, so back-to-back copies still go at one per cycle. The copy is dispatched in the cycle ``m_disp_valid`` and ``m_disp_ready`` are both high. Exactly two cycles later ``lpps_disp`` returns ``s_disp_valid`` with the same dest, class and tag, the chosen plane and the sequence number. ``m_disp_ready`` is low only while every plane is disabled. The dispatcher takes a copy every cycle, including back-to-back copies of one (output, class).

The input buffer registers the result as it arrives and appends the copy to its flow list and its VOQ in the next cycle, three cycles after the dispatch. In the cycle the result arrives, each flow list and each VOQ also decodes whether the copy is its own into a flop of its own, so the append reaches them from a register each. For the drain status the dispatcher counts a copy on ``m_plane_busy`` in its result cycle and the cycle after, from a register, and the input buffer from the cycle after the result. The input buffer's own busy flag is registered too, so it takes the arriving result as one of its terms, and its status stays high one cycle after the last beat of the plane's last cell. The dispatcher's flag comes one cycle after the plane choice, which the drain wait of the register block covers (see Plane drain in ``doc/architecture.rst``).

Egress credit requests and grants
---------------------------------

``lpps_ibuf`` walks each flow in sequence order and issues at most one request per cycle with ``m_req_valid`` and the copy's (dest, class, len, plane). The top level routes it to ``lpps_ecred`` of output ``dest`` as ``s_req_valid[input]``. ``lpps_ecred`` keeps a FIFO of ``LPPS_REQ_FIFO_DEPTH`` requests per (class, input). The input counts its outstanding requests per flow and never issues more than that depth, so the FIFO needs no ready.

A grant is the strobe ``m_grant_valid[c]`` with ``m_grant_input[c]``, at most one per class per cycle at each output. The top level turns it into bit ``output*NUM_CLASSES + class`` of ``s_grant`` at the granted input. Grants of a flow come in the order of its requests. The input keeps a grant frontier ``G`` per flow, and a VOQ head copy with sequence number ``s`` is credited when ``(G - s) mod 4096`` is in [1, 2048].

A request on ``m_req_valid`` in cycle ``t`` is in its FIFO from ``t + 1`` and can be granted on ``m_grant_valid`` in ``t + 2`` at the earliest. ``s_grant`` in cycle ``t`` is counted in the flow's outstanding count and frontier from ``t + 1``. A return in cycle ``t`` is counted from ``t + 1`` and is not seen by a grant decision in cycle ``t``.

``lpps_reseq`` returns one cell of pool space with ``m_ret_valid``, ``m_ret_class`` and ``m_ret_plane`` (the plane the cell came through) for each cell it reads out.

``lpps_ecred`` takes ``cfg_pool_min``, ``cfg_pool_cap`` (12 bits per class) and ``cfg_weight`` from the register block as written and samples them into its own registers. A minimum or cap on the port in cycle ``s`` governs the grant decisions from ``s + 2``, a weight from ``s + 1``, and a raised minimum is first checked in ``s + 1`` and then held back as the interface specification states.

Input buffer and input schedulers
---------------------------------

For each plane the input buffer shows every VOQ (output, class) as ``m_voq_ready`` (non-empty and head copy credited), ``m_voq_cells`` (cells queued, credited or not) and ``m_voq_bank`` (the cell store bank of the head cell, bit 0 of its address). VOQ ``(p, j, c)`` is bit ``(p*NUM_PORTS + j)*NUM_CLASSES + c``. The scheduler of plane ``p`` presents a decision with ``s_sched_valid[p]`` in a cycle with ``slot_phase == p + 1``, naming (dest, class) and the bank it sampled for that VOQ on ``s_sched_bank[p]``. The buffer then sends the head cell of that VOQ.

The bank is there for timing. The cell write of the same cycle must go to the other bank, and the write decides the free pools and the offer queue behind it, so the bank has to be known early. Selecting it from the decision would put a 256-way select in front of all of that. The head cell of a VOQ only changes after a decision of its own plane or an append to an empty VOQ, so the bank sampled a cycle before the decision is still the bank when the cell is read. The checkers compare it with the address read. A decision presented in cycle ``t`` is reflected in ``m_voq_ready`` and ``m_voq_cells`` from cycle ``t + 2``. A scheduler only names a VOQ that was ready and for which it holds a crosspoint credit. Each scheduler keeps its own registered copy of ``cfg_weight``, so a value on ``cfg_weight`` in cycle ``t`` is used by decisions from cycle ``t + 1``.

Plane ports
-----------

A plane port carries a cell in ``LPPS_BEATS_PER_CELL`` consecutive beats of ``LPPS_BEAT_W`` bits. In the 16-port family that is four beats of 128 bits, bytes ``16b`` to ``16b + 15`` on beat ``b``, and in the 32-port family eight beats of 64 bits, bytes ``8b`` to ``8b + 7``. ``valid`` is high on every beat of the cell and ``sop`` on beat 0, where ``hdr`` holds the cell header. The table gives the 16-port layout. In the 32-port family dest ([4:0]) and src ([9:5]) are one bit wider, and every field from class on sits two bits higher, 41 bits in all (``rtl/lpps_defs.vh``):

.. list-table:: Cell header
   :header-rows: 1

   * - Bits
     - Field
   * - [3:0]
     - dest
   * - [7:4]
     - src
   * - [9:8]
     - class
   * - [21:10]
     - seq
   * - [22]
     - first cell of the packet
   * - [23]
     - last cell of the packet
   * - [31:24]
     - packet length in cells
   * - [37:32]
     - byte count of the last cell minus one
   * - [38]
     - errored (length mismatch, or an uncorrectable error in this or an earlier cell)

On plane ``p`` beat 0 enters in cycles with ``slot_phase == p + 3`` and leaves on the outputs in cycles with ``slot_phase == p + 1``. ``m_credit`` bit ``input*NUM_PORTS + output`` of the plane is strobed two cycles after the beat 0 of the cell entered, when the output scheduler picks the cell. Each input scheduler starts with two credits per output on its plane. ``m_empty`` is high when the plane holds no cell and no beat is on its outputs. It is an OR over every crosspoint of the plane and is not registered, so it is a late boundary: the register block takes it into ``drained_reg`` through a few gates, in the same cycle as the busy flags of the input side (see Unit boundaries in ``doc/architecture.rst``).

In the 32-port build a cell takes eight beats of 64 bits and phases are taken modulo 8. The steps keep their distance in cycles from the decision, so on plane ``p`` beat 0 still enters in phase ``p + 3``, the output scheduler picks in ``p + 3`` and reads beat 0 in ``p + 4``, and beat 0 leaves on the outputs in phase ``p + 5``. The credit is strobed beside it, and the next decision of the input scheduler in phase ``p`` can use it. The last beat of a cell on plane ``p`` reaches the output buffer in phase ``p + 4``, so the eight gearboxes still finish in eight different phases. Because the credit comes back one cycle into the eight-cycle read, a cell decided in the next phase ``p`` can enter the freed half of a crosspoint in the cycle its last beat is read. That is safe word by word, and the header is taken with beat 0.

The die build uses the plane with ``XP_CELLS`` = 11 and the ports below, which the single-die build ties off (``s_flush`` low, ``s_out_room`` high) or leaves open. With deep crosspoints beat 0 leaves in cycles with ``slot_phase == p + 2``, and ``m_credit`` is strobed beside it. ``m_empty`` also counts a beat on ``s_valid``.

.. list-table:: Plane ports of the die build
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_flush``
     - in
     - 1
     - clears every crosspoint, output scheduler and take count at the next edge; no cell may enter while it is high or be cut by it on an input
   * - ``s_out_room``
     - in
     - ``NUM_PORTS``
     - lane room of output ``j``, sampled in the scheduler's decision phase; output ``j`` picks nothing while it is low
   * - ``m_take``
     - out
     - ``NUM_PORTS`` x ``NUM_PORTS`` x 4
     - take count of crosspoint (``i``, ``j``) at ``[4(i NUM_PORTS + j) +: 4]``, the cells picked from it modulo 16, counting a cell from the cycle after its beat 0 is read; 0 with two-cell crosspoints
   * - ``m_ecc_corr``, ``m_ecc_uncorr``, ``m_ecc_fatal``
     - out
     - ``NUM_PORTS`` each
     - beside each beat of output ``j``: a corrected error, a double-bit error in the beat, and a double-bit error in the header (beside beat 0 only)

Output buffer and resequencer
-----------------------------

``lpps_reasm`` strobes ``m_done_valid`` once for each packet whose last cell has been written, with the plane, source, class, sequence number, first cell address, length, byte count and error flag. Per (plane, source, class) the packets come in sequence order.

``lpps_reseq`` reads cells through ``m_rd_valid`` and ``m_rd_ready``, which has one bit per bank. The first read of a packet has ``m_rd_first`` high and gives the packet's first cell on ``m_rd_addr``. Every later read has ``m_rd_first`` low, and the output buffer reads the cell that the link of its previous read points to, so the chase from one cell to the next stays inside ``lpps_reasm``. The resequencer works out the bank of a read itself, from the top bit of ``m_rd_addr`` for a first read and from ``s_rd_next_bank``, the bank of the cell that the next read follows the link to, otherwise. ``s_rd_next_bank`` is valid from the cycle after a read is taken until the next read is taken. A read is taken in a cycle where ``m_rd_valid`` and the ``m_rd_ready`` bit of its bank are both high. ``m_rd_ready[b]`` is low only in a cycle where the write of an arriving cell has to use bank ``b``, because the other bank has no free cell. ``s_rd_data_valid`` with the corrected ``s_rd_data`` and ``s_rd_data_err`` (uncorrectable) come three cycles after the read is taken. The output buffer frees the cell when the read is taken.

Every one of these signals leaves a register through a few gates, so the read takes one cell per cycle without a path from one unit through the other. The table gives the sources.

.. list-table:: Read interface sources
   :header-rows: 1

   * - Signal
     - Driven from
   * - ``m_rd_valid``
     - the pick queue, ``committed_reg`` (cells read and not yet out of the output FIFO) and ``halted_reg``
   * - ``m_rd_first``, ``m_rd_addr``
     - ``first_read_reg`` and the head register of the pick queue
   * - ``m_rd_ready``
     - the gearbox's ``write_valid_reg`` and the free cell queues
   * - ``s_rd_next_bank``
     - the read registers of the two bank arrays (the bank one and two links ahead of every cell), picked by ``ahead_first_reg``
   * - ``s_rd_data_valid``, ``s_rd_data``, ``s_rd_data_err``
     - ``cell_valid_reg``, ``cell_data_reg`` and ``cell_err_reg``, after the SECDED decoder
   * - ``s_rd_link_err``
     - ``rd_data_valid_reg`` and ``link_double_reg``

Memory error reports
--------------------

Each input buffer and each output buffer reports its memory errors with ``m_ecc_corr`` and ``m_ecc_uncorr`` (bit 0 for the cell store, bit 1 for any side table, every bit a one-cycle strobe per error) and one logged event per cycle on ``m_ecc_log_valid`` with kind, address, syndrome and ``m_ecc_log_table`` (the table codes of ``ERRLOG1``). ``lpps_reseq`` reports its completed-packet link table the same way with one-bit ``m_ecc_corr`` and ``m_ecc_uncorr``, and its log event carries no kind or table because both are fixed (table, code 11). The register block counts every strobe of a cycle, and logs by the priority order of the interface specification.

The input buffer registers the decoder flags before it ranks them, so its strobes and log event come two cycles after a side-table word is read and three cycles after the scheduler decision that reads a cell. Among the events of one cycle it logs an uncorrectable side-table error first, then an uncorrectable cell, then a corrected side table, then a corrected cell, and among side tables the cell store's own tables before the write side, the flow links and the VOQ links. The output buffer ranks its tables in the same way, with the same selection logic.

``lpps_reseq`` reads a packet link when it refills a list head, in the cycle after the pick that popped the head. Its strobe and log event come two cycles after that read, with the link's address (the first cell of the popped packet) and the syndrome. A corrected link is used as usual. An uncorrectable one may hold a wrong first cell, length or sequence number, so from then on the resequencer picks no further packet until reset. Packets it picked before still leave whole, and the link that failed is never used.

The output buffer stops in the same way. An uncorrectable context, cell link or ring word may point at a cell of any packet in the store, so in the cycle after the failed word is flagged ``lpps_reasm`` raises ``m_stop`` and holds it until reset. From that cycle it writes no arriving cell, and it drops the link write and the done strobe of the cell written in the cycle before, so every packet already done keeps its cells and links. ``lpps_reseq`` registers ``s_stop`` on entry beside the done strobe and from then on picks no further packet. Reads are still served, so the packets already picked leave whole.

A failed cell link is also flagged for the cell it belongs to: ``s_rd_link_err`` comes two cycles after the read of that cell, one cycle ahead of its ``s_rd_data_valid``, so that the resequencer can register it before it stops reading. The two reads issued after it have followed the bad link, so the resequencer sends the cell as the last beat of its packet with the error flag, drops the cells of those two reads and issues no further read. The link of a packet's last cell is never written for that packet, so it can hold any value, and neither unit acts on an error in it: the output buffer neither reports it nor stops, and the resequencer ignores its flag. A read that followed a failed link can hit any cell, so the output buffer leaves its flags out of the report.

For example, take a 5-cell packet whose cell 2 holds a link with a double-bit error. The resequencer reads cell 2 in cycle t and, with room in its output FIFO, follows the bad link in t + 1 and t + 2. In t + 2 ``s_rd_link_err`` arrives and the output buffer sees the failed link itself, in t + 3 cell 2 arrives and no read is issued, so the packet leaves as three beats with ``tlast`` and the error flag on the third. The output buffer stops in t + 3 and writes no arriving cell from then on.

Link endpoints
--------------

The die build carries every plane port across the die boundary with two units, ``lpps_link_tx`` and ``lpps_link_rx``. The same two units serve both dies and both directions. One transmitter and one receiver make a lane pair: on the port die the transmitter of (port ``i``, plane ``p``) sends input ``i``'s cells and its receiver delivers output ``i``'s cells, and on the plane die the receiver of row ``i`` takes those cells and the transmitter of column ``i`` sends the cells for output ``i``. The receiver keeps the lane state of its pair and passes the acknowledgement state to the transmitter beside it.

On the die side both units speak the plane port of `Plane ports`_: four beats of 128 bits with ``sop`` and the header on beat 0. The transmitter stores each cell in its replay buffer and starts its frames in cycles with slot phase ``FRAME_PHASE``, counted by its own flit counter from reset. The receiver releases each accepted cell with beat 0 in a cycle with ``slot_phase == RELEASE_PHASE``. Both phases are parameters, chosen so that a frame starts one cycle after beat 0 reaches the transmitter and a cell is released where the plane port of the single die would carry it. The deep plane of the plane die sends beat 0 one cycle later than the single-die plane, hence its frame phase:

.. list-table:: Phases of the link endpoints of plane ``p`` (modulo 4)
   :header-rows: 1

   * - Die
     - ``FRAME_PHASE``
     - ``RELEASE_PHASE``
   * - port die
     - ``p``
     - ``p + 1``
   * - plane die
     - ``p + 3``
     - ``p + 3``

Both units also take ``CARRY_LIVE`` (1 by default). With ``CARRY_LIVE`` = 0, as on the port die, the transmitter sends the take counts and the empty bit as 0 whatever its ``s_live_*`` inputs, and the receiver drives ``m_live_take`` and ``m_live_empty`` low.

The protocol between the two units and across the lanes is specified under "Die build and the die-to-die link" in ``doc/interface.rst``.

.. list-table:: ``lpps_link_tx``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``, ``s_sop``, ``s_data``, ``s_hdr``
     - in
     - 1, 1, 128, 39
     - cell beats from the die
   * - ``s_beat_err``
     - in
     - 1
     - high beside a beat after beat 0 that was read with a double-bit error, which marks the cell's entry (the plane's ``m_ecc_uncorr`` on the plane die, tied to 0 on the port die)
   * - ``m_room``
     - out
     - 1
     - lane room: the lane is up and the replay buffer has a free entry for every cell that a scheduler may already have decided for it
   * - ``s_live_take``, ``s_live_empty``
     - in
     - 64, 1
     - live fields, sampled at the start of each frame (tied to 0 on the port die)
   * - ``s_lane_state``
     - in
     - 2
     - lane state from the receiver of the pair
   * - ``s_hold``
     - in
     - 1
     - the die flushes its plane: send only inits with the seen bit clear
   * - ``s_plane_seen``
     - in
     - 1
     - every lane pair of the plane on this die is seen or up (sent as the seen bit of inits)
   * - ``s_rx_expect``, ``s_rx_nak``
     - in
     - 8, 1
     - acknowledgement to send, and a strobe asking for one NAK, from the receiver of the pair
   * - ``s_far_valid``, ``s_far_ack``, ``s_far_nak``
     - in
     - 1, 8, 1
     - acknowledgement and NAK of every good frame received by the pair's receiver
   * - ``m_acked``
     - out
     - 1
     - every stored frame is acknowledged
   * - ``m_limit``, ``m_replay``, ``m_nak_sent``
     - out
     - 1 each
     - strobes: ``REPLAY_LIMIT`` reached, replay started, NAK sent
   * - ``m_ecc_corr``, ``m_ecc_uncorr``, ``m_ecc_fatal``
     - out
     - 1 each
     - replay buffer errors: corrected, double-bit in a cell body (the cell leaves with its error flag), double-bit in a stored header
   * - ``s_phy_up``, ``m_phy_valid``, ``m_phy_data``, ``m_phy_side``
     - in, out
     - 1, 1, 128, 40
     - lane toward the PHY

.. list-table:: ``lpps_link_rx``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``slot_phase``
     - in
     - 2
     - slot phase of the receiving die
   * - ``s_phy_up``, ``s_phy_valid``, ``s_phy_data``, ``s_phy_side``
     - in
     - 1, 1, 128, 40
     - lane from the PHY
   * - ``m_valid``, ``m_sop``, ``m_data``, ``m_hdr``
     - out
     - 1, 1, 128, 39
     - accepted cells to the die, beat 0 at ``RELEASE_PHASE``
   * - ``m_live_valid``, ``m_live_take``, ``m_live_empty``
     - out
     - 1, 64, 1
     - live fields of every good frame received while the lane is up; ``m_live_take`` reads 0 while the lane is not up and until the first such frame of the session
   * - ``m_lane_state``
     - out
     - 2
     - down, seen or up
   * - ``m_rx_expect``, ``m_rx_nak``
     - out
     - 8, 1
     - to the transmitter of the pair
   * - ``m_far_valid``, ``m_far_ack``, ``m_far_nak``
     - out
     - 1, 8, 1
     - to the transmitter of the pair
   * - ``s_tx_limit``, ``s_force_down``, ``s_hold``
     - in
     - 1 each
     - down causes from outside the receiver: the pair's replay limit, any other lane of the plane going down on this die, and the plane flush in progress
   * - ``s_plane_seen``
     - in
     - 1
     - every lane pair of the plane on this die is seen or up; a seen pair goes up only while it is high
   * - ``m_down``
     - out
     - 1
     - strobe: the lane left up by a cause of its own (PHY down, replay limit, or an init with the seen bit clear)
   * - ``m_crc_err``
     - out
     - 1
     - strobe: a frame with a bad CRC was discarded
   * - ``m_empty``
     - out
     - 1
     - no cell in the alignment FIFO and no cell frame being collected

Port side of the two builds
---------------------------

``lpps_port_side`` holds everything of ``lpps_top`` but the planes: the ``NUM_PORTS`` input and output slices, the grant regrouping and ``lpps_csr``. ``lpps_top`` is ``lpps_port_side`` and ``NUM_PLANES`` ``lpps_plane`` instances, and ``lpps_port_die`` is ``lpps_port_side`` and the lane pairs with the glue of the die build. Both tops use the one module, so the port-side wiring exists once. It takes the parameters of ``lpps_top`` and ``DIE_BUILD`` (0 in ``lpps_top``, 1 in ``lpps_port_die``), and all ports of ``lpps_top`` with the plane side below. Plane signals are indexed ``p x NUM_PORTS + i`` as inside ``lpps_top``, and the take counts of crosspoint ``(i, j)`` of plane ``p`` sit at ``[((p x NUM_PORTS + i) x NUM_PORTS + j) x 4 +: 4]``.

.. list-table:: ``lpps_port_side``, plane side
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_pin_valid``, ``m_pin_sop``, ``m_pin_data``, ``m_pin_hdr``
     - out
     - per plane and input: 1, 1, 128, 39
     - plane input ports, from the input buffers
   * - ``s_pout_valid``, ``s_pout_sop``, ``s_pout_data``, ``s_pout_hdr``
     - in
     - per plane and output: 1, 1, 128, 39
     - plane output ports, to the output buffers' gearboxes
   * - ``s_xp_credit``
     - in
     - per plane, input and output: 1
     - crosspoint credit strobes (single die; 0 in the die build)
   * - ``s_xp_take``
     - in
     - per plane, input and output: 4
     - latest take count of each crosspoint (die build; 0 in ``lpps_top``)
   * - ``s_lane_up``, ``s_lane_room``
     - in
     - per plane and port: 1 each
     - the lane pair is up, and ``m_room`` of its transmitter (die build; 1 in ``lpps_top``)
   * - ``s_plane_avail``
     - in
     - per plane: 1
     - every lane pair of the plane is up, registered (1 in ``lpps_top``)
   * - ``s_plane_down``
     - in
     - per plane: 1
     - strobe: the lane pairs of the plane left up (0 in ``lpps_top``)
   * - ``s_plane_empty``
     - in
     - per plane: 1
     - nothing of the plane outside the port side: in ``lpps_top`` the plane's ``m_empty``, in the die build the drained terms of the lanes (`A plane on the port die` in ``doc/interface.rst``)
   * - ``s_link_down``, ``s_link_crc_err``, ``s_link_nak``, ``s_link_replay``
     - in
     - per plane and port: 1 each
     - strobes of the lane pairs for the registers: ``m_down``, ``m_crc_err``, ``m_nak_sent``, ``m_replay``
   * - ``s_link_ecc_corr``, ``s_link_ecc_uncorr``, ``s_link_ecc_fatal``
     - in
     - per plane and port: 1 each
     - replay buffer errors of the transmitters
   * - ``m_plane_hold``
     - out
     - per plane: 1
     - hold the plane's lane pairs down, set by a down of the plane in use and cleared only by reset (die build; 0 in ``lpps_top``)

The effective enable, the fatal status of a down and the link registers sit in ``lpps_csr``, which gets ``DIE_BUILD`` and the ``s_plane_avail``, ``s_plane_down``, ``s_lane_up`` and ``s_link_*`` inputs above. Its ``cfg_plane_enable`` output is the effective enable, and its ``m_plane_hold`` goes to ``s_hold`` of every endpoint of the plane through ``lpps_port_die_plane``. In a build without drain and with ``DIE_BUILD`` = 1, ``lpps_port_side`` holds ``s_axis_tready`` low, and keeps ``s_axis_tvalid`` from the ingress, until ``s_plane_avail`` is set for every plane.

``lpps_isch`` gets the parameters ``XP_CELLS`` (``LPPS_XP_CELLS_SINGLE`` or ``LPPS_XP_CELLS_DIE``) and ``LIVE_TAKE`` (0 or 1) and three inputs, ``s_lane_up``, ``s_lane_room`` and ``s_take`` (4 bits per output). With ``LIVE_TAKE`` = 0 it counts credits from ``s_credit`` as before and ignores the three. With ``LIVE_TAKE`` = 1 it ignores ``s_credit``, counts the cells it sends to each output modulo 16 (cleared while ``s_lane_up`` is low), and an output has room when ``(sent - s_take) mod 16 < XP_CELLS``. ``s_lane_room`` is one more eligibility term over every output.

On the port die the lanes of plane ``p`` and their glue are one ``lpps_port_die_plane``, which drives the plane side above for its plane. Both dies keep a plane's lane states in ``lpps_lane_group``:

.. list-table:: ``lpps_lane_group``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_lane_state``, ``s_down``
     - in
     - 2 and 1 per lane
     - ``m_lane_state`` and ``m_down`` of the plane's receivers
   * - ``m_lane_up``
     - out
     - 1 per lane
     - the lane pair is up
   * - ``m_plane_seen``
     - out
     - 1
     - no lane pair of the plane is down, registered (``s_plane_seen`` of every endpoint)
   * - ``m_any_down``
     - out
     - 1
     - OR of ``s_down``: the force down of the port die's receivers, the flush start of the plane die
   * - ``m_plane_up``, ``m_plane_down``
     - out
     - 1 each
     - every lane pair up, registered, and a strobe in the cycle it falls (``s_plane_avail`` and ``s_plane_down`` of the port side)
