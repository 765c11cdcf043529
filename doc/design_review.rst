=============
Design review
=============

The plan was reviewed twice before design work, the change to a shared egress store again before its RTL, the change to the egress read interface after its RTL, and the die build with its link before its RTL, by working concrete cases through it: ordinary traffic, operations that meet on the same state, full queues, errors, resets and mode changes in mid-operation, and every budget recomputed. Each fault found is listed below with its failing case, its severity, the fix as it now stands in ``doc/interface.rst`` and ``doc/architecture.rst``, and the test or run that covers it. A test not yet in ``dv/tests.list`` is marked planned.

These budgets were recomputed and held: the crosspoint credit loop (a credit taken at decision t0 is usable at t0+8, and the next cell into the freed half is written three cycles after the old one has left), the 35-cycle unloaded latency against 48, one write and one read per cycle on the cell-store banks, and the 12-bit sequence number.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - critical
     - At 64-byte line rate one input needs two writes per cycle on the reference-count table (set at allocation, decrement at read), two descriptor reads (requester and VOQ head) and two reads and two writes on one list-link table, all 1R1W. The input tops out near half a cell per cycle. A late decrement can also overwrite the count of a cell that was just reallocated, which leaks it.
     - Unicast cells are freed when read. Multicast read counts start at 0 and are compared with the fan-out held in the descriptor, so allocation writes nothing. Each list kind has its own 1R1W link RAM whose entries carry the fields of that list's walker, with list heads in flops.
     - ``top_perf_uniform``, the RAM wrapper checker ``dv/sva/lpps_ram_chk.sv``, ``ibuf_bank_full`` (a cell freed and reallocated in consecutive cycles, 196 times)
   * - DR-2
     - major
     - Uniform single-cell traffic. The primary pointer moves to a one-cell VOQ, sends it with a quota of 1, and the VOQ is empty. The secondary pointer only ran on a crosspoint credit block, so the plane port idles for about 17 slots.
     - The secondary pointer serves whenever the primary VOQ cannot send for any reason, and the quota is cleared when the primary VOQ empties.
     - ``isch_onecell``, ``isch_uniform``, the work-conservation assertion in ``dv/sva/lpps_isch_chk.sv``, ``top_perf_uniform``
   * - DR-3
     - major
     - Admission by class alone. Output 0 congested on lossy class 0 fills the class-0 occupancy to its threshold, and class-0 packets to the other 15 outputs are then refused at the same rate, so they get 7 to 37 percent of their offered load instead of 99. A lossless class with alpha 1/16 has a 128-cell threshold, so a 144-cell packet never fits and TREADY hangs.
     - A dynamic threshold per (output, class) queue at each input. Lossless packets need only free cells, and their threshold drives pause only.
     - ``top_admission``, ``top_isolation``
   * - DR-4
     - major
     - A class pool smaller than a 144-cell packet keeps its pointer on that packet forever and stops the (output, class) for every input, and the layout build cannot give four pools 144 cells each. Shrinking a pool below its cells in use wraps an unsigned available count, which over-grants and overflows the egress store.
     - The register block refuses a pool below ``LMAX`` and sizes that sum above ``EBUF_CELLS``. The available count is signed and a grant must fit in it. The layout build uses ``LMAX`` = 48.
     - ``csr_errors``, ``top_registers``, ``ecred_shrink``, ``ecred_hold``, model ``grant_pipe``
   * - DR-5
     - critical
     - The multicast group was read at admission and again at fan-out. If software rewrites the group from {1, 2} to {1, 2, 3} during a packet, a third copy reads cells that were already freed and reallocated, which corrupts another packet and the free list. A smaller group leaks cells.
     - The destination bitmap is read once at the first beat and carried with the packet.
     - ``ing_random`` (groups rewritten while their packets arrive, fan-out checked against the bitmap at the first beat), ``ibuf_mcast`` (free count back to full at the end), ``top_multicast_layout``, ``top_mcast_rewrite`` (the group rewritten while its packets arrive, then every input buffer filled to its size)
   * - DR-6
     - major
     - The plan claimed that cells to any two planes differ by at most ``LMAX`` over any interval. From offsets (0, 0, 0, 144), 144 single cells go to plane 3, one cell to each of planes 0 to 2, then a 144-cell packet to plane 3. Over that interval plane 3 gets 288 cells and plane 0 one.
     - The invariant is the identity of cells sent plus offset over the enabled planes, counted from reset, with a re-enabled plane rebased.
     - ``disp_directed`` (this sequence, identity checked every cycle), ``disp_random``, the plane prediction of the top-level scoreboard, the same identity as a bound assertion in ``dv/sva/lpps_disp_chk.sv`` in every test. The formal proof of the identity with three planes at ``LMAX`` = 7 and 6, plane disable and re-enable included (``make formal``, tasks ``disp_lmax7`` and ``disp_lmax6``).
   * - DR-7
     - major
     - Side tables in SRAM macros had no ECC. One flipped bit in a cell link walks a copy into another packet's cells and frees them early.
     - SECDED on every side table that maps to a macro. A single-bit error is corrected and counted. A double-bit error sets the fatal status and the interrupt, and the core must be reset.
     - ``ibuf_ecc`` (single-bit side-table errors corrected and reported), ``egress_ecc_tables``, ``egress_link_corr_layout`` (single-bit errors in the resequencer's packet links), ``egress_link_double`` and ``egress_link_double_layout`` (a double-bit error in a packet link is reported and the output starts no further packet), ``top_ecc_corrected`` (every macro side table), ``top_ecc_fatal`` (double-bit errors in the cell links and the VOQ links), ``top_ecc_packet_links``, ``top_ecc_egress_fatal`` (double-bit errors in the output buffer's contexts, cell links and free ring with every traffic check on), ``top_interrupts``
   * - DR-8
     - major
     - The same-group dispatcher update with forwarding chained argmax, subtract, minimum and subtract, about six 8-bit carry chains and 1.9 ns against 1.667 ns.
     - The smallest enabled offset is 0 before an update, so renormalizing needs only the sign of (chosen offset - ``L``). Compares and candidate offsets are computed in parallel and then selected, about 0.9 ns.
     - ``make synth UNITS=lpps_disp``: the same-group update loop has 349 ps of slack before buffering (``doc/implementation.rst``). The full core has not been synthesized in one run.
   * - DR-9
     - minor
     - The drained bit could rise while a copy for the plane was still in a dispatcher pipeline, or beats were still between a crosspoint and a gearbox.
     - Both are terms of the drained condition.
     - ``top_plane_drain``, ``top_drain_mid_cell`` (the enable cleared on each beat of a cell on its way into plane 2)
   * - DR-10
     - minor
     - With one stale bit per group, after plane 1 and then plane 3 are enabled again, the group cannot tell which planes still have to be raised. It either loses 144 cells of history or misses the largest offset.
     - A stale bit per (group, plane).
     - ``disp_directed`` (plane 1 then plane 3), ``disp_random``
   * - DR-11
     - minor
     - Per-flow counters in a RAM macro survive reset, so a read in the first cycle after a reset in mid-traffic returns old counts.
     - The counters are kept in flops and cleared by reset.
     - ``top_reset`` (APB access in the first cycle after a reset under traffic), ``top_registers`` (flow counters read after reset), ``top_reset_flow_stats``
   * - DR-12
     - minor
     - In the class isolation case, pause stops a sender's class 1 to every output, so class-1 traffic to other outputs cannot reach 99 percent of what the sender wanted to send.
     - Offered load is what the sources present at the ports, and class-1 traffic to other outputs is reported separately.
     - ``top_isolation``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R2-1
     - critical
     - A pool move overflows the egress buffer. With four pools of 512, class 1 holds 512 cells behind a stopped sink. Software shrinks pool 1 to 144 and grows pool 0 to 880, which sums to 2,048 and is accepted. Pool 0 then grants up to 880 while class 1 still holds 512, so 2,416 cells are reserved in a 2,048-cell store.
     - A decrease applies at once. An increase applies only when every pool of the output is within its new configured size.
     - model ``grant_pipe`` (applying the increase at once reproduces the overflow), ``ecred_poolmove``, ``top_pool_move``
   * - R2-2
     - critical
     - Pause headroom was not reserved. Lossy traffic can take the last free cells of an input buffer, and a sender that obeys pause still has a lossless packet in flight. That packet finds no room and holds TREADY low, which stops the whole port for every class and output.
     - Lossy admission sees only the free cells above a lossless reserve of ``LMAX`` plus the headroom of every lossless class.
     - ``top_pause_headroom``
   * - R2-3
     - major
     - Round-robin grants put long packets on one plane. With every input backlogged to output 0 with 144-cell packets in one class, every flow's first packet goes to plane 0. Round-robin grants fill a 512-cell pool with plane-0 copies, and output 0 runs at 25 percent.
     - Grants prefer heads bound for a plane that trails the most reserved plane at the output by ``LMAX`` / 4 cells or more. This spreads the three copies that a 512-cell pool holds over three planes, and the output rose from 0.466 to 0.658 cells per cycle. Line rate is still missed with the default pool, because a 144-cell copy holds its pool space for about 720 cycles, which bounds one class near 0.66. Open, in the known issues.
     - ``ecred_balance``, ``top_plane_balance`` (fails, listed)
   * - R2-4
     - major
     - An output does not keep its DWRR class shares when the classes come from different inputs. With weights 3:1 for classes 0 and 2, inputs 0 to 7 sending class 0 and inputs 8 to 15 class 2 to output 0, the plane output schedulers are round robin over inputs and deliver 50:50. The egress DWRR cannot raise class 0 above its arrival rate.
     - An output's grants are paced to one cell per cycle with a burst allowance of ``LMAX``, and the class of each grant is picked by DWRR with the egress weights. A class that has the turn keeps it while its pool is still returning cells, so filled pools do not hand the shares back to the planes' round robin.
     - ``ecred_shares``, ``top_class_shares``, ``top_isolation``

