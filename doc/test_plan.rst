Test plan
=========

The block is verified at two levels. The unit benches of the hash engine and of the budget engine
with its tracker run from ``dv/unit_tests.list``. The top-level testbench runs both builds from
``dv/tests.list``, and the reference model checks every job, CE request, counter and interrupt of
every test against the interface specification. A test passes only when the model finds no
mismatch and no RTL assertion fails.

Passing tests show that what the tests did was right. The cover points below show that the tests
did what the plan needs: the corner cases of the requirements, the states that the design review
asked for, and the port traffic around them. ``make coverage`` counts them together with line and
branch coverage.

Cover points
------------

A cover point in the RTL is an SVA cover property whose label starts with ``cov_``. It is placed
in the assertion block (the ``ifndef SYNTHESIS`` section) at the end of the module that owns the
state, so synthesis never sees it. Port-level points are covergroups in ``dv/cal_coverage.sv``,
which ``tb_top`` instantiates. The test meant to reach each point is named in
``dv/coverage/cover_points.list``, and the tables below follow that list.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 28 12 40 20

   * - Point
     - Unit
     - Reached when
     - Test
   * - ``cov_wrapped_level``
     - Hash
     - a level has more candidates than CCE positions in its CORESET, so the candidates wrap
     - ``one_cell_directed``
   * - ``cov_identical_sets``
     - Tracker
     - a candidate of a second set matches one already counted, with no new variant and no new CCE
     - ``one_cell_directed``
   * - ``cov_commit_during_planning``
     - Calendar
     - a commit becomes pending while a plan is in flight
     - ``commit_during_planning``
   * - ``cov_switch_and_fallback``
     - Feedback
     - a group switch and a fallback fall due at the same tick of a cell
     - ``feedback_rules``
   * - ``cov_y_long_jump``
     - Hash
     - a Y request jumps across a frame or over more than half a frame of slots
     - ``drx_gap``
   * - ``cov_long_gap_tick``
     - Calendar
     - a cell plans after at least 64 of its ticks without a plan, as after a DRX gap
     - ``drx_gap``

.. list-table:: States from the design review
   :header-rows: 1
   :widths: 28 12 40 20

   * - Point
     - Unit
     - Reached when
     - Test
   * - ``cov_exact_limit``
     - Tracker
     - a user-specific set ends exactly on the candidate or CCE limit and is kept
     - ``limits_exact`` (budget bench)
   * - ``cov_squash_behind_overflow``
     - Tracker
     - a set part that entered the pipeline speculatively is squashed behind an overflowing one
     - ``random`` (budget bench)
   * - ``cov_rollback_replay``
     - Budget
     - an undo of a rolled-back set is handed to the tracker
     - ``late_rollback`` (budget bench)
   * - ``cov_common_overflow``
     - Budget
     - a common set overflows the limits
     - ``common_overflow`` (budget bench)
   * - ``cov_pending_full``
     - Budget
     - the pending list is within the tracker's margin of full
     - ``pending_full`` (budget bench)
   * - ``cov_context_wait``
     - Budget
     - planning is idle and all four plan contexts are still held by the emitter
     - ``eight_cells``
   * - ``cov_carrier_wait_rollback``
     - Budget
     - a carrier boundary waits for the replay of a rollback
     - ``carrier_rollback`` (budget bench)
   * - ``cov_scheduled_drop_own_kept``
     - Budget
     - a scheduled carrier loses a set while the scheduling cell keeps all of its own
     - ``sched_shared_rollback``
   * - ``cov_lane_out_of_ids``
     - Emitter
     - a job waits for a lane that has room but no free id
     - ``id_exhaustion``
   * - ``cov_stale_result``
     - Feedback
     - a result of another epoch is discarded
     - ``bad_results``
   * - ``cov_bad_result``
     - Feedback
     - a result names an id that is not outstanding
     - ``bad_results``
   * - ``cov_skip_replaced``
     - Feedback
     - a skip falls due while an earlier skip is still running
     - ``feedback_rules``
   * - ``cov_job_backpressure``
     - Emitter
     - a job lane holds ``tvalid`` without ``tready`` while a plan is open
     - ``active_mid_plan``
   * - ``cov_ce_backpressure``
     - Emitter
     - the CE stream holds ``tvalid`` without ``tready`` while a plan is open
     - ``active_mid_plan``
   * - ``cov_tick_queue_full``
     - Calendar
     - a tick is checked while the tick queue holds 16 ticks
     - ``eight_cells``
   * - ``cov_swap_refused``
     - Store
     - a commit is refused at the swap by a rule that spans cells
     - ``commit_refusals``
   * - ``cov_level_empty``
     - Hash
     - a level has no CCE position at all in its CORESET
     - ``one_cell_directed``
   * - ``cov_late_after_wrap``
     - Feedback
     - a plan completes on time although the stamp wrapped between its tick and its completion
     - ``id_exhaustion``

