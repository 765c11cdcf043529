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

The constraints are in ``syn/lpps.sdc``. Every input and output has 500 ps outside the block, which stands for a register on the far side and its wire, and the clock has 50 ps of uncertainty. Since ``a09b322`` the port delays are given against a virtual copy of the core clock, which layout gives the arrival of the clock tree at the registers. The budgets did not change. The same file is used for a unit synthesized alone, so a unit's ports are timed as if they were the ports of the core.

Every run gives two slacks. The estimate is synthesis's own estimate of the layout, with wires, buffer trees and the clock tree, so it is the slack after buffering. Synthesis spends every picosecond it does not need on area, so a clock that is met shows only a few picoseconds to spare. The second figure times the same netlist with an ideal clock and every net unbuffered, so it is the slack before buffering. It is lower than the estimate, mostly on wide fan-outs and on paths from input ports. The run prints the worst of it for each pair of start and end unit, where a unit is the first instance below the top with the generate indices dropped (``g_in.u_disp``) and ``(port)`` stands for the ports of the module that was synthesized.

One run is only a rough guide to a single path before buffering. Between two runs of the layout build, paths whose RTL did not change moved by up to 250 ps (the resequencer into the output buffer free ring went from -314 to -52 ps, the input buffer link write from -109 to -355 ps). The estimate moves far less.

Layout build
------------

``make synth-layout`` synthesizes the whole 4-port core in one run. Synthesis builds each repeated module once in a design of this size and then times the whole, so the paths between units are seen here and nowhere else. Where one path misses the clock by far, synthesis maps the rest of the core for the period it can reach, so a run with such a path says little about the others. Peak memory is the resident size of the run, and wall time depends on the load of the shared machine.

.. list-table:: ``make synth-layout``
   :header-rows: 1

   * - Commit
     - Cells
     - Registers
     - Area
     - Estimate (ps)
     - Worst before buffering (ps)
     - Register block path (ps)
     - CPU (s)
     - Wall time
     - Peak memory
   * - ``898c551``
     - 978,628
     - 235,554
     - 199,421
     - -335
     - -518
     - -518
     - 287
     - 5 min 32 s
     - 2.7 GB
   * - ``4924e0d``
     - 992,149
     - 235,916
     - 200,818
     - -178
     - -299
     - -299
     - 327
     - 4 min 25 s
     - 2.43 GB
   * - ``dc9a068``
     - 995,666
     - 235,994
     - 201,049
     - -6
     - -314
     - +14
     - 328
     - 6 min 40 s
     - 2.45 GB
   * - ``3bbc156``
     - 995,295
     - 235,995
     - 201,140
     - +29
     - -355
     - +121
     - 315
     - 13 min 32 s
     - 2.68 GB
   * - ``168c173``
     - 995,046
     - 236,746
     - 201,163
     - -106
     - -425
     - +18
     - 347
     - 9 min 45 s
     - 2.69 GB
   * - ``276f623``
     - 996,618
     - 236,750
     - 201,553
     - -35
     - -338
     - +85
     - 306
     - 9 min 4 s
     - 2.46 GB
   * - ``25c46e3``
     - 993,422
     - 236,750
     - 201,199
     - -61
     - -285
     - +193
     - 332
     - 14 min 42 s
     - 2.45 GB
   * - ``d441771``
     - 990,318
     - 236,667
     - 200,632
     - -77
     - -286
     - +155
     - 314
     - 4 min 21 s
     - 2.41 GB
   * - ``39ecaad``
     - 988,626
     - 237,147
     - 200,579
     - -35
     - -207
     - +278
     - 331
     - 3 min 32 s
     - 2.39 GB
   * - ``5baf898``
     - 990,436
     - 237,195
     - 206,671
     - -38
     - -237
     - +201
     - 308
     - 3 min 5 s
     - 2.41 GB

The register block path runs from ``s_apb_paddr`` into the decode registers of ``u_csr`` and is timed before buffering. ``4924e0d`` is the RTL before the second change to the register block, described below. ``dc9a068`` has the first part of that change and ``3bbc156`` all of it but the shorter room update. ``168c173`` adds the timing changes of the input buffer (the dispatch result and the scheduler decisions registered on entry), of the resequencer (the done strobe of the output buffer registered on entry) and of the egress credit unit (raised minimums applied in steps), ``276f623`` adds the port clock of the constraints and a shorter room update in the register block, and ``25c46e3`` the room update in one add. The last two differ only inside the register block, so their 26 ps apart on the estimate is the spread of the runs. ``d441771`` is the same register block on main with the final changes of the ingress, the egress credit unit and the output buffer.

