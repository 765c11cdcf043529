Lifford-PPS implementation
==========================

The core is built for ASAP7 at the slow corner (SS, 0.63 V, 100 C) with one 1,667 ps clock. This page gives what the elaboration checks and synthesis report on the RTL. Each table names the make target that measured it and the commit it was taken on.

Elaboration checks
------------------

``make elab`` reads both builds (``rtl/lpps.f`` and ``rtl/lpps_layout.f``), and the two link endpoints as tops of their own from ``rtl/lpps_link.f``, as synthesis reads them and stops on a latch, a combinational loop, an undriven net or a net with more than one driver. The RAM macros are read as cells, so their simulation models are not elaborated as logic. Note that a macro pin left open by name (``.wd_in()``) is not an undriven net to this check, because nothing inside the cell can be seen. ``make lint`` reports it as an empty pin connection.

We planted one of each refused case in ``lpps_disp`` and in ``lpps_ram_sp`` on a copy of the tree, and the check stopped on every one except the open macro pin.

``make lint`` and ``make elab`` also read the five builds of the 32-port family (``rtl/lpps_32.f``, ``rtl/lpps_32_layout.f`` and the three reduced lists). Four of them are at full size, and they cost far more than the 16-port builds. The table gives what was measured with GNU time, one build at a time, on the shared machine, on the RTL of ``a123cc0``. The first Verilator run read ``b58aad0``, whose register block did not yet take 32 ports.

.. list-table:: Cost of the 32-port builds in the elaboration checks
   :header-rows: 1

   * - Check and build
     - Wall time
     - Peak memory
     - Result
   * - Verilator ``--lint-only -Wall``, ``rtl/lpps_32.f``, on ``b58aad0``
     - 3 min 3 s (105 s user), then killed
     - 13.4 GB when killed
     - no verdict, exit 137
   * - Verilator ``--lint-only -Wall``, ``rtl/lpps_32.f``, under a 16 GB limit
     - 5 min 10 s (283 s user), then aborted
     - 16.0 GB at the limit
     - no verdict, after the first warning of ``lpps_reasm_gearbox``
   * - slang, ``rtl/lpps_32.f``
     - 4.8 s
     - 1.4 GB
     - clean
   * - ``make elab``, ``rtl/lpps_32_layout.f`` alone
     - 1.1 s
     - 0.1 GB
     - 36 undriven or multiply driven nets, all in ``lpps_reasm_gearbox`` and ``lpps_reseq_out``
   * - ``make elab``, ``rtl/lpps_32.f`` alone
     - 11 s
     - 1.2 GB
     - 288 undriven or multiply driven nets, all in ``lpps_reasm_gearbox`` and ``lpps_reseq_out``

The Verilator lint of a full-size 32-port build did not finish in the memory the machine had free, so ``make lint`` with the four full-size 32-port builds in ``BUILDS`` cannot run two or four jobs at a time on a 24 GB machine. The Verilator lint of ``rtl/lpps_32_layout.f`` takes 24 s and leaves five warnings, again all in ``lpps_reasm_gearbox`` and ``lpps_reseq_out``.

How synthesis is run
--------------------

``make synth`` synthesizes ``lpps_top`` of the full build and ``make synth-layout`` that of the 4-port layout build, each in one run. In the full build every unit that the top repeats (``lpps_ing``, ``lpps_ibuf``, ``lpps_disp``, ``lpps_isch``, ``lpps_plane``, ``lpps_ecred``, ``lpps_reasm`` and ``lpps_reseq``) is mapped once for each set of parameters with which the top instantiates it, and kept apart with its ports, and the register block, the slot phase copies and the wiring of the top are mapped around them. The paths between units are still timed over the whole core. The layout build is small enough to be mapped whole. ``UNITS`` names modules to synthesize on their own at the sizes of the build, for example ``make synth UNITS="lpps_disp lpps_ing"``. ``tools/README.rst`` gives the variables of the synthesis script. The standard cells are the RVT slow-corner libraries of the ASAP7 platform, and the SRAM macros come from their own Liberty and LEF views. Netlists, logs and reports are written to ``build/synth/<build>/<module>/``.

The constraints are in ``syn/lpps.sdc``. The clock has 50 ps of setup uncertainty and 10 ps of hold uncertainty. Hold compares two edges of the same cycle at one register, so jitter drops out of it and only the skew estimate of placement is left. Port delays are given against a virtual copy of the core clock, which layout gives the arrival of the clock tree at the registers. The same file is used for the core and for a unit synthesized alone, and it tells the two kinds of port apart by name:

.. list-table:: Port budgets of ``syn/lpps.sdc`` (period 1,667 ps)
   :header-rows: 1

   * - Port
     - Outside the block (ps)
     - Inside the block (ps)
     - Minimum delay outside (ps)
   * - core input (``s_axis_*``, ``m_axis_tready``, ``m_xoff``, ``s_xoff``, ``s_apb_*``, ``rst_n``, and the lanes of a die top)
     - 500
     - 1,117
     - 50
   * - core output (``s_axis_tready``, ``s_pause``, ``m_axis_*``, ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``, ``irq``, and the lanes of a die top)
     - 500
     - 1,117
     - 50
   * - unit input
     - 450
     - 1,167
     - -40
   * - unit output
     - 1,217
     - 400
     - 50
   * - late unit input, listed in ``late_inputs``
     - 1,217
     - 400
     - -40
   * - late unit output, listed in ``late_outputs``
     - 450
     - 1,167
     - 50
   * - early unit input, listed in ``early_inputs``
     - 250
     - 150 to a unit output, 1,367 to a register
     - -40
   * - early unit output, listed in ``early_outputs``
     - 1,417
     - 200
     - 50

Every core port is registered on the far side, so about a third of the cycle is left outside the core. Every other port of a unit is a boundary between two units, and its cycle is split three ways. The driving unit sends its output from a register through at most a few gates and the port buffer within 400 ps, the route to the neighbour takes 50 ps, and the receiving unit has the rest of the cycle less the setup uncertainty (1,167 ps). The three shares add up to one period less the uncertainty, so a unit that meets the clock alone also meets it inside the core, as long as the route between the two units fits in its 50 ps. The grant crossbar of the port side, which lies between the egress credit units and the input buffers, has no budget of its own (see Unit boundaries in a whole-core run). Note also that the budgets bind only in runs of a unit alone, because in a whole-core run the ports of a kept unit are inner pins that the constraints do not reach. ``SYNTH_BOTTOM_UP=1`` therefore maps every kept unit alone under its budgets and times the whole core from those netlists (see Bottom-up sign-off).

Where a driving unit cannot register an output, the port is given at both of its ends as a late boundary. The driving unit then has 1,167 ps, and after the route the receiving unit must take the signal into a register through at most 400 ps of logic. The plane's empty flag is the one late boundary. Where a receiving unit passes a signal on through a little logic without a register, the port is an early boundary. The driving unit must send it straight from a register within 200 ps, and after a 50 ps route the receiving unit has the 150 ps that are left of its own 400 ps output budget. The lane state and down strobe of a link receiver are the two early boundaries (``doc/architecture.rst``, Unit boundaries).

Hold is made up at the receiving end of a boundary. Every unit output has a minimum output delay of 50 ps, so layout must keep it steady until 40 ps before its port clock (50 ps less the 10 ps hold uncertainty), and every unit input has a minimum input delay of -40 ps, so the receiving unit must take an input that changes from 40 ps before its port clock on. The two ends meet at the same time, and the receiver's own hold uncertainty covers the skew between the two clock trees. Core inputs keep +50 ps, because their far side is outside the core, and core outputs keep 50 ps. Every output drives 10 fF, about 50 um of route and a few input pins, and every input is driven by a ``BUFx2_ASAP7_75t_R``, standing for the end of such a route. This holds for core ports too.

Before ``726bb8a`` the output side had 300 ps and the input side 1,317 ps. Layout showed that 300 ps leave too little for the spread of the clock tree in the larger units (see Layout below), so ``726bb8a`` moved 100 ps to the output side. The runs of units alone in this section were made with 300 ps, before that change and before the route share, the hold rule and the port load and driver, so their input paths had 150 ps more than they have now and their outputs 100 ps less.

Synthesis times setup only. Hold uncertainty and minimum delays are read but change nothing (see the synthesis notes in ``tools/README.rst``), so hold is timed only by the layout (see Layout below).

Every run gives two slacks. The estimate is synthesis's own estimate of the layout, with wires, buffer trees and the clock tree, so it is the slack after buffering. Synthesis spends every picosecond it does not need on area, so a clock that is met shows only a few picoseconds to spare. The second figure times the same netlist with an ideal clock and every net unbuffered, so it is the slack before buffering. It is lower than the estimate, mostly on wide fan-outs and on paths from input ports. The run prints the worst of it for each pair of start and end unit, where a unit is the first instance below the top with the generate indices dropped (``g_in.u_disp``) and ``(port)`` stands for the ports of the module that was synthesized. When units are kept apart and the core has more than about four million cells, the estimate covers only the paths inside each unit, and the paths between units are timed before buffering alone.

One run is only a rough guide to a single path before buffering. Between two runs of the layout build, paths whose RTL did not change moved by up to 250 ps. The estimate moves far less.

Reset distribution
------------------

Every unit instance takes ``rst_n`` through a register of its own (``rtl/lib/lpps_reset_reg.v``), placed in the module that instantiates the unit: ``lpps_port_side`` for the slices and the register block, ``lpps_top`` for the planes, ``lpps_port_die_plane`` for the lanes of the port die and ``lpps_plane_die`` for the plane die. The slot phase copies and the lane glue of both dies have registers of their own as well. The pin then drives 197 flops in the 16-port build (eight in each input slice, four in each output slice, one for the register block and one for each plane) instead of every register of the core, and each reset register has a whole cycle to reach its own unit. This is aimed at ``rst_n`` into the resequencers, which missed by 19 ps in the full build on ``4cc86c6`` and by 16 ps in the port die. The reset registers are marked to be kept, like the slot phase copies, so that synthesis does not merge them back into one register with the fan-out of the pin.