Shared egress store
===================

The fixed per-class pools were replaced by one store per output with a guaranteed minimum and a cap per class. The reviewer of this change worked cases through the specification and the change and recomputed the sequence-number and grant-loop budgets. These held: the 12-bit sequence frontier (at most 2,048 cells per class, half the sequence space), the claims within the store under cap changes and lowered minimums, flow order and the resequencer argument, and the fit check as one subtraction and two parallel compares.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R3-1
     - major
     - The fixed pools partition the store, so one class never gets more than its pool. Every input sends 144-cell copies of one class to output 0: a 512-cell pool holds three copies, which bounds the output near 0.66 cells per cycle, against about 576 cells needed to keep four planes busy. The bursty mix at 95 percent load is bounded by the pools' hold time in the same way.
     - One store per output shared by the classes. A grant fits when the class stays within its cap and the claims (cells in use or applied minimum, whichever is larger) stay within the store.
     - ``ecred_balance``, ``ecred_balance_layout``, ``top_plane_balance`` and ``top_perf_bursty`` at the reset values (1.0000 of offered load and stable over its 80,000 cycles on ``7cde582``. With every cap still at 512 cells, ``top_plane_balance`` read 0.658.)
   * - R3-2
     - critical
     - A minimum of 0 is accepted. Class 1 is paused holding its 1,024-cell cap, class 0 single cells fill the claims to 2,048, and every class-0 return is taken by another one-cell head, so class 2's 144-cell head never fits. Class 2 starves for the whole pause, and if it is lossless every input raises pause for it.
     - The register block refuses a minimum below ``LMAX``. A head of at most ``LMAX`` cells then fits within its class's minimum once the class's own cells are back, whatever the other classes hold.
     - ``ecred_starve`` and ``ecred_starve_layout`` (class 2 granted on its minimum while class 1 holds its cap paused and the claims fill the store), ``csr_pools`` (refused writes), model ``grant_pipe``
   * - R3-3
     - major
     - A raised minimum and a grant checked in the same cycle, each against the other's old value. Class 1 is paused at 1,516 cells under a 1,616-cell cap, ``POOL_MIN[2]`` is raised from 144 to 244 while class 1's 100-cell head is granted, and 2,148 cells are claimed. Two pending raises checked one by one overrun the store the same way.
     - A raise is pending and is applied in steps, one class at a time. A step takes the spare cells of the store up to the raise and holds the grant decision in its own cycle and the next, in which the new minimum is applied. A bound assertion checks the claims in every cycle. The first fix applied all pending raises together in a cycle without a decision, which never happened for two raises that fit only one after the other (``top_min_raise``).
     - ``ecred_raise_grant`` (the raise a cycle before, with and a cycle after the head), ``ecred_raise_pair`` (two raises that each fit alone), ``ecred_raise_stream`` (a raise under a grant in every cycle, and one that waits for returns), their layout runs, ``top_min_raise``, ``a_claims`` and ``a_raise_alone`` in ``dv/sva/lpps_ecred_chk.sv`` in every test, model ``grant_pipe`` with a grant let into a step
   * - R3-4
     - minor
     - The planned model counterexample, a raise applied at once, breaks no property of the grant pipeline model, because its fit check already sums the claims. The model would also pass with the fault of R3-3.
     - Two model properties: the claims stay within the store, and a head that fits within its class's applied minimum is granted when its class has the turn. An injection option lets a deferred raise land in a grant cycle, and the model then finds the overrun.
     - ``make model`` and its counterexample run (``doc/architecture.rst``, protocol models), mapped to ``ecred_raise_grant``
   * - R3-5
     - major
     - A paused class grows to its cap and keeps it. With minimums of 144 and a cap of 1,616, classes 0, 2 and 3 keep 144 cells each, and at a hold time of about 332 cycles class 0 carries at most 0.43 cells per cycle against its 0.50 share, so the class shares of use case 3 fail at the reset values.
     - Reset values as expressions (minimum ``LMAX``, cap ``EBUF_CELLS`` - 3 x ``LMAX``) so that any one class reaches line rate out of reset. The cap of a class that can be paused is set with the weights, and the interface specification says how to choose it.
     - ``top_isolation`` with the cap of the paused class at 1,024 as specified: shares 0.488, 0.251 and 0.261 against 0.50, 0.25 and 0.25, and class 1 held 660 cells at most
   * - R3-6
     - major
     - In the layout build (256 cells, ``LMAX`` = 48) one class needs about 192 cells for line rate with 48-cell copies, which leaves 64 cells for three minimums of at least 48.
     - The reset values are the same expressions, which give a cap of 112 cells. The line-rate limit of one class of ``LMAX`` copies is stated in the interface specification as a property of the layout build.
     - ``doc/interface.rst``, the ``ecred_*_layout`` tests at that build's sizes