The best estimate since the three timing changes were merged is a miss of 35 ps, on ``276f623``. On ``276f623`` and ``25c46e3`` the latest path runs from ``u_store.min_reg`` of one ``g_out`` slice of the egress credit unit to ``u_store.store_room_reg`` of another, and on ``d441771`` from ``g_in[2].u_ing.alpha_reg`` to ``g_in[0].u_ing.u_admit.slack_reg`` (-286 ps before buffering). Every register block path meets before buffering on ``d441771`` (+26 ps inside, +155 ps from the APB ports). The minimums of every output are loaded from the same register block outputs and are equal from reset on, so synthesis joins them into one register that drives the store logic of all four outputs. The admission settings of ``lpps_ing`` are joined the same way, and on ``168c173`` their path (``g_in[2].u_ing.alpha_reg`` into ``g_in[0].u_ing.u_admit.slack_reg``) was the latest one, at -106 ps. ``lpps_slot_phase`` keeps its register for that reason. On ``39ecaad`` the sampled pool settings of ``lpps_ecred`` and the admission settings of ``lpps_ing`` carry the same attribute, and the estimate misses by 35 ps with the latest path inside one slice, from ``g_out[2].u_ecred.u_store.min_reg`` to ``store_room_reg`` of the same output (-162 ps before buffering). The worst paths before buffering on that commit are the class deficit of the resequencer's scheduler into its list refill request (-207 ps), the input buffer append into the macro write data of its link table (-194 ps), the ingress admission settings into its slack registers (-165 ps) and the egress credit minimums into the store room (-162 ps). The register block meets from the APB ports with 278 ps to spare before buffering, and -13 ps inside.

``5baf898`` builds the 1R1W tables from the 64x64 register file (see Layout below). The input buffer now holds twice as many register file rows, and the read of its cell store bank rows into the error log (``read_done_reg`` into ``log_syndrome_reg``, -173 ps before buffering) has become its worst path. The estimate misses by 38 ps, again inside one slice of the egress credit unit (``grant_len_reg`` into ``u_store.store_room_reg``), and the worst path before buffering is still the resequencer's class deficit into its list refill request (-237 ps). The area grows by 6,092 um2, most of it in the added macros.

.. list-table:: Worst paths before buffering by pair of units, ``make synth-layout``
   :header-rows: 1

   * - Start
     - End
     - ``4924e0d`` (ps)
     - ``276f623`` (ps)
     - ``25c46e3`` (ps)
   * - ``g_out.u_ecred.u_store.min_reg``
     - ``g_out.u_ecred.u_store.store_room_reg``
     - -178
     - -267
     - -285
   * - ``g_in.u_ibuf.u_write`` append registers
     - VOQ and flow list registers of ``g_in.u_ibuf``
     - -299 (link macro write)
     - -189
     - -274
   * - ``g_in.g_sched.u_isch.sched_valid_reg``
     - cell link table and VOQ registers of ``g_in.u_ibuf``
     - -139
     - -112
     - -252
   * - ``g_in.u_ing`` admission settings and free count
     - ``g_in.u_ing.u_admit.slack_reg``
     - -110
     - -208
     - -222
   * - ``g_out.u_reseq`` done registers
     - link macro write data of ``g_out.u_reseq``
     - -97 (DWRR deficit)
     - -338
     - -198
   * - ``g_out.u_reseq.u_out.cells_read_reg``
     - free ring of ``g_out.u_reasm``
     - -117
     - -16
     - -95
   * - ``g_in.u_ing.u_cell_fifo.read_ptr_reg``
     - skid buffer of ``g_in.u_ibuf``
     - -62
     - -34
     - -58
   * - ``g_in.g_sched.u_isch.remaining_reg``
     - ``g_in.g_sched.u_isch.quota_reg``
     - -29
     - -68
     - -28
   * - ``g_in.u_ibuf.u_write.u_prefetch.read_ptr_reg``
     - ``g_in.u_disp`` update registers
     - +2
     - -71
     - -9
   * - ``g_out.u_slot_phase.phase_reg``
     - free ring of ``g_out.u_reasm``
     - -3
     - -52
     - +55
   * - registers of ``u_csr``
     - ``u_csr.u_regs.room_reg`` and counters
     - +104
     - -22
     - +28
   * - ``g_in.u_disp`` result registers
     - link macro write data of ``g_in.u_ibuf``
     - -205
     - +1,009
     - +1,009
   * - ``g_out.u_reasm`` done registers
     - ``g_out.u_reseq``
     - -82
     - +114
     - +56
   * - ``s_apb_paddr``
     - ``u_csr.error_reg``, ``u_csr.write_ok_reg``
     - -299
     - +85
     - +193