``make synth-layout`` on ``5d81e8f`` gives the reset paths of the 4-port layout build below, before buffering with an ideal clock. The run took 245 s of CPU time, 4 min 23 s of wall time and 2.72 GB, and it gave 1,029,303 cells, 249,086 registers and 208,048 um2, with the clock met by 69 ps in the estimate. All 53 reset registers of that build are kept as separate flops. Its worst path before buffering is not a reset path (-328 ps in the input buffer's VOQ credits). The full build and layout have not been run with this change, so the 19 ps miss of the full build is not yet shown closed.

.. list-table:: Reset paths of ``make synth-layout`` on ``5d81e8f``
   :header-rows: 1

   * - From
     - To
     - Worst slack (ps)
   * - ``rst_n``
     - reset registers
     - 1,013.5
   * - ``rst_n``
     - APB handshake registers
     - 395.0
   * - ``rst_n``
     - masked outputs (``s_axis_tready[0]``)
     - 489.6
   * - a reset register
     - its unit (input scheduler of input 3, plane 3)
     - 268.2

Because every unit now enters and leaves reset one cycle after the pin, the ports that the interface ties to the pin itself need exceptions:

.. list-table:: Reset-timing exceptions
   :header-rows: 1

   * - Signal
     - Where
     - Reset taken from
   * - ``s_axis_tready``, ``s_pause``, ``m_axis_tvalid``, ``irq``
     - ``lpps_port_side``
     - unit output ANDed with ``rst_n``
   * - ``m_tx_valid``
     - ``lpps_port_die``, ``lpps_plane_die``
     - transmitter output ANDed with ``rst_n``
   * - ``irq`` of the plane die
     - ``lpps_plane_die``
     - register block output ANDed with ``rst_n``
   * - ready, pending and decode registers of the APB handshake
     - ``lpps_csr``, ``lpps_plane_csr``
     - ``s_apb_presetn``, tied to ``rst_n``

The masks are needed in the first cycle with ``rst_n`` low, when the units still run. The handshake stays on the pin so that ``s_apb_pready`` is low from the first reset cycle and high from the second cycle after reset, while the register file behind it still holds its reset values in the first cycle after reset and leaves reset in the second. Each mask is a path from the ``rst_n`` input to an output. ``syn/lpps.sdc`` times it with both port budgets, which leaves 617 ps for the buffer tree of ``rst_n`` and one gate, and it has no exception, because these outputs must fall in the same cycle as the pin. Up to the clock tree step the reset input remains a false path (``flow/unplaced.tcl``), and that now covers the masks too.

Layout build
------------

``make synth-layout`` synthesizes the whole 4-port core in one run, so the paths between units of the layout build are seen here and nowhere else. The only ports of such a run are core ports, so the unit boundary budgets do not enter it. Where one path misses the clock by far, synthesis maps the rest of the core for the period it can reach, so a run with such a path says little about the others. Peak memory is the resident size of the run, and wall time depends on the load of the shared machine.

.. list-table:: ``make synth-layout``
   :header-rows: 1

   * - Commit
     - Cells
     - Registers
     - Area (um2)
     - Estimate (ps)
     - Worst before buffering (ps)
     - CPU (s)
     - Wall time
     - Peak memory
   * - ``5baf898``
     - 990,436
     - 237,195
     - 206,671
     - -38
     - -237
     - 308
     - 3 min 5 s
     - 2.41 GB
   * - ``425aa12``
     - 990,436
     - 237,195
     - 206,671
     - -38
     - -237
     - 211
     - 3 min 1 s
     - 2.67 GB
   * - ``d4a2cdb``
     - 1,012,969
     - 243,831
     - 203,930
     - -53
     - -291
     - 156
     - 1 min 52 s
     - 2.82 GB
   * - ``9bc382f``
     - 1,018,430
     - 248,315
     - 206,564
     - +40
     - -257
     - not recorded
     - about 17 min on a loaded machine
     - not recorded
   * - ``4cc86c6``
     - 1,018,430
     - 248,315
     - 206,564
     - +40
     - -257
     - 868
     - 10 min 14 s
     - 3.3 GB

``5baf898`` is the last run before release 1.0. The estimate of this build came down from -335 ps on ``898c551`` to between -35 and -77 ps on the commits from ``276f623`` to ``39ecaad``, through the register block decode (below) and three timing changes: the input buffer takes the dispatch result and the scheduler decisions into registers on entry, the resequencer does the same with the done strobe of the output buffer, and the egress credit unit applies a raised minimum in steps. ``5baf898`` then built the 1R1W tables from the 64x64 register file (see Layout below). ``425aa12`` has the RTL of release 1.0 and the constraints of ``1fe7ca9``, and its netlist has exactly the cell count, area and slacks of ``5baf898``. The new constraints change nothing in this run, because its ports keep their 500 ps and synthesis does not time hold. The estimate misses by 38 ps, and its latest path runs inside one slice of the egress credit unit, from ``g_out[2].u_ecred.grant_len_reg`` into ``u_store.store_room_reg``.

``d4a2cdb`` brings in the timing changes of the ingress, the input buffer, the dispatcher, the egress credit unit, the output buffer, the resequencer and the register block, and with the 1R1W tables tiled from the 128x64 register file again. Its estimate misses by 53 ps. The latest path runs from ``g_in[0].u_ing.pause_reserve_reg`` into ``g_in[3].u_ing.u_pause.pause_reg``, from one ingress slice into another, through a ripple chain of 12 full adders. ``pause_reserve_reg`` is equal in every slice from reset on, so synthesis joined the four copies into one register that drives all four slices, as it did with the admission settings before they were marked to be kept (``scale_reg``, ``headroom_reg`` and ``lossless_reg`` in ``lpps_ing``). Within one slice the pause level misses by 111 ps before buffering (``scale_reg`` into ``u_pause.pause_reg``). The worst path before buffering is the ingress header into the admission queue (-291 ps), and the egress credit store room (-194 ps) and the resequencer's byte count base (-153 ps) follow. The paths between units that miss are the scheduler decisions into the input buffer's cell store (-85 ps), the egress credit weights into the resequencer's list contexts (-26 ps) and the resequencer's first read into the free ring of the output buffer (-8 ps).

.. list-table:: Worst paths before buffering by pair of units, ``make synth-layout``
   :header-rows: 1

   * - Start
     - End
     - ``425aa12`` (ps)
     - ``d4a2cdb`` (ps)
     - Worst path on ``d4a2cdb``
   * - ``g_in.u_ing``
     - ``g_in.u_ing``
     - -133
     - -291
     - ``u_hdr.beat_first_reg`` into ``u_admit.queue_reg``
   * - ``g_out.u_ecred``
     - ``g_out.u_ecred``
     - -169
     - -194
     - ``u_store.step_min_reg`` into ``u_store.store_room_reg``
   * - ``g_out.u_reseq``
     - ``g_out.u_reseq``
     - -237
     - -153
     - ``count_bytes_reg`` into ``bytes_base_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ibuf``
     - -173
     - -113
     - cell store bank ``read_done_reg`` into ``u_read.g_plane.shift_reg``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.u_ibuf``
     - +20
     - -85
     - ``sched_valid_reg`` into the link table read register of the cell store
   * - ``g_in.g_sched.u_isch``
     - ``g_in.g_sched.u_isch``
     - -86
     - -67
     - ``class_reg`` into ``quota_reg``
   * - ``g_out.u_ecred``
     - ``g_out.u_reseq``
     - +43
     - -26
     - ``weight_reg`` into ``u_lists.g_context.more_reg``
   * - ``g_out.u_reseq``
     - ``g_out.u_reasm``
     - +53
     - -8
     - ``u_out.first_read_reg`` into the free ring count of a bank
   * - ``u_csr``
     - ``g_in.u_ing``
     - -30
     - +2
     - ``u_regs.lossless_reg`` into ``reserve_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ing``
     - -2
     - +3
     - ``u_read.leave_class_reg`` into ``u_admit.slack_reg``
   * - core inputs
     - ``g_in.u_ing``
     - -66
     - +125
     - ``s_axis_tkeep`` into ``u_hdr.beat_bcnt_reg``
   * - ``g_out.u_reasm``
     - ``g_out.u_reasm``
     - +19
     - +151
     - ``read_code_reg`` into ``cell_data_reg``
   * - core inputs
     - ``u_csr``
     - +201
     - +152
     - ``s_apb_paddr`` into ``u_regs.room_change_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_disp``
     - +38
     - +356
     - ``u_write.disp_mcast_reg`` into ``upd_offset_reg``

Every other pair of units meets before buffering on both commits. On ``d4a2cdb`` the switching planes meet with 508 ps to spare inside, 728 ps from the input buffers, 586 ps into the output buffers and 765 ps into the schedulers.

Ingress and input buffer
------------------------

The layout build of ``d4a2cdb`` missed by 53 ps because synthesis joined the four equal copies of ``pause_reserve_reg`` in ``lpps_ing`` into one, and the full build named four more paths of these two units. We changed both units without moving a cycle at their ports (``doc/architecture.rst``, Unit boundaries):

* The ingress keeps every setting per input, the reserve included. The reserve and headroom terms of the pause level are scaled from the settings as they arrive and registered, the free count is subtracted from them in four shifts side by side that the alpha code picks after the adders, and the queue counts are shifted instead of the level.
* The header registers hold the header of the beat in decision, so the queue and slack updates no longer select on the first beat. A packet's copy count is counted with its header, later beats add to the counters from registers, and a flag beside each slack tells a slack of 0, so a leave reaches the descriptor room through a one-bit select.
* Each flow of the input buffer's requester keeps its eligibility in a register, an appended head replaces the flow's head before the flow select, and a flow's pick is counted a cycle later.
* The input buffer decodes the output of a scheduler decision in two halves, so each scheduler port drives a few gates.

The tables give the paths named for these units, before buffering, on the release RTL (``aec2276``, which has the RTL of ``d4a2cdb`` in these units) and after. The runs of the layout build also show how far a run moves paths whose RTL did not change: on ``10f94cd`` the resequencer's class deficits into its output pick went from -153 to -250 ps and the input buffer's VOQ credit flags from above -113 to -300 ps, while the estimate came from -53 to -20 ps.

.. list-table:: Paths of the ingress and the input buffer, ``make synth-layout``
   :header-rows: 1

   * - Path
     - ``aec2276`` (ps)
     - ``10f94cd`` (ps)
     - ``fdd102c`` (ps)
   * - Estimate of the whole build
     - -53, ``g_in[0].u_ing.pause_reserve_reg`` into ``g_in[3].u_ing.u_pause.pause_reg``
     - -20, ``scale_reg`` into ``u_pause.pause_reg`` of one slice
     - -19, in ``lpps_ecred`` (``u_store.step_min_reg`` into ``u_store.store_room_reg``)
   * - Pause level inside one slice, into ``u_pause.pause_reg``
     - -111 (from ``scale_reg``)
     - -139 (from ``scale_reg``)
     - -120 (from ``u_pause.headroom_scaled_reg``)
   * - Header into the admission queue, ``u_hdr.beat_first_reg`` into ``u_admit.queue_reg``
     - -291
     - no longer the worst path into any queue register; the worst is -76 from ``u_admit.free_reg``
     - no longer the worst path into any queue register; the worst is -105 from ``u_admit.free_reg``
   * - Register block into the ingress
     - +2
     - -54 (``u_csr.u_regs.lossless_reg`` into ``u_pause.offset_reg``)
     - +23 (``u_csr.u_regs.lossless_reg`` into ``reserve_reg``)
   * - Input buffer into the ingress
     - +3
     - -48 (``u_read.leave_class_reg`` into ``u_admit.slack_reg``)
     - -78 (``u_read.leave_class_reg`` into ``u_admit.slack_reg``)
   * - Input scheduler into the input buffer
     - -85 (into the link table read register of the cell store)
     - +29 (into ``u_voq.g_voq.cells_reg``)
     - -30 (into ``u_voq.g_voq.cells_reg``)

On ``10f94cd`` the pause term was one register summed from the settings as they arrive, which put two adders behind the register block. The later commits split it into two registers and moved the alpha select behind the adders. On ``fdd102c`` the merged register is gone and the estimate of the whole build is set by the egress credit unit. The pause level still misses by 120 ps before buffering in the layout build, though it meets with 12 ps alone. The admission decision into the queue and slack registers (-105 ps from ``u_admit.free_reg``) and the leave from the input buffer into the slack registers (-78 ps) came out worse than on ``aec2276``, and so did the input buffer's VOQ credit flags, which are now its worst path (-340 ps from the VOQ link table through its check-bit decoder and the sequence compare, which every VOQ loads). The VOQ credit path has the RTL of ``aec2276``, and we have not found out how much of each change is the spread between runs.

.. list-table:: Units alone at full size, ``make synth UNITS=...``
   :header-rows: 1

   * - Unit and path
     - ``aec2276`` (ps)
     - After (ps)
     - Commit after
   * - ``lpps_ing`` estimate
     - +38
     - +23
     - ``fdd102c``
   * - ``lpps_ing`` pause level, into ``u_pause.pause_reg``
     - +5 (from ``scale_reg``)
     - +12 (from ``u_pause.headroom_scaled_reg``)
     - ``fdd102c``
   * - ``lpps_ing`` leave from the input buffer into ``u_admit.desc_room_reg``
     - +108 (from ``s_leave_class``)
     - +69 (from ``s_leave_dest``)
     - ``fdd102c``
   * - ``lpps_ing`` header into the admission counters
     - +74 (``u_hdr.hdr_class_reg`` into ``u_admit.queue_reg``)
     - +16 (``u_hdr.hdr_class_reg`` into ``u_admit.empty_reg``)
     - ``fdd102c``
   * - ``lpps_ing`` cells and area (um2)
     - 23,140 and 3,314
     - 28,363 and 3,864
     - ``fdd102c``
   * - ``lpps_ibuf`` estimate
     - +33
     - +6
     - ``9546d13``
   * - ``lpps_ibuf`` request append into its pick
     - -162 (``u_request.g_flow.append_hit_reg`` into ``u_request.req_len_reg``)
     - -83 (``u_request.g_flow.eligible_reg`` into ``u_request.g_flow.head_desc_reg``)
     - ``9546d13``
   * - ``lpps_ibuf`` scheduler ports into the VOQs
     - +25 (into ``cells_reg``), +64 into ``left_reg``
     - -83 (into ``cells_reg``)
     - ``9546d13``
   * - ``lpps_ibuf`` VOQ link table into ``u_voq.g_voq.credited_reg``
     - -97
     - -170
     - ``9546d13``

The input buffer's RTL is the same on ``9546d13`` and ``fdd102c``. Alone, the request loop gained 79 ps but still misses by 83 ps: the pick of 64 flows goes on through the 64-way select of the picked head into the flow registers and the link table's read address, and that select is still in one cycle. The scheduler ports into the VOQs and the VOQ credit flags came out worse alone, while the same ports meet with 29 ps in the layout build, so we cannot tell the two-half decode apart from the spread between runs. The full build showed -230 ps for the request loop, -94 ps from the input buffer into the ingress and -83 ps from the scheduler into the VOQ counts on ``d4a2cdb``. On ``4cc86c6`` the same paths give -162 ps (``u_request.g_flow.eligible_reg`` into the link table's register file), -79 ps and -23 ps, and the worst path of the input buffer is now its free count into the offer register of the write side (-269 ps, see Full build on ``4cc86c6``).

Register block decode
---------------------

The register block decodes each access in the APB setup phase and keeps the result in registers, so that ``s_apb_prdata`` and ``s_apb_pslverr`` come from registers in the access phase and no wait state is needed. That puts the decode on a path from ``s_apb_paddr``, which has 500 ps spent outside the core. Up to ``4924e0d`` the check of a ``POOL_MIN`` write summed the other three minimums of its class in that same cycle. Synthesis shared the four class checks by selecting the class from the address first, so the address ran through a mux, a carry chain and then the decode of the whole map, about 30 cells deep on ``4924e0d``. Alone at full size the block met the clock (table below), but in the layout build the path was at -518 ps before buffering on ``898c551``, and it set the estimate of the whole run (-335 ps).

We kept the setup-phase decode and took the arithmetic and the wide selects off the address:

* Each class keeps the room that the other three minimums leave it (``EBUF_CELLS`` less their sum) in a register. An accepted ``POOL_MIN`` write moves the room of every other class by the change of the written minimum, in the cycle of the write, so the setup phase of an access that follows it at once sees the new room. A ``POOL_MIN`` write is then refused by three compares of the written value, against ``LMAX``, the class's cap and its room. The class of the access is also kept one-hot from the setup phase, so the room update needs no class decode.
* The byte strobes choose between compares of the written and the kept byte lanes, instead of merging the written value ahead of the compares. A weight is refused when the written lanes and the kept lanes are both zero.
* The address is decoded page by page (``paddr[11:8]``), and each register select looks at its page and at most six further address bits. In the 32-port family ``DROP_COUNT`` spans two pages, so its select looks at ``paddr[11:9]`` and its entry at seven bits. The write data and strobes are registered in the setup phase with the decode, so every register is written from registers in the access phase.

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

Latency by unit
---------------

The 16-port and 32-port builds share their RTL, so a cycle that a unit spends for timing costs the same in both, and the 32-port build is the one that binds. An unloaded single cell waits up to seven cycles for its plane slot there instead of three, and crosses the plane in eight beats instead of four. We allocate the cycles per unit against the 32-port build, so the sum stays within the 48 cycles of the requirement in that build and at or under 40 in the 16-port build.

The allocation below follows the current pipeline of each unit (the latency budget of ``doc/architecture.rst``). Both builds add their slot wait and their beats to the same stages, and no unit takes a stage more in the 32-port build.

.. list-table:: Unloaded single-cell latency by unit, first beat accepted to first beat valid
   :header-rows: 1

   * - Unit
     - Steps
     - 16-port build
     - 32-port build
   * - ``lpps_ing``
     - ingress register, header decode, admission
     - 3
     - 3
   * - ``lpps_ibuf``
     - SECDED encode and cell write
     - 2
     - 2
   * - ``lpps_ibuf``, ``lpps_disp``
     - offer register, dispatch and sequence stamp, result registered at the input buffer
     - 4
     - 4
   * - ``lpps_ibuf``
     - flow list append and request issue
     - 2
     - 2
   * - ``lpps_ecred``
     - request, grant, grant strobe at the input
     - 3
     - 3
   * - ``lpps_isch``
     - eligibility, wait for the plane slot, decision
     - 5 (slot wait up to 3)
     - 9 (slot wait up to 7)
   * - ``lpps_ibuf``
     - cell store read with SECDED, plane input register
     - 3
     - 3
   * - ``lpps_plane``
     - crosspoint write, output pick, the cell's beats, column multiplexer
     - 7 (four beats)
     - 11 (eight beats)
   * - ``lpps_reasm``
     - gearbox, SECDED encode, egress write, context update
     - 3
     - 3
   * - ``lpps_reseq``
     - done register, readiness, class pick, egress read with SECDED, read data and output registers
     - 7
     - 7
   * - Total
     -
     - 39
     - 47

The 32-port build has one cycle left within its 48, and that cycle is the whole spare of both builds. A unit that needs another register for timing must therefore find the cycle elsewhere in the table first, even when the 16-port build alone would have room for it. ``top_latency`` measured 30.1 cycles mean and 32 at most in the 16-port build (``make test``, on ``e109d28``), so the table is a bound and not an estimate of the measured figure. Adding the eight cycles of the slot and the beats to that maximum gives about 40 for the 32-port build. The latency test of the 32-port build has not been run yet.

32-port units alone
-------------------

``make synth-32 UNITS="lpps_ing lpps_csr"`` synthesizes the two units of the 32-port family that were changed for it, each alone at full size (32 ports, 128 admission queues, 4,096 flows behind the indirect port). It was run on ``a123cc0``, in 85 s of wall time and at most 0.4 GB.

.. list-table:: Ingress and register block at 32 ports
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Area (um2)
     - Estimate (ps)
     - Worst before buffering (ps)
   * - ``lpps_ing``
     - 43,717 (6,322)
     - 6,049
     - +39 (``u_pause.reserve_reg`` into ``u_pause.pause_reg``)
     - -96.7 (``u_hdr.hdr_class_reg`` into ``u_admit.slack_reg``), 1,628 ends failing
   * - ``lpps_csr``
     - 50,396 (9,065)
     - 6,750
     - +20 (``s_ibuf_ecc_log_valid`` into ``u_errlog.error_syndrome_reg``)
     - +49.4 (``s_eseq_ecc_corr`` into ``u_errlog.corr_events_reg``)

The ingress meets the clock by the estimate, but before buffering three groups of its paths miss, all into the admission counters of 128 queues: the header into the descriptor slack (-96.7 ps), the free count into the pause level (-79.2 ps) and a leave from the input buffer into the slack (-53.4 ps). The same paths had +16 to +69 ps at 16 ports (table above, on ``fdd102c``). The lossy fit now ANDs 32 destination compares before the admission decision that selects every counter update, and that decision fans out to twice as many queues. Layout of these units at 32 ports has not been run.

Results by unit
---------------

Under the unit boundary budgets a unit that meets the clock alone also meets it at its ports inside the core, so the runs of single units at full size check each unit's side of the paths between units, and the full build checks the paths themselves (see Full build). ``make synth UNITS="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq lpps_csr"`` synthesizes the eight smaller units one after the other, and ``make synth UNITS=lpps_plane`` the plane. Area is in square micrometres and includes the SRAM macros. The slacks before buffering are split into paths to the unit's outputs (with feed-through paths from an input), from its inputs and between its own registers.

.. list-table:: Units alone at full size, commit ``d4a2cdb``
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Estimate (ps)
     - Outputs (ps)
     - Inputs (ps)
     - Registers (ps)
   * - ``lpps_ing``
     - 23,340
     - 3,303
     - +1
     - +191
     - +30
     - -39
   * - ``lpps_ibuf``
     - 203,444
     - 121,102
     - +42
     - +124
     - -27
     - -160
   * - ``lpps_disp``
     - 12,024
     - 1,763
     - +75
     - +151
     - +115
     - +92
   * - ``lpps_isch``
     - 2,935
     - 360
     - +6
     - +202
     - +97
     - +2
   * - ``lpps_ecred``
     - 22,662
     - 2,973
     - +4
     - +76
     - +62
     - -62
   * - ``lpps_reasm``
     - 31,837
     - 80,037
     - -347
     - -335
     - +134
     - -101
   * - ``lpps_reseq``
     - 103,394
     - 19,324
     - +7
     - +96
     - +396
     - -50
   * - ``lpps_csr``
     - 27,163
     - 3,598
     - +2
     - +112
     - +144
     - +77
   * - ``lpps_plane``
     - 1,007,054
     - 151,232
     - -151
     - -94
     - +167
     - +206

The eight smaller units took 1 min 18 s and 100 s of CPU together, at a peak of 1.07 GB. The plane's sources (``lpps_plane``, ``lpps_xpoint``, ``lpps_osch``, ``lpps_slot_phase``, ``lpps_rr_arb`` and ``lpps_defs.vh``) did not change from ``425aa12`` to ``d4a2cdb``, and the runs on both commits gave the same cells, area and slacks. On ``d4a2cdb`` the plane took 1 min 23 s, 146 s of CPU and 3.0 GB.

Seven of the nine units meet the clock alone by the estimate, so the boundary rule covers their side of every port. Two do not, the output buffer and the plane, and each misses at an output that is not taken straight from a register. The table gives every port that missed before buffering on the release RTL (``000b029``, the plane on ``425aa12``) and what is left of it on ``d4a2cdb``.

.. list-table:: Unit ports that miss the boundary budgets before buffering
   :header-rows: 1

   * - Unit
     - Start
     - End
     - ``000b029`` (ps)
     - ``d4a2cdb`` (ps)
   * - ``lpps_reasm``
     - read data of the link table macro
     - ``m_rd_next_bank`` to the resequencer, no register
     - -500 (``m_rd_next``)
     - -335
   * - ``lpps_reasm``
     - ``read_code_reg``, through the check-bit decode
     - ``m_rd_data`` to the resequencer
     - -656
     - meets
   * - ``lpps_reasm``
     - ``s_rd_addr`` from the resequencer
     - ``g_bank.u_free.ring_count_reg``
     - -524
     - meets
   * - ``lpps_reasm``
     - ``slot_phase``, later ``u_gearbox.write_valid_reg``
     - ``s_rd_ready``
     - -209
     - -23
   * - ``lpps_plane``
     - ``g_in.g_out.u_xpoint.cells_reg``
     - ``m_empty`` to the register block
     - -94
     - -94
   * - ``lpps_ibuf``
     - ``s_sched_class`` from the scheduler
     - ``u_voq.g_voq`` registers
     - -51
     - -27
   * - ``lpps_ibuf``
     - ``u_write.u_prefetch.read_ptr_reg``
     - ``m_disp_dest`` to the dispatcher
     - -280
     - meets
   * - ``lpps_ibuf``
     - ``u_read.leave_cell_reg``
     - ``m_free_valid`` to the ingress
     - -162
     - +124
   * - ``lpps_ibuf``
     - ``u_voq.g_voq.cells_reg``
     - ``m_plane_busy``
     - -88
     - meets
   * - ``lpps_reseq``
     - ``u_out.u_pick_fifo.read_ptr_reg``
     - ``m_rd_addr`` to the output buffer
     - -259
     - meets
   * - ``lpps_reseq``
     - ``s_rd_link_err``
     - ``m_rd_valid``, no register
     - -54
     - meets, from ``u_out.pick_count_reg`` (+96)
   * - ``lpps_ing``
     - ``u_cell_fifo.read_ptr_reg``
     - ``m_cell_dests`` to the input buffer
     - -165
     - meets
   * - ``lpps_disp``
     - ``upd_offset_reg``
     - ``m_plane_busy``
     - -75
     - meets

``m_rd_next_bank`` is the bank bit of the next cell link, read from the link table macro of the output buffer and passed on without a register. The resequencer selects the ready flag of that bank with it and counts the read, and after 300 ps in it still has 557 ps to spare on that path (into ``u_out.pick_next_reg``). So the whole path from the macro through both units takes about 635 + 760 ps before buffering, which fits in one period, but it cannot be split by the budgets of the SDC. As a normal boundary the output buffer has 300 ps for its 635 ps, and as a late boundary the resequencer has 300 ps for its 760 ps. It needs a change in the RTL, a register on the bank bit in the output buffer or a shorter path behind it in the resequencer. The latest path of the output buffer's estimate (-347 ps) is this one, and synthesis mapped the rest of the unit for a slower clock because of it, so its own free ring paths (-101 ps) may be better than shown.

Inside the units the worst paths before buffering on ``d4a2cdb`` are the flow request picks of the input buffer (``u_request.g_flow.append_hit_reg`` into ``picked_reg``, -160 ps, where the release had the append into the request counts at -345 ps), the output buffer's free ring (-101 ps), the egress credit grant into its rank (-62 ps), the resequencer's flow ready flags into its class deficits (-50 ps) and the ingress pause level (-39 ps). Apart from the output buffer, each of these units meets by the estimate.

Paths closed after ``d4a2cdb``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full build on ``d4a2cdb`` left four paths inside the units of the egress credit, the input scheduler and the dispatcher, and the output buffer broke the boundary rule on ``m_rd_next_bank``. Each was closed in the RTL, and the constraints are unchanged. The architecture document describes the changes.

.. list-table:: Paths of ``d4a2cdb`` and their changes
   :header-rows: 1

   * - Unit
     - Path on ``d4a2cdb``
     - Slack (ps)
     - Change
   * - ``lpps_ecred``
     - ``grant_plane_reg`` into ``short_reg``, full build before buffering
     - -212
     - The difference of the reserved cells of every pair of planes is kept in place of the counts, so the grant and return of a cycle go into one add per pair, and rank and shortness are compares with constants.
   * - ``lpps_isch``
     - ``primary_reg`` into ``move_cells_reg``, full build before buffering
     - -185
     - The pointers are also kept as port masks, loaded with the pointers, so the move search and the primary lookups start from registers without a decode, and the cell count of the winner is an AND-OR select.
   * - ``lpps_isch``
     - ``remaining_reg`` into ``quota_reg``, full build before buffering
     - -9.6
     - The class is chosen in the sample cycle, and every class works out its own pointer and quota update, which the chosen class takes.
   * - ``lpps_disp``
     - ``upd_offset_reg`` into ``offset_reg``, full build before buffering
     - -130
     - The group table is written a cycle after the update from a write-back register, with a second bypass, so the update loop drives two registers.
   * - ``lpps_reasm``
     - link table macro into ``m_rd_next_bank``, unit alone, estimate
     - -347
     - Flop arrays hold the bank one and two links ahead of every cell, so the bank leaves from their read registers.

``make synth UNITS="lpps_isch lpps_disp lpps_ecred lpps_reasm lpps_reseq"`` on ``31a45d1`` gives the units below, with the columns of the table of ``d4a2cdb``. All five meet by the estimate. In the output buffer ``m_rd_next_bank`` now leaves ``ahead_first_reg`` and the read registers of the bank arrays with 249 ps of its 400 ps left before buffering, and the resequencer takes it as ``s_rd_next_bank`` with 431 ps to spare. Its input paths miss before buffering by 37 ps, from ``s_rd_first`` through the bank select into the free ring count, which the estimate closes. The changed paths alone, before buffering: ``grant_plane_reg`` into ``short_reg`` +64 ps, the move search into ``move_cells_reg`` +385 ps (its latest path now starts at the credit counters), the quotas +666 ps, and the dispatcher's same-group loop into ``upd_offset_reg`` +340 ps, with the table write at +901 ps. The egress credit unit's worst register path before buffering is now a request FIFO read pointer into the store's ``delta_reg`` (-59 ps), which was -62 ps on ``d4a2cdb`` and is not one of the paths above. The resequencer's RTL did not change, and its worst register path (-55 ps, the flow ready flags into the class deficits) is the one of ``d4a2cdb``.

.. list-table:: Units alone at full size, commit ``31a45d1``
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Estimate (ps)
     - Outputs (ps)
     - Inputs (ps)
     - Registers (ps)
   * - ``lpps_isch``
     - 3,340
     - 424.6
     - +1
     - +312
     - +15
     - +324
   * - ``lpps_disp``
     - 12,248
     - 1,799.5
     - +5
     - +96
     - +40
     - +340
   * - ``lpps_ecred``
     - 22,587
     - 2,968.9
     - +5
     - +150
     - +72
     - -59
   * - ``lpps_reasm``
     - 59,632
     - 84,075.6
     - +8
     - +165
     - -37
     - +190
   * - ``lpps_reseq``
     - 103,166
     - 19,273.8
     - +8
     - +181
     - +370
     - -55

The output buffer's error log moved into ``lpps_errlog_select`` after ``31a45d1``. ``make synth UNITS=lpps_reasm`` on ``4cc86c6`` meets by the estimate with 50 ps to spare, with 59,127 cells and 84,046.3 um2, in 24 s and 0.3 GB. Every path meets before buffering: the inputs by 42.6 ps (``slot_phase`` into the read register of the ``u_before`` flop array), the outputs by 186.6 ps and the paths between its own registers by 155.4 ps. The path from ``s_rd_first`` into the free ring count, which missed by 37 ps on ``31a45d1``, has 112.7 ps. The RTL of that path did not change, and we have not traced how much of the difference is the spread between runs.

Switching plane alone
~~~~~~~~~~~~~~~~~~~~~

Every plane port other than ``clk`` and ``rst_n`` is a unit boundary, so the plane's side of its ports is covered when each output leaves a register within 300 ps and each input meets with 300 ps spent outside. The figures below hold for ``425aa12`` and ``d4a2cdb`` alike.

.. list-table:: Plane ports before buffering, ``make synth UNITS=lpps_plane``
   :header-rows: 1

   * - Port
     - Worst path
     - Slack (ps)
   * - ``m_empty``
     - ``g_in.g_out.u_xpoint.cells_reg`` of 256 crosspoints, through the reduction of all of them
     - -94
   * - ``m_data``
     - ``g_osch.u_osch.data_reg``
     - +192
   * - ``m_hdr``
     - ``g_osch.u_osch.hdr_reg``
     - +193
   * - ``m_valid``
     - ``g_osch.u_osch.valid_reg``
     - +199
   * - ``m_credit``
     - ``g_osch.u_osch.credit_reg``
     - +209
   * - ``m_sop``
     - ``g_osch.u_osch.sop_reg``
     - +213
   * - ``s_sop``
     - ``g_osch.u_osch.select_index_reg``
     - +167
   * - ``s_valid``
     - ``g_osch.u_osch.select_index_reg``
     - +184
   * - ``s_hdr``
     - ``g_osch.u_osch.select_index_reg``
     - +239
   * - ``s_data``
     - crosspoint words, no endpoint below +311
     - above +311

Every data, header and credit output comes from a register of the output scheduler with at least 192 ps of its 300 ps left, and every input meets with 300 ps spent outside, so those ports are covered. The plane empty flag is not. ``m_empty`` is the reduction of the occupancy of all 256 crosspoints and the idle flags of the 16 output schedulers, it misses its 300 ps by 94 ps before buffering, and it sets the estimate of the run (-151 ps, latest path ``cells_reg`` into ``m_empty``). Because that one path misses by far, synthesis mapped the rest of the plane for a slower clock, so the other figures of this run are pessimistic. The register block reads the flag (``s_plane_empty``) in the same cycle as the busy flags of the dispatchers, input buffers and output buffers to decide that a drained plane is idle. A register on the flag in the plane alone would put it one cycle behind those busy flags, so a copy that moves from an input buffer into the plane could go unseen for a cycle. The flag needs either a register that keeps it in step with the busy flags, or a late boundary, where the register block takes ``s_plane_empty`` into its drain state through at most 300 ps.

The rows inside the plane meet before buffering: the output scheduler's own paths with 206 ps to spare, the crosspoints into the schedulers with 492 ps, and the input rows into the crosspoints with 580 ps.

Full build
----------

``make synth`` maps each of the eight repeated units once, the switching plane included, and times the whole core with them. On ``d4a2cdb`` it finished (``SYNTH_THREADS=4 make synth``). The estimate covers the paths inside each unit only, since synthesis does not know the slack of paths across the borders of kept modules in a design of this size, and the timing before buffering crosses them. Area includes the SRAM macros and the four planes.

.. list-table:: ``make synth``, full build
   :header-rows: 1

   * - Commit
     - Planes
     - Cells
     - Registers
     - Area (um2)
     - Estimate (ps)
     - Worst before buffering (ps)
     - CPU (s)
     - Wall time
     - Peak memory
   * - ``25c46e3``
     - black boxes
     - 6,585,539
     - 1,308,307
     - 3,675,340
     - -78
     - -423
     - 1,900
     - 32 min 34 s
     - 5.6 GB
   * - ``d4a2cdb``
     - kept apart
     - 10,958,474
     - 2,501,807
     - 4,320,121
     - -54
     - -401
     - 1,629
     - 12 min 25 s
     - 9.7 GB
   * - ``4cc86c6``
     - kept apart
     - 11,449,389
     - 2,629,183
     - 4,394,249
     - -30
     - -269
     - 3,181
     - 30 min 31 s
     - 9.2 GB
   * - ``40655a8``
     - kept apart
     - 11,463,935
     - 2,630,484
     - 4,396,742
     - -59
     - -361
     - 1,751
     - 18 min 20 s
     - 9.2 GB

The latest path of the estimate on ``d4a2cdb`` runs inside ``lpps_ibuf``, from ``u_write.disp_len_reg`` to its output ``m_disp_len``, and so does that of ``40655a8``, a plain ``make synth`` on a fresh clone beside layout runs, whose worst path before buffering lies inside ``lpps_ibuf`` too (``u_cell_store.g_bank[1].u_pool.popped_reg`` into a read row register of the other bank). Its peak memory is the resident size from GNU time. On the release RTL the same run was stopped twice when the available memory of the shared machine fell below 2 GB, at 8.8 GB after 4 min 41 s (``425aa12``, sampled every 20 s) and at 7.5 GB after 8 min 25 s (``000b029``). Both were still growing, because the front end elaborates all four planes, 1,024 crosspoints, before each unit is mapped once. So the full build needs about 10 GB, and on a shared machine it can only be run while that much is free.

.. list-table:: Worst paths before buffering by pair of units, ``make synth`` on ``d4a2cdb``
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Worst path
   * - ``rst_n``
     - ``u_csr``
     - -401
     - into ``u_csr.select_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ibuf``
     - -230
     - ``u_request.g_flow.append_hit_reg`` into ``u_request.g_flow.picked_reg``
   * - ``g_out.u_ecred``
     - ``g_out.u_ecred``
     - -212
     - ``grant_plane_reg`` into ``short_reg``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.g_sched.u_isch``
     - -185
     - ``primary_reg`` into ``move_cells_reg``
   * - ``g_in.u_ing``
     - ``g_in.u_ing``
     - -176
     - ``u_admit.free_reg`` into ``u_admit.slack_reg``
   * - ``g_in.u_disp``
     - ``g_in.u_disp``
     - -130
     - ``upd_offset_reg`` into ``offset_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ing``
     - -94
     - ``u_read.leave_dest_reg`` into ``u_admit.desc_room_reg``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.u_ibuf``
     - -83
     - ``sched_valid_reg`` into ``u_voq.g_voq.left_reg``
   * - ``g_out.u_reseq``
     - ``g_out.u_reseq``
     - -76
     - ``u_lists.g_flow.ready_reg`` into ``u_sched.g_class.deficit_reg``
   * - ``g_out.u_reasm``
     - ``g_out.u_reasm``
     - -48
     - link table macro into ``g_bank.u_free.count_reg``
   * - ``u_csr``
     - core outputs
     - -32
     - ``class_reg`` into ``s_apb_prdata``
   * - ``g_out.u_ecred``
     - ``g_in.u_ibuf``
     - +24
     - ``grant_input_reg`` into ``u_voq.g_voq.credited_reg``
   * - ``g_plane.u_plane``
     - ``g_plane.u_plane``
     - +105
     - ``g_osch.u_osch.select_index_reg`` into ``g_osch.u_osch.data_reg``
   * - ``g_in.u_ibuf``
     - ``g_plane.u_plane``
     - +252
     - ``u_read.g_plane.beat_reg`` into ``g_osch.u_osch.select_index_reg``
   * - ``g_out.u_reasm``
     - ``g_out.u_reseq``
     - +341
     - link table macro into ``u_out.committed_reg``
   * - ``g_plane.u_plane``
     - ``g_out.u_reasm``
     - +675
     - ``g_osch.u_osch.valid_reg`` into the gearbox
   * - ``g_plane.u_plane``
     - ``u_csr``
     - +726
     - ``g_osch.u_osch.active_reg`` into ``u_errlog.irq_reg``

Every other pair of units meets before buffering. The planes meet inside and at both ends, and the two paths that miss the boundary budgets in the runs of single units meet here, because a path between units has the whole period: the plane empty flag into the register block, and the bank bit of the next link from the output buffer into the resequencer (+341 ps). The reset input is the worst path before buffering because the register block is mapped with the top here, not alone, and takes the reset from the top's net before any buffer tree. The same input reaches the kept units with at least 38 ps to spare. Paths inside a unit come out worse here than in the run of the unit alone (the dispatcher's offsets at -130 ps against +92 ps), while the estimate, which includes buffering, misses by 54 ps.

Full build on ``4cc86c6``
~~~~~~~~~~~~~~~~~~~~~~~~~

``SYNTH_THREADS=3 make synth`` on ``4cc86c6`` has every timing change of this version. It ran alone with the layout runs finished, on the shared machine at a load average of about 30, and its memory was sampled every 10 s with the run to be stopped below 2 GB available, which did not happen. The estimate misses by 30 ps, against 54 ps on ``d4a2cdb``. The estimate lists 16 variants of the input buffer, 4 of the input scheduler and 4 of the plane, one for each set of parameters, so those units were mapped once per variant rather than once.

The latest paths of the estimate are unit outputs that leave a register through one inverter: ``m_disp_dest`` (-30 ps) and the error log outputs ``m_ecc_log_*`` (-24 to -29 ps) of the input buffer, its ``m_voq_ready`` (-28 ps) and ``m_grant_input`` of the egress credit unit (-27 ps). In this run the estimate needs these outputs 94 to 122 ps after the clock edge, where the register alone takes 90 to 119 ps, Alone at full size on ``4cc86c6`` (``make synth UNITS="lpps_ecred lpps_ibuf"``, 1 min 11 s, 0.85 GB) both units meet by the estimate, the egress credit unit with 5 ps and the input buffer with 6 ps to spare, their outputs are needed 351 to 367 ps after the edge, and before buffering the outputs meet with 150 ps and 200 ps. The estimate gives both runs the same clock tree (182 ps and 250 ps), so the 250 ps by which the full build moves the outputs earlier do not come from the tree. How the run sets those times is traced in Unit boundaries in a whole-core run below. A register in the RTL cannot shorten a path that is already one register and one inverter, so no RTL change was tried for them. At the top the settings register ``u_csr.u_regs.lossless_reg``, which drives all 16 ingress slices, misses by 20 ps into ``cfg_lossless``, and ``rst_n`` into the resequencers by 19 ps.

.. list-table:: Worst paths before buffering by pair of units, ``make synth`` on ``d4a2cdb`` and ``4cc86c6``
   :header-rows: 1

   * - Start
     - End
     - ``d4a2cdb`` (ps)
     - ``4cc86c6`` (ps)
     - Worst path on ``4cc86c6``
   * - core inputs
     - ``u_csr``
     - -401 (``rst_n``)
     - -74
     - ``s_apb_paddr`` into ``u_regs.room_change_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ibuf``
     - -230
     - -269
     - ``u_cell_store.g_bank.u_pool.free_count_reg`` into ``u_write.offer_write_reg``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.g_sched.u_isch``
     - -185
     - -186
     - ``quota_reg`` into ``quota_reg``
   * - ``g_out.u_ecred``
     - ``g_out.u_ecred``
     - -212
     - -172
     - ``u_store.step_min_reg`` into ``u_store.headroom_reg``
   * - ``u_csr``
     - ``g_in.u_ing``
     - meets
     - -157
     - ``u_regs.headroom_reg`` into ``u_pause.reserve_reg``
   * - ``g_in.u_ing``
     - ``g_in.u_ing``
     - -176
     - -124
     - ``u_hdr.hdr_class_reg`` into ``u_admit.empty_reg``
   * - ``g_out.u_reseq``
     - ``g_out.u_reseq``
     - -76
     - -111
     - ``u_sched.weight_reg`` into ``u_lists.class_ready_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_ing``
     - -94
     - -79
     - ``u_read.leave_class_reg`` into ``u_admit.queue_reg``
   * - ``u_csr``
     - ``u_csr``
     - meets
     - -45
     - ``u_errlog.corr_events_reg`` into ``u_counters.ecc_corr_count_reg``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.u_ibuf``
     - -83
     - -23
     - ``sched_dest_reg`` into ``u_voq.g_voq.left_reg``
   * - core inputs
     - ``g_in.u_ing``
     - meets
     - -19
     - ``s_axis_tuser`` into ``u_hdr.hdr_fanout_reg``
   * - ``u_csr``
     - core outputs
     - -32
     - +20
     - ``class_reg`` into ``s_apb_prdata``
   * - ``g_out.u_reasm``
     - ``g_out.u_reasm``
     - -48
     - +21
     - ``u_gearbox.write_valid_reg`` into the free ring count
   * - ``g_in.u_disp``
     - ``g_in.u_disp``
     - -130
     - +203
     - ``upd_len_reg`` into ``back_offset_reg``

Every other pair of units meets before buffering on ``4cc86c6``. The register block into the ingress is new in this list. The ingress now scales the reserve and headroom settings as they arrive, and in the full build the register block is mapped with the top and its settings registers drive all 16 slices with no buffer tree before buffering. The planes meet inside (+127 ps), from the input buffers (+219 ps) and into the output buffers (+764 ps).

To take that fan-out off the settings registers, every ingress slice now registers ``CLASS_CFG`` (lossless flag, alpha code and headroom) on entry, in ``lossless_setting_reg``, ``alpha_setting_reg`` and ``headroom_setting_reg``, which are marked to be kept like ``scale_reg`` so that synthesis does not join the 16 copies. The register block's net then drives only these flops, and the adders of the reserve and the pause levels start from a register of their own slice. The alpha code is copied with the other two fields because all three come from one register, so a write that changes several fields reaches the ingress in one cycle. Class settings now apply one cycle later, to first beats accepted from ``t + 2`` (``doc/interface.rst``, Admission). The copies load in reset as well, so they hold the reset values after the two reset cycles that the interface requires. The full build has not been synthesized with this change, so its effect on the 20 to 26 ps misses is not measured.

Unit boundaries in a whole-core run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budgets of ``syn/lpps.sdc`` are port delays, so they bind only at the ports of the module being synthesized. When a unit is synthesized alone those are its own ports. When the whole core is synthesized with the repeated units kept apart, the ports of a kept unit are pins inside the top, and no constraint reaches them. Synthesis then splits every path between two kept units by itself, in these runs in proportion to the depth of logic on each side, and maps each kept unit once for the tightest split over all its places. The synthesis script writes the split that each kept unit was given to ``borders.txt`` and the whole paths through chosen unit pins to ``through.txt`` (``tools/README.rst``).

An output that leaves a register through one inverter has a depth of one, while the receiving unit has 10 to 20 cells behind the input, so the split leaves the sender about a fifteenth of the period. In a run of the unit alone the same output has 400 ps. This is where the whole-core misses at ``m_disp_dest``, ``m_disp_len``, ``m_voq_ready`` and ``m_ecc_log_*`` of ``lpps_ibuf`` and ``m_grant_input`` of ``lpps_ecred`` come from.

The runs behind this section are listed below. Each core is compared with its units alone at the same sizes.

.. list-table:: Runs for the boundary study, RTL and constraints of ``82a437e``
   :header-rows: 1

   * - Run
     - Result
     - Time and memory
   * - ``SYNTH_THREADS=3 make synth-die DIE=lpps_port_die``, with ``SYNTH_THROUGH`` on the grant and dispatch ports of port 0
     - 8,469,594 cells, estimate misses by 42 ps, latest path ``u_write.disp_len_reg[3]`` to ``m_disp_len[3]`` of the input buffer
     - 11 min 26 s, 7.4 GB
   * - ``make synth UNITS="lpps_ibuf lpps_disp lpps_ecred"`` (full size, in two runs)
     - all three meet by the estimate (+6, +5 and +5 ps)
     - 1 min 34 s and 0.68 GB for the first two
   * - ``SYNTH_APART="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_plane lpps_ecred lpps_reasm lpps_reseq" make synth-layout``, the layout build kept apart as ``make synth`` keeps its units
     - 1,049,373 cells, estimate misses by 105 ps
     - 2 min 1 s, 1.26 GB
   * - ``make synth-layout UNITS="lpps_ibuf lpps_disp lpps_ecred"``
     - all three meet by the estimate (+4, +46 and +8 ps)
     - 19 s, 0.42 GB

The full build (``make synth``) was not run, because the shared machine did not have its 10 GB free. The port die keeps the same units apart and shows the same paths. Its script stopped with an error after it had written its summary and every report, because the script file was changed while the run was going, so that run ended with exit status 2.

Both kept-apart runs give the input buffer about 110 to 125 ps for these outputs and the dispatcher its inputs at the same times, where the budget is 400 ps. The estimate of the port die needs ``m_disp_len`` at 124.9 ps (-42.1 ps), ``m_disp_dest`` at 109.4 ps (-23.8 ps) and ``m_grant_input`` at 94.6 ps (-29.0 ps), and in the layout build ``m_disp_dest`` at 109.3 ps and ``m_grant_input`` at 95.1 ps. Alone, the outputs of both units are needed 354 to 367 ps after the edge.

.. list-table:: Time to the boundary from ``borders.txt`` (ps after the clock edge)
   :header-rows: 1

   * - Boundary
     - Port die, kept apart
     - Layout build, kept apart
     - Unit alone, ``syn/lpps.sdc``
   * - ``m_disp_dest`` of ``lpps_ibuf`` into ``s_req_dest`` of ``lpps_disp``
     - 108
     - 108 to 136
     - 400
   * - ``m_disp_len`` into ``s_req_len``
     - 125
     - 125
     - 400
   * - ``m_voq_ready`` of ``lpps_ibuf``
     - 121
     - 125 to 126
     - 400
   * - ``m_ecc_log_kind`` of ``lpps_ibuf``
     - 111
     - 111 to 206
     - 400
   * - ``m_grant_input`` of ``lpps_ecred``
     - 142
     - 128
     - 400
   * - ``s_grant`` of ``lpps_ibuf``, behind the grant crossbar
     - 349
     - 346
     - 400

The next two tables split a path across each kind of boundary, timed before buffering. From the input buffer into the dispatcher the two units are joined by a bare wire. The run of the dispatcher alone names only the worst input path into each register, so its row is the worst path from any input into ``upd_offset_reg[3]``, which bounds the path from ``s_req_dests``.

.. list-table:: From ``u_write.disp_dests_reg[2]`` of ``g_in[0].u_ibuf`` through ``m_disp_dests`` into ``upd_offset_reg[3]`` of ``g_in[0].u_disp``, layout build (ps)
   :header-rows: 1

   * - Part
     - Kept apart in the core
     - Unit alone
   * - Sender, register and inverter to the port
     - 107.0 (86.1 and 20.9)
     - 112.4 (85.3 and 27.2, ``m_disp_len[1]``)
   * - Top-level net
     - no cell, its 2.8 fF are in the inverter above
     - none
   * - Receiver, port to register
     - 1,304.8 (15 cells)
     - 1,049.7 at most
   * - Slack
     - +194.3 for the whole path
     - +287.6 to the sender port, +157.0 from the receiver port

The grant from the egress credit unit passes the grant crossbar of ``lpps_port_side`` (the compare of ``grant_input`` with the input number) before it reaches the input buffer as ``s_grant``. That logic belongs to the top, and neither budget has room for it.

.. list-table:: From ``grant_input_reg[2]`` of ``g_out[0].u_ecred`` through the grant crossbar into ``u_voq.g_voq[1].credited_reg`` of ``g_in[4].u_ibuf``, port die at full size (ps)
   :header-rows: 1

   * - Part
     - Kept apart in the core
     - Unit alone
   * - Sender, register, inverter and buffer to the port
     - 180.7 (81.3, 41.7 and 57.8)
     - 163.6 (88.8, 39.8 and 35.0, ``m_grant_input[4]``)
   * - Top-level logic, the grant crossbar
     - 133.0 (three cells)
     - none
   * - Receiver, ``s_grant`` to the register
     - 1,091.4 (22 cells)
     - 1,216.6 (-10.5 ps against the budget, port 0)
   * - Slack
     - +201.0 for the whole path
     - +236.4 to the sender port

Between the input buffer and the dispatcher the top-level net takes no time of its own. It is a wire from the inverter of the input buffer to the first gate of the dispatcher in the same slice, and its load is part of the inverter delay. The sender is the same in both runs. The difference lies in the receiver, which in the core gets its inputs at 108 to 136 ps instead of 400 ps. It is therefore mapped for about 1,480 ps of input logic rather than 1,217 ps, and it spends about 255 ps of the difference on area (3,300 cells and 470.7 um2 in the core, 3,340 cells and 474.6 um2 alone). The input buffer is left to meet 108 to 136 ps with a register and an inverter of 107 to 167 ps, and that is the miss of the estimate. The whole path still meets by 194 ps before buffering in the layout build, and in the port die the worst path from the input buffer into the dispatcher of port 0 meets by 137 ps (``u_write.disp_mcast_reg`` into ``upd_offset_reg[12]``).

So the receiving unit is mapped differently in context, and the top-level nets are not the cause. The misses at these unit outputs are misses against the split that synthesis chose, not against a real path. A wire allowance in ``syn/lpps.sdc`` would not move them, because the constraints do not reach the pins of kept units. The fix is to sign off bottom-up (next section).

The grant path is the one boundary here with logic of the top between the two units. In the port die that logic takes 133 ps, and the path meets only because synthesis split it differently from the budgets. Under the budgets alone, the 400 ps of the egress credit unit and the 1,217 ps of the input buffer leave nothing for the crossbar, and before buffering the input buffer alone already misses at ``s_grant`` by up to 47.2 ps, although it meets by the estimate. The receiving side that would need a register, or a budget of its own in ``syn/lpps.sdc``, is therefore ``s_grant`` of ``lpps_ibuf``. No RTL or constraint was changed for it.

Note that the kept-apart layout build misses by 105 ps by the estimate on a path inside ``lpps_ing`` (``u_pause.reserve_reg`` into ``u_pause.pause_reg`` of ``g_in[2]``), which the flat run of the same build meets. We have not traced that path.

Bottom-up sign-off
~~~~~~~~~~~~~~~~~~

``SYNTH_BOTTOM_UP=1`` with ``make synth``, ``make synth-die`` or ``make synth-layout`` (and the ``SYNTH_APART`` list of that build) signs the core off from its units. The top is first mapped with every kept unit as a black box, one box for each set of parameters with which the top places it. Each box is then synthesized alone with those parameters against the unit budgets of ``syn/lpps.sdc``, in ``units/<unit>__<hash>/`` below the folder of the top. Last, the top netlist and all unit netlists are read back, the unit netlists are held fixed, and synthesis builds buffer trees on the nets between them before it times the whole core with the same SDC (see Buffering the top below). Each unit keeps the estimate of its own run, and the whole core gets an estimate of its own.

The runs in the next two tables were made before the top was buffered, when the last step only read the netlists as they were written and timed them. That timing had no estimate of layout and no buffer tree on any net of the top.

The first run of it is on the layout build (``SYNTH_THREADS=1 SYNTH_BOTTOM_UP=1 SYNTH_APART="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_plane lpps_ecred lpps_reasm lpps_reseq" make synth-layout``, with the script of ``e56c995``), in 2 min 9 s and 1.43 GB. It mapped 26 boxes (four each of the ingress, the input buffer, the input scheduler, the plane, the output buffer and the resequencer, one dispatcher and one egress credit unit), and every one of them meets by its estimate, with 1 ps to spare at least.

.. list-table:: Worst path before buffering between units, bottom-up layout build (ps)
   :header-rows: 1

   * - Start
     - End
     - Slack
     - Worst path
   * - ``u_csr``
     - ``g_in.u_ing``
     - -225.4
     - ``u_regs.lossless_reg`` into ``u_pause.reserve_reg``
   * - ``g_in.u_slot_phase``
     - ``g_in.g_sched.u_isch``
     - +6.2
     - ``phase_reg`` into ``remaining_reg``
   * - ``u_csr``
     - core outputs
     - +25.0
     - ``class_reg`` into ``s_apb_prdata``
   * - ``g_in.g_sched.u_isch``
     - ``g_in.u_ibuf``
     - +62.2
     - ``sched_dest_reg`` into the link table read register

Every other pair meets by 87 ps or more. The one miss is the register block, which is part of the top in this flow, into the pause terms of every ingress slice, as in the full build. Paths from ``rst_n`` show up to -3,490 ps in this timing, because the reset net of the top has no buffer tree before layout, so they are left out of the table. The table was taken from ``from_registers.txt`` by the instance at each end, because ``summary.txt`` groups every unit of the port side under ``u_port_side`` in this build.

The port die was signed off the same way (``SYNTH_THREADS=3 SYNTH_BOTTOM_UP=1 make synth-die DIE=lpps_port_die`` with the script of ``c720b6f``). Its first try stopped at the link receiver, whose parameter ``RELEASE_PHASE`` is a binary number that the script did not yet read, and the rerun reused the 38 unit netlists that were finished (``SYNTH_REUSE_UNITS=1``). The rerun took 6 min 52 s, 579 s of CPU time and 9.1 GB at its peak. All 78 boxes meet by their own estimates (16 each of the ingress, the input buffer, the output buffer and the resequencer, four input schedulers, four of each link endpoint, one dispatcher and one egress credit unit).

.. list-table:: Worst path before buffering between units, port die, kept apart (``make synth-die``) and bottom-up (ps)
   :header-rows: 1

   * - Start
     - End
     - Kept apart
     - Bottom-up
     - Worst bottom-up path
   * - ``u_csr``
     - ``g_in.u_ing``
     - -274.1
     - -1,955.2
     - ``u_regs.lossless_reg`` into ``u_pause.reserve_reg``
   * - ``g_in.u_ibuf``
     - ``g_out.u_ecred``
     - not named
     - -579.3
     - ``u_request.req_plane_reg`` into a request FIFO entry
   * - ``u_csr``
     - ``g_out.u_ecred``
     - not named
     - -490.0
     - ``u_regs.pool_min_reg`` into ``u_store.headroom_reg``
   * - ``u_csr``
     - core outputs
     - +43.2
     - -236.1
     - ``u_regs.headroom_reg`` into ``s_apb_prdata``
   * - ``g_out.u_ecred``
     - ``g_in.u_ibuf``
     - +96.6
     - +31.4
     - ``grant_valid_reg`` through the grant crossbar into ``credited_reg``
   * - ``g_in.u_ibuf``
     - ``g_in.u_disp``
     - +135.4
     - +42.5
     - ``u_write.disp_class_reg`` into ``upd_offset_reg``

Each report names the worst path of every endpoint only, so a pair that is not named had no endpoint whose worst path ran on it. Both boundaries that set the estimate of the kept-apart runs, the dispatch outputs and the grant, meet bottom-up. The misses of these runs all lie on nets that one register or port drives into many units: the settings of the register block into all 16 ingress slices and all 16 egress credit units, the request of each input buffer into all 16 egress credit units, and ``rst_n``. Such a net had no buffer tree, because the top is mapped around boxes whose pins carry no load and each unit alone leaves the buffers at its inputs to layout.

Buffering the top
^^^^^^^^^^^^^^^^^

The last step now reads the top netlist and the unit netlists back as sources, keeps each box as a module of its own and puts every unit instance under ``dont_touch``. Synthesis then runs once more over the whole core with the settings and the SDC of the unit runs. It keeps every cell that a netlist places, so no cell of a unit or of the top is mapped again or resized, and what it adds are buffer and inverter trees. We could not keep those trees to the nets of the top alone. Synthesis also adds buffers and inverters on nets inside the units (1 to 314 cells per unit module on the layout build), and when every net inside a unit is put under ``dont_touch`` as well, its estimate misses by 573 ps, because the trees that each unit run left to layout can then not be built. That option is kept for a check of the boundaries (``tools/README.rst``), and the sign-off below uses the first form. On the same unit netlists (``SYNTH_KEEP_UNIT_NETS=1 SYNTH_REUSE_UNITS=1 SYNTH_BOTTOM_UP=1 make synth-layout`` on ``385cc0a``, one thread, 7 min 11 s and 3.4 GB) it gave the same picture at the boundaries: the input scheduler into the input buffer +89.5 ps, ``rst_n`` into the units +218.1 ps at worst and ``rst_n`` into the register block -246.5 ps. The unit ports are inner pins in this run, so the unit budgets do not bind there, and the reports give the slack of every whole path from register to register.

The layout build was run on ``385cc0a`` with ``SYNTH_THREADS=2 SYNTH_BOTTOM_UP=1 SYNTH_APART="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_plane lpps_ecred lpps_reasm lpps_reseq" make synth-layout``, pinned to four cores beside other work, in 6 min 55 s of wall time, 243 s of CPU time and 2.14 GB at its peak. The buffering step alone took 101 s of CPU time and 2.09 GB. It mapped the same 26 boxes as the first run, and every one meets by its own estimate (the input schedulers by 1 to 42 ps, the input buffers by 4 ps, the egress credit unit by 8 ps, the resequencers by 11 ps, the dispatcher by 19 ps, the ingress slices by 40 ps, the output buffers by 52 ps and the planes by 3 to 201 ps).

.. list-table:: Bottom-up layout build with the top buffered, ``make synth-layout`` on ``385cc0a``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, area
     - 1,031,316 cells, 251,127 registers, 207,379.8 um2
   * - Estimate of the whole core
     - -17 ps, from ``grant_valid_reg[0]`` of ``g_out[3].u_ecred`` into the count of one of its request FIFOs
   * - Worst path between two units
     - +88.4 ps, ``sched_dest_reg`` of an input scheduler into the link table read register of its input buffer
   * - Register block settings into the ingress slices
     - +1,431.5 ps (-225.4 ps before the top was buffered)
   * - Register block settings into the egress credit units
     - +1,152.9 ps
   * - Input buffer requests into the egress credit units
     - +955.6 ps
   * - Grant of the egress credit units into the input buffers
     - +596.3 ps
   * - ``rst_n`` into the units
     - +216.1 ps at worst (dispatcher), against -3,486.8 ps before buffering on the same RTL
   * - ``rst_n`` into the register block
     - -280.9 ps, 158 endpoints
   * - Worst paths inside a unit
     - -230.9 ps (input buffer), -203.7 ps (egress credit unit), -193.6 ps (resequencer), -160.2 ps (ingress), -27.5 ps (output buffer)

Every path between two units meets, and so does every path from ``rst_n`` into a unit. The settings, the requests and ``rst_n`` now get trees at the top, and they meet with hundreds of picoseconds to spare. The paths inside a unit are timed with the unit's own nets as its run wrote them, without the trees that it left to layout, so they show the misses before buffering that the unit run shows too. Each unit meets by its own estimate, which counts those trees.

The one miss outside the units is ``rst_n`` into the register block, which is part of the top. The pin arrives at 500 ps as a core input, masks the APB ready (``ready = ready_reg && rst_n``), and the ready enters the access decode and the write enable of every register of the block. On the way the nets fan out to 48, 79, 62 and 42 pins with no tree, because synthesis leaves trees with time to spare to layout and counts them as built in its estimate. The estimate of the top does not list these paths, so we take them to meet after layout, but no run has shown it. We did not change this RTL, because the reset distribution is being reworked (see below).

The estimate of the whole core misses by 17 ps on a path inside the egress credit unit, from its grant flag through the pending sums and the class grant into the pop of a request FIFO. The unit alone meets that path by 8 ps. The cells are the same in both runs, so the 25 ps come from the longer wires that the estimate gives a core of a million cells, which synthesis reports as within the 3% by which layouts part from its estimate. The path lies in the grant decision of the credit loop, so a register there costs a cycle of the loop, and we have not changed it. The estimate also lists, for the top, slacks at the pins of the kept units (-98.1 ps at ``cfg_weight`` of an input scheduler, -88.7 ps at ``rst_n`` of the units). They are times against synthesis's own split of each boundary, as in Unit boundaries in a whole-core run, and the whole paths through those pins meet by +649.3 ps and +216.1 ps.

Reset timing as it is
^^^^^^^^^^^^^^^^^^^^^

Today ``rst_n`` reaches every register with a reset in the core, and in the layout build 32,525 endpoints have their latest input path from it, so it is the widest net of the top. Once buffered it meets into every unit, with the dispatcher last at +216.1 ps. A reset register per unit will make the pin drive one register for each unit instance (53 in the layout build if the slot phase counters and the register block get one each) together with the APB handshake of the register block, and each unit will then take its reset from its own register with a full cycle, less that register's tree. The pin's own tree will be much smaller, and the 500 ps that a core input gives it will matter only for the handshake and for outputs that are gated with the pin. The path from ``rst_n`` into the access decode of the register block stays, because the ready must still fall with the pin.

Port die and full build
^^^^^^^^^^^^^^^^^^^^^^^

The port die was run bottom-up on ``385cc0a`` (``SYNTH_THREADS=2 SYNTH_BOTTOM_UP=1 make synth-die DIE=lpps_port_die``), with a memory watch that stops the run when the shared machine runs short. Two tries were stopped that way while other work held the memory, and each rerun reused the unit netlists that were finished (``SYNTH_REUSE_UNITS=1``). All 78 units meet alone by their own estimates.

.. list-table:: Units of the port die synthesized alone, ``make synth-die DIE=lpps_port_die`` bottom-up on ``385cc0a``
   :header-rows: 1

   * - Unit
     - Boxes
     - Cells of one box
     - Estimate (ps)
   * - ``lpps_ibuf``
     - 16
     - 206,714
     - +6
   * - ``lpps_ing``
     - 16
     - 28,479
     - +26
   * - ``lpps_reasm``
     - 16
     - 59,127
     - +50
   * - ``lpps_reseq``
     - 16
     - 103,166
     - +8
   * - ``lpps_isch``
     - 4
     - 3,783 to 3,857
     - 0 to +14
   * - ``lpps_link_rx``
     - 4
     - 8,211 to 8,387
     - +30 to +51
   * - ``lpps_link_tx``
     - 4
     - 7,915 to 8,068
     - +28 to +53
   * - ``lpps_disp``
     - 1
     - 12,248
     - +5
   * - ``lpps_ecred``
     - 1
     - 22,587
     - +5

The buffering step of the port die did not give a result. It built the trees over 8,257,295 cells, but its estimate covers only the paths inside each unit at this size, and it put the latest of them at -818 ps, from the input buffer's ``s_cell_data`` into its skid register, against the split of the boundary that it chose itself. It then ran out of memory under the 14 GiB address space limit that we set to protect the shared machine, before it wrote any report of the whole core (13.1 GB resident at its peak, 19 min 47 s and 1,514 s of CPU time for the last try with its 13 remaining units). So the paths between units of the port die, and its broadcast nets (the settings into 16 ingress slices and 16 egress credit units, the requests of each input buffer into 16 egress credit units, and ``rst_n``), have not been timed with trees. The layout build shows the same kinds of net meeting by hundreds of picoseconds with four slices, but no run has shown it with 16.

The full build with the planes (``SYNTH_BOTTOM_UP=1 make synth``) was not run. It has about 11.4 million cells, so its buffering step would need more memory than that of the port die, which ran out at 14 GiB. No run shows that the full build or the port die meets 600 MHz.

Tables of the 32-port build
---------------------------

The sizes below follow from the parameters of the 32-port build (32 ports, eight planes, 2,048-cell egress buffers, 1,024 contexts per output) and the RAM wrappers, which keep a table of up to 4,096 bits in flops and put a larger one in macros, with SECDED check bits where the wrapper adds them. They are counted from the RTL, not read from a synthesis run.

Plane and output side
~~~~~~~~~~~~~~~~~~~~~

Every crosspoint keeps its two cells in flops, because the output scheduler reads a word in the cycle it picks the cell and the next cell can land in a half in the cycle its last word is read. The crosspoints are therefore the largest flop count of the build, eight times that of the 16-port build. The completed-packet lists of the resequencer stay in flops as well, because a pop can come in any cycle and an append that meets the pop of the last entry must become the head at once. The assembly fields of the output buffer are read and written only in their plane's phase, eight cycles apart, so they sit in register files.

.. list-table:: Tables of one plane
   :header-rows: 1

   * - Table
     - Size
     - Bits
     - Place
   * - Crosspoint words, headers, fill count and half pointers
     - 1,024 crosspoints x (16 x 64 + 2 x 41 + 4)
     - 1,136,640
     - flops
   * - Output scheduler state (pointer mask, selected input, credits, output register)
     - 32 x 209
     - 6,688
     - flops

.. list-table:: Tables of one output
   :header-rows: 1

   * - Unit
     - Table
     - Words x bits
     - Place
   * - ``lpps_ecred``
     - request FIFOs, one per (class, input)
     - 128 x 4 x 11
     - flops
   * - ``lpps_reasm``
     - cell store, two banks
     - 2 x 1,024 x 523
     - single-port SRAM macros
   * - ``lpps_reasm``
     - free rings, one per bank
     - 2 x 1,024 x 15 (10 and check bits)
     - register files
   * - ``lpps_reasm``
     - assembly context: first and last cell, error
     - 1,024 x 29 (23 and check bits)
     - register file, read in the plane's phase
   * - ``lpps_reasm``
     - cell before the last, per context
     - 1,024 x 11
     - register file, read in the plane's phase
   * - ``lpps_reasm``
     - cell links
     - 2,048 x 16 (11 and check bits)
     - register files
   * - ``lpps_reasm``
     - banks one and two links ahead, last-cell flags
     - 3 x 2,048 x 1
     - flops
   * - ``lpps_reasm``
     - gearboxes
     - 8 x (7 x 64 + 41 + 4)
     - flops
   * - ``lpps_reseq``
     - completed-packet lists: head descriptor, tail, valid, pending and more flags
     - 1,024 x 52
     - flops
   * - ``lpps_reseq``
     - packet links
     - 2,048 x 45 (38 and check bits)
     - register files
   * - ``lpps_reseq``
     - flow state: expected sequence number, ready flag, ready plane
     - 128 x 16
     - flops
   * - ``lpps_reseq``
     - flow counters (not in the build without flow statistics)
     - 128 x 80
     - flops
   * - ``lpps_reseq``
     - output FIFO
     - 5 x 585
     - flops

Across the core that is about 9.1 million flops in the eight planes and about 1.7 million in the 32 resequencers' lists, against 1.1 million and 0.2 million in the 16-port build. No synthesis run of the 32-port build has been made for these units yet.

Not run
-------

``9bc382f`` holds every timing change of this version, in the ingress, the input buffer, the dispatcher, the egress credit unit, the input scheduler and the output buffer. Its estimate meets with 40 ps to spare, and its latest path runs from the pause reserve of one ingress slice into the pause register of the same slice, so no register drives more than one slice. Before buffering the worst paths are the input buffer's VOQ link table into its credit flags (-257 ps), the resequencer's class deficit into its lists and pick (-200 ps) and the egress credit store's raise step into its room registers (-171 ps). The RTL of the layout build did not change from ``9bc382f`` to ``4cc86c6``, and ``SYNTH_THREADS=3 make synth-layout`` on ``4cc86c6`` gave the same netlist figures and latest path, in 10 min 14 s and 3.3 GB on the shared machine after the full build had finished.


The following have not been run or not finished:

- ``make synth`` on the release RTL, which was stopped for memory twice (see Full build).
- Hold in synthesis, which times setup only, so hold is timed only by the layout. The fast corner and power are not estimated in synthesis either.
- The equivalence check of the netlists of ``make synth`` and ``make synth-layout`` against the RTL.

Layout
------

``make pnr`` lays out the 4-port layout build (``rtl/lpps_layout.f``) and both dies of that size on ASAP7 at 600 MHz with the stock OpenROAD flow. The layout build synthesizes to about 980,000 cells, far past the 40,000 cells up to which we lay out a block whole, and so does each die, so we lay them out unit by unit. Each unit that the top level or a die top instantiates is laid out once, at the sizes of the layout build and with the parameters of its first instance (port 0, plane 0). The port die's and the plane die's own units are listed in ``flow/units.mk`` (Port die units and Plane die units below), and the units they share with the layout build are laid out once for all. ``make pnr`` runs all seventeen, one after the other, and ``make pnr UNITS="lpps_isch lpps_disp"`` runs a few. Results go to ``build/pnr/``.

Every unit goes through the same steps, from one config (``flow/config.mk``) and the SDC of ``make synth`` (``syn/lpps.sdc``):

#. Synthesis reads the sources, defines and libraries of the config and writes the netlist of the unit.
#. The flow takes that netlist from floorplan through placement, clock tree, routing and filling to a GDS. Setup and hold are timed at both corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), each in a timing mode of its own.
#. ``flow/check.py`` reads the flow's reports and fails the unit on an unrouted net, a DRC violation left by the router, negative setup or hold slack at either corner, or a gap in the constraints of either corner's mode: a port without a minimum or a maximum delay, a register that no clock or two clocks reach, an untimed endpoint or a combinational loop. A report or a line that is missing is a failure too.
#. The equivalence check proves the routed netlist (``6_final.v``) equal to the RTL of the unit.

The tool commands behind these steps are described in ``tools/README.rst``.

The RAM macros are the platform's ``fakeram`` and ``fakeregfile`` cells, read from their LEF and Liberty files. They have no layout in the platform's GDS, so the config lets their cells stay empty in the merged GDS. Macros are placed by the flow with a 2 um halo.

The 1R1W wrapper (``lpps_ram_1r1w``) builds its tables from ``fakeregfile_32x46``, ``fakeregfile_64x64`` or ``fakeregfile_128x64``, whichever gives the smallest total area with the halo. In both builds every 1R1W table over 4,096 bits comes out as a column of ``fakeregfile_128x64``, so ``lpps_reseq`` has 2 register files and ``lpps_ibuf`` 6, where a 64x64 tiling gives them 4 and 12. The layout build keeps the tables of ``lpps_reasm`` in flops.

The 128x64 register file needs help from the flow. Its signal pins lie on M4 at the macro's edge, 24 nm from its own 96 nm wide M4 power stripes, and 131 of its 210 signal pins are nearer a stripe than the 72 nm that wide metal asks for. Left to itself, the router drops vias on or beside these pins and cannot clear the result. ``lpps_reseq`` ended with 507 violations, every one within 0.3 um of the pin edge of one of its two macros, and extraction refused the layout (``REGFILE_PIN_KEEPOUT_LAYERS= make pnr UNITS=lpps_reseq`` on ``4c5055e``). So ``flow/regfile_pins.tcl`` puts an M5 routing obstruction 0.2 um to either side of the pin edge of every 128x64 register file before global routing. With no M5 there, each pin is reached by a straight M4 wire that ends at the pin's inner edge, and no metal comes nearer a stripe than the pin itself. ``lpps_reseq`` and ``lpps_ibuf`` then route with no violation, and a check of the routed designs that also pairs fixed shapes finds none.

In the full build this gives 2,336 register file macros with 656,173 um2 of macro area, or 1,085,623 um2 with the 2 um halo, where the 64x64 tiling needed 4,672 macros and 1,093,622 um2 (1,847,869 um2 with the halo). That saves 437,449 um2, or 762,246 um2 with the halo. These figures are arithmetic over the table sizes (every port has seven 1R1W tables of 2,048 words, four of 1,024 words and one of 256 words, each at most 64 bits wide with its check bits), the LEF sizes and the halo, not a synthesis run.

A few settings are not the flow's defaults:

* Port delays are given against a virtual copy of the clock (``clk_ports``). After the clock tree is built, its latency follows the arrival of the tree at the registers, so a unit's ports are timed as if the neighbouring unit sat on the same tree. The early latency is the earliest arrival at any register of the unit and the late one the latest, so a port is timed against the neighbour register that is worst for it.
* Each corner is timed in a mode of its own (``flow/modes.tcl``), so the port clock of each corner follows that corner's own tree. In one mode for both corners the port clock would keep one latency for both, with its early edge from the BC tree and its late edge from the WC tree. An output would then be held at BC against an edge that lies 50 to 110 ps past the latest register of a large unit at BC, and timed for setup at WC against an edge well before its earliest register at WC (Layout of the first attempt, below). In its own mode the port clock of the port die's lanes runs from 207.4 to 323.3 ps at WC and from 129.4 to 195.3 ps at BC after global routing, for example (``5_1_grt.log``). The larger units still spread their arrivals over up to 150 ps at WC, which is why an output gets 400 ps of the cycle (see ``doc/architecture.rst``, Unit boundaries). ``flow/report.tcl`` writes the spread of each corner's own tree, from the earliest to the latest arrival at a register, and the table below gives it beside the slacks.
* The reset input is a false path up to the clock tree step (``flow/unplaced.tcl``), because it fans out to every register and has no buffer tree before placement. ``flow/placed.tcl`` times it again from the clock tree step on.
* Hold is repaired with a 20 ps margin, and ``flow/cts.tcl`` lets hold repair add up to 60% more cells where the flow stops at 20%. The SDC gives hold 10 ps of clock uncertainty, against 50 ps for setup.
* ``lpps_slot_phase`` and ``lpps_lane_group`` are too small for the power grid's straps, so both get a fixed 16 um core.

The clock tree is built with the router's defaults. We tried smaller and larger sink clusters with shorter and longer buffer runs on the input buffer (``CTS_CLUSTER_SIZE``, ``CTS_CLUSTER_DIAMETER`` and ``CTS_BUF_DISTANCE``). Both runs were stopped after the clock tree step, since both trees came out deeper than the default one, which widens the port clock:

.. list-table:: Clock tree settings tried on ``lpps_ibuf``
   :header-rows: 1

   * - Sink clusters
     - Buffer distance
     - Tree at WC (ps)
     - Skew at WC (ps)
     - Port clock (ps)
     - Commit
   * - 16 sinks within 25 um
     - 60 um
     - 334.3 to 354.0
     - 19.7
     - 186.0 to 340.1
     - ``6d23719``
   * - 64 sinks within 100 um
     - 120 um
     - 329.2 to 346.7
     - 17.5
     - 179.7 to 333.1
     - ``10f94cd``

The figures are read from the clock tree step's log. The macros' clock pins have no setting of their own in the router, so they are left to the tree.

Every port of a unit that faces another unit is timed with the boundary budgets of ``syn/lpps.sdc`` (see How synthesis is run). For setup the driving unit meets its 400 ps, the route has 50 ps and the receiving unit meets the rest, and for hold both ends meet 40 ps before the clock, with the margin at the receiving end (see How synthesis is run). Each output drives 10 fF and each input is driven by a two-drive buffer. A path between two units that both pass is therefore covered at both of its ends, as long as the route between them fits its share. Area is the standard cell and macro area without fillers and taps, and the cell count includes the buffers that placement, clock tree and hold repair added.

Layout with a mode for each corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the current layout of every unit, from a plain ``make pnr`` on a fresh clone of ``40655a8``, run after ``make synth`` as a release runs them, in 58 minutes 30 seconds of wall time for all seventeen on the default two cores. Every unit routes with no DRC violation, meets setup and hold at both corners, has no gap in the constraints of either corner's mode and is proved equal to its RTL, so ``make pnr`` passes.

.. list-table:: ``make pnr``, every layout unit, ``40655a8``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup at WC (ps)
     - Hold at BC (ps)
     - Setup at BC (ps)
     - Hold at WC (ps)
     - Clock spread WC (ps)
     - Clock spread BC (ps)
   * - ``lpps_slot_phase``
     - 13
     - 4.7
     - +237.4
     - +32.6
     - +326.3
     - +81.5
     - 3.1
     - 1.3
   * - ``lpps_lane_group``
     - 52
     - 7.9
     - +15.9
     - +25.3
     - +86.7
     - +68.5
     - 4.0
     - 1.6
   * - ``lpps_isch``
     - 2,555
     - 284.8
     - +168.5
     - +18.5
     - +322.0
     - +78.7
     - 11.0
     - 6.1
   * - ``lpps_disp``
     - 3,660
     - 516.2
     - +176.3
     - +28.8
     - +292.8
     - +77.9
     - 16.5
     - 11.3
   * - ``lpps_ing``
     - 18,279
     - 2,480.9
     - +156.5
     - +24.7
     - +293.2
     - +50.0
     - 18.1
     - 11.7
   * - ``lpps_csr``
     - 11,477
     - 1,432.3
     - +39.2
     - +19.4
     - +229.5
     - +56.2
     - 15.2
     - 8.9
   * - ``lpps_csr_port_die``
     - 15,621
     - 2,005.1
     - +35.3
     - +19.7
     - +229.6
     - +47.4
     - 16.0
     - 9.8
   * - ``lpps_ecred``
     - 11,161
     - 1,419.9
     - +74.5
     - +24.2
     - +287.8
     - +79.5
     - 12.3
     - 9.0
   * - ``lpps_link_rx``
     - 9,842
     - 1,367.0
     - +59.0
     - +18.9
     - +132.1
     - +63.4
     - 15.7
     - 10.0
   * - ``lpps_link_tx``
     - 11,411
     - 2,206.4
     - +20.3
     - +19.1
     - +217.0
     - +59.4
     - 125.2
     - 65.3
   * - ``lpps_reasm``
     - 52,239
     - 13,512.7
     - +164.6
     - +13.5
     - +284.1
     - +64.1
     - 32.5
     - 26.7
   * - ``lpps_reseq``
     - 41,211
     - 6,184.4
     - +118.8
     - +19.3
     - +261.3
     - +54.3
     - 23.9
     - 17.1
   * - ``lpps_port_die_plane``
     - 77,074
     - 13,346.8
     - +49.2
     - +12.2
     - +228.0
     - +27.0
     - 125.8
     - 66.6
   * - ``lpps_plane``
     - 75,993
     - 10,644.2
     - +195.5
     - +23.9
     - +299.2
     - +64.7
     - 24.9
     - 16.0
   * - ``lpps_plane_die_plane`` (``XP_CELLS`` = 11)
     - 32,222
     - 15,114.1
     - +32.5
     - +0.6
     - +236.3
     - +36.6
     - 148.7
     - 80.8
   * - ``lpps_ibuf``
     - 96,136
     - 21,247.1
     - +125.5
     - +14.5
     - +271.4
     - +55.1
     - 38.4
     - 27.3
   * - ``lpps_plane_csr``
     - 4,366
     - 583.3
     - +179.4
     - +23.3
     - +298.4
     - +40.5
     - 15.7
     - 11.1

The least margins lie on boundaries. The plane of the plane die holds at BC by 0.6 ps on the input ``s_data[76]`` into a crosspoint register file, an input whose setup path runs through the row's SECDED encoder into the same register files and meets by 32.5 ps. The lane group meets setup at WC by 15.9 ps in its decode of the receivers' early outputs (``s_down[2]`` to ``m_any_down``), and the link transmitter by 20.3 ps on ``m_acked``. The port die's lanes meet setup by 49.2 ps and hold by 12.2 ps, and their take count and alignment FIFO outputs, which missed under one mode, now meet. Every unit meets hold at WC by at least 27.0 ps and setup at BC by at least 86.7 ps, and the constraint check finds no gap in either mode of any unit. The run took 58 minutes 30 seconds of wall time and at most 3.3 GB (GNU time), after ``make synth`` on the same clone.

Under one mode for both corners the same budgets (``70fc7f0``, with the link receiver of ``e992ebe``) left three of the seventeen short, each only on unit outputs straight from registers: ``lpps_ibuf`` missed hold at BC by 8.8 ps, ``lpps_port_die_plane`` setup at WC by 34.3 ps and hold at BC by 17.9 ps, and the plane with 11-cell crosspoints hold at BC by 49.5 ps. Hold at WC and setup at BC were not checked then. The tables below are the first attempt at these budgets, with the hold margin at the driving end (``4758040``).

.. list-table:: ``make pnr``, units of the 4-port layout build, first attempt on ``4758040``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup at WC (ps)
     - Hold at BC (ps)
     - Clock spread at WC (ps)
     - Clock spread at BC (ps)
     - DRC
     - Equivalence
     - Commit
   * - ``lpps_slot_phase``
     - 17
     - 5.0
     - 170.4
     - 22.0
     - 3.1
     - 1.3
     - 0
     - proved
     - ``4758040``
   * - ``lpps_isch``
     - 1,912
     - 234.1
     - 74.5
     - 23.3
     - 11.1
     - 6.2
     - 0
     - proved
     - ``4758040``
   * - ``lpps_disp``
     - 3,645
     - 513.8
     - 46.0
     - 23.5
     - 13.7
     - 9.1
     - 0
     - proved
     - ``4758040``
   * - ``lpps_csr``
     - 13,444
     - 1,598.9
     - 7.8
     - 0.9
     - 15.6
     - 10.4
     - 0
     - proved
     - ``4758040``
   * - ``lpps_ing``
     - 20,911
     - 2,756.9
     - 7.7
     - -0.8
     - 16.4
     - 10.4
     - 0
     - proved
     - ``4758040``
   * - ``lpps_ecred``
     - 10,461
     - 1,359.0
     - 5.8
     - 10.3
     - 16.4
     - 10.5
     - 0
     - proved
     - ``4758040``
   * - ``lpps_reseq``
     - 39,825
     - 6,049.6
     - 10.7
     - -47.9
     - 20.8
     - 14.8
     - 0
     - proved
     - ``4758040``
   * - ``lpps_reasm``
     - 50,792
     - 13,463.3
     - 11.7
     - -91.5
     - 25.9
     - 21.2
     - 0
     - proved
     - ``4758040``
   * - ``lpps_plane``
     - 76,150
     - 10,764.1
     - 9.3
     - -70.5
     - 25.8
     - 17.6
     - 0
     - proved
     - ``4758040``
   * - ``lpps_ibuf``
     - 95,810
     - 21,290.1
     - 20.1
     - -104.3
     - 38.8
     - 25.1
     - 0
     - proved
     - ``4758040``

Every row comes from ``make pnr UNITS=... NUM_CORES=2`` on ``4758040``, run as at most two calls side by side on the shared machine. The ten units of the layout build and the five of the dies in the tables below took 13 minutes of wall time together, the input buffer 4 minutes of it, and no process went past 1.6 GB.

Every unit routes with no DRC violation and is proved equal to its RTL, and every path from a register or an input to a register meets, with at least +39.3 ps of setup (in ``lpps_ecred``) and +16.1 ps of hold (in ``lpps_reasm``). The latest path of every unit now ends at an output. Five units miss hold at BC, each on an output:

.. list-table:: Hold misses of the layout build at BC, ``make pnr`` on ``4758040``
   :header-rows: 1

   * - Unit
     - Hold at BC (ps)
     - From
     - To the output
     - Port clock late latency (ps)
     - Latest arrival at BC (ps)
   * - ``lpps_ibuf``
     - -104.3
     - ``u_errlog.log_addr_reg[0]``
     - ``m_ecc_log_addr[0]``
     - 292.3
     - 180.1
   * - ``lpps_reasm``
     - -91.5
     - ``u_gearbox.g_gearbox[3].complete_reg``
     - ``m_plane_busy[3]``
     - 258.3
     - 160.4
   * - ``lpps_plane``
     - -70.5
     - ``g_osch[1].u_osch.g_flop_path.data_reg[87]``
     - ``m_data[215]``
     - 244.7
     - 147.8
   * - ``lpps_reseq``
     - -47.9
     - ``u_out.committed_reg[2]``, through the AND of the read valid
     - ``m_rd_valid``
     - 197.5
     - 116.5
   * - ``lpps_ing``
     - -0.8
     - ``u_cell_fifo.g_head.head_reg[432]``
     - ``m_cell_data[404]``
     - 141.2
     - 83.3

The cause is the port clock. Its one latency for both corners puts the hold check of an output at BC against a clock edge taken from the WC tree, so an output must stay steady for 60 ps past a clock that reaches no register of the unit at BC. In the input buffer that edge is at 292.3 ps, while the latest register is clocked at 180.1 ps at BC. At the same time the setup check at WC takes the early edge from the BC tree (155.0 ps), while the registers are clocked from 267.8 ps on. An output from a register would then need more delay at BC than it may have at WC. Hold repair put buffers on these outputs, setup repair could not win the slack back, and the router took those hold buffers out again, so these outputs are left short of hold rather than of setup. In every missing unit the gap between the late port latency and the latest BC arrival is larger than its miss (the last two columns). The router warns that one latency for all corners makes ports read worse than they are. The flow now gives each corner a mode and a port clock of its own (Layout with a mode for each corner).

The smaller units pass because their trees are shallow, but hold buffers on their outputs took most of their setup slack. The register block's setting ``cfg_mcast_group[41]`` leaves its register through four hold buffers and meets setup by 7.8 ps, and its hold is +0.9 ps on ``cfg_headroom[24]``. The egress credit unit has +5.8 ps on ``m_grant_valid[3]``, and the dispatcher +46.0 ps on ``s_req_ready``.

We made a second attempt at the seven missing layouts of this section and the two below with a hold repair margin of 5 ps instead of 20 ps, so that repair would take less setup slack (``HOLD_SLACK_MARGIN=5 make pnr UNITS=...`` on ``4758040``). No verdict changed:

.. list-table:: Hold at BC with a 5 ps hold repair margin, ``4758040``
   :header-rows: 1

   * - Unit
     - Margin 20 ps (ps)
     - Margin 5 ps (ps)
   * - ``lpps_ibuf``
     - -104.3
     - -108.5
   * - ``lpps_reasm``
     - -91.5
     - -94.8
   * - ``lpps_plane``
     - -70.5
     - -71.8
   * - ``lpps_plane_die_plane``
     - -61.2
     - -61.2
   * - ``lpps_reseq``
     - -47.9
     - -47.9
   * - ``lpps_link_tx``
     - -10.8
     - -16.6
   * - ``lpps_ing``
     - -0.8
     - -0.7

The margin therefore stays at 20 ps. Smaller and larger clock tree clusters were not tried again, because on the input buffer both made the tree deeper (above).

Plane die units
~~~~~~~~~~~~~~~

``make pnr`` also lays out ``lpps_plane_csr``, at the four lanes of the layout build, and ``lpps_plane_die_plane``, the plane with the 11-cell crosspoints of the die build (``lpps_plane`` with ``XP_CELLS`` = 11, given in ``flow/units.mk``), with the same checks. The plane die's link endpoints are the units ``lpps_link_rx`` and ``lpps_link_tx`` (Link endpoints, below). The deep plane of the layout build has 16 crosspoints of three ``fakeregfile_64x64`` each, 48 macros in all.

.. list-table:: Plane die units in the layout build
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup at WC (ps)
     - Hold at BC (ps)
     - Router DRC
     - Equivalence
     - Commit
   * - ``lpps_plane_csr``
     - 4,191
     - 567.1
     - +219.6
     - +24.6
     - 0
     - proved
     - ``4758040``
   * - ``lpps_plane_die_plane``
     - 31,281
     - 15,048.8
     - +17.3
     - -61.2
     - 0
     - proved
     - ``4758040``

The deep plane's latest paths are those of the design: a plane input through the row's SECDED encoder into the write data of the register files, and a register file's read data through the column multiplexer and the check into the output register, with 82.5 ps and 83.1 ps of slack by the synthesis estimate before placement. Its area is the 48 macros (with the halo) and about 4,000 registers, where the single-die plane of the layout build has 73,569 cells and 10,463.9 um2 in flops. After layout its latest path is the output ``m_hdr[61]`` from the output scheduler's header register (+17.3 ps), and it misses hold at BC by 61.2 ps on the output ``m_take[18]``, straight from the take count ``g_in[1].g_out[0].u_xpoint.g_ram.take_count_reg[2]``, for the reason given above. Its port clock ran from 121.0 to 235.1 ps, and its latest register is clocked at 145.4 ps at BC.

The first layout of ``lpps_plane_csr`` missed setup by 259.5 ps, on a path from the late input ``s_plane_empty`` through the read multiplexer to ``s_apb_prdata``. The block now registers its status inputs before they are read, and passes.

Its latest path runs from the input ``s_replay_ecc_corr[0]`` through the carry chain of the counter it feeds (``g_counter[19]``, +219.6 ps), and its outputs meet setup by more than 450 ps.

Port die units
~~~~~~~~~~~~~~

The port die of the 4-port size (``rtl/lpps_port_die_layout.f``) shares its port side with the layout build, so most of its units are already in the table above. Three are its own: the lanes of one plane with their glue (``lpps_port_die_plane``, which holds four link transmitters and four link receivers), the lane group inside it (``lpps_lane_group``), and the register block as the port die builds it, with the link registers (``lpps_csr`` with ``DIE_BUILD`` = 1). ``flow/units.mk`` gives each of them the port die's file list, from which the config takes sources and defines. The register block also gets its top module and parameter there, under the layout name ``lpps_csr_port_die``, so that its folders under ``build/pnr/`` stay apart from those of the core's ``lpps_csr``. A unit that is not listed takes the sources of the layout build as before. For example ``make pnr UNITS="lpps_lane_group lpps_csr_port_die"`` lays out two of them, one after the other.

The lanes toward the PHY (``s_tx_phy_up``, ``s_rx_*`` and ``m_tx_*``) are core ports, as in ``make synth-die``. The lane group passes two link receiver outputs on through a decode, so these are early boundaries in ``syn/lpps.sdc`` (``doc/architecture.rst``, Unit boundaries). The link receiver must send its lane state and down strobe out by 200 ps, and after a 50 ps route the lane group has 150 ps for its decode. The lane group is as small as the slot phase counter and gets the same fixed core.

.. list-table:: Port die units and the link endpoints
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup at WC (ps)
     - Hold at BC (ps)
     - Clock spread at WC (ps)
     - Clock spread at BC (ps)
     - Router DRC
     - Equivalence
     - Commit
   * - ``lpps_lane_group``
     - 50
     - 7.9
     - +6.8
     - +23.7
     - 4.0
     - 1.6
     - 0
     - proved
     - ``4758040``
   * - ``lpps_link_rx``
     - 9,049
     - 1,298.5
     - +43.3
     - +24.5
     - 15.6
     - 10.1
     - 0
     - proved
     - ``e05d5ea``
   * - ``lpps_link_tx``
     - 10,293
     - 2,084.1
     - +2.9
     - -10.8
     - 19.0
     - 12.9
     - 0
     - proved
     - ``4758040``
   * - ``lpps_csr_port_die``
     - 17,006
     - 2,138.1
     - +5.1
     - +4.6
     - 15.1
     - 9.1
     - 0
     - proved
     - ``4758040``
   * - ``lpps_port_die_plane``
     - 78,074
     - 13,400.4
     - +27.8
     - +19.8
     - 25.3
     - 18.1
     - 0
     - proved
     - ``a2265e7``

The rows on ``4758040`` come from the same run as the layout build above. The link receiver and the lane glue keep their rows from ``e05d5ea`` and ``a2265e7`` here, and their current layouts are in Layout with a mode for each corner. The lane group and the port die's register block pass, and the link transmitter misses hold at BC by 10.8 ps on the output ``m_acked``, which leaves ``wr_seq_reg[6]`` through the compare with the acknowledged sequence number. Its port clock ran from 62.0 to 122.7 ps, and its latest register is clocked at 74.8 ps at BC.

The lane group's latest path is its decode, from ``s_down[2]`` through the OR into ``m_any_down``, which meets its 150 ps by 6.8 ps. The link transmitter reads the lane state as an early input, which only gives it more time, and its latest path is the output ``m_phy_data[24]`` from the frame register (+2.9 ps).

The register block of the port die has 3,562 cells more than the core's (``lpps_csr``, 13,444 cells), with the link registers of the die build. Its latest path is the setting ``lossless_reg[2]`` straight out to ``cfg_lossless[2]`` (+5.1 ps), its hold is +4.6 ps on ``cfg_pool_min[11]``, and every path into a register meets setup by at least 128.1 ps, the late ``s_plane_empty`` included.

On ``a2265e7`` the latest path of the lane glue ran from the lane state of a receiver through its lane up decode and the flush of its alignment FIFO to ``m_pout_valid`` (+27.8 ps). After the clock tree it was 19.5 ps short on ``m_pout_valid`` from the alignment FIFO's release register, which synthesis shares among the four receivers because they release on the same phase. Repair after global routing closed it. The replay stores of the four transmitters hold twelve ``fakeregfile_64x64`` macros in all.

The plane die's own units other than ``lpps_plane_csr`` and the port die as a whole were not laid out.

Link endpoints
--------------

``make synth-link`` synthesizes the two link endpoints of the die build, each alone from ``rtl/lpps_link.f`` under the unit boundary budgets of ``syn/lpps.sdc``. Their lane ports toward the PHY take the unit budgets too, so the PHY is assumed to register both directions. ``UNITS`` picks one of them.

.. list-table:: Link endpoints synthesized alone (slow corner, 1,667 ps), ``make synth-link`` on ``b1b6867``
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um2)
     - Slack by the layout estimate (ps)
   * - ``lpps_link_tx``
     - 8,054
     - 1,468
     - 1,861.5
     - +49
   * - ``lpps_link_rx``
     - 8,211
     - 1,913
     - 1,202.8
     - +30

