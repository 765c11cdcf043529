Lifford-PPS implementation
==========================

The core is built for ASAP7 at the slow corner (SS, 0.63 V, 100 C) with one 1,667 ps clock. This page gives what the elaboration checks and synthesis report on the RTL. Each table names the make target that measured it and the commit it was taken on.

Elaboration checks
------------------

``make elab`` reads both builds (``rtl/lpps.f`` and ``rtl/lpps_layout.f``) as synthesis reads them and stops on a latch, a combinational loop, an undriven net or a net with more than one driver. The RAM macros are read as cells, so their simulation models are not elaborated as logic. Note that a macro pin left open by name (``.wd_in()``) is not an undriven net to this check, because nothing inside the cell can be seen. ``make lint`` reports it as an empty pin connection.

We planted one of each refused case in ``lpps_disp`` and in ``lpps_ram_sp`` on a copy of the tree, and the check stopped on every one except the open macro pin.

How synthesis is run
--------------------

``make synth`` synthesizes ``lpps_top`` of the full build and ``make synth-layout`` that of the 4-port layout build, each in one run. ``UNITS`` names modules to synthesize on their own at the sizes of the build, for example ``make synth UNITS="lpps_disp lpps_ing"``. The synthesis script can also keep named units apart, so that a unit repeated 16 times is mapped once, and read named units as black boxes. ``tools/README.rst`` gives the variables. The standard cells are the RVT slow-corner libraries of the ASAP7 platform, and the SRAM macros come from their own Liberty and LEF views. Netlists, logs and reports are written to ``build/synth/<build>/<module>/``.

The constraints are in ``syn/lpps.sdc``. Every input and output has 500 ps outside the block, which stands for a register on the far side and its wire, and the clock has 50 ps of uncertainty. The same file is used for a unit synthesized alone, so a unit's ports are timed as if they were the ports of the core.

Every run gives two slacks. The estimate is synthesis's own estimate of the layout, with wires, buffer trees and the clock tree, so it is the slack after buffering. Synthesis spends every picosecond it does not need on area, so a clock that is met shows only a few picoseconds to spare. The second figure times the same netlist with an ideal clock and every net unbuffered, so it is the slack before buffering. It is lower than the estimate, mostly on wide fan-outs and on paths from input ports, which the estimate lets start later by the depth of the clock tree. The run prints the worst of it for each pair of start and end unit, where a unit is the first instance below the top with the generate indices dropped (``g_in.u_disp``) and ``(port)`` stands for the ports of the module that was synthesized.

Full build
----------

The full build has not been synthesized as a whole on this machine. The machine it ran on has 24 GB, shared with other jobs. The first four attempts below were stopped when the free memory of the machine fell below 1 GB, to keep the other jobs from being killed, and the last was ended by the kernel when the machine ran out of memory. None got as far as its first timing of the whole, so the peak memory of a finished run is not known.

.. list-table:: Attempts at ``make synth`` (commit, variables)
   :header-rows: 1

   * - Run
     - Commit
     - Stopped after
     - CPU time
     - Peak memory
     - Stage reached
   * - flat, 4 threads
     - ``e06f380``
     - 11 min 20 s
     - 852 s
     - 8.2 GB
     - mapping to cells
   * - flat, 4 threads
     - ``e06f380``
     - 7 min 15 s
     - 399 s
     - 6.4 GB
     - word-level optimisation
   * - repeated units kept apart, 4 threads
     - ``8385eef``
     - 11 min 48 s
     - 630 s
     - 6.4 GB
     - synthesis of the units
   * - units apart, planes as black boxes, 2 threads
     - ``8385eef``
     - 4 min 0 s
     - 74 s
     - 0.4 GB
     - word-level optimisation
   * - units apart, planes as black boxes, 4 threads
     - ``86c632e``
     - 26 min 30 s
     - 897 s
     - 2.7 GB
     - synthesis of the units

So no path between units of the full build has been timed. Every distinct unit but the switching plane was synthesized alone at its full size instead, and the paths between units were timed in the layout build, which has the same units at 4 ports. Units kept apart used far less memory than the flat runs (2.7 GB against 8.2 GB at the point each was stopped), so that is the way to run the full build on a machine with room to spare.

Results by unit
---------------