Every other pair of units meets before buffering, the switching planes included (512 ps to spare inside, 725 ps into the output buffers on ``25c46e3``). The dispatch result now reaches the input buffer through a register on entry, and the done strobe of the output buffer through one at the resequencer, which moved those paths inside the receiving unit (the second and fifth rows).

Register block decode
---------------------

The register block decodes each access in the APB setup phase and keeps the result in registers, so that ``s_apb_prdata`` and ``s_apb_pslverr`` come from registers in the access phase and no wait state is needed. That puts the decode on a path from ``s_apb_paddr``, which has 500 ps spent outside the core. Up to ``4924e0d`` the check of a ``POOL_MIN`` write summed the other three minimums of its class in that same cycle. Synthesis shared the four class checks by selecting the class from the address first, so the address ran through a mux, a carry chain and then the decode of the whole map, about 30 cells deep on ``4924e0d``. Alone at full size the block met the clock (table below), but in the layout build the path was at -518 ps before buffering on ``898c551``, and it set the estimate of the whole run (-335 ps).

We kept the setup-phase decode and took the arithmetic and the wide selects off the address:

* Each class keeps the room that the other three minimums leave it (``EBUF_CELLS`` less their sum) in a register. An accepted ``POOL_MIN`` write moves the room of every other class by the change of the written minimum, in the cycle of the write, so the setup phase of an access that follows it at once sees the new room. A ``POOL_MIN`` write is then refused by three compares of the written value, against ``LMAX``, the class's cap and its room. The class of the access is also kept one-hot from the setup phase, so the room update needs no class decode.
* The byte strobes choose between compares of the written and the kept byte lanes, instead of merging the written value ahead of the compares. A weight is refused when the written lanes and the kept lanes are both zero.
* The address is decoded page by page (``paddr[11:8]``), and each register select looks at its page and at most six further address bits. The write data and strobes are registered in the setup phase with the decode, so every register is written from registers in the access phase.

The directed part of the pool test of the register block (``csr_pools``) now runs its writes back to back, so that each check meets the write just before it. With a room that follows the minimums one cycle late, the test fails on the raise of ``POOL_MIN[2]`` into the room that ``POOL_MIN[1]`` has just given up (tried on ``dc9a068``, where the room was summed from the minimums of the next cycle).

.. list-table:: Register block alone at full size, ``make synth UNITS=lpps_csr``
   :header-rows: 1

   * - Commit
     - Cells
     - Estimate (ps)
     - APB ports to the decode registers, before buffering (ps)
     - Worst before buffering (ps)
   * - ``4924e0d``
     - 27,022
     - +3
     - +145 (``s_apb_pstrb`` to ``error_reg``)
     - -13 (a malformed counter)
   * - ``dc9a068``
     - 26,737
     - +25
     - -74 (``s_apb_pstrb`` to ``write_ok_reg``)
     - -74
   * - ``1cecdeb``
     - 26,763
     - +16
     - +312
     - +33
   * - ``276f623``
     - 26,946
     - +20
     - +362
     - +33
   * - ``25c46e3``
     - 27,031
     - +4
     - +363
     - +63

On ``dc9a068`` the strobes still merged the written value in front of the compares of all four classes, and before buffering one strobe drove 113 gates through two inverters. The lane compares of ``1cecdeb`` took that path to +312 ps.

Results by unit
---------------

