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

Review of the set-up pipeline, the kept Mmax and the two-bank memory
--------------------------------------------------------------------

Four changes were reviewed together from the plan alone: the hash set-up as a pipeline with the
remainders of Y kept beside Y, Mmax worked out once per set and plan in the budget engine, the
one-read-one-write memory built from two one-port banks and a live value table, and the tracker's
node-table enables no longer gated with reset. The reviewer also worked the module splits of the
feedback unit, the emitter and the budget engine's set-up. Cases that held include one conditional
subtraction after adding two values below K, the floor term taken from floor(K/Mmax), a table
commit during planning (the swap waits for the planner and the Y unit to be idle), a reset in
mid-reduction, and read-during-write of the two-bank memory.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - N = 20, L = 16 (K = 1), n_CI = 7. Reducing n_CI by three subtractions of K gives 4, so the
       start lands at CCE 32 of a 20-CCE CORESET. Every level with K = 1 fails for n_CI of 6 or 7.
     - high
     - n_CI is reduced by conditional subtractions of 4K, 2K and K in that order, which leaves it
       below K for every K of 1 or more.
     - hash unit bench ``degenerate`` and ``sweep``
   * - Q2
     - K = 255, Mmax = 3. A stage that takes two quotient bits needs three compares, and one
       adder-subtractor a stage can only give them by chaining a borrow into a select in the same
       cycle.
     - medium
     - Every reduction takes one bit a stage, with one compare-subtract whose borrow is registered
       and applied in the next stage.
     - hash unit bench ``sweep``, ``make synth``
   * - Q3
     - N = 8 gives K = 0 at L = 16. A reduction that subtracts while the remainder is at least K
       never ends, and the plan hangs.
     - medium
     - Every reduction has a fixed number of steps. A level with K = 0 keeps a remainder of 0 that
       is never used, and raises the empty-level event.
     - hash unit bench ``degenerate``
   * - Q4
     - A plan frees its tag before its Y jump ends (every user-specific part dropped by a common
       overflow). A later plan takes the tag, and the late remainders of the old Y mark the new
       plan's entry valid.
     - high
     - A Y datapath takes its next request only once the remainders of the current one are
       written.
     - hash unit bench ``y_jumps`` and ``random``, ``drx_gap``, ``small_parts_burst``
   * - Q5
     - The Y request carries no N, and the bench gives a descriptor another N than the one its Y
       was reduced with, so (95 mod 50) mod 40 is used where 95 mod 40 is needed.
     - medium
     - The store keeps the validated N of every CORESET and copies it to the active set at the
       swap. The hash engine reads it at the Y request and asserts that every descriptor carries
       the same N.
     - ``commit_during_planning``, ``commit_refusals``, hash unit bench ``throughput_single``
   * - Q6
     - N = 1 with M above 0 at L = 2 to 16 gives four empty levels in one descriptor, and a
       pipeline that takes one descriptor a cycle has no cycle for four pulses.
     - low
     - ``level_empty_valid`` pulses once for a descriptor with any empty level. The interface has
       one event bit per scheduling cell.
     - hash unit bench ``degenerate``
   * - Q7
     - One-candidate parts never reach the hash engine one a cycle in the block, because the
       budget engine needs two or three row reads a part, and set ends on consecutive cycles had
       never been run.
     - low
     - The throughput figures are stated as hash bench figures. A burst of one-candidate parts
       released by a long Y jump is tested at the top level.
     - ``small_parts_burst``
   * - Q8
     - Cell 0 schedules cell 1 and does not monitor set 3 in this slot, while cell 1 does. A kept
       Mmax taken at the own carrier's part is never written, and cell 1 is hashed with a stale
       value.
     - high
     - Mmax is worked out at the first part of the set on any carrier, with a per-set flag
       cleared at every plan start.
     - ``sched_own_absent``
   * - Q9
     - Cell 0 overflows at its first user-specific set, so its later parts are never fetched, and
       the scheduled carriers' parts of those sets find no kept Mmax.
     - high
     - As Q8.
     - ``sched_own_overflow_mmax``, ``sched_common_overflow``
   * - Q10
     - From unknown values, the live value table of a never-written word is unknown, so a write in
       the same cycle as a read of that word goes to an unknown bank and spoils both banks.
     - medium
     - The live value table is reset with the unit. The memory wrapper takes the unit's reset.
     - gate-level ``smoke_one_cell`` and ``reset_from_x`` (``make pnr``), RAM unit bench
   * - Q11
     - The live value table is looked up with the read address, which the tracker forms in the same
       cycle, so the bank enables settle from a select that is not a flop.
     - low
     - No change. The lookup is one level of muxing on the address that the memory already needs,
       and the power notes list it.
     - ``make synth``
   * - Q12
     - Two banks double the macro count, and the router violations sat at the pins of the old
       register file.
     - low
     - The banks use a one-port memory with twice the pin pitch, which routes with no violation.
     - ``make pnr``
   * - Q13
     - The reset synchronizer's output can start low, so a testbench reset edge never reaches the
       flops below it, and without the gate the node tables see random enables at the first edge.
     - medium
     - The top-level testbench starts in test mode, which takes the reset pin around the
       synchronizer, and asserts reset before the first clock edge.
     - ``active_mid_plan`` (seed 63)
   * - Q14
     - Splitting modules moves lines that mutant rows name, and a row whose text is no longer
       found exactly once counts as gone.
     - low
     - Moved rows name their new file and line with the same text and fault.
     - ``make mutants``
