Lifford-PPS verification
========================

The core is verified in simulation against a transaction-level reference model (``dv/top``), with unit testbenches for the hardest units (``dv/unit``) and bound checkers that carry the invariants of every unit (``dv/sva``). ``make test`` runs the per-landing tier of them in the simulator and ``make regress`` all of them (CI run, Test tiers). On top of that, ``make formal`` proves the three properties that random simulation is least likely to break on its own: the dispatcher bound, the resequencer order and the crosspoint credit loop. Each proved property is also a concurrent assertion in a bound checker, so the same rule is checked at full size in every simulation that instantiates the unit.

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
* a build fails, or a test fails that is not in ``dv/known_failures.list``,
* in a run with a build of the 32-port family, that family's own lines or branches are below 90%, or the points that only its builds have are (32-port family, below).

A failing test's data file is deleted, known failures included, so nothing counts as covered by a run that did not pass.

The run script prints the wall and CPU time of every build and test. ``COVERAGE_DIR`` moves the whole run from ``build/coverage`` to another folder, so that a partial run with ``COVERAGE_LIST`` does not delete the data of another.

Cover points
~~~~~~~~~~~~

Each cover point is a coverpoint with one bin in a covergroup of a checker module that is bound into the unit. We use covergroups rather than cover properties because the error tests call ``$assertoff`` on the core just before the error they wait for, and that turns cover properties off too. So ``c_int_fatal`` was never hit as a cover property. The groups are sampled with arguments from an ``always`` block, because in Verilator 5.052 a covergroup with a clocking event reads the signals of the first instance of its module, so the dispatcher points of inputs 1 to 3 were lost. Verilator adds up the bins of every instance. ``get_coverage()`` returns 0 in Verilator, so the report reads the bins from the data files.

The last three points are bound only when ``LPPS_32`` is defined, so they exist in the builds of the 32-port family alone. A run without such a build reports them as missed. The completed lists of design review row WB-1 are kept in the resequencer's ``lpps_reseq_lists``, which is where the append and the pop meet, so that is where its point is bound.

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
   * - ``c_disp_eight_plane_tie``
     - ``lpps_disp``, 32-port family
     - all eight planes fresh and at one offset when a copy of a group that has dispatched before is placed, so the lowest index must win
     - ``disp_directed_32``, ``top_ecc_corrected_32_layout``, ``top_random_32_layout``
   * - ``c_disp_zero_plane_disabled``
     - ``lpps_disp``, 32-port family
     - a copy is placed while a disabled plane holds the group's zero offset and every enabled plane is above 0 (WB-4)
     - ``disp_zero_plane_32``, ``disp_directed_32``
   * - ``c_reseq_append_meets_last_pop``
     - ``lpps_reseq_lists``, 32-port family
     - a completed packet is appended to the context whose last entry is popped in the same cycle, so it becomes the head (WB-1)
     - ``egress_wb1_32_layout``, ``top_random_32_layout``

The report names every test that hits each point, so this column can be checked against ``build/coverage/report.txt``.

Builds
~~~~~~

Verilator inlines every module by default, which for the top level gave 124 MB of C++. Three options bring the 4-port layout build of the top level to 44 MB, which compiles in about 9 minutes with two jobs on the loaded build machine:

* ``-fno-inline`` keeps modules apart, so a unit repeated per port is compiled once.
* ``-fno-gate`` stops Verilator from copying a wire's expression into each reader. Without it every SECDED syndrome tree is copied into each of the 512 corrected data bits.
* ``--unroll-count 4 --unroll-stmts 64`` keeps the per-bit loops of the testbench's memory taps as loops.

Verilator warns that ``-fno-gate`` may cause ordering problems. The top-level, dispatcher, input buffer, egress and library tests listed below pass with it. ``--x-assign fast`` replaces the random values for X assignments, and ``--x-initial unique`` stays, so that ``+verilator+rand+reset+2`` can start registers at random values. The C++ is compiled with ``-O1`` for the model and ``-O0`` for the rest (``COVERAGE_OPT``).

Without split options, Verilator's makefile compiled the die-level testbench with one job as a single 97 MB translation unit, about 20 CPU minutes in the compiler. ``dv/coverage/run.sh`` therefore splits the output into files of at most 20,000 statements and functions of at most 2,000 (``--output-split`` and ``--output-split-cfuncs``, or ``COVERAGE_SPLIT`` and ``COVERAGE_SPLIT_CFUNCS``), which also lets the compiler work on each file alone. The figures are under CI cost.

The short unroll limits leave the loops over flows and ports rolled, and Verilator 5.052 gets one kind of non-blocking assignment wrong in a rolled loop. When the loop assigns single bits of a vector with non-blocking assignments, and another process also assigns that vector with a non-blocking assignment, only the bit of the last iteration is written. A testbench built for coverage should therefore build such a vector with blocking assignments and drive it in one assignment. The input buffer testbench does this for its 64 grant inputs, which its initial block also clears. Driven bit by bit, only flow 63 was granted in Verilator, and ``ibuf_random``, ``ibuf_busy`` and ``ibuf_ecc`` stalled at their watchdog while they passed in the simulator.

Tests under coverage
~~~~~~~~~~~~~~~~~~~~

Every entry of ``dv/coverage/tests.list`` names a per-landing test of ``dv/tests.list``, and ``dv/coverage/run.sh`` stops on any other entry, so coverage measures what CI runs on every landing. The top-level tests run in the 4-port layout build (``rtl/lpps_layout.f``). Its front end takes about a minute, while the full build's front end ran past seven minutes before we stopped it. The layout lines of ``dv/tests.list`` that the coverage list names have the seeds of their full-build lines. These top-level tests are not in the list:

* ``top_ecc_fatal``, ``top_starvation`` and ``top_admission`` expect the full build's sizes, so they fail in the layout build (no macro holds the ingress cell links, a class 2 packet is dropped, and the other outputs run below 99%). ``top_interrupts_layout`` raises FATAL from the ingress VOQ links instead.
* ``top_random_init`` fails at once, because ``+verilator+rand+reset+2`` starts the checkers and the testbench at random values too, while the simulator starts only the core's registers at random.
* ``top_drain_stability``, ``top_drain_uniform``, ``top_drain_bursty`` and the performance runs measure throughput over tens of thousands of cycles, which coverage does not need. The drain and return of a plane are reached by ``top_plane_drain`` and ``top_drain_mid_cell``.
* ``top_reset_layout`` and ``top_max_mix_layout`` were in the list while it could hold test lines of its own. Both failed in the simulator, so they are regression-tier lines and have left the list. ``top_max_mix_layout`` still fails (``dv/known_failures.list``), and ``top_reset_layout`` passes at some seeds only (Test tiers). The list without them still hits every cover point (Results).

The register block testbench (``dv/unit/csr``) is not used either. It drives everything from tasks of its module, which Verilator inlines at every call, giving one 32 MB C++ function. Verilator refuses ``no_inline`` for tasks. The register block is measured through the top-level tests instead.

The unit tests in the list are the ones that add to the top-level tests: the library tests, the dispatcher tests, which interleave ``LMAX`` and single-cell copies of one group hundreds of times where the top-level tests do it once, ``ibuf_ecc``, whose bit flips in the full build's cell link table reach the cell store's report of a corrected side-table error, and four egress tests (table errors and the flow counter preload). The input scheduler, egress credit, ingress and plane tests added no line, branch or cover point to the top-level tests in a run of the whole unit list without the input buffer tests. They are left out, because each costs a build of 40 s to 2.5 minutes on the loaded machine. The deep-crosspoint plane tests (``plane_deep_*``, in the 4-port build but for ``plane_deep_ecc_single``) and two tests of ``lpps_plane_csr`` are in, because only they reach the RAM crosspoints, the take counts, the flush and the plane die's register block. The plane die testbench (``plane_die_*``) has not been built in Verilator, and ``lpps_plane_die`` is measured through the die-level testbench below. ``ibuf_random`` and ``ibuf_busy`` pass in Verilator as well, but in a run with all three input buffer tests their data added no line or branch to that of ``ibuf_ecc``, and they ran for 321 s and 354 s, so they are left out too.

Eleven quick tests of the link endpoints from ``dv/unit/link`` are in the list, all from one build. Their header generator once filled the 39-bit header with two 32-bit part-select writes. Verilator 5.052 kept the bits of the second write above bit 38, and the encoder of the replay buffer then stored a check word that did not match the header, which showed up as a correction or a fatal report after the first cell. The header is now assigned whole and truncated, as the language requires either way.

The die build adds one build of the die-level testbench (``dv/die``) in the 4-port layout build and one of the input scheduler's live testbench. The register block testbench cannot be used for the link registers, for the reason above, and no unit testbench holds ``lpps_port_die_plane``, so the port die's lanes, its lane groups and ``lpps_csr_link`` are measured only through four die tests: ``die_dl2_one_error`` (a CRC error, NAK and replay in each direction), ``die_plane_fatal`` (a plane die reset in use, then both dies reset), ``die_dl4_drain_reset`` (a drain, the plane die reset alone and the plane enabled again) and ``die_registers`` (the registers of both dies and a PHY down on a drained plane). The last one also brings ``lpps_plane_die`` and the plane die's register block to full coverage, which they were not before. ``isch_live_room`` adds the room rule of the live take counts. ``isch_live_random`` and ``isch_live_down`` once ended with cells left in the testbench's VOQs under Verilator (147 and -2) while they passed in the simulator. The cause was the testbench: an increment of ``queued[plane][$urandom_range(...)][$urandom_range(...)]`` drew its random indices twice under Verilator, once for the read and once for the write, so cells moved between VOQs. The indices are now drawn before the increment, both tests pass in both simulators, and both are in the list.

``die_registers`` counted two downs on the port die for one PHY down of lane 1 of plane 3, where the test expects one, in a Verilator build of the testbench before its PHY models had random generators of their own. Built from the current testbench it passes in Verilator too.

The die-level build is the costliest of the list (see Results and CI cost).

32-port family
~~~~~~~~~~~~~~

The 32-port family has no RTL file of its own. Eight planes, eight beats and five-bit port fields change loop bounds, field widths and the generate branches that depend on them, so nearly all of its lines are lines of the 16-port build as well. We therefore measure it in its own builds and give it a figure of its own. No full-size 32-port build is in coverage. The family is measured in the top-level testbench of its 4-port layout build (``rtl/lpps_32_layout.f``) and in three unit testbenches at eight planes, with the nine per-landing tests at the end of ``dv/coverage/tests.list``:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Why it is in
   * - ``lpps_tb``, ``rtl/lpps_32_layout.f``
     - ``top_ecc_corrected_32_layout``, ``top_registers_32_layout``, ``top_ecc_uncorrectable_32_layout``, ``top_reset_32_layout``, ``top_random_32_layout``
     - reaches every unit of the core, the register block included, whose own testbench does not build in Verilator. Together these five hit every line and branch that the nine top-level tests of the layout build hit.
   * - ``tb_lpps_disp``, ``rtl/lpps_32.f``
     - ``disp_directed_32``, ``disp_zero_plane_32``
     - hits ``c_disp_eight_plane_tie`` and ``c_disp_zero_plane_disabled`` by design (the tie rounds and the WB-4 scenario), where the top-level tests hit them only by chance
   * - ``tb_lpps_egress``, ``rtl/lpps_32_layout.f``
     - ``egress_wb1_32_layout``
     - hits ``c_reseq_append_meets_last_pop`` in every run, since the test fails when no append meets a last pop
   * - ``tb_lpps_ing``, ``rtl/lpps_32_layout.f``
     - ``ing_random_32``
     - three branches of the ingress that no top-level test of the family reaches

``dv/coverage/run.sh`` counts a test as one of the family when its build reads an ``rtl/lpps_32*.f`` list. It merges the data of those tests on their own into ``build/coverage/family_32.info`` and the data of every other test into ``family_16.info``, and the report adds two figures below the cover points:

* ``32-port family`` is the lines and branches of ``rtl/`` over every point of the family's builds, counted from the family's tests alone.
* ``32-port only`` is the lines on which the family's builds have points and no other build of the run has any, with their lines and branches, and each such line named as hit or missed. These are the lines that only eight planes or eight beats elaborate. The figure needs a 16-port build in the same run, and otherwise the report says that it was not counted.

Both use the exclusions below. The second compares whole lines and not single branch points, because Verilator gives a line branch points in one build and only a line point in another. For example the ingress unit build at eight planes has 127 branch points on lines of the ingress and ``lpps_fifo.v`` that carry line points alone in the 16-port top-level build. Branch totals therefore hold only for the list they were measured on.

The nine tests were run on ``e9612fd``, whose RTL is that of ``bdc1468``, with ``COVERAGE_LIST=FILE JOBS=1 BUILD_JOBS=2 TOP_BUILD_JOBS=1 taskset -c 4-7 bash dv/coverage/run.sh`` on the shared machine at a load average of 18 to 30. They ran within two runs of a wider list, which also held the other eight-plane unit tests, and the report of ``fc65487`` was then made from the data files of the nine alone. All nine passed. Each of the three eight-plane points is hit by per-landing tests of the list, so no test was added for them. A run of the list's nine alone with ``dv/coverage/run.sh`` of ``8db8762`` (``COVERAGE_LIST``, same jobs) then gave the same lines, branches and cover point counts, all nine passed, and it took 530.8 CPU s for the four builds (the top level 436.3) and 121.2 CPU s for the tests. As a partial run it fails on the twelve 16-port cover points and the unmeasured ``lpps_csr_link.v``, which the rest of the list covers.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - lines of the 32-port family
     - 2,021 of 2,037, 99.2%
   * - branches of the 32-port family
     - 1,792 of 1,821, 98.4%
   * - eight-plane cover points
     - 3 of 3 hit: ``c_disp_eight_plane_tie`` 9 times, ``c_disp_zero_plane_disabled`` 43 times, ``c_reseq_append_meets_last_pop`` 13 times
   * - other cover points
     - 29 of 41 hit. The twelve missed (the eight link points of the die build, ``c_reseq_seq_wrap``, ``c_ebuf_first_cell_uncorr``, ``c_errlog_table_uncorr`` and ``c_int_fatal``) are hit by the 16-port tests of the list
   * - lines only the family's builds have
     - none, counted against four 16-port builds of the list (below)

