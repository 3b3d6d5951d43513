Known issues
============

Each line is an open point with its reason. No test fails at present, so ``dv/known_failures.list``
is empty.

Features and rules
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Settings of a commit refused at the swap are used by the ticks accepted before the refusal.
     - The feedback unit takes a commit's delays, skip durations and fallback timer from the tick
       after the carrying tick, before the swap has decided. The outcome is specified (interface
       specification, "Results and indications"), and indications already in the delay lines stay.
       A rule that waited for the swap would delay every tick behind a held carrying tick.
   * - A withdrawn commit's settings reach one tick when a new commit is pending at that tick.
     - The copy of the pending settings is taken at the carrying tick. The outcome is specified.
   * - The order of an entry's CE beats before its jobs is checked only by an assertion inside the
       emitter.
     - The ports do not show when a beat was first presented.

Performance and implementation
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A Y jump after a long gap takes up to about 350 cycles per CORESET, not the 210 of the
       plan.
     - Each modular multiply takes 18 cycles plus one per set multiplier bit. Target 1 still
       holds with this (``target1`` variant (c)).
   * - A stream of small descriptors runs at 0.454 candidates a cycle.
     - The set-up of a descriptor with new operands takes 11 cycles, and the next descriptor's set-up
       is hidden only behind the current one's candidates. A descriptor whose divisions are all
       reused still passes set-up at most once every three cycles. A result buffer between set-up
       and stream (about 350 flops) would hide small parts behind large ones. The target 1 mix runs
       at 0.976 (hash unit bench, ``throughput_small`` and ``throughput_target1``).
   * - The tracker's decision compares take a popcount of stage C flops, not flops directly.
     - Stage C adds the popcounts of its own operation and of the one in stage D and compares both
       against the room flops. The operands are registered one adder level earlier.
   * - Every part re-reads the set rows of all scheduled cells for Mmax.
     - Row reads grow with carriers times parts. Target 1 variant (d), one cell scheduling all
       eight, takes 3,308 cycles.
   * - Lateness relies on the calendar's stamp counter and on one decision event per popped tick,
       in order.
     - These are checked by assertions only.
   * - The node-table enables are gated with the reset pin.
     - In simulation, flops below the reset synchronizer keep their random start value until the
       first clock edge when the synchronizer starts low, and the gate keeps the node-table
       assertions from seeing them. No test or mutant distinguishes the gate, because only a rare
       start state (``active_mid_plan`` seed 63) reaches it.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The tracker and budget engine layouts fail on router DRC at the memory pins.
     - Each holds eight (flagship tracker: sixteen) ``fakeregfile_128x64`` macros. Their M4 pins are
       0.144 um apart and the macro's M4 power stripes end 24 nm from them. Two attempts with the
       macro halo (2 um gave 1,273 violations on the flagship tracker, 5 um gave 678) left the
       best figures in ``pnr/README.rst``: 678 and 75 violations in the flagship tracker and
       budget engine, 678 and 461 in the reduced build. With the violations left, the flow stops
       before its timing report, so these four layouts have no slack figures.
   * - The layout figures are from an earlier commit.
     - ``make pnr`` was last run on the sources of commit 8419674, before the carrier-local view
       doubled the tracker's memories. A trial run on the later sources gave 1,136 and 515 violations
       in the flagship tracker and budget engine. Ten units passed there as before.
   * - The logic of ``cal_top`` and the wires between units are not laid out.
     - Both builds are past 40,000 cells, so each unit is laid out on its own on the ungated clock.
       The SDC's port budget stands in for the wires between units.
   * - The fast corner times the memories with slow-corner data.
     - The platform's memories have a single Liberty view.
   * - Equivalence is proved unit by unit, and the gate-level tests are functional.
     - The top level is not proved. The gate-level tests run without timing, with our own models of
       the memories.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The proof of admission and rollback is bounded, and only one configuration reaches a
       rollback.
     - Each task checks 30 to 46 cycles from reset at small sizes (two cells, 16 CCEs per
       occasion, a 16-entry pending list, three of the ten sets, candidate limits of at most 8).
       That covers one plan up to the first decision of each carrier and the start of the second
       carrier. Only the roll tasks, with one set for each carrier, reach a whole rollback, and the
       node table after it is checked in simulation only. The decisions of a second carrier, a
       common overflow followed by a scheduled carrier that fits and a second plan are checked by
       the simulation twin and the unit testbench only. Two unbounded attempts (k-induction and
       ABC's pdr, with invariants on totals, pending pointers and open parts) timed out after 15
       minutes each. The RTL's own assertions are not part of the proof. The formal README gives
       the depths and the rest of what is left out.
   * - The carrier-local view is checked only through the carrier totals.
     - Neither the unit testbench nor the proof compares it bit by bit.
   * - ``LAST_PLAN`` and ``LAST_PLAN_SLOT`` are compared only between slots, once a plan is known
       to be decided.
     - ``random_slots`` prints how many carrier outcomes were compared (``outcomes_compared``) and
       the test's closing note gives how many were recorded. A register written late but inside
       the model's settling bound is not caught.
   * - The model does not predict a commit withdrawn or refused between its carrying tick's
       acceptance and its planning.
     - The model swaps at the carrying tick's acceptance. Such cases are counted as hazards and left
       unchecked.
   * - The scoreboard's limit check on jobs seen at the ports is against the sum of the carriers'
       limits.
     - Jobs cannot be attributed to a carrier at the ports. The exact per-carrier check is made on
       ``LAST_PLAN``.
   * - Two emitter cover points count both lanes together.
     - Verilator sums a labelled cover property over generate iterations, so ``cov_job_backpressure``
       and ``cov_lane_out_of_ids`` do not show each lane. The port covergroups count stalls per
       lane.
   * - ``cov_context_wait`` and ``cov_pending_full`` approximate their states.
     - The first watches plan-end entries leaving the pending list, because the context-free pulse
       can arrive while the budget engine's clock is stopped. The second counts the list within its
       credit margin of full.
   * - Two mutant rows name text that occurs more than once in their file.
     - M38 (tracker) and M22 (pending list) are found only at their recorded line, so an edit above
       them makes them gone and fails ``make mutants`` until the line number is updated.
   * - ``make coverage`` takes longer than the CI aim of half an hour on a loaded machine, and runs
       the random tests shortened.
     - The testbenches are large when converted, and the budget testbench alone compiles for many
       minutes. A converted flagship random run covers about 15 us of simulated time a second, so
       coverage runs two shards of 400 slots (``dv/coverage/plusargs.list`` and ``skip.list``).
   * - Under Verilator an assignment to a field of a packed record that crosses a 32-bit word
       evaluates its right side once per word.
     - A random draw written straight into such a field mixes the bits of two draws. In the
       random generator this gave DCI sizes outside the cell's pool and scheduling groups past 16
       variants, and it could give limits, ``n_cce`` or periodicities that the specification
       refuses. The generators of random cells, scheduled members, broken rules and member limits
       therefore draw into a local first, and ``random_slots`` checks its drawn configurations
       before the first commit. Direct draws into records elsewhere in the tests were not audited.
   * - Back-to-back APB transfers come only from two different processes.
     - The APB manager drops ``psel`` when its queue is empty, and a process queues its next
       access only after the last one has completed. So the outcome reads and the random
       firmware meet back to back (``apb_handovers`` of ``random_slots``), but the accesses of
       one process never do.
   * - The candidates a cycle of ``target1`` are counted through the hierarchy.
     - The probe reads the tracker's ``cand_valid``, ``cand_ready`` and ``cand.set_end``, so it
       depends on the instance names in ``cal_top``. Gate-level runs leave it out.
   * - The decode-lane model holds results until the cell ticks again.
     - A test that stops ticking a cell while results are held waits for the cycle watchdog.
   * - Random rounds in which firmware held a cell for a commit are not counted as slots.
     - ``random_slots`` counts a slot only when every cell ticked, and reports the held rounds apart.
