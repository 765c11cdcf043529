Lifford-PPS implementation
==========================

The core is built for ASAP7 at the slow corner (SS, 0.63 V, 100 C) with one 1,667 ps clock. This page gives what the elaboration checks and synthesis report on the RTL as it stands. The figures below were taken on the RTL of commit ``1c6c089`` together with the input buffer, reassembly and resequencer units that were still being finished, so they will move as those units change.

Elaboration checks
------------------

``make elab`` reads both builds (``rtl/lpps.f`` and ``rtl/lpps_layout.f``) as synthesis reads them and stops on a latch, a combinational loop, an undriven net or a net with more than one driver. The RAM macros are read as cells, so their simulation models are not elaborated as logic. Note that a macro pin left open by name (``.wd_in()``) is not an undriven net to this check, because nothing inside the cell can be seen. ``make lint`` reports it as an empty pin connection.

We planted one of each refused case in ``lpps_disp`` and in ``lpps_ram_sp`` on a copy of the tree, and the check stopped on every one except the open macro pin. On the RTL above both builds pass with no finding.

Synthesis
---------

``make synth`` synthesizes ``lpps_top`` of the full build and ``make synth-layout`` that of the 4-port layout build. ``UNITS`` names modules to synthesize on their own at the sizes of the build, for example ``make synth UNITS="lpps_disp lpps_ing"``. A unit's parameters keep their defaults, which are the full-build sizes. The standard cells are the RVT slow-corner libraries of the ASAP7 platform, and the SRAM macros come from their own Liberty and LEF views. Netlists, logs and reports are written to ``build/synth/<build>/<module>/``.

The constraints are in ``syn/lpps.sdc``. Every input and output has 500 ps outside the block, which stands for a register on the far side and its wire. The same file is used for a unit synthesized alone, so a unit's ports are timed as if they were the ports of the core.

Every run prints two kinds of figures. The first is synthesis's own estimate of the layout, with wires, buffers and the clock tree, together with the latest path it found. Synthesis spends every picosecond it does not need on area, so a clock that is met shows only a few picoseconds to spare. The second is a table of the worst setup slack for each pair of start and end unit, timed with an ideal clock and before any buffering of nets with a large fan-out. These slacks are lower than the estimate, mostly on wide fan-outs and on paths from input ports, which the estimate lets start later by the depth of the clock tree. A unit is the first instance below the top with the generate indices dropped (``g_in.u_disp``), and ``(port)`` stands for the ports of the module that was synthesized. The run also lists the worst slack between groups of registers, for example ``upd_len_reg -> upd_offset_reg``.

Results by unit
---------------

Each unit was synthesized alone at the full-build sizes by ``make synth UNITS="lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_ecred lpps_reasm lpps_reseq lpps_csr lpps_plane"``. Area is in square micrometres and includes the SRAM macros. The estimate column is the slack of synthesis's layout estimate. The next two columns are ideal-clock slacks before buffering, for paths between registers inside the unit and for paths from the unit's inputs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Estimate (ps)
     - Registers (ps)
     - Inputs (ps)
     - Latest path of the estimate
   * - ``lpps_ing``
     - 16,209
     - 2,322
     - 26
     - -28
     - 2
     - ``free_reg`` to ``pause_reg``
   * - ``lpps_ibuf``
     - 146,017
     - 109,263
     - 50
     - -102
     - -908
     - ``s_sched_valid`` to ``u_write.u_desc_pool.fifo_count_reg``
   * - ``lpps_disp``
     - 11,920
     - 1,754
     - 19
     - 112
     - -130
     - ``s_req_class`` to ``upd_seq_reg``
   * - ``lpps_isch``
     - 2,545
     - 307
     - 20
     - 10
     - -20
     - ``remaining_reg`` to ``quota_reg``
   * - ``lpps_plane``
     - 1,007,050
     - 150,939
     - 5
     - 303
     - -99
     - ``slot_phase`` to ``g_osch.u_osch.data_reg``
   * - ``lpps_ecred``
     - 19,506
     - 2,556
     - 7
     - -39
     - -181
     - ``s_ret_plane`` to ``short_reg``
   * - ``lpps_reasm``
     - 19,867
     - 78,342
     - 8
     - -90
     - -241
     - ``slot_phase`` to the write data of a cell store macro
   * - ``lpps_reseq``
     - 78,278
     - 15,665
     - 16
     - -66
     - -287
     - ``u_lists.g_flow.ready_reg`` to ``u_sched.g_class.deficit_reg``
   * - ``lpps_csr``
     - 19,963
     - 2,606
     - 18
     - 184
     - 122
     - ``s_apb_paddr`` to ``s_apb_prdata``