Most of the 16 lines missed are error paths of the tables, and no per-landing test of the family puts errors into tables: the table error cases of ``rtl/lib/lpps_errlog_select.v`` (5 lines), the input buffer cell store's report of its side tables (6), the packet link cut of ``lpps_reasm.v`` (1) and the link table log of ``lpps_reseq_lists.v`` (2). The other two are the interrupt enable update of ``lpps_csr_errlog.v`` and one shift case of ``lpps_ing_pause.v``.

For the last row the report was run on the nine tests together with ``top_smoke_layout``, ``disp_directed``, ``egress_order2`` and ``plane_deep_fill_layout``, whose builds hold every unit of the core in the 16-port family. Every line on which the family's builds have a point also has one in those builds. So the family elaborates no counted line of its own, and any generate branch that only eight planes select holds nothing that Verilator counts. Its own figure is therefore the one above. A whole ``make coverage`` would compare against every build of the list, and it was not run.

The CPU times below are from the same runs, the builds with ``/usr/bin/time`` of the Verilator command (one compiler job each) and the tests from the run script's own count. On a machine this loaded a build's wall time was two to three times its CPU time.

.. list-table::
   :header-rows: 1

   * - Build
     - Build, CPU s
     - Tests, CPU s
   * - ``lpps_tb``, ``rtl/lpps_32_layout.f``
     - 423.2
     - 126.9 (``top_random_32_layout`` 65.3, ``top_ecc_corrected_32_layout`` 32.6, ``top_reset_32_layout`` 15.5, ``top_ecc_uncorrectable_32_layout`` 9.6, ``top_registers_32_layout`` 3.9)
   * - ``tb_lpps_disp``, ``rtl/lpps_32.f``
     - 25.6
     - 0.1
   * - ``tb_lpps_egress``, ``rtl/lpps_32_layout.f``
     - 42.1
     - 1.7
   * - ``tb_lpps_ing``, ``rtl/lpps_32_layout.f``
     - 31.5
     - 0.5
   * - all four
     - 522.4
     - 129.3

The family thus adds about 10.9 CPU minutes to ``make coverage``, four builds and nine tests, against the 42.4 CPU minutes of builds and about 51 CPU minutes in all that coverage took in the CI run on ``8caac27``. Most of it is the top-level build. A second build of the three unit testbenches took 51.7, 45.7 and 34.0 CPU s, so the unit figures vary by up to a factor of two with the load. The whole of ``make coverage`` was not run with the family in it, so its wall time in CI has not been measured.

These builds and tests were run and left out:

.. list-table::
   :header-rows: 1

   * - Build and tests
     - Build, CPU s
     - Result
   * - ``lpps_isch_tb``, ``rtl/lpps_32.f``, the five ``isch_*_32`` tests
     - 36.7
     - all passed (54.5 CPU s), no line or branch beyond the nine
   * - ``tb_lpps_ibuf``, ``rtl/lpps_32_layout.f``, ``ibuf_random_32_layout``, ``ibuf_busy_32_layout``, ``ibuf_ecc_32_layout``
     - 62.3
     - all passed (30.9 CPU s), nothing beyond the nine. The other seven input buffer tests of the family were not run under coverage
   * - ``lpps_plane_tb``, ``rtl/lpps_32_layout.f``, its four index builds, the five ``plane_*_32_layout`` tests
     - 65.7, 59.6, 55.5, 68.5
     - all passed in under a second each, nothing beyond the nine
   * - ``lpps_ecred_tb``, ``rtl/lpps_32_layout.f``, ``ecred_rr_32_layout``, ``ecred_hold_32_layout``, ``ecred_random_32_layout``
     - 27.4
     - all three fail in Verilator at cycle 3 (``grant 0001 input 3, expected 1 class 0 input 0``) and pass in the simulator (``make test`` of these three and ``ecred_rr``, 4 passed). ``ecred_rr`` of the 16-port build, built the same way, fails in Verilator in the same cycle (``input 15``, where 0 is expected), so this is not a fault of the family. The cause has not been found, and the egress credits are measured through the top level
   * - the other tests of the egress and dispatcher builds and of the top level above
     - 
     - ``egress_order8_32_layout``, ``egress_random_32_layout``, ``egress_xoff_32_layout``, ``egress_b2b_32_layout``, ``disp_random_32``, ``disp_multicast_32``, ``top_smoke_32_layout``, ``top_multicast_32_layout``, ``top_plane_drain_32_layout`` and ``top_latency_32_layout`` passed and added nothing beyond the nine. ``egress_full_32_layout`` fails in Verilator (``no read ever yielded to a write``, a check of the test on the traffic it drew) and ``egress_dwrr_32_layout`` is a known failure

Without the top-level build the unit tests reach 1,529 of 1,553 lines (98.5%), but the register block and the egress credits have no point at all there, because the register block testbench does not build in Verilator and the egress credit tests fail in it. That is why the top level is in the list.

Not added: the register block tests of the family (``csr_*_32``), whose testbench does not build in Verilator (Tests under coverage), the full-size 32-port builds of the top level, the plane, the egress credits and the resequencer, and every regression-tier test.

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

The list as it stands, every entry a per-landing test, was run on ``5a914bd`` with ``BUILD_JOBS=2 JOBS=2 TOP_BUILD_JOBS=1 bash dv/coverage/run.sh`` on the shared machine. All 54 tests of the core, unit and library builds passed. The compiler of the die-level build was killed while the machine's memory was exhausted by other jobs, so the four die-level tests were run on the split die-level build of CI cost, made with the same options from the same sources, and merged with the rest by the commands of ``dv/coverage/run.sh``. All four passed.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - lines of ``rtl/``
     - 2,665 of 2,698, 98.8%
   * - branches of ``rtl/``
     - 3,116 of 3,164, 98.5%
   * - cover points
     - 41 of 41 hit
   * - lowest unit
     - library (``rtl/lib``), 173 of 190 lines and 206 of 224 branches

The runs below are older.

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