Egress read interface
=====================

The egress read interface was changed after the reviews above. The output buffer now follows the cell links itself, the read data gets one more register, the resequencer's output FIFO holds five cells, and up to seven packets of a class may start after its ``m_xoff`` rises, where six could before. This change was reviewed from the requirements, the architecture and the interface specification, by working the read interface and the memory error reports of the output buffer and the resequencer through cycle by cycle.

These cases held. Back-to-back single-cell packets of one flow make a first read every cycle, each with its bank taken from the head address (``top_back_to_back``, ``egress_b2b``). One read per cycle needs the five FIFO cells, because a read in cycle r has its data in r + 3 and its beat in r + 4, so its place in the count frees for a read in r + 5 (``top_back_to_back``, no egress gap in 2,000 packets). A read refused by ``m_rd_ready`` of its bank is held with its address, and the output buffer keeps the link of the last read taken (``egress_full`` and ``egress_full_layout``, which fail unless a read yielded to a write, and ``a_yield_only_for_write`` and ``a_read_hold`` of the checkers in every test). A failed link in the first or a middle cell of a packet cuts the packet at that cell and no further beat leaves (``top_link_cells``, ``top_ecc_egress_fatal``, ``egress_table_double_link``). The output buffer stop meets reads in flight and first reads of packets already picked without harm, because reads are still served and the done strobes that reach the resequencer are those of packets whose cells and links are written (``top_ecc_egress_fatal``, ``egress_table_double_context``, ``egress_table_double_ring``). A reset of the minimum two cycles clears every read still in the three-cycle read pipeline, and the first read after it is a first read (``top_reset_reads`` with ``a_data_latency`` of the output buffer checker, ``top_reset``). The XOFF allowance was recomputed: picks stop from t + 1, so the packets chosen by t that have not begun are at most two in the pick queue and five single cells in the output FIFO, one of which may be the beat held on ``m_axis``, seven in all. After a failed cell link the resequencer issues no further read, so only the packets already in the output FIFO begin after it, well within the nine allowed after an output buffer stop. That allowance was not recomputed for a context or ring word, because the documents do not give the cycle in which such a word is flagged. The unit outputs that moved into registers elsewhere (the ingress cell FIFO head, the dispatcher's busy flag, and the input buffer's offer register, drain status and reports) were not part of this review.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R4-1
     - major
     - The link word of a packet's last cell is never written for that packet, so it holds whatever an earlier packet or the power-up state of the RAM left there, and the output buffer reads it with the cell. The interface specification made an uncorrectable word there fatal and cut the packet at that cell with the error flag, and the unit interfaces let the output buffer stop on it. A design built to either would report ``FATAL`` and stop an output on power-up contents, of which close to half decode as uncorrectable. Case: a 6-cell packet to output 5 right after a reset, a second reset, two bits flipped in each link that packet wrote, then a 3-cell packet whose last cell reads a flipped stale link. The RTL reports nothing, does not stop, and the packet leaves unchanged.
     - The link of a packet's last cell is not checked, and an error in it is neither counted nor logged (interface specification, Errors; the memory error reports of the unit interfaces; architecture, Reset).
     - ``top_link_cells`` (the stale link of a last cell, and failed links of a first and a middle cell under the cut rule)
   * - R4-2
     - minor
     - The XOFF rule did not say when a packet starts. Case: output 1 with a stream of class 1 single-cell packets, and the sink not ready from eight cycles before the rise of ``m_xoff`` to three cycles after it. Six packets have their first beat valid for the first time after the rise, and seven have it taken after the rise. Counted by first valid, as the scoreboard counts, the bound is six, so its check against seven cannot see one packet too many. The testbench README still gave two.
     - A packet starts when its first beat is taken, as in the stop rule (interface specification, Egress packets). The testbench README is corrected. The scoreboard keeps its count by first valid, which stays within seven.
     - ``top_xoff_window`` (the rise at four phases and four fill levels of the output FIFO, seven reached and never passed)
   * - R4-3
     - minor
     - The resequencer checker's ``a_return_per_read`` fails on a reset of the minimum two cycles. The testbench releases ``rst_n`` at the edge that ends the reset, so ``disable iff`` does not mask that edge, and the check compares the return of the second reset cycle with a read taken in the first. It fails at every two-cycle reset of ``top_reset_reads`` and not at its three-cycle one. Nothing is wrong at the ports.
     - The check now also needs ``rst_n`` high in the cycle of the read (``dv/sva/lpps_reseq_chk.sv``).
     - ``top_reset_reads``

