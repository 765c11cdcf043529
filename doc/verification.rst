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