Each unit was synthesized alone at the full-build sizes by ``make synth UNITS="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq lpps_csr"`` on commit ``276f623``, and the switching plane by ``make synth UNITS=lpps_plane`` on commit ``3bbc156``, whose plane RTL is the same. Area is in square micrometres and includes the SRAM macros. The slacks before buffering are split into paths between registers inside the unit and paths from the unit's input ports. CPU time and memory are as synthesis reports them at the end of the mapping, while the tables of whole runs give the CPU time and peak resident size of the process.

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
     - 25,255
     - 3,433
     - +3
     - -52
     - +123
     - 14
     - 201
   * - ``lpps_ibuf``
     - 206,876
     - 121,038
     - -14
     - -109
     - -273
     - 92
     - 697
   * - ``lpps_disp``
     - 12,094
     - 1,779
     - +14
     - +144
     - +90
     - 3
     - 118
   * - ``lpps_isch``
     - 2,904
     - 358
     - +23
     - +10
     - +47
     - 2
     - 86
   * - ``lpps_ecred``
     - 22,385
     - 2,903
     - +3
     - -73
     - +37
     - 20
     - 167
   * - ``lpps_reasm``
     - 29,127
     - 79,693
     - +3
     - +113
     - -27
     - 7
     - 198
   * - ``lpps_reseq``
     - 100,759
     - 18,940
     - +13
     - -74
     - +206
     - 48
     - 440
   * - ``lpps_csr``
     - 26,946
     - 3,603
     - +20
     - +33
     - +107
     - 8
     - 191
   * - ``lpps_plane``
     - 1,006,879
     - 151,298
     - +2
     - +252
     - -85
     - 215
     - 2,487

The plane run is the first one that finished. It holds 287,008 registers, nearly all of them in the 256 crosspoints, and took 11 minutes on the shared machine. Every unit but the input buffer meets 1,667 ps by the estimate. The input buffer misses by 14 ps, and its worst paths start at the scheduler decisions (``s_sched_valid``), which reach the VOQ link table read and the cell store macro enables from a port with the 500 ps budget.

.. list-table:: Worst paths before buffering, units alone, commit ``276f623``
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - ``lpps_ibuf``
     - ``s_sched_valid``
     - read row of the VOQ link table in ``u_voq``
     - -273
   * - ``lpps_ibuf``
     - ``u_voq.stage_flow_reg``
     - ``u_voq.g_voq[47].credited_reg``
     - -109
   * - ``lpps_ibuf``
     - ``u_write.append_dest_reg``
     - ``u_request.g_flow[47].count_reg``
     - -102
   * - ``lpps_plane``
     - ``s_sop``
     - ``g_osch.u_osch.select_index_reg``
     - -85
   * - ``lpps_reseq``
     - ``done_src_reg``
     - ``u_lists.class_ready_reg``
     - -74
   * - ``lpps_ecred``
     - ``u_store.min_reg``
     - ``u_store.store_room_reg``
     - -73
   * - ``lpps_ibuf``
     - ``u_write.u_desc_pool.fifo_count_reg``
     - ``u_write.u_desc_pool.fifo_rd_ptr_reg``
     - -74
   * - ``lpps_reseq``
     - ``u_lists.g_flow[28].ready_reg``
     - ``u_sched.g_class[1].deficit_reg``
     - -63
   * - ``lpps_ibuf``
     - ``s_sched_valid``
     - macro enable of the cell store
     - -63
   * - ``lpps_ecred``
     - ``grant_valid_reg``
     - ``u_store.step_min_reg``
     - -52
   * - ``lpps_ing``
     - ``u_admit.free_reg``
     - ``u_pause.pause_reg``
     - -52
   * - ``lpps_ing``
     - ``reserve_reg``
     - ``u_admit.slack_reg``
     - -45
   * - ``lpps_reasm``
     - ``s_rd_addr``
     - ``g_bank[0].u_free.fresh_reg``
     - -27

Full build
----------

The full build was synthesized in one run for the first time by ``SYNTH_THREADS=4 SYNTH_APART="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq" SYNTH_BLACKBOX=lpps_plane make synth`` on commit ``25c46e3``. The seven repeated units were each built once with their ports kept, and the register block, the slot phase copies and the wiring of the top were built around them. The four switching planes were read as black boxes, because one plane alone is a million cells (see above) and four of them would have more than doubled the run. So no path into or out of a plane is timed in this run. Synthesis takes a black box's outputs as valid at 0.4 of the period and its inputs as due at 0.6. The plane itself meets the clock alone with the same 500 ps port budgets, and in the layout build the paths between the planes and the input and output buffers meet with more than 400 ps to spare.