Fabric dies and the die-to-die link
===================================

The plan for the die build (the port die, one fabric die per plane and the CRC-and-replay link between them) was reviewed from the requirements and the plan before any of its RTL. The budgets were recomputed at a channel latency of 8 cycles each way: the crosspoint credit loop across the link is about 40 cycles, so ``XP_CELLS`` is 11 and the counts need 4 bits, and the acknowledgement loop is about seven frames, within a 16-frame replay buffer and an 8-bit frame number. The link rules were then model-checked in Murphi (``make model``, see Protocol models in ``doc/architecture.rst``), and each fix below was taken out of the model one at a time to show that the model finds its fault. The model runs added two rules of their own, a quiet time of 64 cycles after every reset and down, and a lane that goes up only while every lane of its plane has seen the far end. The die-level tests named below run the port die and four plane dies through a PHY model per lane (``dv/die``).

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DL-1
     - critical
     - Both dies leave reset together at a latency of 8. Each end goes up on the far end's first init, then receives the far end's second init, sent before it had seen anything, and goes down again. The lanes toggle and never stay up, with spurious fatal status. A plane die reset alone fails the same way.
     - Three-way bring-up: inits carry a seen bit, a lane that is down ignores normal frames until it has seen the far end's init, it goes up on an init with the bit set or a normal frame after that, and an up lane goes down only on an init with the bit clear.
     - ``make model`` (``link_msgs_dl1`` breaks the rule without the fix); ``link_dl1_both_reset``, ``link_bringup_together``, ``link_bringup_port_first``, ``link_bringup_plane_first``, ``link_reset_alone``; at die level ``die_dl1_power_on`` (every die from reset together at latency 8, clocks in phase) and ``die_dl1_stagger`` (plane dies released before and up to 100 cycles after the port die), each plane's effective enable rising once and never falling, no down counted on either die
   * - DL-2
     - major
     - One corrupted frame at a latency of 8. The receiver sends a NAK in every frame until the replay arrives and the transmitter rewinds on each, so one bit error costs about seven replays.
     - One NAK per error episode. The replay timer covers a lost NAK or a replay that was itself hit.
     - ``make model`` (``link_msgs_dl2``); ``link_dl2_one_error``, ``link_single_error``, ``link_dl2_lost_nak``, ``link_lost_nak``; the checker's one-NAK-per-episode assertion; at die level ``die_dl2_one_error`` (one cell frame hit at a time, twice in each direction, at latency 8, each giving exactly one CRC error, one NAK and one replay in the registers of the two dies and no other count), ``die_frame_burst`` (six frames hit in a row, one NAK for the episode and no down) and ``die_frame_drops`` (cell frames lost whole or cut short, replayed without a down)
   * - DL-3
     - critical
     - The port die is reset alone in traffic. The plane dies only discard their replay buffers, so a crosspoint still holds cells when the lanes come up with counts at zero. Those cells enter egress space that no grant reserved, and the take count against a send count of 0 closes that crosspoint for good.
     - A lane down takes every lane of its plane down. A plane die whose lanes go down flushes its whole plane before it starts its inits (``s_hold``). A port-die reset resets every plane die's session, and a plane die alone may be reset only when drained and disabled.
     - ``make model`` (``link_msgs_dl3``); ``link_dl3_hold``, ``link_quiet_reset``, ``link_plane_seen_reset``; ``plane_die_down`` (the plane die flushes on a lane down before its inits); at die level ``die_dl3_port_reset`` (the port die reset alone in traffic, traffic checked from the first cycle after reset, every plane back once) and ``die_reset_port_apb`` (the same with a register read in the first cycle after the reset)
   * - DL-4
     - critical
     - Plane 2 is disabled. The last cell reaches the plane die on a lane of latency 1, while the plane empty bit arrives from lane 0 at latency 8, sampled before the cell arrived. Drained rises while the cell sits in a crosspoint, and a reset of the drained plane die loses it with no fatal status.
     - The empty bit is sampled no earlier than the acknowledgement of the same frame, and the port die keeps it per receive lane and needs all sixteen.
     - ``make model`` (``link_msgs_dl4``); ``link_dl4_empty_per_lane`` and the testbench's live-field check on every frame; at die level ``die_dl4_drain_reset`` (plane 2 drained with lane 0 of every plane at latency 8 and the others at 1, its plane die then reset alone, no fatal status, nothing lost)
   * - DL-5
     - critical
     - The port die raises ``s_axis_tready`` while plane die 2 is still in reset, or software enables a drained plane before its lanes are back. The scheduler sends a cell into a lane that is down, the transmitter drops it, and the flow's resequencer waits for ever.
     - A lane that is not up has no room. A plane's effective enable is clear from reset and after any down until all its lanes are up. Without the drain option the ingress holds ``s_axis_tready`` low until every lane is up.
     - The no-room rule: the checker's room assertion and the room check of the link testbench. At die level ``die_dl5_held_plane`` (traffic from the first cycle after reset with plane die 2 held in reset for 3,000 cycles, plane 2 never in use meanwhile, then a re-enable written after the port die saw the lanes of a reset plane die go down and before they are back), and ``die_dl5_ingress_hold`` on a port die built without drain (``s_axis_tready`` low in every cycle before every plane is in use, from the first cycle after power-on with plane die 2 held in reset and after a reset of the port die alone in traffic)