Every unit meets 1,667 ps by the estimate. The large negative input slacks come from inputs that fan out to every queue of a unit, such as ``s_disp_dest`` into the 256 VOQs of ``lpps_ibuf`` and ``cfg_weight`` into the flow and packet contexts of ``lpps_reseq``. Before buffering each of them is timed as one net with hundreds of loads. Many are driven straight from a register of the neighbouring unit and arrive well before the 500 ps budget, and the layout build below shows what is left of them between units.

Dispatcher same-group update
----------------------------

The same-group update of ``lpps_disp`` must close in one cycle (DR-8). The loop runs from the update stage registers through the offset compare, subtract and select and back through the bypass into ``upd_offset_reg``. Its worst path, from ``upd_len_reg[1]`` to ``upd_offset_reg[19]``, arrives at 1,257 ps and has 349 ps of slack with an ideal clock and no buffering. The bypass select is the compare of the request's group with the group in update, and from the ``s_req_dest`` input with its 500 ps budget the slack into ``upd_offset_reg`` is 70 ps. In the layout build the request comes from ``lpps_ibuf``, and the worst path from there into ``upd_offset_reg`` has 201 ps before buffering.

The latest path of the unit is the read of the group's sequence number (``s_req_class`` to ``upd_seq_reg``), a 64-way select after the input budget. It is met by 19 ps in the estimate and misses by 130 ps before buffering.

Layout build
------------

``make synth-layout`` synthesizes the whole 4-port core in one run. It comes to 900,327 cells, of which 220,738 are registers, and 186,424 square micrometres. The estimate misses the clock by 135 ps. In a design of this size synthesis keeps the repeated units apart and times the top level across them, so the paths between units are seen here and nowhere else.

.. list-table:: Paths that miss in the layout build
   :header-rows: 1

   * - Path
     - Estimate (ps)
     - Before buffering (ps)
   * - ``s_apb_paddr`` to the drop counters of ``u_csr``
     - -135
     - -337
   * - ``u_slot_phase.phase_reg`` to the write data of a cell store macro in ``g_out.u_reasm``
     - -74
     - -201
   * - ``rst_n`` and ``s_apb_paddr`` to ``s_apb_prdata`` and ``s_apb_pslverr``
     - -34
     - -116

Between units the largest misses before buffering run from the result registers of ``g_in.u_disp`` into the VOQ link table of ``g_in.u_ibuf`` (-364 ps) and from the decisions of ``g_in.g_sched.u_isch`` into the free pool counters of ``g_in.u_ibuf`` (-262 ps). The parts of ``lpps_ibuf`` that take them in meet the estimate with 1 to 3 ps to spare, so these are the paths to watch in layout.

The register block decodes ``s_apb_paddr`` in the access cycle. A write clears a counter in that cycle, and ``s_apb_prdata`` and ``s_apb_pslverr`` are combinational from ``s_apb_paddr`` and ``rst_n``. With 500 ps outside the core on each side and the wires of a die this size, these paths do not fit. Because APB holds the address from the setup cycle on, a decode registered in the setup cycle would take them off the clock without a wait state.

The slot phase comes from one register that drives every plane, scheduler and gearbox. In the reassembly unit it selects the gearbox word in the same cycle as the SECDED encoding ahead of the macro write. Alone ``lpps_reasm`` meets that path by 8 ps, and the wire to the phase register costs the rest. A copy of ``lpps_slot_phase`` per slice would keep that wire short, since every copy leaves reset in the same cycle and counts in step. The full build puts four times the loads on this register.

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

``make synth`` on the whole full build was not run. The switching plane alone takes 3 minutes and 2.8 GB, and the input buffer 75 seconds of CPU time and 0.6 GB, so the core with 16 input slices and four planes would take well over 20 minutes and more memory than this machine can spare. We synthesized it unit by unit instead, and the paths between units are seen only in the layout build. Hold, the fast corner, power, place and route and the equivalence check of the netlists against the RTL have not been run.