Both meet. Before buffering, the transmitter's worst path runs from ``s_lane_state`` into the send pointer (+84.3 ps), and the path from the replay buffer's register file through the SECDED correction and the CRC of a flit into the lane register has +105.6 ps. In the receiver the worst paths run from the flit count through the check of flit 3 into the acceptance registers (+155.9 ps).

``make pnr UNITS="lpps_link_tx lpps_link_rx"`` lays out the two endpoints alone with the flow and constraints of the other units (``NUM_CORES=2``). The layout config takes their sources from ``rtl/lpps_link.f``.

.. list-table:: Layout of the link endpoints, WC setup and BC hold, ``make pnr``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold BC (ps)
     - Router DRC
     - Routed netlist against the RTL
     - Commit
   * - ``lpps_link_tx``
     - 9,262
     - 2,007.6
     - +52.6
     - +22.2
     - 0
     - equivalent
     - ``9afb69c``
   * - ``lpps_link_rx``
     - 8,895
     - 1,277.8
     - +81.8
     - +28.9
     - 0
     - equivalent
     - ``6406ace``
   * - ``lpps_link_tx``
     - 9,270
     - 2,013.8
     - +39.7
     - +19.6
     - 0
     - equivalent
     - ``b1b6867``
   * - ``lpps_link_rx``
     - 9,076
     - 1,294.1
     - +65.1
     - +27.4
     - 0
     - equivalent
     - ``b1b6867``
   * - ``lpps_link_tx``
     - 10,293
     - 2,084.1
     - +2.9
     - -10.8
     - 0
     - equivalent
     - ``4758040``