Each unit was synthesized alone at the full-build sizes by ``make synth UNITS="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq lpps_csr"`` on commit ``86c632e``. Area is in square micrometres and includes the SRAM macros. The last four columns are the slacks before buffering between registers inside the unit and from the unit's input ports, CPU time and peak memory.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Estimate (ps)
     - Registers (ps)
     - Inputs (ps)
     - CPU (s)
     - Memory (MB)
   * - ``lpps_ing``
     - 25,159
     - 3,428
     - 35
     - -7
     - 63
     - 16
     - 206
   * - ``lpps_ibuf``
     - 186,825
     - 119,095
     - 23
     - -146
     - -663
     - 97
     - 717
   * - ``lpps_disp``
     - 12,011
     - 1,761
     - 33
     - 155
     - -15
     - 3
     - 118
   * - ``lpps_isch``
     - 2,545
     - 307
     - 20
     - 10
     - -20
     - 2
     - 85
   * - ``lpps_ecred``
     - 21,759
     - 2,842
     - 7
     - -93
     - -74
     - 19
     - 169
   * - ``lpps_reasm``
     - 29,061
     - 79,707
     - 21
     - 60
     - -96
     - 14
     - 198
   * - ``lpps_reseq``
     - 100,303
     - 18,899
     - 12
     - -58
     - -85
     - 65
     - 422
   * - ``lpps_csr``
     - 28,009
     - 3,652
     - 6
     - 33
     - 25
     - 11
     - 233

Every unit meets 1,667 ps by the estimate. The switching plane (``make synth UNITS=lpps_plane``) has no figures here. On ``e06f380`` it was stopped at 2.9 GB, and on ``86c632e`` the machine ran out of memory after 9 min 42 s while it was mapping to cells at 2.4 GB.

Since ``e06f380`` the register block decodes the address in the APB setup phase, the egress credit unit registers its weights and the credit return, and the reassembly unit registers the cell ahead of its SECDED encoder. Their worst slacks before buffering went from 74, -181 and -175 ps to 25, -93 and -96 ps. The input buffer went from -735 to -663 ps on its inputs and from -61 to -146 ps between its registers.

The large negative input slacks come from inputs that fan out to every queue of a unit. Before buffering each of them is timed as one net with hundreds of loads. The worst paths of each unit are listed below.

.. list-table:: Worst paths before buffering, units alone, commit ``86c632e``
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - ``lpps_ibuf``
     - ``s_disp_dest``
     - ``u_request.g_flow[24].head_len_reg``
     - -663
   * - ``lpps_ibuf``
     - ``s_disp_dest``
     - ``u_voq.g_voq[252].left_reg``
     - -467
   * - ``lpps_ibuf``
     - ``s_sched_valid``
     - free pool count of ``u_cell_store``
     - -212
   * - ``lpps_ibuf``
     - ``u_request.g_flow[3].count_reg``
     - ``u_request.g_flow[24].head_len_reg``
     - -146
   * - ``lpps_ibuf``
     - ``u_voq.stage_voq_reg``
     - ``u_voq.g_voq[78].credited_reg``
     - -141
   * - ``lpps_reasm``
     - ``slot_phase``
     - ``g_bank[1].u_free.count_reg``
     - -96
   * - ``lpps_ecred``
     - ``grant_valid_reg``
     - ``u_store.store_room_reg``
     - -93
   * - ``lpps_reseq``
     - ``s_done_src``
     - ``u_lists.class_ready_reg``
     - -85
   * - ``lpps_ecred``
     - ``s_ret_class``
     - ``u_store.cap_room_reg``
     - -74
   * - ``lpps_reseq``
     - ``u_sched.g_class[1].deficit_reg``
     - ``u_sched.g_class[1].u_input_arb.mask_reg``
     - -58
   * - ``lpps_isch``
     - ``s_credit``
     - ``move_cells_reg``
     - -20
   * - ``lpps_disp``
     - ``s_req_mcast``
     - ``upd_offset_reg``
     - -15
   * - ``lpps_ing``
     - ``hdr_class_reg``
     - ``slack_reg``
     - -7

Layout build
------------

``make synth-layout`` synthesizes the whole 4-port core in one run. Synthesis builds each repeated module once in a design of this size and then times the whole, so the paths between units are seen here and nowhere else. Wall time depends on the load of the machine, which ran other jobs on all its cores during both runs.

