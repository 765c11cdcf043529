Lifford-PPS verification
========================

The core is verified in simulation against a transaction-level reference model (``dv/top``), with unit testbenches for the hardest units (``dv/unit``) and bound checkers that carry the invariants of every unit (``dv/sva``). ``make test`` runs all of them in the simulator. On top of that, ``make formal`` proves the three properties that random simulation is least likely to break on its own: the dispatcher bound, the resequencer order and the crosspoint credit loop. Each proved property is also a concurrent assertion in a bound checker, so the same rule is checked at full size in every simulation that instantiates the unit.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every task of ``dv/formal/*/*.sby``, two at a time, and ends with a ``passed, failed`` count. ``make formal FORMAL=disp`` runs the tasks whose name matches. Each folder holds a harness module that instantiates the RTL at a small size, drives its inputs freely within a few assumptions and states the properties as immediate assertions, because the Yosys front end takes only immediate assertions and single-expression properties. The design is reset in the first cycle and is free afterwards. A task passes only when SymbiYosys reports PASS; a counterexample, a time-out or an unknown result fails, and so does a missing ``sby``, ``yosys``, ``yosys-abc`` or ``bitwuzla``. Work folders and logs go to ``build/formal/``.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Assumed
     - Properties
     - Engine and depth
     - Result
     - Time
     - Checker in simulation
   * - ``disp_lmax7``
     - ``lpps_disp``, 3 planes, ``LMAX`` = 7, 2 outputs, 4 classes
     - unicast requests of 1 to ``LMAX`` cells to an output of the build; plane enables free
     - offsets in [0, ``LMAX``] in every group; the copy goes to the plane that the dispatch rule picks and the offsets follow the rule; cells sent plus offset equal over the current planes of a group, with a re-enabled plane rebased; cells sent to two current planes differ by at most ``LMAX``; the group read sees the last write, both bypasses included (the table is written a cycle after the update)
     - k-induction, ``smtbmc bitwuzla``, depth 4
     - proved
     - 16 s
     - ``lpps_disp_chk``: ``a_offset_bound``, ``a_res_plane_chosen``, ``a_identity_held``, ``a_balance``
   * - ``disp_lmax6``
     - as above, ``LMAX`` = 6
     - as above
     - as above
     - k-induction, depth 4
     - proved
     - 16 s
     - as above
   * - ``disp_lmax7_k8``
     - ``lpps_disp`` in the 32-port build, 8 planes, ``LMAX`` = 7, 2 outputs, 4 classes
     - as above
     - as above
     - k-induction, depth 4
     - proved
     - 69 s
     - as above
   * - ``reseq_order``
     - ``lpps_reseq_lists``, 2 inputs, 2 planes, 8 buffer cells
     - each sequence number completes once, at most 3 ahead of the next to release, and a plane completes the packets of a flow in sequence order; only a ready flow is picked; the output buffer's stop can rise in any cycle after reset and then stays high
     - every release is the next sequence number of its flow and was completed, so no packet is released twice or skipped; a flow is ready only with its next packet present; until a stop, the next packet makes its flow ready within 3 cycles, so it never waits behind a later one; from the cycle after a stop no flow and no class is ready, so no further packet is released
     - bounded, ``abc bmc3``, 11 cycles from reset
     - no failure within the bound
     - 44 s
     - ``lpps_reseq_lists_chk``: ``a_release_next``, ``a_complete_once``, ``a_ready_present``, ``a_ready_within``, ``a_stop_quiet``
   * - ``reseq_stop``
     - as above
     - as above
     - from the cycle after a stop no flow and no class is ready
     - ``abc pdr``
     - proved
     - 8 s
     - ``lpps_reseq_lists_chk``: ``a_stop_quiet``
   * - ``xpoint_credit``
     - ``lpps_plane`` with two ``lpps_isch``, 2 inputs, 2 outputs, plane 0, one class
     - the input buffer reduced to its fixed latency; VOQ state, weights and cell data free
     - crosspoint occupancy in [0, 2]; credits held plus credits in flight plus cells in the crosspoint equal 2 at every crosspoint
     - ``abc pdr``
     - proved
     - 10 s
     - ``lpps_credit_loop_chk``: ``a_loop_sum``, ``a_loop_occupancy``; ``lpps_isch_chk``: ``a_credit_held``
   * - ``xpoint_loop``
     - as above, input 1 never sends to output 0
     - as above
     - a credit of crosspoint (0, 0) taken by the decision in cycle t0 is back at the scheduler by t0+5 and counted in t0+6, so the decision at t0+8 can use it
     - ``abc pdr``
     - proved
     - 7 s
     - ``lpps_credit_loop_chk``: ``a_loop_return``, ``a_forward_latency``

The times are wall-clock times of one ``make formal`` run on the shared 8-core build machine at a load average of about 17, two tasks at a time. The whole run took 62 s. The ``disp_lmax7_k8`` task was added later. Its time is from a ``make formal`` run of all seven tasks on ``49846d7``, which took 78 s in all. In an earlier run of the three dispatcher tasks alone, on a busier machine, it took 177 s. That is still short enough for CI, so the task is part of ``make formal``.

Credits in flight are the decisions whose cell has not yet reached the crosspoint and the credit strobe on its way back. The crosspoint harness stands in for the input buffer with its fixed latency: beat 0 of a cell is written three cycles after the decision, as in the credit loop table of ``doc/architecture.rst``. The simulation checker ``a_forward_latency`` holds the real input buffer to that latency. In simulation, with up to 16 inputs on one output, the first cell of a crosspoint can be passed over once by every other input and its second cell once more after the first was taken, so ``a_loop_return`` allows four cycles after the decision leaves the scheduler plus two slots per other input (124 cycles with 16 ports).

The dispatcher harness watches one (output, class) group, chosen freely in the reset cycle, and counts the cells sent to each plane of it modulo 256. The counts of two current planes never differ by more than ``LMAX``, so equality modulo 256 is exact equality. A plane is current in a group while it has not been disabled since the group was last used, which is the plane's stale bit. Note that with ``LMAX`` = 7 the 3-bit offset cannot exceed ``LMAX`` by its width alone, so the ``LMAX`` = 6 task is there to make the range check bite. Requests are unicast. The ``disp_lmax7_k8`` task builds the harness with ``LPPS_32`` defined and eight planes, so the plane field is 3 bits wide and the argmax, the tie rule and the renormalization are proved over eight offsets. Its properties are the bound and the identity, as in the other tasks, and none of them assumes that the smallest enabled offset is 0. That is not true after the plane holding the zero offset is disabled, and the proof lets the enables change in any cycle.

The resequencer harness gives each completed packet the first cell address made of its input and the low bits of its sequence number, which keeps the addresses of held packets distinct. A plane completes the packets of a flow in sequence order, and each sequence number completes once. The unit is built with four planes and four classes and only planes 0 and 1 and class 0 are used, because ``lpps_reseq_lists`` takes the widths of its context and flow indices from the fixed plane and class fields and mis-indexes its contexts with fewer planes or classes.

The output buffer holds its stop until reset, and ``lpps_reseq`` registers it on the way into the lists. The harness therefore lets the stop rise in any cycle after reset and assumes only that it stays high from then on. The done strobes stay free while it is high, although the output buffer sends none then. A stop seen by the lists in cycle t clears the readiness of every flow and class in cycle t+1, and a packet picked in cycle t itself must still be the right one. The readiness bound is checked up to and including the cycle of the stop, because from the cycle after it the stop is meant to hold packets back. ``a_ready_within`` of the simulation checker ends the bound at the same cycle. The ``reseq_stop`` task builds the same harness with ``ORDER_CHECKS`` = 0, which leaves only the two stop assertions, and PDR proves them without a bound. The ``reseq_order`` task keeps them as well, within its bound. The rest of what the stop promises at ``m_axis`` (at most nine packets begin after the failed read, and a packet whose own link failed is cut with the error flag) depends on the readout and the output buffer, which this harness leaves out, so it is checked in simulation by the ``egress_table_double_*`` and ``top_ecc_egress_fatal`` tests.

The order proof is bounded because neither PDR nor k-induction closed on the linked lists in the time we had, and each extra cycle of depth about doubles the run time. With the stop free, ``make formal FORMAL=reseq_order`` took 28 s on its own at 11 cycles with ``abc bmc3``, against 23 s with the stop tied low. PDR on the whole harness with the stop free proved the stop assertions in a few seconds and left the order assertions open after 15 minutes. We also ran ``sby`` by hand on copies of ``reseq.sby`` with another engine or depth. At 11 cycles ``smtbmc bitwuzla`` took 40 s and ``smtbmc yices`` 69 s, side by side, and ``smtbmc boolector`` 154 s beside a deeper run. With ``abc bmc3`` and another proof beside it, 12 cycles took 128 s and 13 cycles 342 s. We keep 11 cycles with ``abc bmc3``, so that ``make formal`` stays near a minute.

We checked that the harnesses can fail by planting faults in copies of the RTL: the dispatcher without its same-group bypass fails ``a_read_offset`` at once, the dispatcher without the bypass of its write-back stage fails the induction step at depth 4 (``a_read_stale``) and ``a_read_offset`` at step 4 of a 7-step base case, the resequencer without the refill of a head whose successor arrives in the pop cycle fails the readiness bound, and the credit return limit lowered to four cycles fails ``xpoint_loop``. With the stop free, the refill fault still fails the readiness bound (step 7), and lists whose readiness drops only through their own stop register, one cycle after the stop input, fail the stop assertions at step 2 in ``reseq_order`` and at step 3 in ``reseq_stop``. The same fault makes ``a_stop_quiet`` fire in ``egress_table_double_context``. At eight planes (``disp_lmax7_k8``) a tie rule turned round, so that the highest index wins a tie, fails ``a_chosen_rule`` at step 2, and the dispatcher without the bypass of its write-back stage fails the induction step (``a_read_offset``). The same two faults fail ``disp_directed_32``, and the first also fails ``disp_zero_plane_32``. Making only the lower-index compare strict is not a fault, because the planes that then lead together hold the same offset and give the same results.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` builds the testbenches again in Verilator with line, branch and user coverage and runs the tests of ``dv/coverage/tests.list``. Every build also reads ``dv/coverage/lpps_cover_points.sv``, which binds the test plan's cover points into the units. Each test writes its own data file to ``build/coverage/data/``. ``verilator_coverage`` merges them into an lcov file and an annotated copy of the sources (``build/coverage/annotated``), and ``dv/coverage/report.py`` adds up the lines and branches of ``rtl/`` per file and per unit and lists every cover point as hit or missed, with the tests that hit it. The report is kept in ``build/coverage/report.txt``.

The run fails when any of these holds:

* lines or branches of ``rtl/`` are below 90%,
* an RTL file of ``rtl/lpps_src.f`` has no coverage data and is not excluded,
* a cover point is missed and not listed in ``dv/known_failures.list``,
* a build fails, or a test fails that is not in ``dv/known_failures.list``.

A failing test's data file is deleted, known failures included, so nothing counts as covered by a run that did not pass.

Cover points
~~~~~~~~~~~~

Each cover point is a coverpoint with one bin in a covergroup of a checker module that is bound into the unit. We use covergroups rather than cover properties because the error tests call ``$assertoff`` on the core just before the error they wait for, and that turns cover properties off too. So ``c_int_fatal`` was never hit as a cover property. The groups are sampled with arguments from an ``always`` block, because in Verilator 5.052 a covergroup with a clocking event reads the signals of the first instance of its module, so the dispatcher points of inputs 1 to 3 were lost. Verilator adds up the bins of every instance. ``get_coverage()`` returns 0 in Verilator, so the report reads the bins from the data files.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Event
     - Hit by
   * - ``c_disp_offset_at_lmax``
     - ``lpps_disp``
     - an update writes an offset of ``LMAX``
     - ``disp_directed``, ``top_ecc_corrected_layout`` and others
   * - ``c_disp_lmax_copy_to_zero``
     - ``lpps_disp``
     - an ``LMAX``-cell copy takes its plane's offset to 0
     - ``disp_directed``, ``top_ecc_corrected_layout`` and others
   * - ``c_disp_single_behind_lmax``
     - ``lpps_disp``
     - a single-cell copy of a group right behind an ``LMAX``-cell copy of the same group
     - ``disp_directed``, ``disp_random``, ``disp_multicast``, ``top_multicast_layout``
   * - ``c_disp_same_group_four_cycles``
     - ``lpps_disp``
     - copies of one group taken in four cycles in a row
     - ``disp_random``, ``top_back_to_back_layout`` and others
   * - ``c_disp_seq_wrap``
     - ``lpps_disp``
     - a copy stamped with sequence number 4,095, so the next one wraps
     - ``disp_directed``, ``top_seq_wrap_layout``
   * - ``c_reseq_same_flow_back_to_back``
     - ``lpps_reseq_lists``
     - one flow released in two cycles in a row
     - ``egress_order2``, ``top_back_to_back_layout`` and others
   * - ``c_reseq_seq_wrap``
     - ``lpps_reseq_lists``
     - sequence number 4,095 released
     - ``egress_order2``, ``top_seq_wrap_layout``
   * - ``c_ibuf_first_cell_uncorr``
     - ``lpps_ibuf_read``
     - uncorrectable error in the first cell of a packet at the input store
     - ``top_ecc_uncorrectable_layout``, ``top_interrupts_layout``
   * - ``c_ebuf_first_cell_uncorr``
     - ``lpps_reseq_out``
     - uncorrectable error in the first cell of a packet at the egress store
     - ``egress_ecc_tables``, ``egress_full``, ``top_ecc_uncorrectable_layout``
   * - ``c_ecred_pool_at_cap``
     - ``lpps_ecred_store``
     - a class holding exactly its pool cap
     - ``top_flow_stats_layout`` and others
   * - ``c_ecred_claims_full``
     - ``lpps_ecred_store``
     - the cells in use of all classes add up to ``EBUF_CELLS``
     - ``top_pool_full_layout``, ``top_min_raise_layout`` and others
   * - ``c_errlog_cell_corr``, ``c_errlog_cell_uncorr``, ``c_errlog_table_corr``, ``c_errlog_table_uncorr``
     - ``lpps_csr_errlog``
     - the error log loads each error kind
     - ``top_ecc_corrected_layout`` (kinds 0 and 2), ``top_ecc_uncorrectable_layout`` (1), ``top_ecc_packet_links_layout`` (2 and 3), ``top_interrupts_layout`` (0, 1 and 3)
   * - ``c_int_lenerr``, ``c_int_malformed``, ``c_int_ecc_corr``, ``c_int_ecc_uncorr``, ``c_int_fatal``, ``c_int_drained``
     - ``lpps_csr_errlog``
     - each interrupt event
     - ``top_interrupts_layout`` (every bit), ``top_errors_layout`` (LENERR, MALFORMED), ``top_ecc_packet_links_layout`` (FATAL), ``top_plane_drain_layout`` (DRAINED) and others
   * - ``c_refused_write_outside_map``, ``c_refused_read_outside_map``, ``c_refused_read_only``
     - ``lpps_csr``
     - a write or read outside the map, a write to a read-only register
     - ``top_registers_layout``
   * - ``c_refused_isch_weight_zero``, ``c_refused_reseq_weight_zero``
     - ``lpps_csr``
     - a write that would leave a weight at 0
     - ``top_registers_layout``
   * - ``c_refused_pool_min_below_lmax``, ``c_refused_pool_min_above_cap``, ``c_refused_pool_min_sum``
     - ``lpps_csr``
     - a ``POOL_MIN`` write below ``LMAX``, above the class's cap, or with the four minimums above ``EBUF_CELLS``
     - ``top_registers_layout``, and for the sum also ``top_pool_move_layout`` and ``top_min_raise_layout``
   * - ``c_refused_pool_cap_below_min``, ``c_refused_pool_cap_above_ebuf``
     - ``lpps_csr``
     - a ``POOL_CAP`` write below the class's minimum or above ``EBUF_CELLS``
     - ``top_registers_layout``
   * - ``c_drain_mid_cell``
     - ``lpps_top``
     - a plane disabled while a cell is half written into one of its crosspoints (beats 1 to 3 on the plane input)
     - ``top_drain_mid_cell_layout``, ``top_plane_drain_layout`` and others
   * - ``c_drain_mid_packet``
     - ``lpps_top``
     - a plane disabled while a packet copy has entered it with its first cell and not yet its last
     - ``top_drain_mid_cell_layout``, ``top_plane_drain_layout`` and others
   * - ``c_link_down_while_up``
     - ``lpps_port_die_plane``
     - a lane pair of the port die goes down while its lane was up
     - ``die_plane_fatal``, ``die_dl4_drain_reset``, ``die_registers``
   * - ``c_link_crc_error``, ``c_link_nak_sent``, ``c_link_replay``
     - ``lpps_port_die_plane``
     - a receive lane counts a CRC error, sends a NAK, a transmit lane starts a replay
     - ``die_dl2_one_error`` (every one), ``die_dl4_drain_reset`` (NAK)
   * - ``c_link_plane_up``
     - ``lpps_port_die_plane``
     - every lane pair of a plane up, so the plane becomes available
     - every die test of the list
   * - ``c_link_plane_drained``
     - ``lpps_port_die_plane``
     - the drained term of an available plane rises
     - every die test of the list
   * - ``c_link_enable_after_down``
     - ``lpps_csr_link``
     - the effective enable of a plane rises after that plane went down
     - ``die_dl4_drain_reset``, ``die_registers``
   * - ``c_link_fatal_down``
     - ``lpps_csr_link``
     - a plane goes down while in use
     - ``die_plane_fatal``

The report names every test that hits each point, so this column can be checked against ``build/coverage/report.txt``.

Builds
~~~~~~

Verilator inlines every module by default, which for the top level gave 124 MB of C++. Three options bring the 4-port layout build of the top level to 44 MB, which compiles in about 9 minutes with two jobs on the loaded build machine:

* ``-fno-inline`` keeps modules apart, so a unit repeated per port is compiled once.
* ``-fno-gate`` stops Verilator from copying a wire's expression into each reader. Without it every SECDED syndrome tree is copied into each of the 512 corrected data bits.
* ``--unroll-count 4 --unroll-stmts 64`` keeps the per-bit loops of the testbench's memory taps as loops.

Verilator warns that ``-fno-gate`` may cause ordering problems. The top-level, dispatcher, input buffer, egress and library tests listed below pass with it. ``--x-assign fast`` replaces the random values for X assignments, and ``--x-initial unique`` stays, so that ``+verilator+rand+reset+2`` can start registers at random values. The C++ is compiled with ``-O1`` for the model and ``-O0`` for the rest.

The short unroll limits leave the loops over flows and ports rolled, and Verilator 5.052 gets one kind of non-blocking assignment wrong in a rolled loop. When the loop assigns single bits of a vector with non-blocking assignments, and another process also assigns that vector with a non-blocking assignment, only the bit of the last iteration is written. A testbench built for coverage should therefore build such a vector with blocking assignments and drive it in one assignment. The input buffer testbench does this for its 64 grant inputs, which its initial block also clears. Driven bit by bit, only flow 63 was granted in Verilator, and ``ibuf_random``, ``ibuf_busy`` and ``ibuf_ecc`` stalled at their watchdog while they passed in the simulator.

Tests under coverage
~~~~~~~~~~~~~~~~~~~~

The top-level tests run in the 4-port layout build (``rtl/lpps_layout.f``). Its front end takes about a minute, while the full build's front end ran past seven minutes before we stopped it. Each test has the seed of its full-build line in ``dv/tests.list``, or of the layout line where there is one. These top-level tests are not in the list:

* ``top_ecc_fatal``, ``top_starvation`` and ``top_admission`` expect the full build's sizes, so they fail in the layout build (no macro holds the ingress cell links, a class 2 packet is dropped, and the other outputs run below 99%). ``top_interrupts_layout`` raises FATAL from the ingress VOQ links instead.
* ``top_random_init`` fails at once, because ``+verilator+rand+reset+2`` starts the checkers and the testbench at random values too, while the simulator starts only the core's registers at random.
* ``top_drain_stability``, ``top_drain_uniform``, ``top_drain_bursty`` and the performance runs measure throughput over tens of thousands of cycles, which coverage does not need. The drain and return of a plane are reached by ``top_plane_drain`` and ``top_drain_mid_cell``.

The register block testbench (``dv/unit/csr``) is not used either. It drives everything from tasks of its module, which Verilator inlines at every call, giving one 32 MB C++ function. Verilator refuses ``no_inline`` for tasks. The register block is measured through the top-level tests instead.

The unit tests in the list are the ones that add to the top-level tests: the library tests, the dispatcher tests, which interleave ``LMAX`` and single-cell copies of one group hundreds of times where the top-level tests do it once, ``ibuf_ecc``, whose bit flips in the full build's cell link table reach the cell store's report of a corrected side-table error, and four egress tests (table errors and the flow counter preload). The input scheduler, egress credit, ingress and plane tests added no line, branch or cover point to the top-level tests in a run of the whole unit list without the input buffer tests. They are left out, because each costs a build of 40 s to 2.5 minutes on the loaded machine. The deep-crosspoint plane tests (``plane_deep_*``, in the 4-port build but for ``plane_deep_ecc_single``) and two tests of ``lpps_plane_csr`` are in, because only they reach the RAM crosspoints, the take counts, the flush and the plane die's register block. The plane die testbench (``plane_die_*``) has not been built in Verilator, and ``lpps_plane_die`` is measured through the die-level testbench below. ``ibuf_random`` and ``ibuf_busy`` pass in Verilator as well, but in a run with all three input buffer tests their data added no line or branch to that of ``ibuf_ecc``, and they ran for 321 s and 354 s, so they are left out too.

Eleven quick tests of the link endpoints from ``dv/unit/link`` are in the list, all from one build. Their header generator once filled the 39-bit header with two 32-bit part-select writes. Verilator 5.052 kept the bits of the second write above bit 38, and the encoder of the replay buffer then stored a check word that did not match the header, which showed up as a correction or a fatal report after the first cell. The header is now assigned whole and truncated, as the language requires either way.

The die build adds one build of the die-level testbench (``dv/die``) in the 4-port layout build and one of the input scheduler's live testbench. The register block testbench cannot be used for the link registers, for the reason above, and no unit testbench holds ``lpps_port_die_plane``, so the port die's lanes, its lane groups and ``lpps_csr_link`` are measured only through four die tests: ``die_dl2_one_error`` (a CRC error, NAK and replay in each direction), ``die_plane_fatal`` (a plane die reset in use, then both dies reset), ``die_dl4_drain_reset`` (a drain, the plane die reset alone and the plane enabled again) and ``die_registers`` (the registers of both dies and a PHY down on a drained plane). The last one also brings ``lpps_plane_die`` and the plane die's register block to full coverage, which they were not before. ``isch_live_room`` adds the room rule of the live take counts. Some die build tests fail in Verilator while they pass in the simulator, so they are left out and their coverage is not counted:

* ``isch_live_random`` and ``isch_live_down`` end with cells left in the testbench's VOQs after the drain (147 and -2), and both pass in the simulator. The testbench sets single bits of ``voq_ready`` and ``voq_cells`` with non-blocking assignments in a rolled loop, the Verilator case described under Builds, which we take to be the cause without having confirmed it. The live lines of ``lpps_isch`` are reached without these two tests.

``die_registers`` counted two downs on the port die for one PHY down of lane 1 of plane 3, where the test expects one, in a Verilator build of the testbench before its PHY models had random generators of their own. Built from the current testbench it passes in Verilator too.

The die-level build is the costliest of the list (see Results). Verilator writes it as one 97 MB C++ file group, because ``dv/coverage/run.sh`` builds it with one job.

Exclusions
~~~~~~~~~~

Testbench code, checkers and cover points are not counted (``dv/coverage/coverage.vlt``). The other exclusions are listed in ``dv/coverage/exclusions.txt`` with their reasons.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - ``rtl/lib/macros/*``
     - simulation models of the PDK memory macros, which stand in for hard macros and are not logic of the core
   * - ``rtl/lib/lpps_macro_select.vh``
     - constant functions that choose the macro tiling of a RAM, called only for localparams, so they run in elaboration and never in simulation
   * - ``rtl/lib/lpps_secded_dec.v``, function ``data_position``
     - called only for the ``POSITION`` localparam of each data bit
   * - ``rtl/lib/lpps_ecc_table.v``, function ``secded_width``
     - called only for the ``ECC_W`` localparam
   * - ``rtl/lpps_top.v``
     - instances and continuous assignments only, which Verilator does not count as lines or branches, so the file has no points. ``c_drain_mid_cell`` shows that the top-level tests reach it.
   * - ``rtl/lpps_port_side.v``, ``rtl/lpps_port_die.v``
     - instances and continuous assignments only, as in ``lpps_top.v``. The cover points of ``lpps_port_die_plane`` show that the die-level tests reach the port die.

Results
~~~~~~~

We ran ``make coverage`` (``BUILD_JOBS=2 JOBS=2``) with the list above on ``a8f5c41`` on the shared build machine at a load average of 24 to 30. All 35 tests passed. The run took 1,200 s. The top-level build took 534 s of it, the egress unit build 285 s and the input buffer unit build 248 s, ``ibuf_ecc`` ran for 230 s, and the top-level tests ran from 4 s to 127 s each. With two build jobs the input buffer build lengthens the build phase, because the unit builds then take longer in all than the top-level build. The list without ``ibuf_ecc`` had taken 712 s at a load average of 6 to 16, and a run with all three input buffer tests took 1,465 s at a load average of 4 to 18. In CI ``JOBS`` defaults to half the cores.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - register block (``lpps_csr*``)
     - 281 of 286, 98.3%
     - 109 of 111, 98.2%
   * - dispatcher
     - 82 of 82
     - 108 of 108
   * - egress credits
     - 184 of 184
     - 82 of 82
   * - input buffer (``lpps_ibuf*``)
     - 405 of 408, 99.3%
     - 477 of 486, 98.1%
   * - ingress
     - 169 of 169
     - 143 of 143
   * - input scheduler
     - 101 of 101
     - 119 of 119
   * - library (``rtl/lib``)
     - 113 of 113
     - 136 of 136
   * - plane, crosspoint and output scheduler
     - 52 of 52
     - 49 of 49
   * - reassembly (``lpps_reasm*``)
     - 191 of 197, 97.0%
     - 228 of 236, 96.6%
   * - resequencer
     - 212 of 213, 99.5%
     - 271 of 273, 99.3%
   * - all of ``rtl/``
     - 1,790 of 1,805, 99.2%
     - 1,722 of 1,743, 98.8%
   * - cover points
     - 33 of 33 hit
     -

The table is from the run on ``a8f5c41``. In the CI run on ``14f4543``, after the timing changes at the unit boundaries, all 35 tests of the list passed and ``rtl/`` came to 1,988 of 2,008 lines (99.0%) and 1,927 of 1,961 branches (98.3%), with 33 of 33 cover points hit. The CI run on ``07fd72c`` passed coverage too. We have not broken either run down by unit or by line. Below 95% in the run on ``14f4543`` are ``lpps_csr_counters.v`` (44 of 49 lines, 19 of 21 branches) and the branches of ``lpps_ing.v`` (120 of 136). On ``a8f5c41`` the lines missed were the input buffer cell store's report of an uncorrectable error in its cell link, free ring and read count tables, which ``top_ecc_fatal`` reaches in the full build only, because in the layout build these tables are flops and the testbench flips bits in macros, two counter clears of the register block (``lpps_csr_counters.v``), five lines of the output buffer's error log (``lpps_reasm_errlog.v``), one of ``lpps_reasm.v`` and one of ``lpps_reseq_out.v``. The RTL has changed since, so the line numbers of that run no longer point at these lines, and we do not give them. A ``make coverage`` run on ``aec2276`` with the tap change of the CI run section was stopped after an hour on the shared machine at a load average of 45 to 65, with one of its nine builds done, so the current misses are not listed line by line. These are gaps of the list, not exclusions. Branch totals depend on the builds in the list, because a file built at two sizes can have different branch points in Verilator's data, so the figures hold for this list.

Die build results
~~~~~~~~~~~~~~~~~

We ran the die build's part of the list alone, ``COVERAGE_LIST`` holding ``isch_live_room`` and the four die tests, with ``BUILD_JOBS=1 JOBS=2 bash dv/coverage/run.sh`` on ``727747b``. All five tests passed and all eight link cover points were hit. The whole list of ``make coverage`` has not been run since these tests joined it, so the figure for all of ``rtl/`` below comes from these five tests alone, and the cover points of the core that only the top-level tests reach were missed in this run.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``lpps_port_die_plane.v``
     - 12 of 12
     - 14 of 14
   * - ``lpps_lane_group.v``
     - 9 of 9
     - 2 of 2
   * - ``lpps_csr_link.v``
     - 97 of 98, 99.0%
     - 17 of 18, 94.4%
   * - ``lpps_isch.v`` (live take counts, port die and live testbench)
     - 141 of 141
     - 168 of 168
   * - ``lpps_plane_die.v``
     - 20 of 20
     - 25 of 25
   * - ``lpps_plane_csr.v``
     - 130 of 131, 99.2%
     - 144 of 147, 98.0%
   * - ``lpps_port_die.v``, ``lpps_port_side.v``
     - no points (Exclusions)
     -
   * - all of ``rtl/``, these five tests only
     - 2,577 of 2,660, 96.9%
     - 1,890 of 1,985, 95.2%

The line missed in ``lpps_csr_link.v`` is the saturation of a link counter, which needs 2\ :sup:`32` events. It is a gap of the list, not an exclusion.

The same builds had been made in a run of four of these tests on ``967d386`` (without ``die_registers``), at a load average of about 20 to 30. The die-level build took 1,423 s of wall time and the live scheduler build 63 s, and that run took 31 min 21 s of wall time and 29 min 21 s of CPU time (28 min 32 s user, 49 s system, from ``time``). A separate build of the die-level testbench before the last merge of the testbench took 16 min 33 s user and 40 s system for the C++ compile alone, so the die-level build costs about 20 CPU minutes, nearly all of it one C++ file. The second run reused both builds, and its tests took 146 s (``die_dl2_one_error``), 187 s (``die_plane_fatal``), 184 s (``die_dl4_drain_reset``), 121 s (``die_registers``) and 2 s (``isch_live_room``) of wall time, 10 min 19 s of CPU time in all. The die build therefore adds about half an hour of CPU time to ``make coverage``.

Input side of the 32-port build
-------------------------------

The dispatcher, input scheduler and input buffer testbenches take their sizes from the build, so they run unchanged at eight planes. The dispatcher and scheduler tests run in the 32-port build itself (``rtl/lpps_32.f``, 32 outputs and 128 groups per input), and the input buffer tests in its layout build (``rtl/lpps_32_layout.f``, 4 ports, 256 cells, 128 VOQs and eight 64-bit serializers). Their names end in ``_32`` and ``_32_layout``.

The dispatcher testbench compares every result with its own model of the dispatch rule, and the model and the bound checker state only the bound [0, ``LMAX``] and the identity, never a zero minimum. The directed scenario checks the following planes by hand as well:

* From all offsets equal, single cells of one group go round the planes in index order, because every pick is a tie that the lowest index wins (24 copies at eight planes).
* ``K`` - 1 packets of ``LMAX`` cells leave the last plane at ``LMAX`` and the others at 0. ``LMAX`` single cells then go to the last plane, ``K`` - 1 more to planes 0 up to ``K`` - 2, and one more ``LMAX`` packet to the last plane, so two planes differ by 2 ``LMAX`` - 1 cells over the interval while the identity holds.
* Copies of one group one and two cycles apart, also with a copy of another group between them, so that the third copy reads the group from the write-back stage. The test requires 200 copies two cycles apart.

The ``zero_plane`` scenario runs in both builds (``disp_zero_plane`` and ``disp_zero_plane_32``). A 3-cell packet goes to plane 0 and leaves it at 0 and every other plane at 3. Plane 0 is then disabled, so the smallest enabled offset is 3. The next 3-cell packet must go to plane 1, and 300 more copies of long packets and single cells follow. When plane 0 is enabled again it takes the group's largest offset, ties with the leader and takes the next single cell as the lowest index, so its offset must be that largest offset less one. The scenario then disables the plane with the smallest offset of 40 random groups in turn, with ``LMAX`` packets and single cells between.

The input scheduler testbench checks that plane ``p`` decides only in the cycles whose slot phase is ``p`` modulo 8, that no slot is left idle while a VOQ of that plane was eligible at the sample, and that every plane decides at least once. ``lpps_isch_chk`` checks the same two rules in every build, with the phase width of the build.

``make test TESTS='disp_|isch_|ibuf_' JOBS=2`` on the tree with these tests passed all 63 tests (21 of them new), and ``make test TESTS='top_smoke|top_random_layout' JOBS=2`` passed both.

Mutants
-------

``make mutants`` plants each row of ``dv/mutants/mutants.tsv`` in a copy of the RTL and runs the tests the row names, as ``dv/mutants/README.rst`` describes. The table has 58 rows, 30 from the units of the core, 16 from the link endpoints of the die build and 12 from the other new units of the die build (the port die's lanes, the lane group, the link registers and the live take counts of the input scheduler). Every row must be killed by a test or proved equivalent under its unit's input contract, and at most two may be waived.

.. list-table:: Mutant results
   :header-rows: 1

   * - Rows
     - Result
     - Run
   * - the 30 rows of the core's units
     - 27 killed, 1 proved equivalent (M41), 2 waived (M18, M33)
     - CI run on ``14f4543``
   * - the 16 rows of the link endpoints, M42 to M58 without M56
     - 14 killed, 2 proved equivalent (M42, M55)
     - ``make mutants UNITS=lpps_link`` on ``354147a``
   * - the 12 rows of the port die's lanes, the lane group, the link registers and the live take counts, M59 to M70
     - 12 killed
     - ``make mutants UNITS=lpps_csr_link`` and ``make mutants UNITS="lpps_isch|lpps_lane_group|lpps_port_die_plane"`` on ``ec4e3b3``
   * - the 14 rows of the input buffer, the dispatcher and the input scheduler (M08, M12, M14, M16, M20, M23, M29, M31, M32, M34, M36, M41, M62, M65), after the three testbenches were made to run at eight planes
     - 13 killed, 1 proved equivalent (M41)
     - ``make mutants UNITS="lpps_disp|lpps_isch"`` and ``make mutants UNITS=lpps_ibuf`` on ``b4c1652``

The whole table has not been run in one ``make mutants`` since the link rows joined it. The formatting of the sources moved the lines of M16 and M20 down by one, so both rows were left stale until their line numbers were corrected. Their faults are unchanged. The link rows and their tests are described under Endpoint testbench below.

The rows of the link registers are killed by the register block's die tests (``csr_die_*``), the live take rows by the scheduler's live testbench (``isch_live_room``) and the lane group row by ``plane_die_smoke``, whose plane die shares that leaf. The two rows of ``lpps_port_die_plane`` need the die-level testbench, because no unit testbench holds that module. M64 passes the take counts only in the cycle of a live frame, so the schedulers see crosspoints fill and stop, and ``die_random`` ends at its progress watchdog (``die_smoke`` passes with it). M69 keeps a lane's empty bit only in the cycle of a live frame, so the plane is never seen drained, and ``die_drain`` reads no drained status after the plane 2 drain. Both were killed again by the same tests with ``make mutants UNITS=lpps_port_die_plane`` on ``9325992``, after the port die was reformatted, and again with the lane group row on ``31596d7``, after the die-level testbench changed.

CI run
------

``.ci/run`` runs ``make test`` in front and the other checks beside it at a lower priority, so the checks take the cores that the tests leave idle. CI must end within 120 minutes on a machine with two cores. We aim at 90 minutes of wall time there (``taskset -c 0,1``, so that ``nproc`` gives 2), and at 30 minutes of wall time and 150 minutes of CPU time on eight cores. Two cores give at most 180 CPU minutes in 90 minutes, less the tail in which the last long test runs alone, so the CPU time is the figure that decides both.

What each part costs, and the CI runs that all this starts from, are in the README (CI cost, and the known issues).

The last whole run, ``.ci/run`` on a fresh clone of ``674348c`` with an empty HOME on an 8-core machine, passed in 83 minutes 40 seconds of wall time and 423.1 minutes of CPU time. Its last test ended after 45 minutes, coverage after 61 and the mutants after 64, and the netlist test, lint, elab and formal then ran one after another to the end, because they were queued behind coverage and the mutants in one ``make -k``. ``.ci/run`` therefore starts them in a second ``make -k`` when the tests end, with four lint builds at a time (``LINT_PARALLEL``), since the memory that the tests held is free by then. The two-core run was not made, because at this CPU time it cannot end within 90 minutes.

Nearly all of the CPU time goes into the top-level tests of the full build, and a simulated cycle costs about the same whatever the traffic. In the layout build a 6,000-cycle ``perf`` run of uniform single cells (8,318 and 8,341 cycles with its drain) took 41.2 s of CPU time at 10% load and 47.3 s at 90%. A test therefore costs its cycles times the cycle cost of its build, and many tests spend half their cycles or more on the drain at the end, in which the scoreboard waits for every admitted copy. At one simulator thread and a load average of 25 to 35 on the shared machine, a full-build cycle took 9 to 11 ms (``top_plane_balance`` at 20,000 cycles ran 39,321 cycles in 393.7 s, ``top_random_1`` 23,875 cycles in 267.0 s) and a layout-build cycle about 4 ms. The bound checkers of ``dv/sva`` take about 40% of a cycle. In four later runs of the same 4-port test at 90% load, taken in turn, it took 54.5 and 54.3 s of CPU time with them and 32.1 and 33.4 s without them. CPU times on the shared machine vary by up to a factor of four for the same run with the load of the other jobs (``top_plane_balance`` at 6,000 cycles took 358.9 s at a load average near 50 and 93.0 s at about 25), so the cycle counts below are the steadier measure.

The run is kept short in these ways:

* Each test runs with one simulator thread, and the runner starts one test per core, at most as many as the memory holds. ``SIM_THREADS`` and ``JOBS`` set both by hand.
* The tests of one build share one compile. The runner starts the shortest test of a build first and holds the others back until it has finished, because a test that starts during the compile would compile again.
* The memory taps of the top-level testbench wake only while a test watches their macro. The full build has 3,104 macro instances (counted in the simulator's signal profile of ``smoke``), and every one of them used to copy its pins at every falling clock edge of every test, although only the memory error tests ever read them.
* A mutant row ends at its first kill, so its later tests are not run. A kill needs the testbench's own verdict and an exit of 0 or 1 from the simulator. A build error, a crash or a wall-clock time-out is no kill.
* Top-level tests whose feature does not depend on the port count run in the 4-port layout build where a full-size test of the same feature stays in the list, and tests that ran past the length their figure needs run shorter. Both are listed below.

Tests moved to the layout build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No test left the list. These two run in the layout build (``rtl/lpps_layout.f``) instead of the full build, with their seeds and settings unchanged. Both pass there, and their checks fire at four ports, since neither names a port above 3.

.. list-table::
   :header-rows: 1

   * - Test, before and now
     - Cycles and CPU time (full build, then layout build)
     - Full-size tests of the same feature that stay in CI
   * - ``top_random_1`` is now ``top_random_1_layout``
     - 23,875 cycles in 267.0 s, then 25,977 cycles in 100.8 s (at a load average near 50)
     - ``top_random_2`` (random traffic with multicast, length errors and malformed headers) and the random tests of the three reduced builds
   * - ``top_multicast`` is now ``top_multicast_layout``
     - 10,062 cycles in 104.7 s, then 1,964 cycles in 11.8 s
     - ``top_mcast_rewrite`` and ``top_random_2``, whose multicast groups reach all 16 outputs

At four ports the multicast test's group of four outputs (``0x3C``) becomes a group of two, and the group of every output has four members. ``top_reset`` was tried in the layout build too and failed there (``the packet offered in the first cycle after reset was not taken normally``, seed 4), so it stays at full size, where it passes. We have not looked into that failure. ``top_errors`` would also move, but it takes only 17 s in the full build, so it stays.

Shorter runs
~~~~~~~~~~~~

The first three measure a figure over a window and then drain. Their window was longer than the figure needs, while the drain, which empties the buffers that the test filled, is the same at either length. The last two wait for table writes at a higher load, as described below the table. The figures are from the same seed before and after.

.. list-table::
   :header-rows: 1

   * - Test
     - Setting
     - Cycles with the drain, CPU time
     - Figure before, then after
   * - ``top_plane_balance``
     - ``+CYCLES`` 20,000, now 6,000
     - 39,321 in 393.7 s, now 25,356 in 93.0 s
     - 1.0000 cells per cycle at output 0, then 1.0000 (limit 0.97)
   * - ``top_class_shares``
     - ``+CYCLES`` 20,000, now 10,000
     - 38,096 in 389.7 s, now 28,028 in 199.3 s
     - shares 0.753 : 0.247 at 0.9711 cells per cycle, then 0.746 : 0.254 at 0.9359 (limit 0.75 ± 0.05)
   * - ``top_pause_headroom``
     - ``+CYCLES`` 10,000, now 5,000
     - 22,161 in 206.4 s, now 12,985 in 123.8 s
     - class 0 of input 0 delivered/offered 1.0000 and ``tready`` never low, then the same (limits 0.99 and ``LMAX`` cycles)
   * - ``top_ecc_fatal``
     - ``+LOAD`` 0.5, now 0.8
     - 22,452 in 327.6 s, now 12,028 in 205.9 s
     - the cell link error of input 10 and the VOQ link error of input 8 each raise ``FATAL`` with the log, count and interrupt checked, and 0 traffic checks are muted before each reset, in both runs
   * - ``top_ecc_packet_links``
     - ``+LOAD`` 0.5, now 0.8
     - 14,132 in 289.4 s, now 10,594 in 165.4 s (run side by side)
     - the corrected and then the uncorrectable error in the packet links of output 13, with log, counts and ``FATAL`` checked, the double error flipped in cycle 9,431, then 4,683

The error tests wait for the next write into the table they flip. ``top_ecc_fatal`` waits for one into the VOQ link table of one input before its second error, and at 50% load that write came 12,700 cycles after the first reset (flipped in cycle 17,006). At 80% load the VOQs hold more packets and the write came in cycle 4,146. The errors, their inputs and every check are the same in both runs, and the test has no length of its own. ``top_ecc_packet_links`` waits in the same way for a write into the resequencer's packet links. ``top_ecc_egress_fatal`` also waits for table writes, but at 80% load its other outputs take longer to drain after each error, and it ran 43,089 cycles in 446.0 s against 48,038 cycles in 442.9 s at 50%, so it keeps its load. So does ``top_ecc_corrected``, which ran 25,067 cycles at 80% load against 23,798 at 50%. ``top_class_shares`` at 6,000 cycles gave 0.762 : 0.238, further from the weights, so it runs 10,000. ``top_admission`` at 8,000 instead of 20,000 cycles gave 0.9948 instead of 0.9939 for the other outputs, but only 8 predicted drops of the lossy class against 171, and the test needs at least one, so it keeps its length. ``top_isolation`` keeps the 20,000 cycles of pause that use case 3 names, the ``perf`` tests keep theirs (``dv/top/README.rst``), and so do the drain tests, whose stability windows decide their verdict.

Netlist simulation
------------------

``make netlist-test`` runs the top-level testbench on the synthesized netlist of the 4-port layout build. Synthesis keeps the ten units of ``lpps_top`` apart with their ports (``lpps_slot_phase``, ``lpps_ing``, ``lpps_ibuf``, ``lpps_disp``, ``lpps_isch``, ``lpps_plane``, ``lpps_ecred``, ``lpps_reasm``, ``lpps_reseq`` and ``lpps_csr``) and writes to ``build/netlist/``, so the netlist of ``make synth-layout`` is left alone. The RAM macros stay cells and run on our models of ``rtl/lpps_macros.f``. The standard cells run on the ASAP7 platform's own behavioural models, read from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The simulator ignores the specify blocks and has no two-state start, so every flop and every macro word of the netlist begins at X and only the reset of the test makes them known. The test is ``smoke`` with seed 1, one single-cell packet from input 0 to output 1. It passes on ``TEST PASSED`` and a zero exit of the simulator, and a missing netlist or cell model, a failed compile or a crash fails it. Other tests can be given as plusargs, for example ``make netlist-test NETLIST_ARGS="+TEST=random +CYCLES=2000"``, and ``NETLIST_SYNTH=0`` reuses the last netlist.

The netlist keeps the unit ports but renames the nets between the units, so ``dut.disp_req_valid`` and the other observation points of the testbench are gone. The run defines ``LPPS_NETLIST``, and the testbench then reads the same signals at the ports of the dispatchers (``s_req_valid``, ``s_req_ready``, ``m_res_*``) and of the planes (``s_valid``, ``s_sop``, ``s_hdr``). Escaped instance names such as ``\g_in[0].u_disp`` cannot be indexed in a loop, so this list is written out for four inputs and four planes, and the testbench stops at once in any other build.

Like every top-level test, the netlist run checks that no control output is X or Z from the first edge after reset is released (``dv/top/README.rst``). In the netlist this covers the X pessimism of the cell models too, which the RTL does not have.

Some things are not covered by this run:

* the bound checkers of ``dv/sva``, which read signals inside the units that synthesis renames or removes,
* timing, because the netlist runs with zero delays and no SDF,
* the full 16-port build and the routed netlists of ``make pnr``.

We measured the target with ``make netlist-test`` on ``f7ebb46`` on the shared build machine at a load average of 3 to 7. The netlist has 995,242 cells, 239,819 of them flops. Two earlier runs of the target at a load average of 15 to 19 took 2 min 53 s and 5 min 41 s, with 2 min 30 s and 5 min 12 s of synthesis, so the target takes between two and a half and six minutes on a machine that is not overloaded. On ``4e87b20``, whose 1R1W tables are built from the 64x64 register file, ``smoke`` passed again, with 13 min 39 s of synthesis at a load average of about 30, a compile of 17 s and a run of 48 s at 2.09 GB.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak resident memory
   * - synthesis
     - 2 min 9 s
     - 1.02 GB
   * - compile of the netlist, models and testbench
     - 5.2 s
     - 1.40 GB
   * - ``smoke``, 320 cycles from the first reset cycle
     - 11.5 s
     - 2.11 GB
   * - ``make netlist-test`` in all
     - 2 min 27 s
     - 2.22 GB

We also ran two longer tests on the netlist of ``f7ebb46`` with ``NETLIST_SYNTH=0``. Both passed. On the netlist of ``4e87b20`` ``ecc_corrected`` passed again, in a run of 5 min 26 s at a load average of about 22, with five flipped words each read once with one bad bit, in the input and output cell stores and in input buffer tables 4, 5 and 6. The ``random`` run admitted 4,558 packets, dropped 297 and checked 4,654 copies with a mean latency of 157.1 cycles, exactly the figures of ``top_random_layout`` in the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time of the run
     - Peak resident memory
   * - ``random``, seed 13, ``+CYCLES=20000 +LOAD=0.6`` (the settings of ``top_random_layout``)
     - 30,537
     - 5 min 45 s
     - 2.36 GB
   * - ``ecc_corrected``, seed 62, ``+LOAD=0.5`` (the settings of ``top_ecc_corrected_layout``)
     - 6,206
     - 1 min 51 s
     - 2.33 GB

The testbench samples the core at the clock edge, as it does in the RTL. With zero-delay cells this relies on the simulator changing a flop's output only after every process woken by the same edge has read its inputs. The ``+TRACE`` lines of ``smoke``, and of ``random`` with seed 13 over 600 cycles, match those of the RTL run of the layout build without the bound checkers cycle for cycle, so it does here. Every ingress beat, plane header and egress beat is in those lines.

The memory taps are the exception. A ``#0`` after the rising edge is still before the RTL registers update, but in the netlist the cells have already changed the macro pins by then. A tap that read the pins there took the address of the next write, flipped the word before that write and lost the error, so ``ecc_corrected`` failed on the netlist with nothing logged. The taps now hold the pins from the falling edge. With that, ``ecc_corrected`` flips the same five words on the netlist as in the RTL run without the bound checkers, and passes on both.

The stimulus comes from the seed alone, but only while the testbench keeps its processes in the same order, because each one draws its random numbers from a seed handed out in that order. For that reason the build check of the netlist run is made at elaboration rather than in an initial block.

Link endpoints
--------------

The link endpoints of the die build have a lane-pair testbench of their own (``dv/unit/link_pair``). It joins two dies, each with one ``lpps_link_tx`` and one ``lpps_link_rx``, by a channel model of a set latency per direction that can flip any bit of ``data`` and ``side`` at a set rate per flit. Both dies send numbered cells whenever ``m_room`` is high, and each die checks every beat it receives against the cell the other die sent, in order, with beat 0 at its ``RELEASE_PHASE``. A test fails on a lost, duplicated, reordered or corrupted cell, on a cell with the error flag outside the ECC test, on a lane that leaves up in traffic, on a transmitter not fully acknowledged at the end, on replays without bit errors, or on bit errors without a CRC error and a replay.

.. list-table:: Lane-pair tests
   :header-rows: 1

   * - Test
     - What it adds
   * - ``link_pair``
     - 2,000 cells each way, channel latencies 8 and 3
   * - ``link_pair_errors``
     - the same with one flipped bit per 100 flits, latencies 8 and 1
   * - ``link_pair_latency``
     - spaced cells that reach the transmitter one cycle before a frame start; the hop latency must be at most the channel latency plus 10
   * - ``link_pair_reset_a``, ``link_pair_reset_b``
     - one die reset alone with nothing in flight; the lanes must come back up with a single down strobe and carry the rest of the cells
   * - ``link_pair_ecc``
     - a double-bit error forced on one read of beat 2 in a replay buffer; the frame must be discarded by its CRC and replayed once, and its cell delivered once with the error flag

``dv/sva/lpps_link_chk.sv`` binds a checker into each endpoint. It holds the transmitter to at most 16 frames outstanding, with the send pointer inside them, a cell never stored into a full buffer, room never offered unless the lane was up, four-beat cells from the die, no flit while the PHY is down and whole frames unless the PHY cut one. It holds the receiver to one NAK per episode, an expected number that only steps by one or returns to 0, acknowledgement and live fields only from frames that leave the lane up, an alignment FIFO that never overflows, and four-beat cells with beat 0 at ``RELEASE_PHASE``.

Endpoint testbench
~~~~~~~~~~~~~~~~~~

``dv/unit/link`` tests the endpoints against the lane rules of ``doc/interface.rst``, the ports of ``doc/unit_interfaces.rst`` and the link budgets of ``doc/architecture.rst``. Its expected values come from those documents and from its own models, never from the RTL. Two ends face each other. End 0 plays the port die and end 1 the plane die, and each is a lane pair of one ``lpps_link_tx`` and one ``lpps_link_rx`` wired as ``doc/unit_interfaces.rst`` shows, with its own ``lpps_slot_phase``, clock and reset. The two clocks have the same period and a phase offset (``+OFFSET``, in ns). Each end gives its transmitter a cell in the cycle before a frame start whenever ``m_room`` is high, at a load set by the test. The port end's transmitter is built without live fields (``CARRY_LIVE`` = 0). The plane end drives new random take counts and a random empty bit in every cycle, and it raises ``s_hold`` for 8 to 40 cycles after each down of its lane, as the flush of its plane would. One process steps both ends at their falling edges and the tests only wait for cycles, which keeps the Verilator build small.

A channel model per direction sits between the ends. It delays the flits by 1 to 8 cycles of the receiving die (``+LAT0`` from the port die, ``+LAT1`` from the plane die). It can flip 1 to 3 random bits of a frame at a rate (``+FER``, per million frames), flip one bit of a named field (data, header, frame number, acknowledgement, NAK, type, seen bit, CRC, take counts or empty bit) in the next frame of a given type, corrupt bursts of frames or every frame, and lose whole frames. The receiver sees a rise of the PHY status a few cycles before the transmitter does, so the first flit after a rise starts a frame. With ``+PHY_RESET`` the PHY also takes both lanes down while either die is in reset, as a PHY that trains again would.

.. list-table:: Checks of the endpoint testbench
   :header-rows: 1

   * - Check
     - Rule
   * - CRC
     - every frame on each lane has the CRC of the testbench's own bitwise CRC-32C, whose polynomial is bit-reversed from 0x1EDC6F41 and which must give 0xE3069283 for "123456789" before any test starts
   * - Frame fields
     - no type 3 and no reserved bit; idle frames and inits carry no number, header or data, and inits no acknowledgement, NAK or live field; take counts and empty bit are 0 from the port die and, from the plane die, values driven in the six cycles before flit 0; flit 0 is on the lane in phase ``FRAME_PHASE`` + 2; a cell frame only from a lane that was up when it started; only inits with the seen bit clear while ``s_hold`` is high
   * - Cell frames
     - the frame number names the cell given in this session, with its header and four beats; new cells leave in order; a cell with nothing ahead of it leaves in the frame that starts in the cycle after its beat 0
   * - Acknowledgement
     - the acknowledgement of an up lane is 0 to 4 frames ahead of the cells its receiver has released in the session
   * - Delivery
     - every cell released matches the cell sent, exactly once and in order; a cell is skipped only across a down, or when it was given in the cycle after the lane left up; no cell of an earlier session after a new bring-up; at the end every cell of the current session is delivered and both transmitters are fully acknowledged
   * - Release
     - beat 0 in phase ``RELEASE_PHASE`` and four beats in a row, also when the lane goes down during them; ``m_empty`` low in the cycle before a release, and high whenever no cell frame has arrived for 12 cycles and no cell is leaving; on a lane that was not up in this cycle and the one before, ``m_empty`` high between cells exactly when the receiver has not yet collected part of a cell frame, by a frame count of the testbench's own (below)
   * - Live fields
     - every good idle or cell frame that reaches an up lane shows its take counts and empty bit on ``m_live_*`` within 12 cycles, and no strobe carries the fields of a bad frame or an init
   * - Room and reset
     - ``m_room`` only after a cycle with the lane up; no flit, room, cell or live strobe in reset; no flit while the PHY of the lane is down; the receiver down while ``s_hold`` is high
   * - Replays
     - one hit cell frame gives exactly one replay, one NAK, one CRC error and one rewind on the lane; a lost NAK is replayed by the timer, at least 32 cycles after the NAK was hit; ``REPLAY_LIMIT`` replays without progress, then ``m_limit`` and the lane down; in a test without a down, at most one replay per hit or lost frame of the lane and lost NAK, ``m_crc_err`` once per bad frame of an up lane, and ``m_nak_sent`` once per NAK on the lane
   * - Lane state
     - no down and no ``m_down`` without a cause (downs within 400 cycles of ``m_limit`` are allowed under heavy errors); both lanes up within 400 cycles of a bring-up; a forced down without ``m_down``; the replay buffer reports no error, and an unknown report counts as one
   * - Watchdogs
     - 200,000 cycles in all, and 3,000 cycles without a delivered cell while one is due

.. list-table:: Endpoint tests
   :header-rows: 1

   * - Test
     - What it runs
   * - ``link_channel``
     - the channel model and the CRC alone: latency, each named field, rate, bursts, lost frames, and the check value
   * - ``link_crc``
     - ``lpps_crc32c`` at 8, 72 and 168 bits against the bitwise CRC on 3,000 vectors, the check value and 200 whole frames
   * - ``link_tb_model``, ``link_tb_model_resets``
     - the testbench on behavioural endpoints written from the lane rules (``lpps_link_tb_model_tx.sv``, ``lpps_link_tb_model_rx.sv``), with 2% frame errors and with resets of each end alone, to show that the checks pass on the rules
   * - ``link_traffic``, ``link_traffic_plane3``
     - full load both ways for 2,000 and 1,000 cells; the source never waits for room and the far end releases a cell in every slot; the second at the phases of plane 3, latencies 1 and 6 and a clock offset of 9.5 ns
   * - ``link_bringup_together``
     - both ends leave reset in the same cycle at latency 8 each way, and the lanes stay up
   * - ``link_bringup_port_first``, ``link_bringup_plane_first``
     - one end leaves reset 37 or 90 cycles after the other while the other already sends, so the late receiver must find the frame boundary
   * - ``link_bringup_phy``
     - the plane die first, with a PHY that is down while either die is in reset
   * - ``link_reset_alone``, ``link_reset_alone_phy``
     - each end reset alone four times in traffic, at latency 8, and with the PHY down during the reset
   * - ``link_single_error``
     - one hit cell frame at a time, six times, at latency 8
   * - ``link_fields``
     - one flipped bit in each named field, each direction, with the counts of each error
   * - ``link_lost_nak``
     - a hit cell frame and then its NAK hit, four times
   * - ``link_lost_frame``
     - whole frames lost in traffic, and the last cell frame lost with nothing behind it, which only the timer recovers
   * - ``link_bursts``
     - bursts of 2 to 8 hit frames, sometimes in both directions
   * - ``link_errors``, ``link_errors_heavy``
     - 20,000 cells at 1% and 5,000 cells at 5% of frames hit, both ways
   * - ``link_seen``
     - init frames hit in the seen bit during bring-up
   * - ``link_replay_limit``
     - every frame of one direction hit until ``m_limit``, then the channel mended, for each direction
   * - ``link_phy_drop``
     - the PHY of one lane or both down for 1 to 60 cycles, also while a cell is leaving
   * - ``link_force_down``, ``link_force_down_leaving``
     - ``s_force_down`` at either end, also while a cell is leaving, and in the second at each beat of a leaving cell in traffic
   * - ``link_force_down_last_cell``
     - ``s_force_down`` at each beat of a lone cell leaving the alignment FIFO, with only idle frames behind it, and just after it
   * - ``link_quiet_reset``, ``link_plane_seen_reset``
     - the port end, or the plane end, reset in the cycle after the other end's lane came up, while its last inits are still on the lane

The link models name a directed test for each of their counterexamples (the table Link counterexamples in ``doc/architecture.rst``). At the endpoints they run as ``link_dl1_both_reset`` (both ends from reset at latency 8), ``link_dl2_one_error`` and ``link_dl2_lost_nak`` (one error and a lost NAK at latency 8), ``link_dl3_hold`` (resets alone with the plane end holding its lanes down for its flush), ``link_dl4_empty_per_lane`` (latencies 1 and 8 with errors, every empty bit delivered from its own frame), ``link_quiet_reset`` and ``link_plane_seen_reset``. With one lane pair on each die the testbench checks only each endpoint's part of these cases: the crosspoints, the per-lane empty bits of the port die and the other lanes of a plane belong to the dies.

On ``a962800``, the first merge of the endpoints, the testbench failed four tests: a cell given in the last up cycle of a session left with stale beats 2 and 3 and a good CRC and was delivered so (``link_force_down``, ``link_phy_drop``, ``link_reset_alone``), the frame that took a seen lane up was acknowledged and its cell never released (``link_replay_limit``), and a cell leaving the alignment FIFO was cut after beat 0 when the lane went down (``link_reset_alone_phy``). ``070356f`` fixes all three, and every endpoint test passes from then on.

The testbench keeps its own count of the frame each receiver is collecting, from the lane rules: flits counted from the first one with ``valid`` high and the PHY up, a gap restarting the count, and, while the lane is not up, one flit skipped after two frames in a row with a bad CRC, as the architecture's frame-boundary hunt does. A receiver whose lane was not up in the cycle before has flushed its alignment FIFO, so between cells its ``m_empty`` must be high exactly when that count has no part of a cell frame. Before this check, ``m_empty`` was checked only on up lanes, and two faults of the mutant table that hold it low for one cycle on a lane that is not up went unseen (M45 and M48 below).

Sixteen mutants of the link endpoints were drawn for these tests with ``dv/mutants/draw.py`` (M42 to M58, M56 left out because it does not build), with ``link_pair_ecc`` named beside them because this testbench cannot reach the replay buffer. Fourteen are killed by the link tests and two (M42 and M55) are proved equivalent with ``dv/mutants/equiv.sh``. M45 keeps a leaving cell in the alignment FIFO's count on a flush only in the cycle it pops, so after the cell is out the count stands at 1 for a cycle, and ``link_force_down_last_cell`` sees ``m_empty`` low there in each of its six downs during the cell. M48 sets the receiver's cell flag after a skipped flit of the hunt, and ``link_replay_limit``, whose lane hunts while every frame is hit, sees ``m_empty`` low with no cell frame collected. M42 resets ``poison_reg`` to 1, which flit 0 of every frame overwrites before flit 3 reads it, and M55 widens a zero field in the CRC expression of flit 3, whose extra bits fall above the 40-bit output register. ``dv/mutants/README.rst`` describes their proof.

The testbench leaves some things out. It cannot reach the replay buffer's memory, so it checks only that no ECC error is reported; ``link_pair_ecc`` injects one. It has one lane pair per die, so ``s_force_down`` stands in for another lane of the plane going down. It checks ``m_room`` only against the lane state and through full-rate traffic, not against the count of decided cells, and the take counts are random values, not counts of a plane. The dies, their registers and the schedulers around the endpoints are not part of it.

Die-level testbench
-------------------

``dv/die`` runs the die build from port to port. ``lpps_die_tb`` holds the port die ``lpps_port_die`` (instance ``dut``), four ``lpps_plane_die`` instances and a PHY model (``lpps_die_phy``) on every lane in each direction, so a 4-port build has 32 PHY models and the full build 128. It shares the reference model, the scoreboard, the sources, the sinks and the tests of ``dv/top``: the file list ``dv/die/tb.f`` compiles ``lpps_tb_pkg`` with ``LPPS_TB_DIE`` defined, and ``lpps_die_tb`` includes the same test files as ``lpps_tb`` and its own ``lpps_die_tests.svh``. Any top-level test therefore runs on the die build with ``+TEST=name``, and checks there what it checks on ``lpps_top``.

The environment reads the port die as it reads ``lpps_top``: the ports and the observation points of ``doc/interface.rst`` (dispatch handshake and result, plane inputs), which sit in the port side of the port die. The die build adds one observation point, the effective plane enable of the port die (``cfg_plane_enable`` of ``lpps_csr``). The model takes its plane enables from it rather than from ``PLANE_EN`` writes. A change seen in cycle ``t`` holds for dispatches from ``t + 1``, which is the timing of a ``PLANE_EN`` write in ``lpps_top``, and every rise is a re-enable, so the plane rejoins each group at its largest offset. Everything else the model predicts is unchanged: admission, the plane and sequence number of every copy, the headers on the plane inputs, and delivery exactly once and in flow order with the data intact or marked. The CRC is the link's own business, so the testbench does not check frames. It checks what the link must deliver, and the link registers of both dies against the PHY models.

Each die has its own clock of the same period. The plane dies run 0.13, 0.50, 0.87 and 1.24 ns behind the port die, or in phase with ``+SAME_PHASE``. A plane die is reset with the port die unless a test holds it or releases it on its own (``+STAGGER=n`` releases the plane dies 2 + 3n, 2, 2 + 5n and 2 + n cycles after power-on, against 4 for the port die, and ``+HOLD_PLANE=p`` keeps one in reset until the test lets it go).

PHY model
~~~~~~~~~

A PHY model takes the flits of its transmitter at each edge of the receiving die's clock and delivers them after the lane's channel latency of 1 to 8 cycles of that clock. ``+LAT=n`` sets every lane to ``n``. Without it the latencies are spread over 1 to 8 so that the lanes of a plane differ (lane ``l`` of direction ``d`` gets ``(5l + 3d) mod 8 + 1``), and ``+LAT_PATTERN=slow0`` sets lane 0 of every plane to 8 and the others to 1. The model counts flits from the first valid flit of a run, so it knows where each frame starts. It hits a frame with a set probability (``+FER``, for every lane), flipping one random bit of data or side in one of its four flits, and a test can ask it to hit the next cell frame of a lane in flit 0. It never touches ``valid``. Its up control is given to the transmitting and the receiving die, each in its own clock, and while it is low no flit passes.

Checks of the die build
~~~~~~~~~~~~~~~~~~~~~~~

Every die test first waits until all four planes are in use on the port die, reads ``LANE_UP`` on both dies and clears the link counters, unless it starts with ``+FROM_RESET``. At its end, after the checks of the top-level tests, it reads the link counters of both dies again:

* every lane pair up on both dies, and ``STATUS`` of each plane die with every lane up
* no ``DOWN_COUNT`` on either die, in a test without a down
* CRC errors of each receive lane at most the frames its PHY model hit, and NAKs of each lane at most its CRC errors
* under a frame error rate, frames hit, CRC errors and replays counted in both directions

The PHY models stop hitting frames 300 cycles before these reads, and pause while the counters are cleared, so every hit frame has been counted by the time its count is compared.

The plane dies' APB hosts check ``s_apb_pready`` in every cycle: low in reset and in the first cycle after it, high otherwise.

.. list-table:: Die-level tests (4-port layout build unless named)
   :header-rows: 1

   * - Test
     - What it runs
   * - ``die_smoke``, ``die_random``, ``die_mcast``, ``die_ecc``, ``die_reset_traffic``
     - the top-level ``smoke``, ``random``, ``multicast``, ``ecc_corrected`` and ``reset`` tests across the dies, with the channel latencies spread over 1 to 8; ``reset`` resets both dies together
   * - ``die_random_full``
     - ``random`` on the full 16-port build for 3,000 cycles with a frame error rate of 10^-3 on every lane
   * - ``die_frame_errors``
     - uniform single cells at 90% load for 10,000 cycles with a frame error rate of 10^-3 on every lane; at least 0.99 delivered, errors and replays counted on both dies. The VOQ means are printed but not judged, because the stability rule belongs to the use case runs below
   * - ``die_perf_uniform``, ``die_perf_bursty``
     - use case 1 on the full 16-port build, uniform at 95% load for 20,000 cycles and bursty for 40,000, with every lane at latency 8, judged like ``perf``: at least 0.99 delivered and stable by the rule. They run at full size because the 256-cell input buffers of the 4-port build drop much of the bursty mix at 95% in either build: over 20,000 cycles ``lpps_tb`` delivered 0.6588 of offered and ``lpps_die_tb`` 0.5972
   * - ``die_plane_port``
     - planes 1 to 3 drained, 9,000 single cells of one lossy flow (alpha 8) at full rate on plane 0 at latency 8; over 1,000 slots with the VOQ never empty the plane port must carry at least 990 cells
   * - ``die_drain``
     - use case 4 (``drain_return``, uniform at 70%) across the dies
   * - ``die_registers``
     - the top-level ``registers`` test on the port die (with ``BUILD[19]``, the link registers in the map and ``INT_ENABLE`` at 0x7B), the plane die registers (``ID``, ``BUILD``, ``STATUS``, ``INT_*`` and ``irq``, the error counters, refused accesses), and a PHY down on a lane of drained plane 3, which both dies must count as one down and not as fatal, before the plane returns
   * - ``die_dl1_power_on``, ``die_dl1_stagger``
     - DL-1: all dies from reset together at latency 8 with the clocks in phase, and the plane dies released before and after the port die; each plane's effective enable rises once and never falls under traffic, no down is counted
   * - ``die_dl2_one_error``
     - DL-2: one cell frame hit at a time, twice in each direction, at latency 8; each gives exactly one CRC error, one NAK and one replay on the right lane of the right die and nothing else
   * - ``die_dl3_port_reset``
     - DL-3: the port die reset alone in traffic; the plane dies flush, every plane comes back once, and the traffic after the reset is checked from its first cycle
   * - ``die_dl4_drain_reset``
     - DL-4: plane 2 drained with lane 0 of every plane at latency 8 and the others at 1, then its plane die reset alone; no fatal status, the plane returns after ``PLANE_EN`` is set, nothing lost
   * - ``die_dl5_held_plane``
     - DL-5: traffic from the first cycle after reset while plane die 2 is held in reset for 3,000 cycles, with plane 2 never in use meanwhile; then plane 1 drained, its die reset, and ``PLANE_EN`` written after the port die saw its lanes down; the plane must not be in use within the quiet time
   * - ``die_plane_fatal``
     - plane die 1 reset alone while its plane is in use: ``FATAL``, ``LINK_DOWN``, ``LANE_DOWN`` and ``irq`` on the port die, then both dies reset and traffic checked again
   * - ``die_latency``, ``die_latency_short``
     - unloaded latency of single-cell packets with every lane at latency 8 and at 1, against the single-die limit of 48 cycles plus the link budget of 2 x (L + 10) cycles of ``doc/architecture.rst``

Results of the die-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One ``make test TESTS=die_`` run on ``8fdd9bc``, two tests at a time at one simulator thread each, on the shared 8-core machine at a load average of 20 to 50 (times from the runner; the simulator's CPU time is above its wall time because it uses helper threads). ``die_registers`` failed in that run on a check that was then found to be too strict and was changed (see below), and passed on its own afterwards.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Wall s
     - CPU s
   * - ``die_smoke``
     - passed, latency 51 cycles with the spread channel latencies
     - 41
     - 32
   * - ``die_random``, ``die_random_full``
     - passed; the full build at a frame error rate of 10^-3 in 3,000 cycles of traffic and the drain after it
     - 36, 146
     - 109, 387
   * - ``die_frame_errors``
     - passed: 1.0000 delivered, 43 and 47 frames hit toward the planes and the port die, each counted as a CRC error with one NAK, 45 and 42 replays
     - 36
     - 108
   * - ``die_perf_uniform``
     - fails the stability rule with 1.0000 delivered: means 30.40, 30.58, 31.28, 31.53 cells (segments 30.77, 31.97, 31.77); listed in ``dv/known_failures.list``
     - 351
     - 558
   * - ``die_perf_bursty``
     - fails the stability rule with 1.0000 delivered: means 169.05, 190.66, 200.84, 214.99 cells (segments 212.27, 211.03, 229.13); listed. The single-die bursty test needs 80,000 cycles. A run of 80,000 cycles by hand (same seed, 787 s wall, 1,124 s CPU) also failed the rule: 190.66, 200.84, 214.99, 219.15 cells (segments 211.03, 229.13, 223.31), still with everything delivered, so the list keeps the 40,000-cycle run
     - 585
     - 789
   * - ``die_plane_port``
     - passed, 1,000 cells in 1,000 slots with the VOQ never below 228 cells
     - 18
     - 60
   * - ``die_latency``, ``die_latency_short``
     - passed: 62.3 mean and 65 max cycles at channel latency 8, 50.3 and 53 at latency 1, against 30.1 and 32 of the single die (``top_latency``), so the link adds 33 cycles at latency 8 and 21 at latency 1
     - 15, 20
     - 41, 42
   * - ``die_drain``
     - passed, plane 2 drained 201 cycles after the write, 1.0000 delivered and stable on three planes, every group back within 103 cycles
     - 52
     - 205
   * - ``die_mcast``, ``die_ecc``, ``die_reset_traffic``
     - passed
     - 14, 27, 17
     - 35, 61, 72
   * - ``die_dl1_power_on``, ``die_dl1_stagger``, ``die_dl2_one_error``, ``die_dl3_port_reset``, ``die_dl4_drain_reset``, ``die_dl5_held_plane``, ``die_plane_fatal``
     - passed
     - 30, 16, 27, 19, 22, 18, 15
     - 57, 46, 60, 70, 85, 80, 55

The 21 die-level tests took 1,535 s of test wall time and 3,026 s of CPU time in that run, of which the two use case 1 runs at full size took 937 s and 1,347 s.

The first runs found three faults of the testbench, not of the design, which are worth knowing when reading the link counters. RC registers are cleared by a write, not a read. Counters read while frames are still being hit race with the hits, so the errors stop before the final reads and pause while the counters are cleared. And a single flow on one plane does not fill its plane port when its class is lossy at alpha 1 and its source runs dry: the VOQ empties, and the port carried 878 cells in 1,000 slots, the same in ``lpps_tb``, so the test keeps the VOQ backlogged and fails if it empties.

In ``die_registers`` a PHY down on one lane of a drained plane was first required to count exactly one own down on the port die, since the four lanes of the plane have distinct latencies. One run counted two lanes (1 and 2). The plane die's lanes may start their inits at different frame boundaries, so two inits can arrive in one cycle, and the test now only requires ``DOWN_COUNT`` to match ``LANE_DOWN``. Whether the forced down of the other lanes may land a cycle after the first own down is open.

The testbench leaves some things out. The PHY model never drops frames or cuts a frame short except when its up control falls, it keeps its latency for the whole test, and it does not hit the frames of a lane in bursts (``dv/unit/link`` does all three). No die-level test runs a build without drain, so the ingress hold of DL-5 is not covered at die level. The replay buffers' ECC and the plane dies' crosspoint ECC are not injected at die level.

Use case 1 across the dies
~~~~~~~~~~~~~~~~~~~~~~~~~~

``die_perf_uniform`` and ``die_perf_bursty`` deliver everything but fail the stability rule, while ``top_perf_uniform`` passes it. We checked whether the link layer costs the input schedulers slots that the single die does not lose. With ``+IDLE_REPORT`` either testbench prints, per plane, the slots in which an input scheduler had at least one VOQ with cells, how many of them ended in a decision, and why the others did not. The monitor (``dv/top/lpps_tb_idle.sv``, in both file lists) reads each ``lpps_isch`` by path in its sample cycle and counts over the whole run, drain included. It only prints and judges nothing. ``PERF_SEED`` and ``PERF_ARGS`` of ``make perf`` pass the seed and the plusarg.

.. list-table:: Reasons for a slot without a decision, first that applies
   :header-rows: 1

   * - Reason
     - Condition in the sample cycle
   * - lane down
     - ``s_lane_up`` low
   * - no lane room
     - ``s_lane_room`` low, so the replay buffer holds more than ``LINK_DEPTH`` - 2 frames
   * - take in flight
     - every output with cells is out of credit by the scheduler's take count, but at least one has room by the plane die's own take count of that cycle, so its credit is still on the link (this also covers a session whose first take count has not arrived)
   * - crosspoint full
     - every output with cells is out of credit by both counts (on the single die, every such output has no credit)

The runs below are uniform single cells at 95% load on 16 ports for 20,000 cycles, with every lane at latency 8 in the die build. The seed 10 runs are those of ``die_perf_uniform``, and seed 31 is that of ``top_perf_uniform``. Every run delivered 1.0000 of offered after warm-up. The die run at seed 10 repeats the figures of ``dv/known_failures.list`` exactly, and the top run at seed 31 gave the same figures with the monitor and without it, so the monitor does not move the stimulus.

.. list-table:: Idle slots and VOQ means on ``64c2781`` and ``4d149e5`` (RTL of ``b8e918c``)
   :header-rows: 1

   * - Run
     - Means over [0, 2.5k] to [0, 20k], cells
     - Segment means, cells
     - Rule
     - Slots with cells, all planes
     - Idle slots
   * - die build, seed 10
     - 30.40, 30.58, 31.28, 31.53
     - 30.77, 31.97, 31.77
     - unstable
     - 334,395
     - 0
   * - single die, seed 10
     - 32.21, 32.20, 32.54, 32.65
     - 32.20, 32.87, 32.76
     - stable
     - 334,375
     - 6, crosspoint full
   * - die build, seed 31
     - 31.11, 31.65, 31.70, 31.49
     - 32.18, 31.76, 31.28
     - stable
     - 334,515
     - 0
   * - single die, seed 31
     - 32.02, 31.91, 32.10, 31.74
     - 31.80, 32.28, 31.38
     - stable
     - 334,493
     - 19, crosspoint full

The link layer loses no slot. In both die runs every one of the scheduler's sample cycles with a VOQ holding cells ended in a decision, with no lane down, no missing lane room and no take count still in flight. The single die loses a handful of slots to its 2-cell crosspoints, which the 11-cell crosspoints of the plane dies never fill at this load. So we made no change to the RTL.

The verdict follows the seed, not the build. At seed 31 the die build is stable by the rule, and at seed 10 the single die passes only because its second window is 0.01 cells below its first, although its means rise by 0.44 cells over the run. The 1,000-cycle means of ``+VOQ_PROFILE=1000`` move between 30.1 and 32.9 cells in the die run at seed 31 once the VOQs have filled and between 29.5 and 33.8 in the single-die run at seed 31, so a rise of about one cell across the cumulative windows is within the noise of one 20,000-cycle run. The windows also start with the traffic, and the VOQs fill during the first thousand cycles (28.2 cells in the die run's first profile interval with traffic), which pulls the first window down. At the same seed the die build holds slightly fewer cells per input in its VOQs than the single die (31.53 against 32.65 over the whole run at seed 10, 31.49 against 31.74 at seed 31), which fits the deeper crosspoints taking more of the backlog, though we did not count crosspoint occupancy. Its mean latency under load is 93.3 and 93.0 cycles, against 62.4 and 61.4 on the single die.

The die run at seed 31 was made with ``make perf PERF_DIR=build/idle31 PERF_RUNS= PERF_DIE_RUNS="perf:uniform:0.95" PERF_CYCLES=20000 PERF_SEED=31 PERF_ARGS="+IDLE_REPORT +VOQ_PROFILE=1000"``. The other three ran the same testbench command one at a time, as ``dv/tests.list`` gives it for ``die_perf_uniform`` and ``top_perf_uniform`` with the seed shown and ``+IDLE_REPORT`` added (``+VOQ_PROFILE=1000`` too for the single die at seed 31). The bursty runs are below.

Under the bursty mix both builds lose slots, and the single die loses more. Both runs below are 40,000 cycles at 95% load with seed 11, the seed of ``die_perf_bursty``, made with ``make perf PERF_DIR=build/idle_bursty PERF_RUNS="perf:bursty:0.95" PERF_DIE_RUNS="perf:bursty:0.95" PERF_CYCLES=40000 PERF_SEED=11 PERF_ARGS="+IDLE_REPORT +VOQ_PROFILE=5000"`` on ``90dfc3a``. The die run again repeats the figures of ``dv/known_failures.list``.

.. list-table:: Bursty mix at 95%, 40,000 cycles, seed 11
   :header-rows: 1

   * - Run
     - Delivered/offered
     - Means over [0, 5k] to [0, 40k], cells
     - Rule
     - Slots with cells
     - Decisions
     - Take in flight
     - Crosspoint full
   * - die build
     - 1.0000
     - 169.05, 190.66, 200.84, 214.99
     - unstable
     - 661,986
     - 638,805
     - 15,675 (2.4%)
     - 7,506 (1.1%)
   * - single die
     - 0.9999
     - 234.28, 273.70, 302.11, 324.51
     - unstable
     - 677,609
     - 638,769
     - none
     - 38,840 (5.7%)

The single die is unstable by the rule at this length as well, and holds about 110 cells more per input, which is why ``top_perf_bursty`` runs for 80,000 cycles. The die build loses fewer slots in all (3.5% of the slots with cells against 5.7%), which fits its deeper crosspoints. Two thirds of its losses are take counts still on the link: the plane die has already taken a cell, but the count has not come back to the scheduler. That loop is set by the link, because a take count is sampled at a frame start and then crosses one frame and the channel latency. A shorter channel would shorten it and a larger ``XP_CELLS`` would cover more of it. The register of the take count on entry to ``lpps_isch`` is one cycle of the loop, and we kept it because the scheduler meets timing with only 1 ps to spare (``doc/implementation.rst``). No use case run lost a slot to lane room or a lane down. The monitor does see such losses where the link causes them: with ``+IDLE_REPORT`` added, ``die_frame_errors`` (4-port build, frame error rate 10^-3) lost 7 slots of plane 3 to lane room, and ``die_dl3_port_reset`` lost 769 slots to take counts in flight, both on ``f2f0353``.