Both endpoints passed on ``b1b6867``. Under the budgets of ``4758040`` the transmitter missed hold at BC on ``m_acked`` (Port die units above). Under those of ``70fc7f0``, in one mode for both corners, the transmitter passed and the receiver missed setup by 19.7 ps, and both now pass (Layout with a mode for each corner). The first layout of each endpoint failed, and the RTL was changed for it. The receiver missed setup by 43.8 ps on ``m_data``, where the beat of the alignment FIFO was selected from its entries on the way to the port, so the beat now comes from an output register loaded a cycle ahead. The transmitter was routed clean but its netlist was not proved equal to the RTL, because synthesis had merged the replay buffer's and serializer's own beat counters with the frame phase and removed the reserved sideband bits, which were registered as constants. Both now take beat and flit from the frame phase, and the sideband registers only its fields.

Die tops
--------

``make synth-die`` synthesizes the two die tops at full size, ``lpps_plane_die`` from ``rtl/lpps_plane_die.f`` and then ``lpps_port_die`` from ``rtl/lpps_port_die.f``, each in a run of its own. ``DIE`` picks one of them (``make synth-die DIE=lpps_port_die``). The rules are those of the full build. The units that a die repeats are mapped once and kept apart with their ports: the plane and the two link endpoints on the plane die, and the seven repeated units of the port side and the two link endpoints on the port die. The lanes of a die go to its PHY, which registers both directions, so ``syn/lpps.sdc`` names them as core ports (``s_rx_phy_up``, ``s_rx_valid``, ``s_rx_data``, ``s_rx_side``, ``s_tx_phy_up``, ``m_tx_valid``, ``m_tx_data`` and ``m_tx_side``). They get the 500 ps outside the core of the other core ports. The ports of the kept units inside are split by synthesis as in the full build (see Unit boundaries in a whole-core run), and keep the unit boundary budgets only in runs of a unit alone. No budget value was changed. Note that ``lpps_plane_csr`` and ``lpps_port_die_plane`` also carry ``s_tx_phy_up``, so built alone they now time it as a core port too (100 ps less inside than before).