``make mutants`` plants each row of ``dv/mutants/mutants.tsv`` in a copy of the RTL and runs the tests the row names, as ``dv/mutants/README.rst`` describes. The table has 66 rows, 30 from the units of the core, 16 from the link endpoints of the die build, 12 from the other new units of the die build (the port die's lanes, the lane group, the link registers and the live take counts of the input scheduler) and 8 from the lines of the 32-port build in the output buffer's gearboxes and the readout's spare TUSER bits. Every row must be killed by a test or proved equivalent under its unit's input contract, and at most two may be waived.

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
   * - the 8 rows of the 32-port build, M97 to M104, with the rows of ``lpps_reseq*``, ``lpps_osch`` and ``lpps_ecred``
     - M97 to M102 killed; M103 and M104 survive, and their miter proofs did not finish in 600 s, so both are now proved by the structural method of ``dv/mutants/equiv.sh`` (``struct`` in the unit's ``.method`` file: each copy flattened, registers matched by name, every matched signal proved equal by SAT and induction), in 96 s for M104 and less for M103; the same run fails on M102, a real fault, as it must; M04, M09, M19, M22, M38 and M39 killed, M33 waived
     - ``make mutants UNITS='lpps_reasm|lpps_reseq|lpps_osch|lpps_ecred' JOBS=2`` on the tree of ``48eb861``, M09 again with ``UNITS=lpps_osch`` after it was re-pointed to its moved line

The whole table has not been run in one ``make mutants`` since the link rows joined it. The formatting of the sources moved the lines of M16 and M20 down by one, so both rows were left stale until their line numbers were corrected. Their faults are unchanged. The link rows and their tests are described under Endpoint testbench below.

The rows of the link registers are killed by the register block's die tests (``csr_die_*``), the live take rows by the scheduler's live testbench (``isch_live_room``) and the lane group row by ``plane_die_smoke``, whose plane die shares that leaf. The rows of ``lpps_port_die_plane`` need the die-level testbench, because no unit testbench holds that module. M64, on the gate of the take counts, passed them only in the cycle of a live frame and was killed by ``die_random`` at its progress watchdog. It left the table when the receiver came to clear its take counts itself and the gate went, and the link testbench now checks that clear directly (its Live fields row below). M69 keeps a lane's empty bit only in the cycle of a live frame, so the plane is never seen drained, and ``die_drain`` reads no drained status after the plane 2 drain. M64 and M69 were killed again by the same tests with ``make mutants UNITS=lpps_port_die_plane`` on ``9325992``, after the port die was reformatted, and again with the lane group row on ``31596d7``, after the die-level testbench changed.

CI run
------

``.ci/run`` runs ``make test`` in front and the other checks beside it at a lower priority, so the checks take the cores that the tests leave idle. On a fresh clone with an empty HOME, the whole run must end within 30 minutes of wall time and 150 CPU minutes on an 8-core machine, and within 100 minutes of wall time when pinned to two cores (``taskset -c 0,1``). Machines of one kind differ by a factor of 1.5 to 2, and the 32-port build will add tests, so we aim the whole per-landing run at about 100 CPU minutes. Two cores give at most 200 CPU minutes in 100 minutes, less the tail in which the last long test runs alone, so the CPU time is the figure that decides both limits.

The last whole run, ``.ci/run`` on a fresh clone of ``674348c`` with an empty HOME on an 8-core machine, passed in 83 minutes 40 seconds of wall time and 423.1 minutes of CPU time. Every test was per-landing then. Its last test ended after 45 minutes, coverage after 61 and the mutants after 64, and the netlist test, lint, elab and formal then ran one after another to the end, because they were queued behind coverage and the mutants in one ``make -k``. ``.ci/run`` therefore starts them in a second ``make -k`` when the tests end, with four lint builds at a time (``LINT_PARALLEL``), since the memory that the tests held is free by then. The two-core run was not made.

Coverage and the mutants now run beside each other as well as beside the tests, the mutants on half the cores to bound the memory of the three, and ``dv/coverage/run.sh`` starts each coverage test as soon as its own build is done, while the other builds go on. The whole run was then measured twice, each on a fresh clone with an empty HOME. Pinned to two cores (``taskset -c 0,1``) on ``bdc1468``, before those two changes, it passed in 92 minutes 53 seconds and 168.9 CPU minutes, within the 100-minute aim, while other work ran on the machine's other six cores. On all eight cores on ``ec3f492`` it passed in 33 minutes 45 seconds and 195.0 CPU minutes, above both 8-core aims, with eight more per-landing tests and the 32-port family's coverage builds since the first attempt. ``make test`` ended after about 24 minutes, the mutants after about 16, and the run was held by the die-level coverage build (1,915 s of wall time, 22.8 CPU minutes) and its four tests.

That build is slow in wall time for a reason the split options do not reach. Verilator joins the split files into as many groups as build jobs (two here), and one group takes most of the compile. Built alone with ``--output-groups 0`` on four cores, the 958 files compile one by one, but the testbench's own module (``lpps_die_tb``, one 6.6 MB file holding the test tasks, which run as coroutines and are not cut by ``--output-split-cfuncs``) still compiles for over eight minutes at ``-O1`` after the rest is done. Splitting the die-level tests into more modules, or compiling that one file at ``-O0``, is the next step and was not tried. Both 8-core figures stay listed in the README's known issues after these two attempts.

Test tiers
~~~~~~~~~~

Every line of ``dv/tests.list`` begins with its tier, ``landing`` or ``regress``. ``make test`` runs the per-landing tier, which CI runs on every landing, and ``make regress`` runs both tiers, each test at the size and length of its line. Both end with a ``N passed, N failed`` line, and a line without a tier fails the run. ``TESTS`` picks tests by name within the tier.

The per-landing tier holds at least one test of every feature, use case, corner case, reset case and design review finding (``doc/design_review.rst``), at some build size. A full-size top-level test is in the regression tier only where a test in the 4-port layout build, or a shorter run, keeps its feature in the per-landing tier, and the table below names that test for each one. No test left the list or lost a check.

These tests stay at 16 ports in the per-landing tier:

* ``top_random_2`` (random traffic with errors and backpressure), ``top_random_init`` (random start state) and ``die_random_full`` (the die build with frame errors),
* ``top_isolation``, because use case 3 names its 20,000 cycles of pause and a run of 8,000 cycles fails (``top_isolation_short``),
* ``top_pause_headroom`` and ``top_reset``, which fail in the layout build,
* ``top_link_cells``, which names output 5,
* ``top_latency``, ``top_smoke`` and ``top_registers``, which take seconds.

The three reduced builds run at the layout size (``rtl/lpps_layout_nomcast.f``, ``rtl/lpps_layout_nodrain.f`` and ``rtl/lpps_layout_noflowstats.f``), each with a random test and the register test. ``make lint`` still lints them at full size.

We ran every new line in the simulator before giving it its tier. The 22 that passed are per-landing, and their figures show that their checks are reached at four ports. For example ``top_xoff_window_layout`` still lets seven packets start after the rise of ``m_xoff``, and ``top_mcast_rewrite_layout`` rewrites its group 51 times while one of its packets arrives. Seven new lines failed. They stay in the list, in the regression tier, and each is in ``dv/known_failures.list`` with the figures that failed:

* ``top_max_mix_layout`` sends from input 4, which the layout build does not have.
* ``top_isolation_layout``, ``top_plane_balance_layout``, ``top_perf_bursty_layout`` and ``top_pause_headroom_layout`` miss throughput figures that assume the full build's buffers. The layout build's limit for one class of ``LMAX`` copies is in ``doc/interface.rst``.
* ``top_reset_layout`` failed with ``the packet offered in the first cycle after reset was not taken normally`` (seed 4), because the testbench's source offered that packet three cycles after the release. Since every unit takes its reset through a register of its own, the traffic before that reset runs one cycle later, and the test passes at seeds 1 to 5. The source's timing has not changed, so another seed can still meet it.
* ``top_isolation_short`` is use case 3 with 8,000 cycles of pause.

Where the layout build cannot run a full-size check, its per-landing keeper is a unit test or a part of the feature. ``top_plane_balance`` is kept by ``ecred_balance``, ``top_starvation`` by ``ecred_starve`` and ``top_max_mix`` by ``disp_directed``, each at unit level. The bursty mix of use case 1 runs only in ``top_perf_bursty``, while the per-landing tier runs the uniform part (``top_perf_uniform_layout``). The double-bit error in the input buffer's cell links runs only in ``top_ecc_fatal``, because those links are flops in the layout build, and the per-landing tier raises ``FATAL`` from the input buffer's VOQ links (``top_interrupts_layout``).

The tier of each test:

.. list-table::
   :header-rows: 1

   * - Test
     - Tier
     - Build
     - Cycles, load
     - Covers
     - Per-landing test of the feature
   * - ``top_perf_bursty``
     - regress
     - ``lpps.f``
     - 80000, load 0.95
     - use case 1, bursty mix at 95%
     - ``top_perf_uniform_layout``
   * - ``top_perf_unbalanced``
     - regress
     - ``lpps.f``
     - 40000, load 0.9
     - use case 2, unbalanced w = 0.5 at 90%
     - ``top_perf_unbalanced_layout``
   * - ``top_perf_uniform``
     - regress
     - ``lpps.f``
     - 20000, load 0.95
     - use case 1, uniform single cells at 95%
     - ``top_perf_uniform_layout``
   * - ``top_perf_diagonal``
     - regress
     - ``lpps.f``
     - 20000, load 0.9
     - use case 2, diagonal at 90%
     - ``top_perf_diagonal_layout``
   * - ``top_perf_logdiag``
     - regress
     - ``lpps.f``
     - 20000, load 0.9
     - use case 2, log-diagonal at 90%
     - ``top_perf_logdiag_layout``
   * - ``top_smoke``
     - landing
     - ``lpps.f``
     - 
     - one single-cell packet from input 0 to output 1
     - 
   * - ``top_lengths``
     - regress
     - ``lpps.f``
     - 
     - every length from 1 to LMAX with every last-beat byte count
     - ``top_lengths_layout``
   * - ``top_random_1_layout``
     - regress
     - ``lpps_layout.f``
     - 20000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - ``top_random_layout``
   * - ``top_random_2``
     - landing
     - ``lpps.f``
     - 20000, load 0.6
     - random traffic with multicast, length errors, malformed headers and backpressure
     - 
   * - ``top_random_layout``
     - landing
     - ``lpps_layout.f``
     - 20000, load 0.6
     - random traffic with multicast, length errors, malformed headers and backpressure
     - 
   * - ``top_reset``
     - landing
     - ``lpps.f``
     - 
     - reset under traffic, APB read and ingress beat in the first cycle after it (DR-11)
     - 
   * - ``top_random_init``
     - landing
     - ``lpps.f``
     - 5000, load 0.5
     - random traffic from a random start state
     - 
   * - ``top_back_to_back``
     - regress
     - ``lpps.f``
     - 
     - back-to-back single cells of one flow, then a full-rate permutation
     - ``top_back_to_back_layout``
   * - ``top_max_mix``
     - regress
     - ``lpps.f``
     - 
     - offset written to LMAX and an LMAX copy taking it to 0 (DR-6)
     - ``disp_directed``
   * - ``top_seq_wrap``
     - regress
     - ``lpps.f``
     - 
     - sequence number wrap at dispatcher and egress
     - ``top_seq_wrap_layout``
   * - ``top_latency``
     - landing
     - ``lpps.f``
     - 
     - unloaded latency against 48 cycles (use case 5)
     - 
   * - ``top_errors``
     - regress
     - ``lpps.f``
     - 
     - short, long and malformed packets, counters and irq
     - ``top_errors_layout``, ``top_random_2``
   * - ``top_admission``
     - regress
     - ``lpps.f``
     - 20000, load 0.5
     - per-(output, class) dynamic thresholds and lossy drop (DR-3)
     - ``top_isolation``, ``ing_random``, ``top_random_2``
   * - ``top_pause_headroom``
     - landing
     - ``lpps.f``
     - 5000
     - pause headroom of a lossless class (R2-2)
     - 
   * - ``top_pool_move``
     - regress
     - ``lpps.f``
     - 
     - egress cap and minimum moves under a stopped output (R2-1)
     - ``top_pool_move_layout``, ``ecred_poolmove``
   * - ``top_plane_balance``
     - regress
     - ``lpps.f``
     - 6000
     - LMAX packets from every input to one output (R2-3, R3-1)
     - ``ecred_balance``, ``ecred_balance_layout``
   * - ``top_class_shares``
     - regress
     - ``lpps.f``
     - 10000
     - egress class shares 3:1 from separate inputs (R2-4)
     - ``top_class_shares_layout``, ``ecred_shares``
   * - ``top_isolation``
     - landing
     - ``lpps.f``
     - 20000
     - class isolation under pause for 20,000 cycles (use case 3, DR-3, DR-12, R3-5)
     - 
   * - ``top_registers``
     - landing
     - ``lpps.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - 
   * - ``top_plane_drain``
     - regress
     - ``lpps.f``
     - load 0.7
     - plane 2 drained and enabled again under load (use case 4, DR-9)
     - ``top_plane_drain_layout``
   * - ``top_multicast_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - multicast groups of one, two, four and every output
     - 
   * - ``top_random_nomcast``
     - regress
     - ``lpps_nomcast.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - ``top_random_nomcast_layout``
   * - ``top_registers_nomcast``
     - regress
     - ``lpps_nomcast.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - ``top_registers_nomcast_layout``
   * - ``top_random_nodrain``
     - regress
     - ``lpps_nodrain.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - ``top_random_nodrain_layout``
   * - ``top_registers_nodrain``
     - regress
     - ``lpps_nodrain.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - ``top_registers_nodrain_layout``
   * - ``top_random_noflowstats``
     - regress
     - ``lpps_noflowstats.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - ``top_random_noflowstats_layout``
   * - ``top_registers_noflowstats``
     - regress
     - ``lpps_noflowstats.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - ``top_registers_noflowstats_layout``
   * - ``top_ecc_corrected``
     - regress
     - ``lpps.f``
     - load 0.5
     - single-bit errors in every macro of the build (DR-7)
     - ``top_ecc_corrected_layout``, ``ibuf_ecc``, ``egress_ecc_tables``
   * - ``top_ecc_corrected_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - single-bit errors in every macro of the build (DR-7)
     - 
   * - ``top_ecc_uncorrectable``
     - regress
     - ``lpps.f``
     - load 0.5
     - double-bit errors in first and later cells (DR-7)
     - ``top_ecc_uncorrectable_layout``
   * - ``top_ecc_uncorrectable_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - double-bit errors in first and later cells (DR-7)
     - 
   * - ``top_ecc_fatal``
     - regress
     - ``lpps.f``
     - load 0.8
     - double-bit errors in the input cell and VOQ links, FATAL and reset (DR-7)
     - ``top_interrupts_layout``, ``ibuf_ecc``
   * - ``top_ecc_packet_links``
     - regress
     - ``lpps.f``
     - load 0.8
     - single and double errors in the resequencer packet links (DR-7)
     - ``top_ecc_packet_links_layout``
   * - ``top_drain_stability``
     - regress
     - ``lpps.f``
     - 8000, load 0.7
     - throughput and VOQ windows on three planes after a drain (use case 4)
     - ``die_drain``, ``top_drain_mid_cell_layout``
   * - ``top_drain_uniform``
     - regress
     - ``lpps.f``
     - 20000, load 0.7
     - plane 2 drained and returned, uniform lengths (use case 4)
     - ``die_drain``
   * - ``top_drain_bursty``
     - regress
     - ``lpps.f``
     - 20000, load 0.7
     - plane 2 drained and returned, bursty lengths (use case 4)
     - ``die_drain``
   * - ``top_flow_stats``
     - regress
     - ``lpps.f``
     - 6000, load 0.5
     - flow counters in traffic and after it
     - ``top_flow_stats_layout``
   * - ``top_flow_stats_layout``
     - landing
     - ``lpps_layout.f``
     - 10000, load 0.6
     - flow counters in traffic and after it
     - 
   * - ``top_mcast_rewrite``
     - regress
     - ``lpps.f``
     - 
     - multicast group rewritten while its packets arrive (DR-5)
     - ``top_mcast_rewrite_layout``, ``ing_random``
   * - ``top_reset_flow_stats``
     - regress
     - ``lpps.f``
     - load 0.5
     - flow counter read in the first cycle after a reset (DR-11)
     - ``top_reset_flow_stats_layout``
   * - ``top_reset_apb``
     - regress
     - ``lpps.f``
     - load 0.5
     - APB accesses in reset and in the first cycle after it
     - ``top_reset_apb_layout``
   * - ``top_starvation``
     - regress
     - ``lpps.f``
     - 
     - a class at its minimum granted while another holds its cap (R3-2)
     - ``ecred_starve``, ``ecred_starve_layout``
   * - ``top_min_raise``
     - regress
     - ``lpps.f``
     - 
     - POOL_MIN raise around a grant, and two raises (R3-3)
     - ``top_min_raise_layout``, ``ecred_raise_*``
   * - ``top_min_raise_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - POOL_MIN raise around a grant, and two raises (R3-3)
     - 
   * - ``top_ecc_packet_links_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - single and double errors in the resequencer packet links (DR-7)
     - 
   * - ``top_reset_apb_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - APB accesses in reset and in the first cycle after it
     - 
   * - ``top_ecc_egress_fatal``
     - regress
     - ``lpps.f``
     - load 0.5
     - double errors in the output buffer tables and packet links, each with a reset
     - ``top_ecc_egress_fatal_layout``, ``egress_link_double``, ``egress_table_double_*``
   * - ``top_ecc_egress_fatal_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - double errors in the output buffer tables and packet links, each with a reset
     - 
   * - ``top_pool_full``
     - regress
     - ``lpps.f``
     - 
     - cells in use fill EBUF_CELLS and no further grant
     - ``top_pool_full_layout``
   * - ``top_pool_full_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - cells in use fill EBUF_CELLS and no further grant
     - 
   * - ``top_drain_mid_cell``
     - regress
     - ``lpps.f``
     - load 0.7
     - plane disabled on beats 1 to 3 of a cell (DR-9)
     - ``top_drain_mid_cell_layout``
   * - ``top_interrupts``
     - regress
     - ``lpps.f``
     - load 0.5
     - each INT_STATUS bit, its enable and W1C, FATAL and reset
     - ``top_interrupts_layout``
   * - ``top_interrupts_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - each INT_STATUS bit, its enable and W1C, FATAL and reset
     - 
   * - ``top_registers_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - 
   * - ``top_drain_mid_cell_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.7
     - plane disabled on beats 1 to 3 of a cell (DR-9)
     - 
   * - ``top_xoff_window``
     - regress
     - ``lpps.f``
     - 
     - packets started after m_xoff rises held to seven (R4-2)
     - ``top_xoff_window_layout``
   * - ``top_reset_reads``
     - regress
     - ``lpps.f``
     - 
     - two- and three-cycle resets while every output reads (R4-3)
     - ``top_reset_reads_layout``
   * - ``top_link_cells``
     - landing
     - ``lpps.f``
     - load 0.15
     - failed and stale cell links at output 5 (R4-1)
     - 
   * - ``die_smoke``
     - landing
     - ``lpps_layout.f``
     - 
     - one packet through the dies
     - 
   * - ``die_random``
     - regress
     - ``lpps_layout.f``
     - 10000, load 0.6
     - random traffic across the dies
     - ``die_frame_errors``, ``die_random_full``
   * - ``die_frame_errors``
     - landing
     - ``lpps_layout.f``
     - 10000, load 0.9
     - load at 90% with frame errors on every lane
     - 
   * - ``die_random_full``
     - landing
     - ``lpps.f``
     - 3000, load 0.5
     - random traffic with frame errors at 16 ports
     - 
   * - ``die_mcast``
     - regress
     - ``lpps_layout.f``
     - 
     - multicast across the dies
     - ``top_multicast_layout``, ``die_random_full``
   * - ``die_ecc``
     - landing
     - ``lpps_layout.f``
     - 
     - single-bit memory errors on the die build
     - 
   * - ``die_registers``
     - landing
     - ``lpps_layout.f``
     - 
     - registers of both dies, PHY down on a drained plane
     - 
   * - ``die_reset_traffic``
     - landing
     - ``lpps_layout.f``
     - 
     - reset under traffic on the die build
     - 
   * - ``die_drain``
     - landing
     - ``lpps_layout.f``
     - 20000, load 0.7
     - plane 2 drained and returned across the dies (use case 4)
     - 
   * - ``die_perf_uniform``
     - regress
     - ``lpps.f``
     - 20000, load 0.95
     - use case 1 across the dies, uniform
     - ``top_perf_uniform_layout``, ``die_frame_errors``
   * - ``die_perf_bursty``
     - regress
     - ``lpps.f``
     - 40000, load 0.95
     - use case 1 across the dies, bursty
     - ``top_perf_uniform_layout``, ``die_frame_errors``
   * - ``die_plane_port``
     - landing
     - ``lpps_layout.f``
     - 
     - one plane port at full rate across a link at latency 8 (DR-2)
     - 
   * - ``die_dl1_power_on``
     - landing
     - ``lpps_layout.f``
     - 3000, load 0.5
     - every die from reset together (DL-1)
     - 
   * - ``die_dl1_stagger``
     - landing
     - ``lpps_layout.f``
     - 3000, load 0.5
     - plane dies released at staggered times (DL-1)
     - 
   * - ``die_dl2_one_error``
     - landing
     - ``lpps_layout.f``
     - 
     - one CRC error, NAK and replay each way (DL-2)
     - 
   * - ``die_dl3_port_reset``
     - landing
     - ``lpps_layout.f``
     - 3000
     - port die reset alone in traffic (DL-3)
     - 
   * - ``die_dl4_drain_reset``
     - landing
     - ``lpps_layout.f``
     - load 0.7
     - drained plane die reset alone (DL-4)
     - 
   * - ``die_dl5_held_plane``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - plane die held in reset, late re-enable (DL-5)
     - 
   * - ``die_plane_fatal``
     - landing
     - ``lpps_layout.f``
     - 
     - plane die reset in use, FATAL, both dies reset
     - 
   * - ``die_latency``
     - landing
     - ``lpps_layout.f``
     - 
     - latency across the dies
     - 
   * - ``die_latency_short``
     - regress
     - ``lpps_layout.f``
     - 
     - latency across the dies at a channel latency of 1
     - ``die_latency``, ``die_dl4_drain_reset``
   * - ``top_smoke_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - one single-cell packet from input 0 to output 1
     - 
   * - ``top_lengths_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - every length from 1 to LMAX with every last-beat byte count
     - 
   * - ``top_reset_layout``
     - regress
     - ``lpps_layout.f``
     - 
     - reset under traffic, APB read and ingress beat in the first cycle after it (DR-11)
     - ``top_reset``
   * - ``top_back_to_back_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - back-to-back single cells of one flow, then a full-rate permutation
     - 
   * - ``top_max_mix_layout``
     - regress
     - ``lpps_layout.f``
     - 
     - offset written to LMAX and an LMAX copy taking it to 0 (DR-6)
     - ``disp_directed``
   * - ``top_seq_wrap_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - sequence number wrap at dispatcher and egress
     - 
   * - ``top_errors_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - short, long and malformed packets, counters and irq
     - 
   * - ``top_pause_headroom_layout``
     - regress
     - ``lpps_layout.f``
     - 5000
     - pause headroom of a lossless class (R2-2)
     - ``top_pause_headroom``
   * - ``top_pool_move_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - egress cap and minimum moves under a stopped output (R2-1)
     - 
   * - ``top_plane_balance_layout``
     - regress
     - ``lpps_layout.f``
     - 6000
     - LMAX packets from every input to one output (R2-3, R3-1)
     - ``ecred_balance``, ``ecred_balance_layout``
   * - ``top_class_shares_layout``
     - landing
     - ``lpps_layout.f``
     - 10000
     - egress class shares 3:1 from separate inputs (R2-4)
     - 
   * - ``top_isolation_layout``
     - regress
     - ``lpps_layout.f``
     - 20000
     - class isolation under pause for 20,000 cycles (use case 3, DR-3, DR-12, R3-5)
     - ``top_isolation``
   * - ``top_plane_drain_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.7
     - plane 2 drained and enabled again under load (use case 4, DR-9)
     - 
   * - ``top_mcast_rewrite_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - multicast group rewritten while its packets arrive (DR-5)
     - 
   * - ``top_reset_flow_stats_layout``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - flow counter read in the first cycle after a reset (DR-11)
     - 
   * - ``top_xoff_window_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - packets started after m_xoff rises held to seven (R4-2)
     - 
   * - ``top_reset_reads_layout``
     - landing
     - ``lpps_layout.f``
     - 
     - two- and three-cycle resets while every output reads (R4-3)
     - 
   * - ``top_perf_bursty_layout``
     - regress
     - ``lpps_layout.f``
     - 20000, load 0.95
     - use case 1, bursty mix at 95%
     - ``top_perf_uniform_layout``
   * - ``top_perf_unbalanced_layout``
     - landing
     - ``lpps_layout.f``
     - 20000, load 0.9
     - use case 2, unbalanced w = 0.5 at 90%
     - 
   * - ``top_perf_uniform_layout``
     - landing
     - ``lpps_layout.f``
     - 10000, load 0.95
     - use case 1, uniform single cells at 95%
     - 
   * - ``top_perf_diagonal_layout``
     - landing
     - ``lpps_layout.f``
     - 10000, load 0.9
     - use case 2, diagonal at 90%
     - 
   * - ``top_perf_logdiag_layout``
     - landing
     - ``lpps_layout.f``
     - 10000, load 0.9
     - use case 2, log-diagonal at 90%
     - 
   * - ``top_random_nomcast_layout``
     - landing
     - ``lpps_layout_nomcast.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - 
   * - ``top_registers_nomcast_layout``
     - landing
     - ``lpps_layout_nomcast.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - 
   * - ``top_random_nodrain_layout``
     - landing
     - ``lpps_layout_nodrain.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - 
   * - ``top_registers_nodrain_layout``
     - landing
     - ``lpps_layout_nodrain.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - 
   * - ``top_random_noflowstats_layout``
     - landing
     - ``lpps_layout_noflowstats.f``
     - 10000, load 0.5
     - random traffic with multicast, length errors, malformed headers and backpressure
     - 
   * - ``top_registers_noflowstats_layout``
     - landing
     - ``lpps_layout_noflowstats.f``
     - 
     - reset values, strobes, refused writes, address map, flow statistics
     - 
   * - ``top_isolation_short``
     - regress
     - ``lpps.f``
     - 8000
     - class isolation under pause for 20,000 cycles (use case 3, DR-3, DR-12, R3-5)
     - ``top_isolation``
   * - ``lib_*`` (6 tests)
     - landing
     - testbench only
     - 
     - library leaves: SECDED, FIFO, round-robin arbiter and picker, RAM wrapper, CRC-32C
     - 
   * - ``link_pair_*`` (6 tests)
     - landing
     - testbench only
     - 
     - lane pair of link endpoints over a channel model with latency, bit errors, resets and a replay-buffer error
     - 
   * - ``disp_*`` (7 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - dispatcher offsets, stale bits and multicast against the dispatch rule (DR-6, DR-10)
     - 
   * - ``ing_random``, ``ing_random_layout``, ``ing_random_no_mcast``
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - ingress admission, pause and multicast group read against a cycle model (DR-5)
     - 
   * - ``isch_*`` (11 tests, not ``isch_live_*``)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - input scheduler quota dual-pointer round robin, credits and class DWRR (DR-2)
     - 
   * - ``isch_live_*`` (5 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - input scheduler with live take counts of the die build
     - 
   * - ``ecred_*`` (29 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - egress credit pools, grants, shrink, pool move and minimum raises (DR-4, R2-1, R3-2, R3-3)
     - 
   * - ``plane_*`` (22 tests, not ``plane_csr_*`` and ``plane_die_*``)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - plane crosspoints and output scheduler, deep RAM crosspoints with flush and ECC
     - 
   * - ``plane_csr_*`` (5 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - plane die register block
     - 
   * - ``plane_die_*`` (4 tests)
     - landing
     - ``lpps_layout.f``; ``lpps_plane_die.f``
     - 
     - plane die top, flush on a lane down (DL-3)
     - 
   * - ``csr_*`` (34 tests, not ``csr_die_*``)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - register block: reset values, access rules, W1C, counters, error log, interrupts, pools
     - 
   * - ``egress_*`` (27 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - output buffer and resequencer: order, back-to-back reads, XOFF, DWRR, ECC and table errors
     - 
   * - ``egress_dwrr_long``
     - regress
     - ``lpps.f``
     - 
     - egress DWRR shares over a 300,000-cycle window
     - ``egress_dwrr``, ``egress_dwrr_layout``
   * - ``ibuf_*`` (19 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - input buffer: VOQs, banks, grants, multicast read counts, ECC (DR-1, DR-5, DR-7)
     - 
   * - ``ibuf_ecc_no_mcast``
     - regress
     - ``lpps.f``
     - 
     - input buffer side-table ECC in the build without multicast
     - ``ibuf_ecc``, ``ibuf_random_no_mcast``
   * - ``link_*`` (38 tests, not ``link_pair_*``)
     - landing
     - ``lpps_link.f``; testbench only
     - 
     - link endpoints: bring-up, replay, NAK, resets, live fields and empty bits (DL-1 to DL-4)
     - 
   * - ``csr_die_*`` (28 tests)
     - landing
     - ``lpps.f``; ``lpps_layout.f``
     - 
     - register block of the port die: link registers, effective enable, fatal
     - 
   * - ``top_reset_pins_layout``
     - landing
     - ``lpps_layout.f``
     - 8 resets, load 0.6
     - every output pin of the Reset section from the first cycle with ``rst_n`` low, under traffic and register accesses, in resets of 2 to 20 cycles
     - 
   * - ``top_reset_pins_32_layout``
     - landing
     - ``lpps_32_layout.f``
     - 8 resets, load 0.6
     - every output pin of the Reset section from the first cycle with ``rst_n`` low, under traffic and register accesses, in resets of 2 to 20 cycles
     - 
   * - ``top_reset_apb_first``
     - regress
     - ``lpps.f``
     - 99 resets, load 0.5
     - APB reads and writes of every register set up from two cycles before a reset to the first cycle after it, against the table's reset values
     - ``top_reset_apb_first_layout``
   * - ``top_reset_apb_first_layout``
     - landing
     - ``lpps_layout.f``
     - 75 resets, load 0.5
     - APB reads and writes of every register set up from two cycles before a reset to the first cycle after it, against the table's reset values
     - 
   * - ``top_reset_apb_first_32_layout``
     - landing
     - ``lpps_32_layout.f``
     - 75 resets, load 0.5
     - APB reads and writes of every register set up from two cycles before a reset to the first cycle after it, against the table's reset values
     - 
   * - ``die_reset_valid``
     - landing
     - ``lpps_layout.f``
     - load 0.5
     - transmit ``valid`` of every lane low from the first cycle of a die's reset: port die alone three times, drained plane die 1 alone, both dies
     - 

Reset tests
~~~~~~~~~~~

``top_reset_pins_*``, ``top_reset_apb_first_*`` and ``die_reset_valid`` judge every pin from the first cycle with ``rst_n`` low (``dv/top/README.rst``, Resets). We checked that each of their checks fires by running the 4-port tests on a copy of the testbench outside the repository. In the copy one pin, as the testbench samples it, was changed in a chosen cycle of every reset, or one expected value was changed. The core was not changed. For the two checks that the core failed before every unit took its reset through a register of its own (``m_axis_tvalid`` and the die's transmit ``valid`` in the first reset cycle), the fault is the pin's mask taken off in a copy of the RTL, and the tests failed on that copy with the messages given.

.. list-table:: Faults in a copy of the testbench
   :header-rows: 1

   * - Check
     - Fault in the copy
     - Test
     - First message of the check
   * - ``s_axis_tready`` low in reset
     - ready keeps its value from before the reset in the first reset cycle
     - ``top_reset_pins_layout``
     - ``s_axis_tready 1111 in cycle 1 of reset``
   * - ``s_pause`` low in reset
     - the same for ``s_pause``
     - ``top_reset_pins_layout``
     - ``s_pause 2222 in cycle 1 of reset``
   * - ``irq`` low in reset
     - the same for ``irq``
     - ``top_reset_pins_layout``
     - ``irq 1 in cycle 1 of reset``
   * - ``s_apb_pready`` low in reset
     - the same for ``s_apb_pready``
     - ``top_reset_pins_layout``
     - ``s_apb_pready 1 in cycle 1 of reset``
   * - ``m_axis_tvalid`` low in reset
     - the mask by ``rst_n`` taken off ``m_axis_tvalid`` in a copy of ``rtl/lpps_port_side.v``
     - ``top_reset_pins_layout``
     - ``m_axis_tvalid 0100 in cycle 1 of reset``
   * - ``m_axis_tvalid`` low in the first cycle after reset
     - valid of output 0 high in that cycle
     - ``top_reset_pins_layout``
     - ``m_axis_tvalid 0001 in the first cycle after reset``
   * - ``irq`` low in the first cycle after reset
     - ``irq`` high in that cycle
     - ``top_reset_pins_layout``
     - ``irq 1 in the first cycle after reset``
   * - ``s_apb_pready`` low in the first cycle after reset
     - ``s_apb_pready`` high in that cycle
     - ``top_reset_pins_layout``
     - ``s_apb_pready 1 in the first cycle after reset``
   * - ``s_apb_pready`` high from the second cycle
     - ``s_apb_pready`` low in the second cycle
     - ``top_reset_pins_layout``
     - ``s_apb_pready 0 in cycle 2 after reset``
   * - ``s_axis_tready`` within 16 cycles of the release
     - ready of every input low for the 17 cycles from the release, with the core offered no beat meanwhile
     - ``top_reset_pins_layout``
     - ``s_axis_tready 0000 has not been high in the 17 cycles from the release``
   * - the same, one input
     - the same for input 0 alone
     - ``top_reset_pins_layout``
     - ``s_axis_tready 1110 has not been high in the 17 cycles from the release``
   * - completion in the second cycle with ``rst_n`` high
     - ``s_apb_pready`` high in the first reset cycle, from the second reset cycle on, or in the first cycle after reset (three runs)
     - ``top_reset_apb_first_layout``
     - ``read of 004 set up -1 cycles from the first of a 18-cycle reset: done in cycle 266, expected 285, the second cycle with rst_n high`` (267 and 284 in the other two runs)
   * - read value after reset
     - expected reset value with bit 0 inverted
     - ``top_reset_apb_first_layout``
     - ``read of 004 set up -1 cycles from the first of a 18-cycle reset: read 01074404, expected the reset value 01074405`` (40 of the 49 reads, all but those completed before the reset)
   * - write taken after reset
     - expected read-back value with bit 0 inverted
     - ``top_reset_apb_first_layout``
     - ``write of 010 set up -2 cycles from the first of a 4-cycle reset: read back 0000000f, expected 0000000e`` (all 26 writes)
   * - transmit ``valid`` low in reset
     - the mask by ``rst_n`` taken off ``m_tx_valid`` in a copy of ``rtl/lpps_port_die.v`` for the first cycle. For the second cycle the check took the value of the first reset cycle
     - ``die_reset_valid``
     - ``port die: transmit valid ffff in cycle 1 of its reset`` and ``port die: transmit valid 0000 in cycle 2 of its reset`` (the message prints the lanes as sampled)

Both tests run in the per-landing tier at four ports only, because of the cost of the 16-port build. ``top_reset_apb_first`` took 133 s of CPU time with its build compiled already (``make test TESTS='\<top_reset_apb_first\>' JOBS=1``, while it was still a per-landing line), so it is in the regression tier, and ``reset_pins`` has no 16-port line. One run of ``reset_pins`` by hand on ``rtl/lpps.f`` (seed 160, load 0.5), before the outputs were masked by the pin, failed on ``m_axis_tvalid`` in the first cycle of 7 of its 8 resets, as at four ports then.

CI cost
~~~~~~~

The table gives the CPU time of each part of a per-landing CI run, from the runs named. Figures marked as estimates were not measured as a whole. CPU times of the same work vary with the machine and its load, as described below the table, so each row names its basis. The test times of ``dv/test_times.txt`` come from the CI run on ``674348c``. The 29 new lines were first run on this branch on a shared machine at a load average of 12 to 50, where three tests of that CI run (``top_random_2``, ``top_random_layout`` and ``top_interrupts_layout``) took 0.36 to 0.37 of their CI-run CPU time, so their times are scaled by 2.75 to the CI-run basis in this table.

.. list-table::
   :header-rows: 1

   * - Part
     - Work
     - CPU minutes
     - How measured
     - Commit
   * - ``make test``, top-level tests at 16 ports
     - 9 tests in the full build
     - 27.8
     - sum of ``dv/test_times.txt``
     - ``674348c``
   * - ``make test``, top-level tests at 4 ports
     - 35 tests in the layout build and the three reduced builds at the layout size
     - 23.0
     - ``dv/test_times.txt``, 22 new lines scaled as above
     - ``674348c``, ``ce29744``
   * - ``make test``, die-level tests
     - 16 tests, ``die_random_full`` at 16 ports and the others at 4
     - 26.0
     - ``dv/test_times.txt``
     - ``674348c``
   * - ``make test``, unit and library tests
     - 238 tests
     - 12.6
     - ``dv/test_times.txt``
     - ``674348c``
   * - ``make test``, compiles
     - 64 builds, each compiled once by its first test
     - in the test times
     - the first test of a build includes its compile. ``top_smoke`` at 16 ports took 29.8 s from an empty cache and 25.5 s from the cached build, and ``top_smoke_layout`` 3.1 s and 1.5 s, so a compile costs seconds
     - ``674348c``, ``ce29744``
   * - ``make test`` in all
     - 298 per-landing tests
     - 89.4
     - the four rows above. At the load of the runs on this branch the same tests would take about 33
     - 
   * - ``make lint``
     - Verilator ``-Wall`` and slang on 10 builds
     - about 20, estimate
     - ``/usr/bin/time`` of the ``make lint`` commands: ``rtl/lpps.f`` 227.6 s (Verilator 225.5 s, slang 2.1 s, 3.2 GB), ``rtl/lpps_layout.f`` 17.5 s. The three other full-size core builds and the full-size port die are counted as ``rtl/lpps.f``, the other five as ``rtl/lpps_layout.f``
     - ``ce29744``
   * - ``make elab``
     - synthesis front end on 10 builds
     - 0.3
     - ``/usr/bin/time make elab``, 18.7 s
     - ``ce29744``
   * - ``make formal``
     - six proofs, two at a time
     - 0.5
     - ``/usr/bin/time make formal``, 32.8 s, 6 passed
     - ``ce29744``
   * - ``make coverage``, die-level build
     - Verilator build of ``lpps_die_tb`` at 4 ports, split output
     - 19.1
     - ``/usr/bin/time`` of the Verilator command of ``dv/coverage/run.sh`` (38.8 s) and of its C++ compile with one job (1,107.7 s, of which 209.9 s system time), ``OPT_FAST=-O1``
     - ``ce29744``
   * - ``make coverage``, die-level tests
     - ``die_dl2_one_error``, ``die_plane_fatal``, ``die_dl4_drain_reset``, ``die_registers``
     - 3.8
     - ``/usr/bin/time`` of each on the split build above, 229.5 s in all, all four passed
     - ``5a914bd``
   * - ``make coverage``, top level
     - Verilator build of ``lpps_tb`` at 4 ports, split output, and the 20 top-level tests of the list
     - 9.0
     - ``/usr/bin/time`` of ``dv/coverage/run.sh`` with those 20 tests, one job (541.6 s, of which the build 309.6 s). All 20 passed, and every cover point of the core was hit but ``c_ebuf_first_cell_uncorr``, which the egress tests hit
     - ``64047fe``
   * - ``make coverage``, unit and library testbenches
     - 16 Verilator builds and 34 tests
     - 19.0
     - ``/usr/bin/time`` of ``dv/coverage/run.sh`` on the whole list (1,773.5 s, two jobs), less the die-level build that failed in it (402.3 s) and the 20 top-level tests of the row above (232 s). The top-level build was reused from that row. The 16 builds took 18.3 of the 19.0 minutes
     - ``5a914bd``
   * - ``make coverage``, 32-port family
     - Verilator builds of ``lpps_tb`` in ``rtl/lpps_32_layout.f`` and of the dispatcher, egress and ingress testbenches at eight planes, and their nine tests
     - 10.9
     - ``/usr/bin/time`` of each Verilator command (522.4 s) and the CPU time of each test (129.3 s) from ``dv/coverage/run.sh``, all nine passed (Coverage, 32-port family)
     - ``e9612fd``
   * - ``make mutants``
     - 58 rows, each a compile of its unit's testbench on a copy of ``rtl/`` and its tests until the first kill, and three equivalence proofs
     - about 16, estimate
     - ``/usr/bin/time make mutants`` of 8 rows (``lpps_disp``, ``lpps_ibuf_write``, ``lpps_link_rx_align`` and ``lpps_reseq_lists``) took 134.8 s, one equivalence proof included, 16.8 s a row, times 58. Six rows were killed and M41 proved equivalent, but M16 was reported stale (its text is now on line 185 of ``rtl/lpps_disp.v``, not 186), so that run failed
     - ``ce29744``
   * - ``make netlist-test``
     - synthesis of the layout build with two threads, then ``smoke`` on the netlist
     - 2.1
     - ``/usr/bin/time make netlist-test``, 128.1 s (67 s of wall time, synthesis 61 s of it), passed
     - ``41612bc``

Added up, a per-landing run comes to about 179 CPU minutes: 89 of tests on the CI-run basis, 51 of coverage, about 20 of lint, about 16 of mutants and 3 for the netlist test, elab and formal. That is above the 150-minute limit and about twice the 100 we aim at, so the tiers alone do not bring the run within its targets. Coverage runs 58 per-landing tests again in Verilator, after building 18 testbenches, with the die-level build as its largest part, and lint spends nearly all of its time on the four full-size core builds and the full-size port die. The whole ``.ci/run`` has not been run with the tiers, and neither has the two-core run. The regression tier holds 55 tests and 229.9 CPU minutes on the same basis (``make regress``, not in CI).

A whole ``.ci/run`` on a fresh clone of ``8caac27`` with an empty HOME on the 8-core machine measured these parts together: ``make test`` 400 passed with 15 listed failures run, in 24 minutes of wall time and 3,716 s (62 minutes) of CPU time by the runner's count, and coverage, beside the tests, ended after 51 minutes with its 18 builds at 42.4 CPU minutes (the die-level testbench 20.8 of them and 31 minutes of wall time), 58 tests passed, 99.0% of lines, 98.7% of branches and 41 of 41 cover points. The mutants, which start when coverage ends, failed on writes when the disk of the shared machine filled with the build folders of other work, and the run's closing CPU line was lost with it. ``make mutants`` on ``5346b4f``, beside a regression run, then passed all 90 rows in 7 minutes 41 seconds and 18.3 CPU minutes. So the CI run is set in length by the die-level coverage build and its tests, and by its parts (tests 62 CPU minutes, coverage builds 42.4, coverage tests up to 50 by their wall times, lint about 20, mutants 18.3, the rest about 3) it comes to about 180 CPU minutes, above the aim of 150 and far above the 30-minute aim of wall time. The 2-core run was not made.

The optimization levels of the coverage builds were chosen on the split die-level build, by its compile with one job and the run of ``die_registers`` on it (seed 7, 5,338 cycles, both runs passed):

.. list-table::
   :header-rows: 1

   * - ``OPT_FAST``, ``OPT_SLOW``, ``OPT_GLOBAL``
     - C++ compile, CPU s
     - ``die_registers``, CPU s
   * - ``-O1``, ``-O0``, ``-O0``
     - 1,107.7
     - 54.1 and 45.9
   * - ``-O0``, ``-O0``, ``-O0``
     - 690.1
     - 154.2

The model at ``-O0`` saves 7 CPU minutes of compile but runs about three times slower. The four die-level tests of the list took 3.8 CPU minutes at ``-O1`` and would take about 11.7 at ``-O0``, more than the compile saves, so the builds keep ``-O1`` for the model and ``-O0`` for the rest. With one job the split output is no cheaper than the single unit of 20 CPU minutes, because each of the 882 files reads the same headers again (210 s of system time), but it lets ``dv/coverage/run.sh`` compile the top-level and die-level builds with two jobs each (``TOP_BUILD_JOBS``).

Nearly all of the CPU time of ``make regress`` goes into the top-level tests of the full build, and a simulated cycle costs about the same whatever the traffic. In the layout build a 6,000-cycle ``perf`` run of uniform single cells (8,318 and 8,341 cycles with its drain) took 41.2 s of CPU time at 10% load and 47.3 s at 90%. A test therefore costs its cycles times the cycle cost of its build, and many tests spend half their cycles or more on the drain at the end, in which the scoreboard waits for every admitted copy. At one simulator thread and a load average of 25 to 35 on the shared machine, a full-build cycle took 9 to 11 ms (``top_plane_balance`` at 20,000 cycles ran 39,321 cycles in 393.7 s, ``top_random_1`` 23,875 cycles in 267.0 s) and a layout-build cycle about 4 ms. The bound checkers of ``dv/sva`` take about 40% of a cycle. In four later runs of the same 4-port test at 90% load, taken in turn, it took 54.5 and 54.3 s of CPU time with them and 32.1 and 33.4 s without them. CPU times on the shared machine vary by up to a factor of four for the same run with the load of the other jobs (``top_plane_balance`` at 6,000 cycles took 358.9 s at a load average near 50 and 93.0 s at about 25), so the cycle counts below are the steadier measure.

The run is kept short in these ways:

* Each test runs with one simulator thread, and the runner starts one test per core, at most as many as the memory holds. ``SIM_THREADS`` and ``JOBS`` set both by hand.
* The tests of one build share one compile. The runner starts the shortest test of a build first and holds the others back until it has finished, because a test that starts during the compile would compile again.
* The memory taps of the top-level testbench wake only while a test watches their macro. The full build has 3,104 macro instances (counted in the simulator's signal profile of ``smoke``), and every one of them used to copy its pins at every falling clock edge of every test, although only the memory error tests ever read them.
* A mutant row ends at its first kill, so its later tests are not run. A kill needs the testbench's own verdict and an exit of 0 or 1 from the simulator. A build error, a crash or a wall-clock time-out is no kill.
* The per-landing tier runs a feature in the 4-port layout build or at a shorter length where the feature allows it (Test tiers). Tests that ran past the length their figure needs run shorter in both tiers, as listed below.

Bound checker cost
~~~~~~~~~~~~~~~~~~

We profiled the checkers by running ``top_random_layout`` with one checker file of ``dv/sva/lpps_sva.f`` bound at a time, beside a run without checkers. Every run here is pinned to one core with ``taskset``. The simulator starts helper threads that burn CPU time on idle cores, so an unpinned run on a quiet machine reported about three times its wall time in CPU time, and the runner's CPU figures move with the load far more than the work does. Alone, the plane checker cost 1.7 s over the run without checkers, and every other file between 0 and 0.5 s, which is inside the spread of about 0.4 s between two runs of the same build. The cost is therefore spread over all the checkers and grows with the port count where a check loops over VOQs or crosspoints.

On ``0c65394`` the checkers do the same checks with less work per cycle:

* The plane checker updates the credit counts of a crosspoint only in a cycle with an arrival, a credit or a take for it, and checks occupancy and credit conservation only on crosspoints whose counts or cells moved at the last edge. Reset and flush mark every crosspoint, so each is checked once from its reset state. The single-cycle port checks are one assertion on a vector each, instead of one per port. Only the two cell-length checks, which span cycles, stay per port.
* The input buffer checker keeps the expected VOQ counts packed like ``m_voq_cells`` and compares them in one step, and updates only the VOQs and flows with an event in the cycle. Its per-plane checks are vectors too, and it no longer copies its cell and descriptor maps (2,048 bits each in the full build) every cycle.
* The ingress and resequencer checkers copy a stalled beat only in a stall, where ``$stable`` kept a 600-bit copy of the bus every cycle.
* The CSR checker builds its die-only state and assertions in the die build alone (see the deliberate test bugs below).

The plane checks that moved into its clocked block (``a_occupancy``, ``a_credit_conservation`` and ``a_write_not_full``) read their signals before the edge, as the assertions sampled them, and skip the cycles in which ``rst_n`` is low before the edge. They therefore run in the last cycle before a reset and not in the last reset cycle, which is one cycle off ``disable iff`` at either end of a reset.

.. list-table:: CPU time of one test pinned to one core (s)
   :header-rows: 1

   * - Test
     - With checkers on ``b58aad0``
     - With checkers on ``0c65394``
     - Without checkers
   * - ``top_random_layout`` (4 ports, 29,040 cycles), four runs each
     - 10.9 to 13.0
     - 11.4 to 14.0
     - 6.9 to 8.2
   * - ``top_random_2`` (full build, 25,542 cycles)
     - 94.9 and 104.8
     - 79.8 and 78.4 beside those, 90.9 alone
     - 36.6

In the full build the checkers now cost 42 to 54 s of this run against 58 to 68 s before, about a quarter less, and each pair run side by side gave 15% to 25% less CPU time in all. In the 4-port build the change is smaller than the spread between runs. The plane checker alone went from 1.2 s to 0.7 s over the run without checkers there (four runs each), and the other changed checkers loop over far fewer entries at four ports. The checkers still take about half of the full-build run and a third to 40% of the 4-port run, and most of what is left is spread over the many small assertions of every unit. Taking ``disable iff`` out of every assertion, tried on a copy only, saved about 1 s of the 4-port run, although 764 assertions then fired in reset, so the reset terms are not where the rest of the cost lies.

``make lint`` also runs slang over the checkers, with the full and layout builds and both die tops, and fails on any slang warning. It found CSR checker assertions whose sequence could never match, because a build term was their antecedent. In the die build these were the two checks of the full build alone (``a_enable_is_plane_en`` and ``a_link_bits_top``, behind ``DIE_BUILD == 0``), and in the full build the four checks of the die build alone. Each group now sits in a generate branch of its own build, where it checks without that term.

We checked that every changed checker still fires by planting one fault in a copy of ``rtl/`` (``dv/sva/plant.sh``, which copies ``rtl/`` to ``build/planted/NAME`` and replaces one line) and running one 4-port test on it.

.. list-table:: Deliberate test bugs of the changed checkers
   :header-rows: 1

   * - Checker
     - Planted fault
     - Test
     - First message of the checkers
   * - ``lpps_csr_chk``, ``a_enable_is_plane_en``
     - ``lpps_csr.v``: outside the die build, plane 0 left out of the effective enables
     - ``top_random_layout``
     - ``lpps_csr: plane enables differ from PLANE_EN outside the die build``
   * - ``lpps_csr_chk``, ``a_link_bits_top``
     - ``lpps_csr_errlog.v``: the LINK_DOWN bit set in the interrupt status on every update
     - ``top_random_layout``
     - ``lpps_csr: link interrupt bits set outside the die build``
   * - ``lpps_ibuf_chk``, ``a_voq_count``
     - ``lpps_ibuf_voq.v``: the low bit of VOQ 1's count inverted on ``m_voq_cells``
     - ``top_random_layout``
     - ``lpps_ibuf: VOQ 1 shows 1 cells, 0 queued``
   * - ``lpps_plane_chk``, ``a_credit_conservation``
     - ``lpps_xpoint.v``: a crosspoint that holds two cells reports one
     - ``top_random_layout``
     - ``lpps_plane: crosspoint 10 credits not conserved (2 out, 1 held, 0 back)``
   * - ``lpps_ing_chk``, ``a_cell_held``
     - ``lpps_ing.v``: ``m_cell_err`` inverted while ``m_cell_ready`` is low
     - ``ing_random_layout``
     - ``lpps_ing: a cell changed while it waited for the input buffer``
   * - ``lpps_reseq_chk``, ``a_axis_hold``
     - ``lpps_reseq_out.v``: bit 0 of ``m_axis_tdata`` inverted while ``m_axis_tready`` is low
     - ``top_random_layout``
     - ``lpps_reseq: beat changed or withdrawn before it was taken``

The ingress fault needs a stalled cell stream, which the top-level tests never produce, so it runs in the ingress unit test of the 4-port build, which stalls ``m_cell_ready`` at random. In the resequencer case the testbench's own hold check at ``m_axis`` reports in the same cycle.

Cycle cost of the 32-port build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full-size 32-port build (``rtl/lpps_32.f`` with the checkers and ``dv/top/tb.f``) was measured with the stimulus of ``top_smoke_32`` (seed 111, 833 cycles) and with a short random run, ``+TEST=random +CYCLES=200 +LOAD=0.5`` on seed 111, which takes 3,736 cycles with its drain. Each run went through ``tools/sim_test.sh``, pinned with ``taskset -c 4-7``, one run at a time, under ``/usr/bin/time -v``. Other work shared cores 4 to 7 in every run, so a run got about half a core and its wall time was about twice its CPU time. The CPU times below are user and system time together.

.. list-table::
   :header-rows: 1

   * - Run
     - Checkers
     - Cycles
     - CPU s
     - Peak memory
   * - smoke, compile included
     - all, before the changes below
     - 833
     - 215.5
     - 7.8 GB
   * - smoke, compiled design reused
     - all, before
     - 833
     - 203.2
     - 6.2 GB
   * - smoke, compile included
     - none
     - 833
     - 110.2
     - 4.7 GB
   * - random, compiled design reused
     - none
     - 3,736
     - 169.9
     - 4.5 GB
   * - random, compiled design reused
     - all, before
     - stopped unfinished
     - 564.1
     - 3.6 GB
   * - random, compile included
     - all, with the credit loop, scheduler, plane strobe, dispatcher and resequencer changes
     - stopped unfinished
     - 562.2
     - 4.7 GB
   * - random, compile included
     - all, with the FIFO and plane row changes as well
     - 3,736, passed
     - 733.6
     - 4.7 GB

A run that reuses the compiled design still spends a large part of a short run loading it, so the cost of a cycle comes from the difference between two runs of one build. Without the checkers the two runs differ by 59.7 s over 2,903 cycles, and the shorter one also compiled the design, so a cycle of the core and the testbench costs about 21 ms or a little more, against 1.4 ms for the 16-port full build without checkers (``top_random_2``, Bound checker cost). The core alone therefore grows about fifteen times for twice the ports, as the number of crosspoints, VOQs and request FIFOs grows with the square of the port count (8,192 crosspoints, 32,768 VOQs and 4,096 egress request FIFOs). Each of these is a unit with clocked processes of its own, and the dispatcher and the VOQ unit also loop over all 128 groups and all 1,024 VOQs of an input in combinational or clocked blocks. Which of them costs most was not measured, and the RTL was not changed. With every checker bound, the random run had not finished after 564 s of CPU time. The smoke run of the same build took 203.2 s in all, load included, so a checked cycle of the random run cost more than 0.12 s, or more than 0.09 s if the restart described below cost a whole load of the design, and the checkers took four fifths of it or more.

Every random run with the checkers bound printed the simulator's note that it was starting anew at level 5 after an internal fault (``a turn of policy did not end``), about a minute into the run. The random run without checkers and two of the three smoke runs with them did not. We did not find out what the level means, but a run without the restart is far faster. ``top_random_short_32`` on the changed checkers (``make test``, seed 112) printed no such note and passed with 30,462 cycles in 247.3 s of wall time, about 8 ms a cycle, where the restarted runs took 0.13 to 0.17 s. Its 688.4 s of CPU time by the runner's count include the simulator's helper threads on the other three cores. The restart, not the checkers alone, is therefore the likely main cost of the slow runs, and the per-cycle figures above hold for restarted runs only.

The changes below did not lower the CPU time measurably. The last random run took 733.6 s against 169.9 s without the checkers, so the checkers still cost about 0.15 s a cycle averaged over that run, and a checked cycle about 0.17 s, seven to eight times the cycle without them. The runs before the changes were stopped unfinished, so we cannot say whether they would have taken more or less. They did lower the memory. With the checkers as they were, the compile reached 7.8 GB and a run of the compiled design 6.2 GB. With the changed checkers a run with its compile peaked at 4.7 GB, the same as without any checkers (4.7 GB with the compile, 4.5 GB without). The 9.1 GB of the first measurement was taken on a run whose checkers failed in every cycle.

With the changed checkers ``top_latency_32`` of the regression tier passed (``make regress``), with 4,382 cycles in 571.0 s of CPU time and 3.7 GB, the compiled design reused. That is 0.13 s a cycle with the load included, on traffic of one packet at a time.

The simulator has no profile of CPU time. Its ``--profile`` option writes a profile of signal values (width, changes and values seen per signal), and ``perf`` on a run found 60% of the samples in the simulator's own stripped binary and 25% in code it generated at run time, neither of which names a process of the design. A Verilator build with ``--prof-cfuncs`` was not tried, because Verilator could not even lint this build in 13 to 16 GB (README, Known issues). The split above therefore comes from runs with and without the checkers. The runs with one checker file at a time were not made, because each took 10 to 15 minutes of wall time on the shared cores. Instead, the signal profile of ``smoke`` counted the bound checker instances, and we changed the checkers whose work per cycle grows with the square of the port count:

.. list-table::
   :header-rows: 1

   * - Checker
     - Instances at 32 ports
     - Before
     - Now
   * - ``lpps_fifo_chk``
     - 4,224, of which 4,096 on the egress request FIFOs
     - seven concurrent assertions started every cycle
     - the same checks in one clocked block, run only in a cycle in which a handshake, the count or our own count moved
   * - ``lpps_credit_loop_chk``
     - 1
     - every cycle, the counts and credit ages of all 8,192 crosspoints were updated and all three checks were evaluated for each
     - a crosspoint is updated only on its own decision, arrival or credit, each credit keeps the cycle of its decision instead of an age, and a crosspoint is checked only when its counts moved at the last edge, it returns a credit or its cells changed, found a row of 32 at a time
   * - ``lpps_plane_chk``
     - 8
     - the pairs to check and the credit events were found by a loop over all 1,024 pairs, and the credit strobe checks folded every column bit by bit
     - both are found a row at a time, and the strobe checks skip cycles without a credit
   * - ``lpps_isch_chk``
     - 256
     - the credits of all 32 outputs were updated and range-checked every cycle
     - only the outputs with a credit or the decision, and the live take counts only in the die build, where they are used
   * - ``lpps_disp_chk``
     - 32
     - the stale planes of all 128 groups were updated every cycle
     - with every plane enabled only the group taken can change, so only that group is updated
   * - ``lpps_reseq_lists_chk``
     - 32
     - the wait of each of 128 flows was counted every cycle
     - the completed bit at each flow's next sequence number is kept as a vector, and only the flows that wait are counted
   * - idle monitor (``lpps_tb_idle``)
     - 256
     - 8,192 per-output nets, read only in the die build
     - one net per scheduler outside the die build

Each changed check still checks the same condition in the same cycles. A check that now runs only on a change reports a fault once, in the cycle it appears, where the assertion reported it in every cycle until it went away. The FIFO checks read their signals before the edge and skip the edges with ``rst_n`` low before the edge, like the plane checks above.

We checked that every changed checker fires by planting one fault in a copy of ``rtl/`` with ``dv/sva/plant.sh`` and running one 4-port test on it. Clean runs of ``top_random_layout``, ``top_plane_drain_layout``, ``ecred_random_layout``, ``ing_random_layout``, ``die_smoke`` and ``top_smoke_32`` passed on the changed checkers (``make test``), as did ``top_latency_32`` and the random run of 3,736 cycles above at 32 ports. The 16-port full build was not run on them.

.. list-table:: Deliberate test bugs of the checkers changed for the 32-port build
   :header-rows: 1

   * - Checker
     - Planted fault
     - Test
     - First message of the changed checker
   * - ``lpps_credit_loop_chk``, ``a_loop_sum``
     - ``lpps_xpoint.v``: a crosspoint that holds two cells reports one
     - ``top_random_layout``
     - ``lpps_top: plane 0 crosspoint (2, 2) credits do not add up to 2 (0 held, 0 on the way, 1 cells, 0 returning)``
   * - ``lpps_credit_loop_chk``, ``a_loop_return``
     - ``lpps_osch.v``: input 0 served only when no other input requests
     - ``top_random_layout``
     - ``lpps_top: plane 0 crosspoint (0, 2) credit back after 36 cycles, later than 28``
   * - ``lpps_plane_chk``, ``a_credit_with_cell``, ``a_credit_at_sop``; ``lpps_isch_chk``, ``a_credit_range``
     - ``lpps_osch.v``: the credit returned to the input taken and to the next one
     - ``top_random_layout``
     - ``lpps_plane: outputs 0000 returned two credits at once``, ``lpps_plane: outputs 0000 credit not beside beat 0`` and ``lpps_isch[0]: output 2 holds 3 crosspoint credits``
   * - ``lpps_plane_chk``, ``a_credit_conservation``
     - ``lpps_xpoint.v``: a crosspoint that holds two cells reports one
     - ``top_random_layout``
     - ``lpps_plane: crosspoint 10 credits not conserved (2 out, 1 held, 0 back)``
   * - ``lpps_isch_chk``, ``a_credit_held``
     - ``lpps_isch.v``: a decision no longer takes a credit
     - ``top_random_layout``
     - ``lpps_isch[0]: held credits differ from the port count (0100)``
   * - ``lpps_disp_chk``
     - ``lpps_disp.v``: plane 0 marked stale in every group written back
     - ``top_random_layout``
     - ``lpps_disp: group 10 plane 1 sent 42 plus offset differs from 1``
   * - ``lpps_reseq_lists_chk``, ``a_ready_present``
     - ``lpps_reseq_lists.v``: a flow whose expected sequence number is odd shows ready
     - ``top_random_layout``
     - ``lpps_reseq_lists: flow ready without its next packet (0000000100000000)``
   * - ``lpps_reseq_lists_chk``, ``a_ready_within``
     - ``lpps_reseq_lists.v``: a flow whose expected sequence number is odd never shows ready
     - ``top_random_layout``
     - ``lpps_reseq_lists: next packet waited 4 cycles for readiness``, after ``lpps_reseq: picked packet at 0 is not of flow 4`` of the resequencer checker
   * - ``lpps_fifo_chk``
     - ``lpps_fifo.v``: the count leaves out the head register
     - ``top_random_layout``
     - ``lpps_fifo: m_valid asserted while empty`` and ``lpps_fifo: count 0, 1 from push and pop``

The two plane credit messages print ``0000`` because their action reads ``m_credit`` after the edge, as before. A first plant for the dispatcher, stale planes never set in the groups not written back, passed ``top_plane_drain_layout`` with no message at all. We did not look into why that test does not reach the fault, and used the plant above instead.

Tests moved to the layout build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the list had tiers, these two moved from the full build to the layout build (``rtl/lpps_layout.f``), with their seeds and settings unchanged. Both pass there, and their checks fire at four ports, since neither names a port above 3.

.. list-table::
   :header-rows: 1

   * - Test, before and now
     - Cycles and CPU time (full build, then layout build)
     - Full-size tests of the same feature
   * - ``top_random_1`` is now ``top_random_1_layout``
     - 23,875 cycles in 267.0 s, then 25,977 cycles in 100.8 s (at a load average near 50)
     - ``top_random_2`` (random traffic with multicast, length errors and malformed headers)
   * - ``top_multicast`` is now ``top_multicast_layout``
     - 10,062 cycles in 104.7 s, then 1,964 cycles in 11.8 s
     - ``top_mcast_rewrite`` and ``top_random_2``, whose multicast groups reach all 16 outputs

At four ports the multicast test's group of four outputs (``0x3C``) becomes a group of two, and the group of every output has four members. ``top_reset`` stays at full size, because its layout version depends on the seed (``top_reset_layout``, under Test tiers).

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

A channel model per direction sits between the ends. It delays the flits by 1 to 8 cycles of the receiving die (``+LAT0`` from the port die, ``+LAT1`` from the plane die). It can flip 1 to 3 random bits of a frame at a rate (``+FER``, per million frames), flip one bit of a named field (data, header, frame number, acknowledgement, NAK, type, seen bit, CRC, take counts or empty bit) in the next frame of a given type, corrupt bursts of frames or every frame, and lose whole frames. The receiver sees a rise of the PHY status a few cycles before the transmitter does, so the transmitter's first flit after a rise starts a frame. Flits that were already in the channel when the PHY dropped still arrive after the rise, so a drop shorter than the latency can hand the receiver the rest of a frame first. The channel marks each flit that the transmitter sent as flit 0 of a frame, which gives the testbench the far end's frame boundary. With ``+PHY_RESET`` the PHY also takes both lanes down while either die is in reset, as a PHY that trains again would.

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
     - every good idle or cell frame that reaches an up lane shows its take counts and empty bit on ``m_live_*`` within 12 cycles, and no strobe carries the fields of a bad frame or an init; ``m_live_take`` is 0 in every cycle in which the lane is not up and on an up lane until its first live strobe of the session
   * - Room and reset
     - ``m_room`` only after a cycle with the lane up; no flit, room, cell or live strobe in reset; no flit while the PHY of the lane is down; the receiver down while ``s_hold`` is high
   * - CRC errors
     - ``m_crc_err`` only from the clock edge at which the receiver took flit 3 of a frame with a bad CRC, by the frame count below, and only for a frame that ended outside the receiver's quiet time from a down or from reset and began on flit 0 as the far end sent it. A window that a hunting receiver reads across two frames is therefore no CRC error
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
   * - ``link_quiet_slip``
     - the PHY of one lane down for two cycles in light traffic at latency 3, then one data bit flipped in each of four frames toward one end whose flit 3 arrives between 42 and 57 cycles into its quiet time, and in the first frame to end after the quiet time; exactly one CRC error at that end, for the frame after the quiet time, and none at the other. Each end is hit in two rounds, once as the receiver of the lane whose PHY went down, which learns the frame boundary again from the gap before the far end's first frame after the rise, and once as the end that goes down on the other's inits with its PHY up and sees no gap, which knows the boundary from its up lane. By the testbench's frame count the receiver stays on the boundary through the hit frames in every round, so the frame after the quiet time is on it
   * - ``link_error_after_quiet``, ``link_burst_after_quiet``
     - the same downs at latencies 8 and 3 (3 and 8), with one frame (four frames in a row, ``+HITS=4``) hit from the first to end after the quiet time, on the frame boundary and before the lane is up; exactly one CRC error (four) at that end and none at the other

The link models name a directed test for each of their counterexamples (the table Link counterexamples in ``doc/architecture.rst``). At the endpoints they run as ``link_dl1_both_reset`` (both ends from reset at latency 8), ``link_dl2_one_error`` and ``link_dl2_lost_nak`` (one error and a lost NAK at latency 8), ``link_dl3_hold`` (resets alone with the plane end holding its lanes down for its flush), ``link_dl4_empty_per_lane`` (latencies 1 and 8 with errors, every empty bit delivered from its own frame), ``link_quiet_reset`` and ``link_plane_seen_reset``. With one lane pair on each die the testbench checks only each endpoint's part of these cases: the crosspoints, the per-lane empty bits of the port die and the other lanes of a plane belong to the dies.

On ``a962800``, the first merge of the endpoints, the testbench failed four tests: a cell given in the last up cycle of a session left with stale beats 2 and 3 and a good CRC and was delivered so (``link_force_down``, ``link_phy_drop``, ``link_reset_alone``), the frame that took a seen lane up was acknowledged and its cell never released (``link_replay_limit``), and a cell leaving the alignment FIFO was cut after beat 0 when the lane went down (``link_reset_alone_phy``). ``070356f`` fixes all three, and every endpoint test passes from then on.

The testbench keeps its own count of the frame each receiver is collecting, from the lane rules: flits counted from the first one with ``valid`` high and the PHY up, a gap restarting the count, and, while the lane is not up and the frame boundary is not known, one flit skipped after two frames in a row with a bad CRC, as the architecture's frame-boundary hunt does. The boundary is known after a good frame, a cycle with the lane up or a gap with the PHY up, and forgotten only while the PHY is down and at reset. For every four flits that the count ends it also knows whether they began on the far end's flit 0, which the CRC error check uses. A receiver whose lane was not up in the cycle before has flushed its alignment FIFO, so between cells its ``m_empty`` must be high exactly when that count has no part of a cell frame. Before this check, ``m_empty`` was checked only on up lanes, and two faults of the mutant table that hold it low for one cycle on a lane that is not up went unseen (M45 and M48 below).

Sixteen mutants of the link endpoints were drawn for these tests with ``dv/mutants/draw.py`` (M42 to M58, M56 left out because it does not build), with ``link_pair_ecc`` named beside them because this testbench cannot reach the replay buffer. Fourteen are killed by the link tests and two (M42 and M55) are proved equivalent with ``dv/mutants/equiv.sh``. M45 keeps a leaving cell in the alignment FIFO's count on a flush only in the cycle it pops, so after the cell is out the count stands at 1 for a cycle, and ``link_force_down_last_cell`` sees ``m_empty`` low there in each of its six downs during the cell. M48 sets the receiver's cell flag after a skipped flit of the hunt, and ``link_replay_limit``, whose lane hunts while every frame is hit, sees ``m_empty`` low with no cell frame collected. M42 resets ``poison_reg`` to 1, which flit 0 of every frame overwrites before flit 3 reads it, and M55 widens a zero field in the CRC expression of flit 3, whose extra bits fall above the 40-bit output register. ``dv/mutants/README.rst`` describes their proof.

The testbench binds the link checkers of ``dv/sva/lpps_link_chk.sv`` and the RAM checker (``dv/unit/link/tb.f`` reads ``dv/sva/lpps_link_sva.f``). With them all 38 link tests pass on ``2ca2514``, so no checker fires on the endpoints in any of these cases. The link rows of ``make mutants UNITS=lpps_link`` with the checkers bound gave 14 killed and 2 proved equivalent, as before. In three of the killed rows a checker fired as well: ``a_outstanding_bound`` in M52 (255 frames outstanding, reported before the testbench's own checks), ``a_whole_frames`` in M46 and the receiver's ``a_cell_beats`` in M54.

The testbench leaves some things out. It cannot reach the replay buffer's memory, so it checks only that no ECC error is reported; ``link_pair_ecc`` injects one. It has one lane pair per die, so ``s_force_down`` stands in for another lane of the plane going down. It checks ``m_room`` only against the lane state and through full-rate traffic, not against the count of decided cells, and the take counts are random values, not counts of a plane. The dies, their registers and the schedulers around the endpoints are not part of it.

Die-level testbench
-------------------

``dv/die`` runs the die build from port to port. ``lpps_die_tb`` holds the port die ``lpps_port_die`` (instance ``dut``), four ``lpps_plane_die`` instances and a PHY model (``lpps_die_phy``) on every lane in each direction, so a 4-port build has 32 PHY models and the full build 128. It shares the reference model, the scoreboard, the sources, the sinks and the tests of ``dv/top``: the file list ``dv/die/tb.f`` compiles ``lpps_tb_pkg`` with ``LPPS_TB_DIE`` defined, and ``lpps_die_tb`` includes the same test files as ``lpps_tb`` and its own ``lpps_die_tests.svh``, ``lpps_die_tests_ecc.svh`` and ``lpps_die_tests_quiet.svh``. Any top-level test therefore runs on the die build with ``+TEST=name``, and checks there what it checks on ``lpps_top``.

The environment reads the port die as it reads ``lpps_top``: the ports and the observation points of ``doc/interface.rst`` (dispatch handshake and result, plane inputs), which sit in the port side of the port die. The die build adds one observation point, the effective plane enable of the port die (``cfg_plane_enable`` of ``lpps_csr``). The model takes its plane enables from it rather than from ``PLANE_EN`` writes. A change seen in cycle ``t`` holds for dispatches from ``t + 1``, which is the timing of a ``PLANE_EN`` write in ``lpps_top``, and every rise is a re-enable, so the plane rejoins each group at its largest offset. Everything else the model predicts is unchanged: admission, the plane and sequence number of every copy, the headers on the plane inputs, and delivery exactly once and in flow order with the data intact or marked. The CRC is the link's own business, so most tests do not check frames. They check what the link must deliver, and the link registers of both dies against the PHY models. The quiet-time tests also compute the CRC-32C of every frame at the receive pins of every die, with the frame CRC of the link testbench (``lpps_link_tb_pkg::frame_crc``, checked there against the CRC-32C check value), and fail on any bad or cut frame that the test did not place.

Each die has its own clock of the same period. The plane dies run 0.13, 0.50, 0.87 and 1.24 ns behind the port die, or in phase with ``+SAME_PHASE``. A plane die is reset with the port die unless a test holds it or releases it on its own (``+STAGGER=n`` releases the plane dies 2 + 3n, 2, 2 + 5n and 2 + n cycles after power-on, against 4 for the port die, and ``+HOLD_PLANE=p`` keeps one in reset until the test lets it go).

PHY model
~~~~~~~~~

A PHY model takes the flits of its transmitter at each edge of the receiving die's clock and delivers them after the lane's channel latency of 1 to 8 cycles of that clock. ``+LAT=n`` sets every lane to ``n``. Without it the latencies are spread over 1 to 8 so that the lanes of a plane differ (lane ``l`` of direction ``d`` gets ``(5l + 3d) mod 8 + 1``), and ``+LAT_PATTERN=slow0`` sets lane 0 of every plane to 8 and the others to 1. The model counts flits from the first valid flit of a run, so it knows where each frame starts. It hits a frame with a set probability (``+FER``, for every lane), flipping one random bit of data or side in one of its four flits, and a test can ask it to hit the next cell frame of a lane in flit 0, alone or as the first of a burst of frames in a row. A test can also have it lose the next cell frame of a lane from a chosen flit on, so the frame is lost whole or cut short. Otherwise it never touches ``valid``. Its up control is given to the transmitting and the receiving die, each in its own clock, and while it is low no flit passes. The model also counts the cycles of the receiving die, and a test can place two things in them: the receive status alone low for a run of cycles, with every flit still passing, and one flipped data bit in every frame whose flit 3 reaches the die's pins within a window of cycles.

Checks of the die build
~~~~~~~~~~~~~~~~~~~~~~~

Every die test first waits until all four planes are in use on the port die, reads ``LANE_UP`` on both dies and clears the link counters, unless it starts with ``+FROM_RESET``. At its end, after the checks of the top-level tests, it reads the link counters of both dies again:

* every lane pair up on both dies, and ``STATUS`` of each plane die with every lane up
* no ``DOWN_COUNT`` on either die, in a test without a down
* CRC errors of each receive lane at most the frames its PHY model hit, and NAKs of each lane at most its CRC errors
* under a frame error rate, frames hit, CRC errors and replays counted in both directions

The PHY models stop hitting frames 300 cycles before these reads, and pause while the counters are cleared, so every hit frame has been counted by the time its count is compared.

The plane dies' APB hosts check ``s_apb_pready`` in every cycle: low in reset and in the first cycle after it, high otherwise. The testbench also checks that every die keeps ``valid`` low on all its transmit lanes while its ``rst_n`` is low, and that a plane die keeps ``irq`` low then. A host can hold its next access until its die leaves reset, so that the setup phase falls in the first cycle after reset and the access must complete in the second.

In a build without drain the testbench also checks the ingress hold from the first cycle after every reset of the port die. The effective enables rise two cycles after the last lane pair is up, so ``s_axis_tready`` of cycle ``c`` must be low on every input while any effective enable is low in cycle ``c + 2``. This replaces the rise of ``s_axis_tready`` within 16 cycles of reset, which does not hold in that build. With the check forced on by hand in the drain build (``die_dl5_held_plane``), it failed from cycle 9, where ``s_axis_tready`` was high with every enable still low.

Memory errors are flipped through the taps of ``dv/top`` in the register file models of the plane dies' deep crosspoints and of the replay buffers of both dies. Both keep a beat in each word, with its low 64 bits in the first column. A flip is placed in beat 0 of a unicast cell, found by its packet id and cell index, or in a later beat of that cell, found by its pattern. Every read of the flipped word counts once in the counters of the die that holds it (``XP_ECC_*`` or ``REPLAY_ECC_*`` of a plane die, ``ECC_CORR_COUNT`` and ``ECC_UNCORR_COUNT`` of the port die), and the other counters and dies must stay at 0. Two flipped bits mark the packet errored and change the expected data of that beat, because the cell is passed on as read. The replay buffer headers are kept in flops behind the RAM wrapper, so ``dv/die/lpps_die_ram_tap.sv`` is bound into every ``lpps_ram_1r1w`` and flips two bits of the wrapper's write data for one write into a header table (16 words under a replay buffer). The word is stored with the bits flipped, as if they had flipped in the array, and the tap counts its reads until it is written again. That error is fatal, so the test turns the traffic checks and the port die's assertions off from the flip until both dies are reset.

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
   * - ``die_dl5_ingress_hold``
     - DL-5 on a port die built without drain (``rtl/lpps_port_die_nodrain_layout.f``): traffic from the first cycle after power-on with plane die 2 held in reset for 3,000 cycles, then the port die reset alone in traffic. ``s_axis_tready`` must stay low by the rule above after each reset, and every plane comes back once
   * - ``die_reset_valid``
     - the port die reset alone three times (the first for two cycles), drained plane die 1 reset alone and both dies reset together, in traffic, with the resets 2 to 20 cycles long. Every transmit lane of a die in reset keeps ``valid`` low from the first cycle with its ``rst_n`` low, each die sampled in its own clock, and every lane pair comes back after each reset
   * - ``die_reset_port_apb``, ``die_reset_plane_apb``, ``die_reset_both_apb``
     - a read of ``ID`` set up in the first cycle after the reset of the port die alone, of drained plane die 1 alone, and of every die at once, in traffic. Each read completes in the second cycle, and the reset values of the reset dies are read while their lanes are in the quiet time (``CRC_ERR_COUNT`` is left out, because a receiver that hunted for the frame boundary counted bad frames in the quiet time; it no longer does, but the test was not changed)
   * - ``die_frame_drops``
     - at latency 8, two cell frames lost whole and four cut short after flit 0, 1 or 2, in both directions. A lost frame gives no CRC error, at most one NAK and one or two replays, because the next cell frame's NAK and the replay timer can both start one. A cut frame gives one NAK and one replay and at most one CRC error. No down and no other count on either die
   * - ``die_frame_burst``
     - six frames hit in a row from a cell frame, twice in each direction: one CRC error per hit frame, one NAK, one to three replays and no down
   * - ``die_quiet_crc_plane``, ``die_quiet_crc_plane_other``
     - every lane at latency 3 and single cells at 20% load. The bad frames go to lane 1 of plane die 2 in ``die_quiet_crc_plane`` and to lane 3 in ``die_quiet_crc_plane_other``. One cell frame hit on that lane must first count exactly one CRC error. Plane 2 is then drained, and the receive status of lane 1 of its plane die is low in cycles t and t + 1, so the plane goes down on both dies. The four frames of the chosen lane whose flit 3 reaches the plane die in t + 44 to t + 58 carry one flipped data bit each, placed at t + 46, 50, 54 and 58, inside the quiet time. ``CRC_ERR_COUNT`` of that lane is read back to back from before t until 1,000 cycles after the lanes are up again and must never leave 0, no other CRC counter of either die may count, and no other frame at any receive pin may be bad. Plane 2 is enabled again and must carry cells, with nothing lost
   * - ``die_quiet_crc_port``
     - the same on the port die at latency 3: one cell frame hit on lane (1, 0), then plane 1 drained, the receive status of lane (1, 2) low in t and t + 1, and five frames of lane (1, 0) with flit 3 in t + 40 to t + 58 (at t + 42 to t + 58) flipped. ``CRC_ERR_COUNT[1]`` of the port die must stay at 0 throughout, the down must not be fatal, and plane 1 must carry cells again when enabled
   * - ``die_burst_crc_plane``, ``die_burst_crc_port``
     - every lane at latency 3 and single cells at 20% load. Plane 2 (1) is drained, and the receive status of lane 1 of plane die 2 (of lane (1, 2) of the port die) is low from t to t + 199, so the plane goes down on both dies and is not seen again until the status rises. After the quiet time a burst of frames in a row on lane 3 of plane die 2 (on lane (1, 0) of the port die), three (four) frames with flit 3 at t + 120 to t + 128 (t + 132), each on the far end's frame boundary, carries one flipped data bit each (``+BURST``). The lane's ``CRC_ERR_COUNT`` is read back to back from before t until 1,000 cycles after the lanes are up again, may not rise before t + 120 or above the burst, and must end at exactly 3 (4); no other CRC counter of either die may count, no other frame at any receive pin may be bad, the down must not be fatal, and the plane must carry cells again when enabled
   * - ``die_xp_ecc_single``
     - one flipped bit in beat 0, 2 and 3 of cells in crosspoints of plane dies 1, 3 and 0: corrected, counted in ``XP_ECC_CORR_COUNT`` and ``INT_STATUS.ECC_CORR`` of that plane die only
   * - ``die_xp_ecc_double``, ``die_xp_ecc_double_later``
     - two flipped bits in beat 0 of cells in crosspoints of plane dies 2 and 0, and in beats 3 and 1 of cells in plane dies 0 and 1: the packet leaves errored with the beat as read, counted in ``XP_ECC_UNCORR_COUNT`` with ``ECC_UNCORR`` and ``irq`` on that plane die, and nothing is fatal
   * - ``die_replay_ecc_body``, ``die_replay_ecc_later``, ``die_replay_ecc_later_plane``
     - two flipped bits in a replay buffer: beat 0 of a cell on the port die and on plane die 1, beat 2 on the port die and beat 3 on plane die 3. The packet leaves errored, the error counts on its own die (``ECC_UNCORR_COUNT`` and ``INT_STATUS.ECC_UNCORR`` of the port die, not in ``ERRLOG0``, or ``REPLAY_ECC_UNCORR_COUNT`` of the plane die) and a later beat costs exactly one CRC error and one NAK on the far die and one replay
   * - ``die_replay_ecc_header``, ``die_replay_ecc_header_plane``
     - two flipped bits in one replay buffer header of the port die and of plane die 2: ``FATAL`` without ``ECC_UNCORR`` on the die that holds it, every read counted once (``ECC_UNCORR_COUNT`` or ``REPLAY_ECC_FATAL_COUNT``), the lane down at the replay limit with ``LINK_DOWN`` and ``FATAL`` on the port die, the plane's lanes still down on the port die 256 cycles later, then both dies reset and traffic checked again
   * - ``die_plane_fatal``
     - plane die 1 reset alone while its plane is in use: ``FATAL``, ``LINK_DOWN``, ``LANE_DOWN`` and ``irq`` on the port die, ``LANE_UP[1]`` still 0 256 cycles later, then both dies reset and traffic checked again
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

The tests added since were run with ``make test`` on ``dbd748e``, together with the other die-level tests except ``die_perf_*``, two at a time at one simulator thread each, at a load average of 8 to 42. Every test that ran before passed again. The five failures are listed in ``dv/known_failures.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Wall s
     - CPU s
   * - ``die_dl5_ingress_hold``
     - passed: every plane in use 3,078 cycles after power-on, with a beat offered in 3,077 of them and ``s_axis_tready`` low throughout, and 97 cycles after the port die reset alone; ``s_axis_tready`` rose on every input one cycle after the last enable
     - 50
     - 43
   * - ``die_reset_port_apb``, ``die_reset_plane_apb``, ``die_reset_both_apb``
     - passed
     - 34, 27, 19
     - 28, 27, 26
   * - ``die_frame_drops``
     - passed: a lost frame gave one NAK or none and one replay, and every cut frame one NAK, one replay and no CRC error
     - 36
     - 28
   * - ``die_frame_burst``
     - passed: six CRC errors and one NAK for each burst, with one or two replays
     - 18
     - 23
   * - ``die_xp_ecc_single``, ``die_xp_ecc_double``, ``die_replay_ecc_body``
     - passed
     - 31, 28, 22
     - 24, 20, 22
   * - ``die_xp_ecc_double_later``
     - fails: the plane die counts a double-bit error in beat 1 or 3 in ``XP_ECC_FATAL_COUNT`` and sets ``FATAL`` (``INT_STATUS`` 0x18), and the packet leaves without its error flag
     - 20
     - 15
   * - ``die_replay_ecc_later``, ``die_replay_ecc_later_plane``
     - passed in ``make regress`` on ``d4508a4``, one test at a time: one CRC error, one NAK and one replay on the lane of the buffer that held the flip (plane 2 of the port die in ``die_replay_ecc_later``) and no down
     - 30, 31
     - 17, 20
   * - ``die_replay_ecc_header``, ``die_replay_ecc_header_plane``
     - passed in the same run: the flipped header was read 5 times and counted 5 times, and the plane's lanes were still down on the port die 256 cycles after the down
     - 49, 56
     - 29, 36

The first runs found three faults of the testbench, not of the design, which are worth knowing when reading the link counters. RC registers are cleared by a write, not a read. Counters read while frames are still being hit race with the hits, so the errors stop before the final reads and pause while the counters are cleared. And a single flow on one plane does not fill its plane port when its class is lossy at alpha 1 and its source runs dry: the VOQ empties, and the port carried 878 cells in 1,000 slots, the same in ``lpps_tb``, so the test keeps the VOQ backlogged and fails if it empties.

The replay buffer tests found two more faults of the testbench and one of the design. Every header table of the die was armed at once, and every table written in the same cycle as the first took the flip, so 20 and 10 counts for 5 reads were four and two flipped tables, not one error counted per flit. Now the first armed table to see a write takes the flip alone. ``die_replay_ecc_later`` looked the hit cell's plane up in the scoreboard 400 cycles after the flip, when the packet had left it, and fell back to plane 0. The plane now comes from the path of the buffer that took the flip and is checked against the copy's dispatch at the time of the flip. The design fault showed after the fatal down in ``die_replay_ecc_header_plane``. The lanes of plane 2 came up again, the input side sent the rest of a 46-cell copy that the down had cut, and the output buffer at output 1 chained those cells to the ones from before the down. The resequencer read past the end of the shortened packet into a link that was never written, and the unknown read enable reached the output FIFO. With two header tables hit at once it also reached plane die 2 through the port die's transmitters, as the alignment FIFO overflow and unknown crosspoint enables. The port die now holds such a plane down until the reset (``doc/interface.rst``, A plane on the port die).

In ``die_registers`` a PHY down on one lane of a drained plane was first required to count exactly one own down on the port die, since the four lanes of the plane have distinct latencies. One run counted two lanes (1 and 2). The plane die's lanes may start their inits at different frame boundaries, so two inits can arrive in one cycle, and the test now only requires ``DOWN_COUNT`` to match ``LANE_DOWN``. Whether the forced down of the other lanes may land a cycle after the first own down is open.

The testbench leaves some things out. The PHY model keeps its latency for the whole test, and no test flips a crosspoint header at die level (``plane_deep_ecc_double`` does in the plane testbench).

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

The 200,000-cycle runs of ``make perf`` across the dies finished on ``bdc1468`` with the default seed 1, 16 ports, every channel at latency 8, each run alone on one core (about 17 minutes of wall time each, ``make perf PERF_RUNS=``), and the bursty run again with ``PERF_ARGS=+IDLE_REPORT``, which gave the same figures. Both deliver everything and both fail the stability rule.

.. list-table:: Use case 1 across the dies at 95%, 200,000 cycles, seed 1, ``bdc1468``
   :header-rows: 1

   * - Run
     - Delivered/offered after warm-up
     - Means over [0, 25k] to [0, 200k], cells
     - Segment means, cells
     - Latency mean and max, cycles
     - Rule
   * - uniform
     - 1.0000 (2,736,303 cells)
     - 31.97, 32.06, 32.17, 32.28
     - 32.14, 32.27, 32.39
     - 93.9, 471
     - unstable
   * - bursty
     - 1.0000 (2,736,238 cells)
     - 206.51, 208.25, 212.25, 224.39
     - 209.98, 216.25, 236.53
     - 715.8, 3,309
     - unstable

Under uniform traffic the means rise by about 0.1 cell per window, a drift of about 2 x 10^-6 cells per cycle per input, well inside the 1.0000 delivered, and the single die shows flat segment means at the same length (32.19, 32.17, 32.16 on its last 200,000-cycle run). Under the bursty mix the growth is clear. Its idle report over the whole run, per plane, counts about 796,000 slots with cells, of which 96.4% ended in a decision, about 19,600 (2.5%) waited for take counts still on the link and about 8,800 (1.1%) found every crosspoint full. No slot was lost to lane room or a lane down. So the die build loses the slots of the take-count loop that the link sets, as in the 40,000-cycle run above, and no RTL change was made for it.