.. list-table:: ``make synth`` with repeated units apart and the planes as black boxes, commit ``25c46e3``
   :header-rows: 1

   * - Cells
     - Registers
     - Area
     - Estimate (ps)
     - Worst before buffering (ps)
     - CPU (s)
     - Wall time
     - Peak memory
   * - 6,585,539
     - 1,308,307
     - 3,675,340
     - -78
     - -423
     - 1,900
     - 32 min 34 s
     - 5.6 GB

Area includes the SRAM macros and leaves out the planes. With units built apart, the estimate covers the paths inside each unit only, and synthesis says that the slack of paths across the borders of units is not known to it. Its latest path runs inside ``lpps_ibuf``, from ``u_read.leave_valid_reg`` to the output ``m_leave_valid``. The timing before buffering does cross the borders, so the paths between units of the full build are listed from it. Here the register block is mapped with the rest of the top, not alone.

.. list-table:: Worst paths before buffering, full build, commit ``25c46e3``
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``g_in.u_ibuf.u_write.append_plane_reg``
     - ``g_in.u_ibuf.u_voq.g_voq.left_reg``
     - -423
   * - ``g_in.u_ibuf.u_write.append_class_reg``
     - ``g_in.u_ibuf.u_request.g_flow.count_reg``
     - -423
   * - ``g_in.u_ibuf.u_request.g_flow.count_reg``
     - ``g_in.u_ibuf.u_request.g_flow.count_reg``
     - -354
   * - ``g_out.u_ecred.u_store.min_reg``
     - ``g_out.u_ecred.u_store.spare_reg``
     - -273
   * - ``g_out.u_ecred.grant_valid_reg``
     - ``g_out.u_ecred.short_reg``
     - -268
   * - ``g_in.g_sched.u_isch.sched_valid_reg``
     - ``g_in.u_ibuf.u_voq.g_voq.left_reg``
     - -256
   * - ``g_out.u_ecred`` request FIFO read pointers
     - request FIFO counts of ``g_out.u_ecred``
     - -215
   * - ``g_in.u_ibuf.u_read.leave_cell_reg``
     - free pool count of ``g_in.u_ibuf.u_cell_store``
     - -201
   * - ``g_in.g_sched.u_isch.sched_valid_reg``
     - cell link table read of ``g_in.u_ibuf``
     - -197
   * - ``g_in.u_ibuf.u_voq.stage_flow_reg``
     - ``g_in.u_ibuf.u_voq.g_voq.credited_reg``
     - -190
   * - ``g_out.u_reseq.done_src_reg``
     - ``g_out.u_reseq.u_lists.class_ready_reg``
     - -190
   * - ``g_in.u_ing.alpha_reg``
     - ``g_in.u_ing.u_pause.pause_reg``
     - -156
   * - ``g_out.u_reseq.u_lists.g_flow.ready_reg``
     - ``g_out.u_reseq.u_sched.g_class.deficit_reg``
     - -136
   * - ``u_csr.strobe_reg``
     - ``u_csr.u_regs.room_reg``
     - -115
   * - ``g_in.u_ibuf.u_write.u_prefetch.read_ptr_reg``
     - ``g_in.u_disp.upd_seq_reg``
     - -95
   * - ``g_out.u_reseq`` packet count base
     - ``g_out.u_reseq.g_stat.pkts_reg``
     - -73
   * - ``g_out.u_reasm.u_link`` macro
     - read row of a cell store macro in ``g_out.u_reasm``
     - -62
   * - ``g_in.u_ibuf.u_read.leave_cell_reg``
     - ``g_in.u_ing.u_admit.free_reg``
     - -2

The other paths between units meet before buffering: the output buffer into the resequencer (+125), the register block into the ingress (+189), the input buffers into the egress credit units (+439) and the grants back (+490), and every input port into the register block (+90 at worst, from ``rst_n``). The register block's room update, which meets before buffering alone at full size (+69) and in the layout build (+28), is at -115 ps here. It is a path between registers of one cycle through a 12-bit add, so it is a candidate for the next change to the block.