.. list-table:: Port-level covergroups
   :header-rows: 1
   :widths: 28 52 20

   * - Covergroup
     - Bins, each of which must be hit
     - Test
   * - ``cg_ticks``
     - tick numerology 0, 1, 2, 3 and out of range (4 to 7)
     - ``random_slots``
   * - ``cg_results``
     - ``found`` crossed with the indication (none, switch to group 0 or 1, skip with duration
       index 0, 1 or 2)
     - ``feedback_rules``
   * - ``cg_ce_beats``
     - beats of one to four requests, and the empty end beat
     - ``eight_cells``
   * - ``cg_job_stalls``
     - a job held back on each lane of the build
     - ``active_mid_plan``
   * - ``cg_apb``
     - reads and writes, each completed and refused with ``pslverr``
     - ``feedback_rules``

Figures of the top-level tests
------------------------------

Three top-level tests print figures as well as their verdict. ``target1`` runs the worst-case
flagship plan in five variants, with every result held until the planned slot is on air, and
prints for each the worst number of cycles from the tick to the last accepted beat. It fails when a
variant takes more than 8,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Variant
     - Plan
   * - a
     - Eight cells, ten sets of five levels with eight candidates, two DCI sizes
   * - b
     - As (a), with every CORESET at 256 CCEs
   * - c
     - As (a), in the first slot after 70 slots in which no cell is active
   * - d
     - As (a), with cell 0 scheduling all eight carriers
   * - e
     - Cell 0 scheduling all eight carriers, each set with one or two candidates at each of two
       neighbouring levels, so that every part is small

Variants (d) and (e) also print the candidates a cycle at the tracker's input. We count the
handshakes of the hash engine's candidate stream into the tracker that carry a candidate, with the
set-end markers counted apart, and divide by the cycles from the first to the last handshake of
each plan. The probe reaches the tracker's ports through the hierarchy, so the gate-level runs
define ``CAL_GATE_LEVEL`` and leave it out. No throughput limit is checked. Variant (e) took 1,069
cycles at 0.289 candidates a cycle (591 candidates and 198 set-end markers in 2,042 cycles over
three plans), and variant (d) ran at 0.896 (``make test``, ``target1``). In variant (e) the budget
engine's row reads, two or three per part, set the pace rather than the hash engine.

``random_slots`` prints its slots, plans, jobs and CE requests, the slots with a drop, a rollback
or a common overflow, and three counts of the bus and the commits. The testbench keeps its own copy
of the refusal rules, predicts every commit of the random firmware (refused at the request, refused
at the swap, withdrawn or taken) and checks ``CELL_STATUS`` against the prediction. The generator
only draws configurations that the swap takes, and the test checks the first ones against the
rules before it commits them. So every refusal comes from a commit that breaks a rule on purpose:
one broken validation rule, or a role change to a scheduling cell that cannot take the cell.
``swap_refusals`` counts the refusals at the swap. Ticks that must be dropped (a wrong numerology,
a slot past the frame, and a cell outside the build or numerology 5) are sent once each in the
first round and then at random, so that the shortened run of ``make coverage`` has them too.

``idle_slots`` prints the clock-enable duty of each gated unit over 1,000 slots without occasions
and fails at 1% (target 3). It also counts the cycles in which the calendar's stamp counter steps.
The calendar is outside target 3, but the counter should stop between the ticks of quiet slots, so
the test fails when it steps in 5% of the cycles or more. It stepped in 2.9% (``make test``,
``idle_slots``), while the ticks of the eight cells were evaluated.