The 32-port, eight-plane build
==============================

The plan for the 32-port family (32 ports over eight planes with 64-bit plane ports, from the same RTL as the 16-port build) was reviewed from the requirements and the plan before its RTL changed. The tables were sized at 32 ports, the slot and the credit loop recomputed at eight beats, and the latency budget recomputed with the eight-cycle slot.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - WB-1
     - major
     - A context holds completed packet P1 (sequence 17) while the next expected packet crosses another plane. The reassembly reads the context for P2 (sequence 25) from RAM and sees P1 as the tail; meanwhile P1 is released and popped, so the list is empty, and the write-back then links P2 behind P1 with no head. P2 is never reached and its flow stops.
     - Only the assembly fields, which a plane touches in its own phase, may sit in RAM. The completed list's head, tail and empty state stay in flops, and an append that meets the pop of the last entry in the same cycle becomes the head.
     - ``egress_wb1_32`` and ``egress_wb1_32_layout`` (each run fails if no append meets a last pop, and saw 8 to 10 such cycles), the resequencer's order checks in every egress test at eight planes, and the random top-level tests of the 32-port layout build
   * - WB-2
     - major
     - The dispatcher's group state (128 groups of eight offsets, stale bits and a sequence number) passes 4,096 bits and would go behind a SECDED macro. Read, decode, update, encode and write take three stages, so a copy of group g two cycles after an earlier copy of g reads offsets from before that copy's write and picks the same plane twice. The 1,024 VOQ lengths take two read-modify-writes a cycle, which a 1R1W RAM cannot do.
     - Both tables stay in flops, split per plane where that helps, with their sizes in ``doc/implementation.rst``.
     - ``disp_directed_32`` and ``disp_random_32`` (copies of one group one and two cycles apart at eight planes), the dispatcher bound proof at eight planes and ``LMAX`` 7 (``make formal``, ``disp_lmax7_k8``), and the reference model's plane prediction in every top-level test of the 32-port family
   * - WB-3
     - minor
     - Cell A in half 0 of a crosspoint is picked and read over eight cycles. Its credit returns, and beat 0 of cell C is written into half 0 in the cycle that A's last beat is read. The data is safe word by word, but a header or valid bit per half written with beat 0 would corrupt A's last beat, and an occupancy check that counts unread beats sees three cells.
     - Safety is stated per word, the header is taken at the pick, and occupancy counts cells written and not yet picked.
     - ``plane_half_reuse_32_layout`` (a cell lands in a half whose last beat is read in the same cycle), ``plane_occupancy_32_layout`` (every crosspoint at 0, 1 and 2 cells) and the plane checker's occupancy assertion in every test of the 32-port family
   * - WB-4
     - minor
     - All offsets are 0, a 3-cell packet goes to plane 0, and then plane 0 is disabled. The smallest enabled offset is now 3, not 0. Renormalization by the sign alone still keeps every offset in [0, 144] and the identity, but an assertion, proof or model check written on a zero minimum fails.
     - Assertions, proofs and the reference model state the bound and the identity only.
     - ``disp_zero_plane`` (16-port build) and the dispatcher tests at eight planes, which disable the plane holding the zero offset and re-enable it at the group's largest offset; the reference model's own check of the bound and the identity after every dispatch
   * - WB-5
     - major
     - The units share their RTL, so a cycle that the 16-port build spends for timing is spent in the 32-port build too, which waits up to seven cycles for its slot and crosses the plane in eight beats. If the 16-port build grew to 41 cycles, the 32-port build would measure about 52, above the 48 of use case 5.
     - The latency cycles are allocated per unit with the 32-port build as the binding case (``doc/implementation.rst``), and the 16-port build stays at or under 40 cycles.
     - ``top_latency`` (16-port build, 30.1 mean and 32 max) and ``top_latency_32_layout`` (32-port layout build, 34.3 mean and 40 max) in the per-landing tier; ``top_latency_32`` at full size in the regression tier, not yet run (README, known issues)