The earlier attempts are kept below for their memory figures. The first four were stopped when the free memory of the shared machine fell below 1 GB, and the last was ended by the kernel when the machine ran out of memory.

.. list-table:: Earlier attempts at ``make synth`` (commit, variables)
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

Not run
-------

The following have not been run or not finished:

- ``make synth`` of the full build with the planes inside, flat or with the planes kept apart. No path into or out of a switching plane of the full build has been timed.
- Hold, the fast corner and power in synthesis. ``make pnr`` lays the 4-port build out unit by unit at both corners.
- The equivalence check of the netlists of ``make synth`` and ``make synth-layout`` against the RTL.

Layout
------

``make pnr`` lays out the 4-port layout build (``rtl/lpps_layout.f``) on ASAP7 at 600 MHz with the stock OpenROAD flow. That build synthesizes to about 980,000 cells, far past the 40,000 cells up to which we lay out a block whole, so we lay it out unit by unit. Each unit that the top level instantiates is laid out once, at the sizes of the layout build and with the parameters of its first instance (port 0, plane 0). ``make pnr`` runs all of them, smallest first, and ``make pnr UNITS="lpps_isch lpps_disp"`` runs a few. Results go to ``build/pnr/``.

Every unit goes through the same steps, from one config (``flow/config.mk``) and the SDC of ``make synth`` (``syn/lpps.sdc``):

#. Synthesis reads the sources, defines and libraries of the config and writes the netlist of the unit.
#. The flow takes that netlist from floorplan through placement, clock tree, routing and filling to a GDS. Setup is timed at the WC corner (SS, 0.63 V, 100 C) and hold at the BC corner (FF, 0.77 V, 25 C).
#. ``flow/check.py`` reads the flow's reports and fails the unit on an unrouted net, a DRC violation left by the router, negative setup slack at WC or negative hold slack at BC. A report or a line that is missing is a failure too.
#. The equivalence check proves the routed netlist (``6_final.v``) equal to the RTL of the unit.

The tool commands behind these steps are described in ``tools/README.rst``.

The RAM macros are the platform's ``fakeram`` and ``fakeregfile`` cells, read from their LEF and Liberty files. They have no layout in the platform's GDS, so the config lets their cells stay empty in the merged GDS. Macros are placed by the flow with a 2 um halo.

The 1R1W wrapper (``lpps_ram_1r1w``) builds its tables from ``fakeregfile_32x46`` or ``fakeregfile_64x64``, whichever gives the smaller total area with the halo. In both builds every 1R1W table over 4,096 bits comes out as a column of ``fakeregfile_64x64``. We do not use ``fakeregfile_128x64``, though it would be cheaper. Its signal pins lie on M4 at the macro's edge, 24 nm from its own M4 power stripes, where the other two register files leave 72 nm. With it the router left spacing, end-of-line and short violations on M4, 329 in ``lpps_reseq`` after two attempts and 390 in ``lpps_ibuf`` after one (``make pnr`` on ``f8ba4bf``). In ``lpps_reseq`` all of them lay along the pin edge of its two macros, while in ``lpps_ibuf`` they lay in a few narrow columns that were not checked against the macros. Extraction refused both layouts because of the shorts. With the 64x64 register file both units pass (table below), ``lpps_reseq`` with 4 macros where it had 2 and ``lpps_ibuf`` with 12 where it had 6.

The full build doubles its register file macros in the same way. The figures below are arithmetic over the table sizes, the LEF sizes and the 2 um halo of the flow on each side, not a synthesis run. Every port has seven 1R1W tables of 2,048 words, four of 1,024 words and one of 256 words, each at most 64 bits wide with its check bits.

.. list-table:: Register file macros of the full build (16 ports, 2,048-cell buffers), from the LEF sizes
   :header-rows: 1

   * - Macro
     - Size (um)
     - Per input buffer
     - Per output buffer
     - Per resequencer
     - Macros
     - Area (um2)
     - Area with the 2 um halo (um2)
   * - ``fakeregfile_128x64``, up to ``f8ba4bf``
     - 8.36 x 33.6
     - 96
     - 34
     - 16
     - 2,336
     - 656,173
     - 1,085,623
   * - ``fakeregfile_64x64``
     - 8.36 x 28.0
     - 192
     - 68
     - 32
     - 4,672
     - 1,093,622
     - 1,847,869