.. list-table:: ``make synth-die``, slow corner, 1,667 ps, ``SYNTH_THREADS=3``
   :header-rows: 1

   * - Die
     - Commit
     - Cells
     - Registers
     - Area (um2)
     - Estimate (ps)
     - Worst before buffering (ps)
     - Wall time
     - Peak memory
   * - ``lpps_plane_die``
     - ``d0916e8``
     - 494,830
     - 109,966
     - 258,705.4
     - -28
     - -247.5
     - 1 min 36 s
     - 0.93 GB
   * - ``lpps_port_die``
     - ``e450c64``
     - 8,471,167
     - 1,700,948
     - 3,986,801
     - -41
     - -257.0
     - 17 min 9 s
     - 6.6 GB

The plane die row was run with the variables that ``make synth-die`` passes before the target was committed, and ``make synth-die DIE=lpps_plane_die`` on ``e450c64`` (same RTL and constraints) gave the same cells, area, estimate and latest path in 1 min 48 s and 0.93 GB.

The plane die misses by 28 ps by the estimate. Its latest path is new to this build, because it lies in the plane die's register block, which the die top maps with its own logic. It runs from ``u_csr.index_reg`` into ``u_csr.g_counter[59].count_reg``. With 16 lanes the block has 70 saturating event counters of 32 bits (four per lane and six for the plane), and a clearing write selects its counter by comparing ``index_reg`` with the counter's number. That compare, with ``index_reg`` fanned out to all 70 counters, decides ``base`` in front of the adder, so the decode, the 32-bit carry chain and the saturation select on the carry-out all lie on one path. Before buffering it misses by 247.5 ps, and 2,060 of the block's 2,306 endpoints miss. The plane's correction flag into the same counters (-105.5 ps) and ``index_reg`` into ``s_apb_prdata`` (-49.6 ps) follow. Laid out alone with four lanes the block met with +136.0 ps, where it has 22 counters. The fix belongs in the RTL. The clear can be applied behind the adder (``count_reg`` takes the increment alone on a clearing write, which is what the sum gives now), so that the compare runs beside the carry chain and only drives the last select. A one-hot clear select registered in the setup phase of the write would serve as well. The link counters of the port die's register block are built the first way (below).

