Design review
=============

The plan was reviewed twice by engineers who had no part in it, working only from the requirements
and the plan. They worked concrete cases through it and reported faults they could show. The table
keeps each failing case, its severity, the fix that is now in the design, and the test or run that
covers it. Test names are entries of ``dv/tests.list`` and run under ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Plan k's pending entries use plan-local occasion and variant ids. Plan k+1 starts while k's
       entries still drain and overwrites the maps, so k's jobs get wrong CORESETs and sizes.
     - high
     - Entries carry a plan tag and the maps live in four plan contexts, freed when the emitter has
       sent the plan's last beat.
     - ``eight_cells``
   * - R2
     - With a limit of 100 and totals of 60, set k lands exactly on 100. Set k+1 starts
       speculatively and writes entry 101 before k's decision, so k is judged on 101.
     - high
     - The tracker keeps the totals and squashes in line, so each set end carries exactly the totals
       of the sets before it and no entry is written past a limit.
     - ``one_cell_directed``
   * - R3
     - CE requests were budgeted at 768 per plan, but CCEs count per occasion, so a plan can need
       2,048.
     - high
     - CE beats carry up to four CCEs of one occasion (``ce_tkeep``, ``ce_tuser``).
     - ``target1`` variant (b)
   * - R4
     - After the commit bit, firmware writes periodicity 0 into the shadow and the unchecked bank
       goes live. Two commits that each pass alone form a scheduling chain.
     - high
     - Shadow writes are refused while a commit is pending. The rules that span cells are checked
       again at the swap against the banks active then.
     - ``commit_during_planning``, ``commit_refusals``
   * - R5
     - The decode lanes keep jobs across our reset, so an old result frees a reissued id.
     - medium
     - Job ids carry the ``EPOCH`` register, and results of another epoch are discarded and counted.
     - ``reset_traffic``
   * - R6
     - A switch to group 1 and a fallback expiry fall due together. The switch wins but the timer is
       never restarted, so the cell stays in group 1.
     - medium
     - Every switch to group 1 restarts the fallback timer when it takes effect.
     - ``feedback_rules``
   * - R7
     - The configuration store was always clocked, against the 1% idle target.
     - high
     - The store is the sixth gated unit and wakes on APB, row reads and its own work.
     - ``idle_slots``
   * - R8
     - Several compare-subtract stages per register make adders take mux outputs whose selects
       settle several times a cycle.
     - high
     - One compare-subtract per pipeline register in every reduction, selects from registered
       borrows.
     - hash engine unit test, ``make synth`` report
   * - R9
     - At two bits a cycle the Y multiplier misses the clock, and at one bit a cycle a serial Y unit
       needs 6,840 cycles after a DRX gap.
     - medium
     - At most 11 multiplies per jump, one bit a cycle, three Y datapaths.
     - ``drx_gap``, ``target1`` variant (c)
   * - R10
     - Rollback replay costs up to about 1,000 cycles.
     - medium
     - Kept and bounded. The squash limits a trial to the candidate limit and rollback happens at
       most once per carrier of a plan.
     - ``random_slots`` (late overflows), budget unit test
   * - R11
     - The feedback unit was clocked only for timers in idle slots, so results stall and ids are
       never freed.
     - high
     - Results, ticks, events and register accesses wake the feedback unit.
     - ``feedback_rules``
   * - R12
     - A commit that changes the C-RNTI lands at an idle tick and the stored Y is used again.
     - high
     - Y valid flags in the always-on calendar, cleared by a swap, make the next Y request restart.
     - ``y_restart``
   * - R13
     - A scheduling group with nine variants overflowed eight variant ids although all totals were
       under the limits.
     - high
     - Sixteen variants per group, checked at the swap.
     - ``commit_refusals``
   * - R14
     - A scheduled cell's skip or switch was ignored because only the scheduling cell's state was
       checked.
     - high
     - Each carrier is judged by its own active bit, group and skip state.
     - ``cross_carrier``
   * - R15
     - Ids as lane and sequence wrap onto an outstanding id.
     - medium
     - Ids are tracked by an outstanding bitmap per lane and never reused while outstanding.
     - ``slow_job``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - S1
     - At 120 kHz no job is decoded before its slot is on air, so 512 ids per lane stop the worst
       plan after 1,024 jobs.
     - high
     - 8,192 ids per flagship lane and 2,048 in the reduced build. The lane model holds every
       result until the planned slot is on air.
     - ``target1``
   * - S2
     - A delayed plan's later sets are hashed with the Y of the next slot, because the next slot's
       Y request overwrote the only stored Y.
     - high
     - Y values are kept per plan tag, so each plan reads its own.
     - ``eight_cells``
   * - S3
     - A CE beat held back for ``tlast`` blocks lanes that need that estimate, and the block hangs.
     - high
     - CE beats are never held back. An empty beat with ``tlast`` ends a plan on the CE stream.
     - ``random_slots``
   * - S4
     - One Y valid flag per cell lets a CORESET not monitored at the restart keep a Y from the old
       C-RNTI.
     - high
     - One valid flag per cell and CORESET.
     - ``y_restart``
   * - S5
     - Changing the epoch in a live commit loses every outstanding id.
     - high
     - ``EPOCH`` is one global register, writable only until the first commit request after reset.
     - ``reset_traffic``
   * - S6
     - Scheduled cells are held to the scheduling cell's limits instead of their own.
     - medium
     - Fixed. Every carrier of a plan has its own totals, held to its own cell's limits, with drops
       as a suffix per carrier.
     - ``sched_limits_example``, ``sched_identical_carriers``, ``sched_shared_rollback``,
       ``sched_zero_limits``

Review of the limits per scheduled cell
---------------------------------------

The change that holds each scheduled cell to its own limits was reviewed on its own. The reviewer
found the counting exact and the cycle budget held (about 350 cycles of carrier-boundary bubbles in
target 1), and reported two faults.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Cell 0 schedules cell 1, both limited to 44 candidates. Cell 0's common sets give 50, and the
       old rule dropped every user-specific set, cell 1's 40 included. In the reduced build a local
       view cleared only when the carrier changes keeps slot n's marks, so slot n+1 with 50
       candidates counts 10 and keeps all 50 against 44.
     - high
     - A common overflow drops only the own carrier's user-specific parts. The carrier-local view is
       cleared and the totals loaded at every carrier start, the first carrier of every plan
       included. A rollback restores only the global view.
     - ``sched_common_overflow``, ``p1_consecutive`` (reduced)
   * - P2
     - N = 16, L = 8, M = 2 for carriers 0 and 1 with n_CI 0 and 1 give the same starts. Cell 1's
       candidate limit is 3, so its part must drop, yet a design that judges cell 1 on cell 0's
       limit emits the same jobs and CE requests.
     - high
     - Every plan writes each carrier's outcome to ``LAST_PLAN`` and ``LAST_PLAN_SLOT`` of its cell,
       and the testbench compares them with the model after every plan.
     - ``sched_p2`` and the mutant that loads the scheduling cell's limits for a scheduled
       carrier