The register files grow by 437,449 um2, or 762,246 um2 with the halo. For scale, ``make synth`` gave 3,675,340 um2 for the full build without the planes on ``25c46e3``, with the 128x64 macro (see above).

A few settings are not the flow's defaults:

* Port delays are given against a virtual copy of the clock (``clk_ports``). After the clock tree is built, its latency follows the arrival of the tree at the registers, so a unit's ports are timed as if the neighbouring unit sat on the same tree. With an ideal port clock, the 340 ps tree of ``lpps_reasm`` was charged in full to every output.
* The reset input is a false path up to the clock tree step (``flow/unplaced.tcl``), because it fans out to every register and has no buffer tree before placement. ``flow/placed.tcl`` times it again from the clock tree step on.
* The 50 ps clock uncertainty of the SDC counts for hold as well, so at BC most short paths between registers need a hold buffer. Hold is repaired with a 20 ps margin, and ``flow/cts.tcl`` lets hold repair add up to 60% more cells where the flow stops at 20%.
* ``lpps_slot_phase`` is too small for the power grid's straps, so it gets a fixed 16 um core.

Note that the paths between units are not timed here. Each unit sees the 500 ps port budgets of the SDC on every port, and the paths that cross units are timed only by the synthesis estimate of ``make synth-layout`` (see above). Area is the standard cell and macro area without fillers and taps, and the cell count includes the buffers that placement, clock tree and hold repair added.

.. list-table:: ``make pnr``, units of the 4-port layout build
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup at WC (ps)
     - Hold at BC (ps)
     - DRC
     - Equivalence
     - Commit
   * - ``lpps_slot_phase``
     - 17
     - 5.0
     - 941.3
     - 21.7
     - 0
     - proved
     - ``115154d``
   * - ``lpps_isch``
     - 2,139
     - 245.4
     - 260.2
     - 19.7
     - 0
     - proved
     - ``115154d``
   * - ``lpps_disp``
     - 4,838
     - 597.4
     - 355.3
     - 19.8
     - 0
     - proved
     - ``115154d``
   * - ``lpps_csr``
     - 14,170
     - 1,673.7
     - 166.0
     - 18.5
     - 0
     - proved
     - ``115154d``
   * - ``lpps_ing``
     - 24,981
     - 2,966.9
     - 111.0
     - 18.7
     - 0
     - proved
     - ``115154d``
   * - ``lpps_ecred``
     - 11,485
     - 1,403.6
     - 87.6
     - 18.3
     - 0
     - proved
     - ``115154d``
   * - ``lpps_reseq``
     - 52,605
     - 7,320.6
     - 147.1
     - 17.0
     - 0
     - proved
     - ``115154d``
   * - ``lpps_reasm``
     - 66,506
     - 14,536.3
     - 39.0
     - 13.2
     - 0
     - proved
     - ``115154d``
   * - ``lpps_plane``
     - 113,937
     - 13,906.9
     - 495.9
     - 18.8
     - 0
     - proved
     - ``115154d``
   * - ``lpps_ibuf``
     - 136,201
     - 25,841.4
     - 71.8
     - 14.6
     - 0
     - proved
     - ``115154d``

Every row comes from one run of ``make pnr`` for all ten units on ``115154d``, which took 50 minutes with four cores on the shared machine. Earlier runs of single units on ``1eb0a51``, ``01ab66e`` and ``45521a7`` gave the same figures for the units whose RTL they share with it, because the flow has a fixed seed. The cell counts are nearly twice those of synthesis in the larger units, because hold repair adds a buffer to most short paths between registers (see above). The equivalence check lets registers be merged, copied or moved, as long as every state the routed netlist can start in acts like some start state of the RTL, cycle by cycle at the ports.

Gate-level simulation
---------------------

The synthesized netlist has not been simulated, and no netlist has been started from X. The layout build synthesizes to about 980,000 cells in one netlist, and the top-level testbench also reads ten nets inside ``lpps_top`` (the dispatch handshake and the plane inputs), which a flat netlist does not keep under their names. A run needs either a netlist with the ports of the units kept, so that these nets survive, or a testbench that reads only the ports. Neither has been done.