The outcome reads between slots share the APB manager with the random firmware. The manager serves
requests in the order they were queued, whichever process queued them. ``apb_handovers`` counts the
transfers whose setup phase follows the access phase of a transfer from the other process with no
idle cycle, and the test fails when there is none. Every top-level test also checks that the
back-to-back transfers seen at the pins are exactly those that the manager sent.

Directed tests of the planning rules
------------------------------------

The top-level tests below drive cases that the design review asked for. Each compares every job
and CE request with the model, and checks ``LAST_PLAN`` and ``LAST_PLAN_SLOT`` of every carrier
that takes part against hand-worked values. Where the overlap of candidates depends on *Y*, the
expected word is the model's own record for that plan. The ``sched_*`` tests and the scheduled
plans of ``small_parts_burst`` need cross-carrier scheduling and run in the flagship only.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it drives
   * - ``sched_own_absent``
     - Cell 0 schedules cells 1 and 2, and set 3 (L = 2, N = 48) is on time for all of them, but
       cell 0 does not monitor it. First its group mask leaves out group 0, then cell 0 is put in
       a 250-slot skip by a found result. Each way runs with cell 0's M below and above that of
       cell 1 (2 and 8, 8 and 2), with two scheduled carriers (M 2, 3 and 6, and 7, 4 and 3), and
       once with the largest M on a scheduled carrier whose group mask leaves it out too. The
       floor terms must follow Mmax over every carrier whose set 3 is enabled.
   * - ``sched_own_overflow_mmax``
     - Cell 0 schedules cells 1 and 2, with sets of prio 0, 1 and 2 on their own CORESETs and a
       different M on each carrier, so that Mmax comes from cell 0 in two sets and from cell 1 in
       one. Cell 0 overflows its own limit on prio 0 (all three parts dropped), then on prio 1,
       then has a common overflow. Cells 1 and 2 keep all their parts each time.
   * - ``small_parts_burst``
     - The first slot after 70 inactive slots at numerology 3, so the *Y* values take a long jump.
       Cell 0 has ten user-specific sets of one candidate each on CORESET 0, first at one level
       with ten DCI sizes (with loose limits and with a candidate limit of 7), then at five levels
       on two occasions (with loose limits and with a CCE limit of 20). In the flagship, cell 0
       then schedules the other seven cells with the same sets, with candidate limits of *c* + 3
       and then with CCE limits of 4·*c* on carrier *c*.
   * - ``reserved_bits``
     - Every writable word of the map is written with all ones, all zeros, all ones a byte at a
       time with one ``pstrb`` bit each, and a random word, and read back under its field mask: ``EPOCH``, ``DEADLINE``, ``CELL_ACTIVE`` and
       ``IRQ_ENABLE``, and in every cell of the build the settings, the three CORESET rows and the
       ten set rows. CORESET words 2 and 3 must read back whole. ``IRQ_STATUS`` and
       ``CELL_EVENTS`` are written with ones while nothing is set and must read 0, and ``COMMIT``
       is written with ``0xFFFFFFFE`` (no request) and then with ones (a request, read back as 1).
       Every cell is then committed from words with every reserved bit set and planned for 48
       slots, and the shadow read after the swap must hold the defined fields only. The test has
       no hand-worked ``LAST_PLAN`` values, so its plans are checked by the model alone.
   * - ``ce_before_jobs``
     - One cell at numerology 0 with N = 256, 200 and 136 on CORESETs 0 to 2 and ten sets on
       eight occasions, M = 8 at every level and two DCI sizes each, sets 0 and 1 common. The
       lanes are always ready and the CE stream is ready only in the first 150 cycles of every
       450, and in about half of the cycles of that window. Slots 0 to 7 are ticked back to back. The same slots are run
       again with set 1 moved onto set 0's occasion with other DCI sizes, so that every CCE of
       set 1's jobs came with set 0, and in the flagship once more with cell 1 scheduled by
       cell 0. The test has no hand-worked ``LAST_PLAN`` values, so its plans are checked by the
       model and by the port check of the CE order below.