.. list-table:: ``make synth-layout``
   :header-rows: 1

   * - Commit
     - Cells
     - Registers
     - Area
     - Estimate (ps)
     - Before buffering (ps)
     - CPU (s)
     - Wall time
     - Peak memory
   * - ``e06f380``
     - 968,515
     - 234,116
     - 197,985
     - -91
     - -336
     - 274
     - 6 min 0 s
     - 2.7 GB
   * - ``86c632e``
     - 979,971
     - 235,432
     - 199,530
     - -170
     - -319
     - 351
     - 12 min 50 s
     - 2.8 GB

On ``86c632e`` the estimate misses the clock by 170 ps on the path from ``s_apb_paddr`` into ``u_csr.error_reg``. The register block now decodes the address in the APB setup phase, so that path starts at an input port with 500 ps already spent outside the core and decodes the whole register map in the rest of the cycle. Alone at full size the register block meets it with 25 ps to spare, but in the core the decoder reaches registers spread over a much larger die. On ``e06f380`` the latest path ran from the register block's state into ``s_apb_pslverr`` and missed by 91 ps.

.. list-table:: Worst paths before buffering, ``make synth-layout``
   :header-rows: 1

   * - Start
     - End
     - ``e06f380`` (ps)
     - ``86c632e`` (ps)
   * - ``g_in.u_disp.res_class_reg``
     - VOQ counters of ``g_in.u_ibuf.u_voq``
     - -263
     - -319
   * - ``s_apb_paddr``
     - ``u_csr.error_reg``
     - meets
     - -293
   * - ``g_out.u_ecred`` request FIFOs and store minimums
     - ``g_out.u_ecred.u_store.store_room_reg``
     - -150 (into ``room_reg``)
     - -252
   * - ``g_in.u_ibuf.u_write.delay_cell_reg``
     - write data of the VOQ link macro
     - -148
     - -196
   * - ``g_in.g_sched.u_isch.sched_valid_reg``
     - prefetch and free pool of ``g_in.u_ibuf``
     - -127
     - -189
   * - ``g_out.u_reseq.u_sched``
     - ``g_out.u_reseq.u_sched.g_class.deficit_reg``
     - not reported
     - -133
   * - ``g_in.g_sched.u_isch.remaining_reg``
     - ``g_in.g_sched.u_isch.remaining_reg``
     - -84 (from ``class_reg``)
     - -128
   * - ``g_out.u_reasm.done_head_reg``
     - link macro of ``g_out.u_reseq``
     - meets
     - -95
   * - ``m_axis_tready``
     - ``g_out.u_reseq.pkts_base_reg``
     - meets
     - -83
   * - ``g_in.u_ing`` admission state
     - ``g_in.u_ing`` slack and pause registers
     - -336
     - -79
   * - ``g_out.u_reseq.u_out.u_pick_fifo``
     - free ring of ``g_out.u_reasm``
     - meets
     - -21
   * - ``g_out.u_slot_phase.phase_reg``
     - write data of a cell store macro in ``g_out.u_reasm``
     - -135
     - meets
   * - ``g_out.u_reseq.count_flow_reg``
     - ``g_out.u_reseq.g_stat.bytes_reg``
     - -99
     - meets
   * - ``g_in.u_ibuf.u_write.u_prefetch``
     - ``g_in.u_disp.upd_offset_reg``
     - -20
     - meets

Every other pair of units meets before buffering, the switching planes included (653 ps to spare inside, 566 ps from the slot phase, 735 ps from the input buffers).

Most paths that still fail run through one add or compare after another into a wide set of registers, with no register between. Some paths grew worse between the two commits although their RTL did not change (the dispatch result into the VOQ counters). Synthesis maps the whole build for what it can reach once the estimate is missed, so we expect these figures to move with the register block path.

Note that the slot phase of every slice comes from one register in these netlists (``g_out[0].u_slot_phase``), although ``lpps_top`` places one ``lpps_slot_phase`` per slice. Synthesis joins registers that hold the same value from reset on, so the copies only take effect if they are kept by an attribute or a constraint. The same holds for the copies of the admission settings in ``lpps_ing``.

Not run
-------

The following have not been run or not finished:

- ``make synth`` of the full build as a whole, flat or with its units kept apart, so no path between units of the full build has been timed (see above).
- ``make synth UNITS=lpps_plane`` at the full size, which did not finish (see above). The planes of the layout build meet before buffering with 653 ps to spare inside and 566 ps from the slot phase on ``86c632e``.
- Hold, the fast corner, power, place and route, and the equivalence check of the netlists against the RTL.