The counters were changed the first way on ``f0a80c8``: a clearing write now loads the events of its cycle, and the adder always adds to ``count_reg``. ``make synth-die DIE=lpps_plane_die`` on that commit meets by the estimate with 4 ps to spare, with 496,330 cells and 258,500 um2. Its latest path runs from ``u_csr.index_reg`` to ``s_apb_prdata``. Before buffering the counters still miss by 167.9 ps (a counter's own carry chain and saturation) and the link transmitter's ``phase_reg`` into ``send_seq_reg`` by 166.3 ps, and the estimate closes both. The two endpoint outputs below met in this run.

All the saturating counters of the register blocks now share one leaf, ``lpps_sat_counter`` in ``rtl/lib``. It adds the events of a cycle into the low bits (``LOW_W``, one bit wider than the event count unless the user sets it), and the carry out of them picks either the upper bits or their increment, which is computed from ``count_reg`` alone. Saturation needs only that carry and the upper bits all ones. A clearing write loads the cycle's events beside the adder as on ``f0a80c8``. The packet counters of the core set ``LOW_W`` to 16, which is the two-half form they had before. On the plane die the full 32-bit adder of each counter became this split form, and the block now decodes the address of a counter into a one-hot select in the setup phase and registers it (``select_reg``, 70 bits). The clear of a counter is that bit with the write enable, and the read data of the counters is an AND-OR over the select, so the index decode in front of ``s_apb_prdata`` is gone and every access still takes two cycles.

``make synth-die DIE=lpps_plane_die`` on ``d65cb7a`` meets by the estimate with 6 ps to spare, with 496,243 cells and 258,593 um2, in 37 s of CPU time and 0.84 GB. The latest path now lies in the plane (``read_done_reg`` of a crosspoint RAM into the read data register of an output scheduler). Before buffering the register block's worst path is inside a counter (``count_reg[0]`` into ``count_reg[30]``, -66.3 ps, against -167.9 ps on ``f0a80c8``), a transmitter's memory error strobe into the replay buffer correction counter (``g_counter[67]``) misses by 37.2 ps, and the register block reaches ``s_apb_prdata`` with +465.4 ps (+436.3 ps by the estimate, from ``select_reg``). The estimate's section of the die top still lists the receiver's ``m_far_ack`` into the transmitter's ``s_far_ack`` at -6.5 ps, of the kind described in the next paragraph.

Two smaller misses of the estimate lie at the ports of the kept link endpoints. The receiver's ``m_lane_state`` into the transmitter's ``s_lane_state`` of the same lane misses by 7.7 ps, and the receiver's ``m_live_valid`` by 5.9 ps. ``m_lane_state`` is ``state_reg`` of the receiver with a buffer at the die top, and ``m_live_valid`` is ``far_valid_reg`` through one inverter, so they are of the kind that sets the full build's estimate (unit outputs that the estimate needs 110 to 175 ps after the clock edge, see Full build). Alone both endpoints meet (see Link endpoints). A register cannot shorten these outputs. The transmitter could take ``s_lane_state`` into a register on entry, but that delays its reaction to the lane state by a cycle and would have to be checked against the link models first, so we propose no change until the way the estimate times kept units is understood. Before buffering the transmitter's own paths miss by up to 124.7 ps (``phase_reg`` into ``send_seq_reg``) and the plane's by 140.8 ps (``ram_index_reg`` into the read data register of an output scheduler), and the estimate closes both. The lanes meet as core ports: before buffering ``s_rx_side`` into the receiver has +27.2 ps, ``s_tx_phy_up`` into the transmitter -10.7 ps (+20.9 ps by the estimate) and the transmitter into ``m_tx_valid`` +1,019.1 ps.

``SYNTH_THREADS=2 make synth-die DIE=lpps_plane_die`` on ``bdc1468``, pinned to four cores beside other work, meets by the estimate with 31 ps to spare, with 499,633 cells, 110,029 registers and 258,843.9 um2, in 3 min 0 s of wall time, 46 s of CPU time and 0.86 GB. The latest path lies in the plane (``ram_index_reg`` of an output scheduler into its ``hdr_reg``). Before buffering the worst paths are inside the plane (a crosspoint RAM's ``read_done_reg`` into the read data register of an output scheduler, -71.1 ps), from the plane's uncorrectable error flag into an event counter of the register block (-63.9 ps), inside the link transmitter (``wr_seq_reg`` into ``send_seq_reg``, -54.6 ps), from the receiver's aligner into an output scheduler (-43.4 ps) and from ``s_tx_phy_up`` into the transmitter (-0.7 ps). The estimate closes all of them. This run keeps the plane and the link endpoints apart and was not made bottom-up.

``SYNTH_THREADS=3 make synth-die DIE=lpps_port_die`` on ``e450c64`` (the RTL and constraints of ``d0916e8``) was started with 11.8 GB available on the shared machine, and its memory was sampled every 10 s with the run to be stopped below 2 GB available, which did not happen. It took 2,085 s of CPU time. The port die has more than 4 million cells, so its estimate covers the paths inside each kept unit and inside the top's own logic, and the paths between units are timed before buffering alone (see How synthesis is run).

The port die misses by 41 ps by the estimate. Every path that misses is of a kind that the full build on ``4cc86c6`` also has, and none lies in the link endpoints' logic, the lane glue (``lpps_port_die_plane`` and ``lpps_lane_group``) or the link registers of the register block (``lpps_csr_link``). The latest path is ``m_disp_len`` of four input buffers, which leaves ``u_write.disp_len_reg`` through one inverter (-41 ps). It was the latest path of the full build on ``d4a2cdb``, and on ``4cc86c6`` the same unit's ``m_disp_dest`` was. Next come ``m_grant_input`` of the egress credit unit (-29 ps), the input buffer's ``m_ecc_log_addr`` and ``m_disp_dest`` (-24 ps), the resequencer's and the output buffer's ``m_ecc_log_addr`` (-16 and -14 ps), and within a few picoseconds ``m_plane_busy`` of the dispatcher, ``m_sched_bank`` of the input scheduler and ``m_limit`` of the link transmitter. All of them leave a register through one inverter, as in the full build. The receiver's ``m_live_valid`` misses by 14.7 ps here (5.9 ps on the plane die). In the top's own logic the settings register ``u_csr.u_regs.headroom_reg``, which drives all 16 ingress slices, misses by 25.6 ps into ``cfg_headroom``, as ``lossless_reg`` did by 20 ps in the full build, and ``rst_n`` into the resequencers by 16 ps (19 ps in the full build).

Before buffering the worst paths are inside the input buffer (``u_request.g_flow.eligible_reg`` into the read address of the link table, -257.0 ps), the egress credit unit (-178.8 ps), the resequencer (-163.8 ps) and the transmitter (``phase_reg`` into ``send_seq_reg``, -150.5 ps, closed by its estimate). The lanes meet as core ports apart from ``s_tx_phy_up`` into the transmitter's ``send_seq_reg`` (-31.7 ps before buffering, +33.5 ps by the estimate). The receivers take ``s_rx_data`` with +35.6 ps and ``m_tx_valid`` has +1,022.9 ps. The lane glue meets with hundreds of picoseconds to spare, the receivers into the port side with +193.4 ps and the port side into the transmitters with +360.4 ps. The link counters of ``lpps_csr_link`` have +90.1 ps. They load the events alone on a clearing write instead of adding to a cleared base, and they split the add and foresee the saturation from the upper bits, which is the form proposed above for the plane die's register block.

Gate-level simulation
---------------------

``make netlist-test`` runs the top-level test on the synthesized netlist of the layout build, started from X (see ``doc/verification.rst``). The netlists of the full build and the routed netlists of ``make pnr`` have not been simulated.

Input side of the 32-port build
-------------------------------

The table gives every table of the input buffer, the dispatcher and the input scheduler in the 32-port build (``rtl/lpps_32.f``), per input port. The sizes follow from the parameters of that build (32 outputs, 8 planes, 4 classes, 2,048 cells, ``LMAX`` 144). A table over 4,096 bits is behind a RAM wrapper with SECDED, and the width given is the data width before the check bits. The flop tables are the ones read or written every cycle: head state that eligibility needs in every decision, the VOQ lengths, which take two read-modify-writes a cycle on different entries, and the dispatcher's group state, whose same-group update closes in one cycle with forwarding. A macro read with SECDED and its write-back cannot close those loops at 600 MHz. The VOQ state is kept per VOQ, so it is already split per plane.

.. list-table:: Tables per input port, 32-port build
   :header-rows: 1

   * - Table
     - Unit
     - Entries x bits
     - Bits
     - Place
   * - cell store
     - ``lpps_ibuf_cell_store``
     - 2 banks x 1,024 x 523 (cell with its SECDED code)
     - 1,071,104
     - single-port SRAM macros
   * - cell links
     - ``lpps_ibuf_cell_store``
     - 2,048 x 11
     - 22,528
     - 1R1W register files, SECDED
   * - read counts
     - ``lpps_ibuf_cell_store``
     - 2 banks x 1,024 x 5
     - 10,240
     - flops, so that the compare with the fan-out is registered with the read
   * - bank free rings
     - ``lpps_ibuf_free_pool``
     - 2 x 1,024 x 10
     - 20,480
     - 1R1W register files, SECDED
   * - descriptor free ring
     - ``lpps_ibuf_free_pool``
     - 2,048 x 11
     - 22,528
     - 1R1W register files, SECDED
   * - offer table
     - ``lpps_ibuf_write``
     - 2,048 x 61 (with the 32-bit destination map)
     - 124,928
     - 1R1W register files, SECDED
   * - flow links
     - ``lpps_ibuf_request``
     - 2,048 x 22
     - 45,056
     - 1R1W register files, SECDED
   * - flow heads, tails, counts and frontiers
     - ``lpps_ibuf_request``
     - 128 x 77
     - 9,856
     - flops
   * - VOQ links
     - ``lpps_ibuf_voq``
     - 2,048 x 54
     - 110,592
     - 1R1W register files, SECDED
   * - VOQ heads and tails
     - ``lpps_ibuf_voq``
     - 1,024 x 75
     - 76,800
     - flops
   * - VOQ lengths
     - ``lpps_ibuf_voq``
     - 1,024 x 12
     - 12,288
     - flops
   * - plane serializers
     - ``lpps_ibuf_read``
     - 8 x (512 + 41 + 9)
     - 4,496
     - flops
   * - group offsets
     - ``lpps_disp``
     - 128 x 8 x 8
     - 8,192
     - flops
   * - group sequence numbers
     - ``lpps_disp``
     - 128 x 12
     - 1,536
     - flops
   * - group stale bits
     - ``lpps_disp``
     - 128 x 8
     - 1,024
     - flops
   * - scheduler state
     - ``lpps_isch``, one per plane
     - 8 x about 740 (credits, pointers and their masks, quotas, class deficit, sampled search results)
     - about 5,900
     - flops

The VOQ head row counts the head descriptor, its first cell, the cells left, the length, the sequence number, the byte count, the error flags, the fan-out, the credited flag and the tail. The figures are read from the RTL, not from a netlist. No make target synthesizes the 32-port build yet, so the macro tiling, cell counts, area and timing of these units in that build have not been measured.

The input scheduler is still one instance per input and plane, as in the 16-port build, and each instance decides in the phase equal to its plane index modulo 8. A single scheduler per input, time-shared over the planes with per-plane pointer, quota and deficit state, would need one search pair per class instead of eight. It changes the scheduler's ports and the wiring of the port side, and it has not been done.
