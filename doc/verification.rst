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
     - Properties
     - Engine
     - Result
     - Checker in simulation
   * - ``disp_lmax7``
     - ``lpps_disp``, 3 planes, ``LMAX`` = 7, 2 outputs, 4 classes
     - offsets in [0, ``LMAX``] in every group; the copy goes to the plane that the dispatch rule picks and the offsets follow the rule; cells sent plus offset equal over the current planes of a group, with a re-enabled plane rebased; cells sent to two current planes differ by at most ``LMAX``; the group read sees the last write, bypass included
     - k-induction, ``smtbmc bitwuzla``, depth 4
     - proved
     - ``lpps_disp_chk``: ``a_offset_bound``, ``a_res_plane_chosen``, ``a_identity_held``, ``a_balance``
   * - ``disp_lmax6``
     - as above, ``LMAX`` = 6
     - as above
     - k-induction, depth 4
     - proved
     - as above
   * - ``reseq_order``
     - ``lpps_reseq_lists``, 2 inputs, 2 planes, 8 buffer cells
     - every release is the next sequence number of its flow and was completed, so no packet is released twice or skipped; a flow is ready only with its next packet present; the next packet makes its flow ready within 3 cycles, so it never waits behind a later one
     - bounded, ``abc bmc3``, 11 cycles from reset
     - no failure within the bound
     - ``lpps_reseq_lists_chk``: ``a_release_next``, ``a_complete_once``, ``a_ready_present``, ``a_ready_within``
   * - ``xpoint_credit``
     - ``lpps_plane`` with two ``lpps_isch``, 2 inputs, 2 outputs, plane 0, one class
     - crosspoint occupancy in [0, 2]; credits held plus credits in flight plus cells in the crosspoint equal 2 at every crosspoint
     - ``abc pdr``
     - proved
     - ``lpps_credit_loop_chk``: ``a_loop_sum``, ``a_loop_occupancy``; ``lpps_isch_chk``: ``a_credit_held``
   * - ``xpoint_loop``
     - as above, input 1 never sends to output 0
     - a credit of crosspoint (0, 0) taken by the decision in cycle t0 is back at the scheduler by t0+5 and counted in t0+6, so the decision at t0+8 can use it
     - ``abc pdr``
     - proved
     - ``lpps_credit_loop_chk``: ``a_loop_return``, ``a_forward_latency``

Credits in flight are the decisions whose cell has not yet reached the crosspoint and the credit strobe on its way back. The crosspoint harness stands in for the input buffer with its fixed latency: beat 0 of a cell is written three cycles after the decision, as in the credit loop table of ``doc/architecture.rst``. The simulation checker ``a_forward_latency`` holds the real input buffer to that latency. In simulation, with up to 16 inputs on one output, the first cell of a crosspoint can be passed over once by every other input and its second cell once more after the first was taken, so ``a_loop_return`` allows four cycles after the decision leaves the scheduler plus two slots per other input (124 cycles with 16 ports).

The dispatcher harness watches one (output, class) group, chosen freely in the reset cycle, and counts the cells sent to each plane of it modulo 256. The counts of two current planes never differ by more than ``LMAX``, so equality modulo 256 is exact equality. A plane is current in a group while it has not been disabled since the group was last used, which is the plane's stale bit. Note that with ``LMAX`` = 7 the 3-bit offset cannot exceed ``LMAX`` by its width alone, so the ``LMAX`` = 6 task is there to make the range check bite. Requests are unicast.

The resequencer harness gives each completed packet the first cell address made of its input and the low bits of its sequence number, which keeps the addresses of held packets distinct. A plane completes the packets of a flow in sequence order, and each sequence number completes once. The unit is built with four planes and four classes and only planes 0 and 1 and class 0 are used, because ``lpps_reseq_lists`` takes the widths of its context and flow indices from the fixed plane and class fields and mis-indexes its contexts with fewer planes or classes. The proof is bounded because neither PDR nor k-induction closed on the linked lists in the time we had, and each extra cycle of depth about doubles the run time (11 cycles take about a minute).

