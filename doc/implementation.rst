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
   * - ``898c551``
     - 978,628
     - 235,554
     - 199,421
     - -335
     - -518
     - 287
     - 5 min 32 s
     - 2.7 GB

On ``86c632e`` the estimate misses the clock by 170 ps on the path from ``s_apb_paddr`` into ``u_csr.error_reg``. The register block now decodes the address in the APB setup phase, so that path starts at an input port with 500 ps already spent outside the core and decodes the whole register map in the rest of the cycle. Alone at full size the register block meets it with 25 ps to spare, but in the core the decoder reaches registers spread over a much larger die. On ``e06f380`` the latest path ran from the register block's state into ``s_apb_pslverr`` and missed by 91 ps. On ``898c551`` the same path misses by 335 ps by the estimate and by 518 ps before buffering, and synthesis reports the clock as out of reach. It then maps the rest of the core for the period it can reach, so the other figures of that run are not comparable with those of ``86c632e`` and are not listed below. This path must be fixed first.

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

Note that on ``e06f380`` and ``86c632e`` the slot phase of every slice came from one register (``g_out[0].u_slot_phase``), although ``lpps_top`` places one ``lpps_slot_phase`` per slice. Synthesis joins registers that hold the same value from reset on. ``lpps_slot_phase`` keeps its register since ``898c551``, and in that run the input and output slices have a phase register each. The copies of the admission settings in ``lpps_ing`` are still joined.

Input side after the figures above
----------------------------------

The input buffer takes the dispatch result and the scheduler decisions straight from the registers of ``lpps_disp`` and ``lpps_isch``, and we kept that interface timing. Instead, the wide selects behind those inputs were taken off the paths:

* Each VOQ and each flow list decodes the result into output, class and plane selects and works out its own count, head load and credit on its own. The append no longer goes through a 256-way select of the counts and tails, and the link table write takes the tail as an AND-OR of the selected VOQ.
* A free pool retires a handed-out index one cycle after the allocation. The allocate strobe, which comes late from the bank steering behind the decision select, now ends in one register per pool.
* Each input scheduler keeps its own registered copy of the class weights, less one.
* Each slot phase copy is marked to be kept, because synthesis otherwise joins the copies that are equal from reset.

We ran ``make synth UNITS=lpps_ibuf`` at commit ``7b312f2`` and again at ``5c21f26``, which differs from it only in the free pool's count. Both use the same 500 ps input budget as the table above, and the first column is the synthesis run of the unit at commit ``e06f380``.

.. list-table:: Worst slack before buffering in ``lpps_ibuf`` (ps)
   :header-rows: 1

   * - Path
     - ``e06f380``
     - ``7b312f2``
     - ``5c21f26``
   * - Dispatch result inputs to the VOQ registers
     - -735
     - -321
     - -260
   * - Dispatch result inputs to the flow list registers
     - -659
     - -493
     - -481
   * - Any input to the free pools of the cell store
     - -336
     - -264
     - -191
   * - VOQ write-back stage to the VOQ registers
     - -40
     - 30
     - -188
   * - Estimate of the unit
     - 63
     - 76
     - 39

The unit grew from 186,974 to 203,185 cells. Note that the last two runs differ by more than 200 ps on the VOQ write-back path, which neither change touched, so one run is only a rough guide. That path runs from the registered flow of a decision through the 64-way frontier select into the credited flag of every VOQ.

What is left on the inputs comes from the same-cycle bypass of the flow lists, where a copy appended to an empty flow can be picked by the request arbiter in the cycle it arrives, and from the decision select ahead of the cell store's bank steering and the VOQ counts. Both need the append or the decision one cycle later inside the input buffer. That changes the timing seen at ``m_req_valid`` and ``m_voq_cells`` and has not been done. The layout build has not been run again.

Not run
-------

The following have not been run or not finished:

- ``make synth`` of the full build as a whole, flat or with its units kept apart, so no path between units of the full build has been timed (see above).
- ``make synth UNITS=lpps_plane`` at the full size, which did not finish (see above). The planes of the layout build meet before buffering with 653 ps to spare inside and 566 ps from the slot phase on ``86c632e``.
- Power, and hold and the fast corner in synthesis. Place and route, hold at the fast corner and the equivalence check are run unit by unit in the layout below, not on the whole core.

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
     - ``1eb0a51``
   * - ``lpps_isch``
     - 2,139
     - 245.4
     - 260.2
     - 19.7
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_disp``
     - 4,838
     - 597.4
     - 355.3
     - 19.8
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_csr``
     - 13,616
     - 1,616.3
     - 188.8
     - 17.3
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_ing``
     - 24,466
     - 2,945.5
     - 90.7
     - 18.0
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_ecred``
     - 11,481
     - 1,400.5
     - 72.4
     - 18.5
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_reasm``
     - 67,137
     - 14,565.6
     - 32.2
     - 15.0
     - 0
     - proved
     - ``a09b322``
   * - ``lpps_plane``
     - 113,937
     - 13,906.9
     - 495.9
     - 18.8
     - 0
     - proved
     - ``1eb0a51``
   * - ``lpps_reseq``
     - miss, see below
     - none
     - none
     - none
     - 329
     - not run
     - ``f8ba4bf``
   * - ``lpps_ibuf``
     - miss, see below
     - none
     - none
     - none
     - 390
     - not run
     - ``f8ba4bf``

Every row is ``make pnr UNITS=<unit>`` on the commit given, and the units changed by the latest input side, egress side and register block work were run after it was merged. The RTL and the flow of ``lpps_reasm`` are the same on ``a09b322`` and ``1eb0a51``. The cell counts are nearly twice those of synthesis in the larger units, because hold repair adds a buffer to most short paths between registers (see above). The equivalence check lets registers be merged, copied or moved, as long as every state the routed netlist can start in acts like some start state of the RTL, cycle by cycle at the ports.

Two units miss. ``lpps_reseq`` and ``lpps_ibuf`` hold ``fakeregfile_128x64`` macros (2 and 6 of them), and the router leaves spacing, end-of-line and short violations on M4 there. The signal pins of this macro lie on M4 at its edge, 24 nm from the macro's own M4 power stripes. In ``lpps_reseq`` every violation lies along that edge of the two macros. In ``lpps_ibuf`` they lie in a few narrow columns, which we take to be the same macro edges, but their places were not checked against the macros. Extraction then refuses the layout because of the shorts, so there is no routed timing for these two units. Their best figures are below.

.. list-table:: Units that miss, ``make pnr``
   :header-rows: 1

   * - Unit
     - Attempt
     - Router DRC left
     - Setup after global route (ps)
     - Commit
   * - ``lpps_reseq``
     - Pins at the flow's spacing of two tracks
     - 392
     - not read
     - ``a09b322``
   * - ``lpps_reseq``
     - Pins four tracks apart
     - 329
     - 188.1
     - ``f8ba4bf``
   * - ``lpps_ibuf``
     - Pins four tracks apart, routing stopped after 8 passes (8 min)
     - 390
     - 38.4
     - ``f8ba4bf``

The second attempt on ``lpps_reseq`` placed the pins of the unit four tracks apart. That took the count from 392 to 329, but in both runs the faults lie at the macro pins, so the config went back to the flow's spacing, which the 1,413 pins of ``lpps_csr`` need. ``lpps_ibuf`` had one attempt, which we stopped after eight router passes at 390 violations. A fix needs either a macro whose pins the router can reach on M4 or a different macro in the RAM wrapper, and has not been tried.

Gate-level simulation
---------------------

The synthesized netlist has not been simulated, and no netlist has been started from X. The layout build synthesizes to about 980,000 cells in one netlist, and the top-level testbench also reads ten nets inside ``lpps_top`` (the dispatch handshake and the plane inputs), which a flat netlist does not keep under their names. A run needs either a netlist with the ports of the units kept, so that these nets survive, or a testbench that reads only the ports. Neither has been done.