Every top-level test also checks the order of CE requests and jobs at the ports
(``dv/cal_ce_order.sv``). When a job is first valid on a lane, every CCE that its candidate
occupies must already have been valid on the CE stream in the same plan, in an earlier cycle or
the same one. A plan on the CE stream is told by the cell and slot of ``ce_tuser`` and ends with
the accepted end beat. Its CCEs are kept by CORESET, first symbol and CCE index. A job passes when
a plan with its cell and slot (``cell`` of the flagship record, cell 0 in the reduced build), newer
than the last plan that ``job_tlast`` closed on the job's lane, already holds all of its CCEs.
Reset clears the check.

The results case of ``reset_traffic`` resets just after a result is accepted. It holds results
back until a job is outstanding and then lets them go. It draws loose limits and puts every set
in both groups, because the limits of some draws roll back nearly every plan and a switch to a
group with no sets stops planning for good. If no job is outstanding after 64 slots, the test
says so in the log and resets with no result in flight.

The hash unit bench has three tests from the same review, besides its directed, random and
throughput tests.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it covers
   * - ``degenerate``
     - K = 1 with n_CI 6 and 7, K = 0 and several empty levels, and Mmax above K
   * - ``sweep``
     - Every N from 1 to 256 at every level
   * - ``reset_full``
     - A reset with every set-up stage full, and an access in the first cycle after it

Lane choice
-----------

``lane_choice`` checks how the emitter splits each plan's jobs over the two lanes against the rule
of the interface specification ("Decode jobs"), in 31 replayed plans a line. Every checked plan starts with
the block quiet and all results held, so that a lane's count is its ids outstanding at the ports,
and the testbench records each lane's jobs in port order and marks the jobs that filled their block
of 64 ids. The ports do not show the cycle in which each job was given, so the test replays the rule
breadth first over every emitter timing, with the lane used last carried from plan to plan (lane 1
after reset), and a plan passes when some timing gives each lane exactly its recorded jobs. A plan
in which no block fills must also meet two bounds: with N jobs and the counts G apart at its start,
N <= G sends every job to the lower lane, and otherwise the counts end at most one apart. Between
plans, two directed rounds release one result of a lane and then a back-to-back run of 120 results
of the other, and ten random rounds release random parts of the held results in runs of random lane
and length, back to back or apart.

Two directed rounds follow without the replay. First, one lane is held not ready through a plan of
40 jobs, once for each lane. The held lane must take exactly the three jobs its queue holds, and the
other lane must take the rest, the last with ``job_tlast``, within 1,000 cycles of the tick. Then a
candidate with two DCI sizes gives a pair of jobs at equal counts, twice, with each lane used last
once. The pair must go one to each lane, and the single job after it to the lane that was not used
last before the pair. The reduced build has one lane and does not run the test.

Counting them
-------------

``make coverage`` builds both tops and the unit benches under Verilator with line and user
coverage, runs the tests of the lists except those of ``dv/coverage/skip.list``, each named there with its
reason (the long tests shortened as ``dv/coverage/plusargs.list`` gives) and merges the data of the passing runs. The report
(``report.txt`` in the coverage folder) lists every point with its hits over all runs and its
hits in the run that the list names, for example::

        52          26  cov_tick_queue_full (rtl/calendar/cal_calendar.sv)

The run fails when a listed point has no hit, when it is missing from the data (the label was
renamed or removed), when a labelled point or covergroup bin is in the data but not in the list, or
when the test named for a point is not in a test list. Hits in the named run are only reported,
because another test may reach the point first. A point that no test reaches gets a directed
test, never an exclusion.

Verilator 5.052 reports a labelled cover property once per label and source line, summed over
every instance of the module and every iteration of a generate loop (the instance path carries a
``*``). A point that must be reached on each lane therefore needs its own label on its own line,
or a covergroup bin per lane such as ``cg_job_stalls``. A covergroup bin is reported as
``group.coverpoint.bin``, and a cross bin as ``group.cross.binA_x_binB``. A covergroup that has
been built but never sampled is written with arbitrary counts, so ``cal_coverage`` builds each
group at its first sample. A group that no run samples is then missing from the data and fails the
check.
