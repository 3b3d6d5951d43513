Known issues
============

Each line is an open point with its reason. Failing tests would be listed in
``dv/known_failures.list`` as well, and at present that list is empty.

Features and rules
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Scheduled cells are not held to limits of their own.
     - Candidates that a scheduling cell monitors for the cells it schedules count against the
       scheduling cell's limits (interface specification, "Counting and admission"). Per-cell
       totals would need a bitmap and node table per scheduled cell. Firmware that needs a bound
       per scheduled cell cannot express it today.
   * - New feedback settings can reach the delay lines one tick late.
     - Delays, skip durations and the fallback timer of a new bank take effect at the first tick
       of the cell after the swap. When the tick queue holds the carrying tick for more than a slot,
       that is one tick later than the rule in the interface specification gives.
   * - Plan completion of a newer plan is taken no earlier than that of an older one.
     - The emitter closes plans in order. When an older plan's last beat waits on one stream while
       a newer plan's last beat is accepted on another, the newer plan's lateness is measured to
       the older plan's completion, so ``LATE_PLANS`` can count it late when it was not.
   * - In the reduced build a plan with more than 2,048 jobs waits for results.
     - This can only happen through a common overflow. A decoder that answers only after
       ``tlast`` would then deadlock.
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
   * - A descriptor with new operands and fewer than about 20 candidates stalls the candidate
       stream for the rest of its set-up.
     - The per-level divisions run serially. Related descriptors reuse the results and do not stall.
   * - Several arithmetic paths do not yet follow the power discipline in full.
     - The list is in the power document, with the change each one needs.
   * - The synthesized design meets 425 MHz with little margin on the hash engine's set-up path.
     - Synthesis trades spare time for area. A register stage before the level set-up is the
       planned fix should layout show a miss.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The proof of admission and rollback is bounded.
     - Each task checks 30 to 40 cycles from reset at small sizes (one cell, 16 CCEs per
       occasion, a 16-entry pending list, three of the ten sets, a candidate limit of at most 8).
       Induction did not converge. The bitmap check at idle after a rollback is covered by the
       simulation twin only, and the RTL's own assertions are not part of the proof. The formal
       README gives the depths and the rest of what is left out.
   * - The test plan's cover points are few and sit at the ports.
     - The corner cases of the requirements are reached by directed tests, which the reference
       model checks, rather than counted by cover points.

Sign-off steps not run
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Step
     - Reason
   * - Place and route, routed-netlist equivalence and the gate-level test (``make pnr``).
     - Not built yet. Synthesis also reports that the synchronized reset net is unbuffered before
       placement, so its recovery timing is open until layout.