We checked that the harnesses can fail by planting faults in copies of the RTL: the dispatcher without its same-group bypass fails ``a_read_offset`` at once, the resequencer without the refill of a head whose successor arrives in the pop cycle fails the readiness bound, and the credit return limit lowered to four cycles fails ``xpoint_loop``.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` builds the same testbenches in Verilator with line, branch and user coverage and runs the tests named in ``dv/coverage/tests.list``. Every build is also given ``dv/coverage/lpps_cover_points.sv``, which binds the cover points of the test plan into the units. The runs write one data file each to ``build/coverage/data/``, ``verilator_coverage`` merges them and writes an lcov file and an annotated copy of the sources (``build/coverage/annotated``), and ``dv/coverage/report.py`` adds up the lines and branches of ``rtl/`` and lists every cover point as hit or missed. The run fails when lines or branches are below 90%, when an RTL file of ``rtl/lpps_src.f`` has no coverage data because no test instantiates it, when a build fails, or when a test fails that is not in ``dv/known_failures.list``. Cover points are read from the merged data, because ``get_coverage()`` returns 0 in Verilator.

Testbench code, checkers and cover points are not counted (``dv/coverage/coverage.vlt``). Every other exclusion is listed in ``dv/coverage/exclusions.txt`` with its reason.

.. list-table:: Exclusions
   :header-rows: 1

   * - Code
     - Reason
   * - ``rtl/lib/macros/*``
     - simulation models of the PDK memory macros, which stand in for hard macros and are not logic of the core

Tests under coverage
~~~~~~~~~~~~~~~~~~~~

``dv/coverage/tests.list`` names every unit test of the full build except the register block tests. The layout, reduced and performance variants are left out, because they run the same RTL lines at other sizes. Two testbenches are left out because of their Verilator build time, and the figures stay honest about it, because the files that only they reach are reported as not measured and fail the run:

* The top-level testbench (``dv/top``) is accepted by Verilator as it is, classes included, with no warning. Its 4-port layout build still spent more than eight minutes in Verilator's front end on this machine and wrote 94 MB of C++, and the full build more than ten minutes before we stopped it, so neither was compiled to the end. ``lpps_top.v`` is therefore not measured.
* The register block testbench (``dv/unit/csr``) drives everything from tasks of its module, which Verilator inlines at every call. That gives a 130 MB C++ file that does not compile within the budget. Marking the tasks not to be inlined is refused by Verilator, because they use the module's variables, so the fix is to move them into a class. ``lpps_csr.v`` is not measured until then.

The C++ is compiled with ``-O1`` and ``-O0``, because compile time dominates every unit test.

Results
~~~~~~~

CI does not run ``make coverage`` yet, because the measured figures are below 90% and the run time of the full list is not known. The full list has not been run to the end on the shared machine, where a single unit build took from two to more than twenty minutes. The figures below come from the dispatcher, input scheduler and egress tests of ``dv/coverage/quick.list``, which ``make coverage COVERAGE_LIST=dv/coverage/quick.list`` runs. We ran its build, run and report steps by hand with the same commands, on the RTL of commit ``f302f72``, before the register block and the egress credits were split into submodules. All 21 tests passed in Verilator.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
   * - Lines of the RTL files reached
     - 90%
     - 654 of 737, 88.7%
   * - Branches of the RTL files reached
     - 90%
     - 460 of 512, 89.8%
   * - RTL files not measured
     - none
     - 14 (the input side, the plane, the egress credits, the register block and the top level)
   * - Cover points hit
     - all
     - 8 of 27

Every unit reached is at 100% of its lines and branches except ``lpps_reseq.v`` (branches 24 of 26) and the memory library (``lpps_ram_sp.v``, ``lpps_ram_1r1w.v``, ``lpps_ecc_table.v``, ``lpps_secded_dec.v``), whose macro tiling and error paths these units do not use at their sizes. The run therefore fails on both counts, lines and branches below 90% and files not measured. The cover points hit are the five of the dispatcher, the two of the resequencer lists and the uncorrectable first cell at the egress store. The others sit in units that these tests do not instantiate.

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Event
   * - ``c_disp_offset_at_lmax``
     - ``lpps_disp``
     - an update writes an offset of ``LMAX``
   * - ``c_disp_lmax_copy_to_zero``
     - ``lpps_disp``
     - an ``LMAX``-cell copy takes its plane's offset to 0
   * - ``c_disp_single_behind_lmax``
     - ``lpps_disp``
     - a single-cell copy of the same group right behind an ``LMAX``-cell copy
   * - ``c_disp_same_group_four_cycles``
     - ``lpps_disp``
     - copies of one group taken in four cycles in a row
   * - ``c_disp_seq_wrap``
     - ``lpps_disp``
     - a copy stamped with sequence number 4,095, so the next one wraps
   * - ``c_reseq_same_flow_back_to_back``
     - ``lpps_reseq_lists``
     - one flow released in two cycles in a row
   * - ``c_reseq_seq_wrap``
     - ``lpps_reseq_lists``
     - sequence number 4,095 released
   * - ``c_drain_mid_cell``
     - ``lpps_top``
     - a plane disabled while a cell is half written into one of its crosspoints
   * - ``c_ibuf_first_cell_uncorr``
     - ``lpps_ibuf_read``
     - uncorrectable error in the first cell of a packet at the input store
   * - ``c_ebuf_first_cell_uncorr``
     - ``lpps_reseq_out``
     - uncorrectable error in the first cell of a packet at the egress store
   * - ``c_ecred_pool_at_cap``
     - ``lpps_ecred_store``
     - a class holding exactly its pool cap
   * - ``c_ecred_claims_full``
     - ``lpps_ecred_store``
     - the cells in use of all classes add up to ``EBUF_CELLS``
   * - ``c_errlog_cell_corr``, ``c_errlog_cell_uncorr``, ``c_errlog_table_corr``, ``c_errlog_table_uncorr``
     - ``lpps_csr_errlog``
     - the error log loads each error kind
   * - ``c_int_lenerr``, ``c_int_malformed``, ``c_int_ecc_corr``, ``c_int_ecc_uncorr``, ``c_int_fatal``, ``c_int_drained``
     - ``lpps_csr_errlog``
     - each interrupt event
   * - ``c_refused_outside_map``, ``c_refused_read_only``, ``c_refused_isch_weight_zero``, ``c_refused_reseq_weight_zero``, ``c_refused_pool_size`` (``POOL_MIN`` or ``POOL_CAP``)
     - ``lpps_csr``
     - each kind of refused register access
