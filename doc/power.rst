Power
=====

The block saves dynamic power in two ways. Six of its seven units sit behind clock gates that are
open only while the unit has work, and the arithmetic follows the discipline of the reference
thesis on a low-power elliptic-curve processor (sections 2.4.3 and 3.6). In that discipline an
adder takes its operands from registers, operand registers load only when the result will be
used, and no mux select settles more than once a cycle, so idle arithmetic does not toggle and
glitches do not travel from one block into the next. This page describes the gating first and
then goes through every arithmetic datapath of the RTL against those three rules.

Clock gating
------------

The calendar and the power controller (``cal_power``) run on the free clock. The configuration
store, hash engine, tracker, budget engine, emitter and feedback unit each take their clock from
their own ``cal_clock_gate``. In synthesis the wrapper is the library's integrated clock gate. In
simulation it is a latch that is open while the clock is low, followed by an AND. ``test_mode``
holds every gate open.

Power controller
~~~~~~~~~~~~~~~~

``cal_power`` keeps one enable flop per gated unit, in the bit order of ``unit_clk_en``. Each
cycle it sets a unit's enable for the next cycle when the unit's ``idle`` output is low or when
one of its wake terms is high. The enable is a flop, so a wake term has to be seen one cycle
before the transfer it announces can complete. After reset every enable is high, and each unit
stays clocked until it first reports idle (the store, for example, until its start-up clear of
the table RAM is done).

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Unit
     - Wake terms (from ``cal_top``)
     - Also clocked while
   * - Store
     - ``psel`` (the APB setup phase), a calendar or budget row request, a swap request
     - never forced by another unit
   * - Hash engine
     - a Y request
     - the budget engine is clocked
   * - Tracker
     - none
     - the budget engine is clocked
   * - Budget engine
     - a plan request
     - the tracker or the emitter is busy
   * - Emitter
     - none
     - the budget engine or the feedback unit is clocked
   * - Feedback unit
     - ``tick_valid``, ``res_tvalid``, an APB access to a feedback address, a calendar event about
       to be sent (``feedback_wake_pending``)
     - the budget engine, the hash engine or the store is clocked

The chains in the last column exist because these units hand single-cycle pulses to each other.
The budget engine pulses ``plan_start`` to the tracker and ``plan_sum`` to the feedback unit, the
hash engine pulses ``level_empty_valid``, the store sends register-bus requests and commit
refusals, and the feedback unit sends id checks to the emitter. A pulse sent to a stopped unit
would be lost, so the receiver is always clocked when the sender is.

Masking in cal_top
~~~~~~~~~~~~~~~~~~

A gated unit sees the clock edge at the end of a cycle only if its enable flop was high during
that cycle. ``cal_top`` therefore ANDs every valid and ready that a gated unit presents to another
unit or to a port with that unit's enable (or ``test_mode``). A handshake then completes only in a
cycle whose closing edge reaches both sides. For example, when the calendar raises ``plan_valid``
while the budget engine is stopped, the wake term sets the budget engine's enable for the next
cycle, ``plan_ready`` stays masked low in the first cycle, and the handshake completes in the
second.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Enable
     - Signals masked with it
   * - Store
     - ``cal_row_req_ready``, ``bud_row_req_ready``, ``swap_req_ready``, ``pready``
   * - Hash engine
     - ``y_ready``, ``desc_ready``, ``cand_valid``
   * - Tracker
     - ``cand_ready``, ``undo_ready``
   * - Budget engine
     - ``plan_ready``, ``bud_row_req_valid``, ``desc_valid``, ``undo_valid``, ``pend_valid``
   * - Emitter
     - ``pend_ready``, ``job_tvalid``, ``ce_tvalid``
   * - Feedback unit
     - ``res_tready``

The single-cycle pulses between units are not masked (row and swap responses, register-bus
requests and responses, commit refusals, entries and set ends, ``plan_start``, ``plan_sum``,
level-empty pulses, calendar and emitter events, id checks and their answers, snapshots). Every
producer keeps its ``idle`` output low while such a pulse flop is high, so it is clocked in the
cycle that clears the pulse, and the chains above keep the receiver clocked.

Idle outputs
~~~~~~~~~~~~

A unit's ``idle`` is high only when it holds no work, no pending output and nothing in flight. The
power controller relies on it, and an idle unit may lose its clock at any cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - ``idle`` is high when
   * - Store
     - the start-up clear is done, no row read is requested or in flight, the APB front end is in
       its idle state with ``psel`` low and no forwarded request or refusal pulse, the validator
       and swap unit are idle, and no swap request or response is present
   * - Hash engine
     - the three Y datapaths hold no request and are idle, the descriptor queue is empty, set-up is
       idle, and the stream is idle with no candidate in its pipeline or output queue
   * - Tracker
     - stages A to D are empty and no entry or set end is being output
   * - Budget engine
     - no plan is running, the pending list is empty with nothing in its output or replay queues,
       no ``plan_start`` or ``plan_sum`` pulse is out, the undo drain count is zero and set-up is
       idle
   * - Emitter
     - both id pools are ready and not busy, the input queue and issue stage are empty, no lane
       holds a job, the CE and close queues are empty, no free pulse or id check is in flight, and
       no entry or id check is arriving
   * - Feedback unit
     - no input is arriving, the result and tick pipeline is empty, the event registers are clear,
       and the register block has no access in flight and ``irq`` has caught up with its causes

We checked every term against the unit's state machines and output flops by reading the RTL and
found no case in which ``idle`` is high while the unit holds work.

A slot without occasions
~~~~~~~~~~~~~~~~~~~~~~~~

Inside the calendar nothing changes between ticks. The stamp counter ``now`` runs only while a
tick or a plan is in flight and for 15 cycles after, because stamps are taken only then. A tick of a cell whose sets are all off time goes through these steps:

1. The calendar checks the tick, stamps it and queues it. ``tick_valid`` wakes the feedback unit,
   and the tick event reaches it one cycle later.
2. The feedback unit runs the tick down its pipeline, steps the cell's group, skip and fallback
   state, returns the snapshot five cycles after the event and counts the tick.
3. The calendar pops the tick. If no set of the cell can join (the cell is inactive, or every set
   is off, outside the current group or skipped), the tick ends here. Otherwise the calendar reads
   the rows of the sets that can join back to back through the store and tests each set on its
   serial modulo unit, 18 cycles a set, on the free clock.
4. No set is on time, so no plan tag is taken and no Y or plan request is sent. The hash engine,
   tracker and budget engine stay stopped.

The store is clocked for the row reads, and the feedback unit for its tick steps. Through the
chains the feedback unit is also clocked during the row reads, and the emitter whenever the
feedback unit is, although the emitter has nothing to do in such a slot. A pending commit adds the
swap and the background copy of the new bank to the store's time. The ``idle_slots`` test measures
the share of cycles in which each enable is high over 1,000 such slots.

Datapath discipline
-------------------

We apply the three rules as follows.

* Registered inputs. An operand comes from a flop, directly or through a read mux whose select
  complies with the third rule.
* Operand isolation. The operand registers load only when the result is wanted, so the logic is
  quiet otherwise. Forcing the operands to zero with an AND outside the useful cycles also counts.
* Selects. Every select that feeds the operands, and every mux or load enable that picks the
  result, is a flop, a state decode, or a field read from a flop array by a flop pointer. A select
  computed in the same cycle by a comparator, adder, reduction or priority encoder does not
  comply, even when the result ends in flops. Load enables made of a few gates of valid and ready
  signals are not counted as selects.

The first table covers the arithmetic itself and the selects on its operands. Selects that pick a
result are checked in the table of wide muxes after it.

The table lists every adder, subtractor, incrementer, decrementer and magnitude compare of 8 bits
or more, every popcount, every equality compare of 8 bits or more on a data path, every shifter
whose amount is a signal, and every compare that takes a port directly. State counters, FIFO and
queue pointers, credits, and compares narrower than 8 bits in control decodes are left out. A line
number points to the first line of the expression, and ×N counts identical instances in the
flagship build.

.. list-table::
   :header-rows: 1
   :widths: 9 17 15 6 19 12 10 12

   * - Unit
     - Datapath
     - Location
     - Bits
     - Operands from
     - Isolated
     - Selects settle once
     - Complies
   * - Calendar
     - Stamp counter ``now``
     - ``cal_calendar.sv:95``
     - 16
     - its own flop
     - yes, counts only while a tick or a plan is in flight and 15 cycles after
     - yes
     - yes
   * - Calendar
     - Tick slot check against slots per frame
     - ``cal_calendar.sv:115``
     - 7
     - the tick port, shifted by the port's numerology
     - yes, once a tick
     - shift amount is a port
     - No. Register the tick fields and check them a cycle later.
   * - Calendar
     - Frame times 10
     - ``cal_calendar.sv:490``
     - 14
     - ``tick_q``
     - yes
     - yes
     - Yes
   * - Calendar
     - Slot count, frame slots shifted by numerology plus slot
     - ``cal_calendar.sv:493``
     - 17
     - ``frame_slots_q``, ``tick_q``
     - yes
     - yes
     - Yes
   * - Calendar
     - Occasion load, slot count minus offset
     - ``cal_occasion_eval.sv:56``
     - 18
     - ``slot_count_q``, row FIFO head
     - yes
     - yes
     - Yes
   * - Calendar
     - Occasion window, duration minus periodicity
     - ``cal_occasion_eval.sv:57``
     - 13
     - row FIFO head
     - yes
     - yes
     - Yes
   * - Calendar
     - Shared adder-subtractor of the serial modulo
     - ``cal_occasion_eval.sv:82``
     - 14
     - remainder, dividend, period, window and duration registers
     - yes, all held when idle
     - yes (state, remainder sign)
     - Yes
   * - Store
     - Row rule compares (periodicity, offset, duration, N_CCE, M)
     - ``cal_store_validate.sv:184``
     - 12
     - row stage registers
     - yes
     - yes
     - Yes
   * - Store
     - Settings rule compares (limits, A against D)
     - ``cal_store_validate.sv:201``
     - 17
     - settings registers loaded at start
     - yes
     - yes
     - Yes
   * - Store
     - Occasion popcount and sum
     - ``cal_store_validate.sv:311``
     - 14
     - ``occupied``, ``count_index``
     - yes, moves only during a commit's row reads
     - yes
     - Yes
   * - Store
     - Variant list compares ×16
     - ``cal_store_variants.sv:37``
     - 9
     - list entries, insert register
     - yes
     - yes
     - Yes
   * - Hash
     - Y slot distance ×3
     - ``cal_y_datapath.sv:152``
     - 8
     - request and store registers loaded at the take
     - yes
     - yes
     - Yes
   * - Hash
     - Y frame compare ×3
     - ``cal_y_datapath.sv:156``
     - 10
     - same
     - yes
     - yes
     - Yes
   * - Hash
     - Y restart exponent, slot plus 1 ×3
     - ``cal_y_datapath.sv:159``
     - 8
     - ``slot_q``
     - yes
     - yes
     - Yes
   * - Hash
     - Y exponent normalize shift and zero test ×3
     - ``cal_y_datapath.sv:171``
     - 8
     - exponent candidates, picked by ``use_store_q``
     - yes, once a request
     - No, the shift amount is a priority encode
     - No. Register the leading-one position and the zero flag in a cycle of their own before
       ``YStart``.
   * - Hash
     - Multiplier correction adder ×3
     - ``cal_mod_mult.sv:69``
     - 19
     - partial product (picked by ``below_q``), multiplicand, multiplicand minus D, D
     - yes, all held when idle
     - yes (state, registered borrow)
     - Yes
   * - Hash
     - Multiplier plain adder ×3
     - ``cal_mod_mult.sv:74``
     - 19
     - partial product, multiplicand
     - yes, forced to zero outside add steps
     - yes
     - Yes
   * - Hash
     - Set-up offset, Y plus n_CI
     - ``cal_cand_setup.sv:69``
     - 18
     - Y table read by the descriptor queue head, head n_CI
     - yes, once a descriptor
     - yes (queue reads)
     - Yes
   * - Hash
     - Level minus K ×5
     - ``cal_level_setup.sv:59``
     - 11
     - descriptor queue head
     - yes
     - yes
     - Yes
   * - Hash
     - Level reuse compares ×5
     - ``cal_level_setup.sv:62``
     - 18
     - last-operand registers, head, offset
     - yes
     - yes
     - Yes
   * - Hash
     - Serial divider step ×10
     - ``cal_serial_divider.sv:38``
     - 11
     - partial remainder (picked by ``below_q``), divisor register
     - yes, held when not busy
     - yes (registered borrow)
     - Yes
   * - Hash
     - Level remainder minus span ×5
     - ``cal_level_setup.sv:135``
     - 9
     - the divider's running remainder, ``span_q``
     - No, toggles every divider step and is used after the last
     - yes
     - No. Compute it from ``remainder_q`` in the cycle after the last step, or AND the operand
       with ``quotient_last``.
   * - Hash
     - Level offset mod K minus K ×5
     - ``cal_level_setup.sv:139``
     - 11
     - the divider's running remainder, ``minus_k_q``
     - No, toggles for all 19 steps and is used after the last
     - yes
     - No. Compute it from ``offset_mod_q`` in the cycle after the last step, or AND the operand
       with ``offset_last``.
   * - Hash
     - Stream floor-term step adders
     - ``cal_cand_stream.sv:82``, ``:146``
     - 9
     - step registers (picked by ``step_below_q``), level constants (picked by ``level_q``)
     - yes, move only on issue
     - yes
     - Yes
   * - Hash
     - Stream floor base accumulate
     - ``cal_cand_stream.sv:149``
     - 11
     - ``floor_base_q``, level constants, ``step_below_q``
     - yes
     - yes
     - Yes
   * - Hash
     - Stream stage 0, floor and floor minus K
     - ``cal_cand_stream.sv:181``
     - 11
     - same
     - yes
     - yes
     - Yes
   * - Hash
     - Stream stage 1, floor mod K plus offset, and less K
     - ``cal_cand_stream.sv:199``, ``:215``
     - 11
     - stage 0 registers, picked by their registered borrow
     - yes, stage 0 loads only on issue
     - yes
     - Yes
   * - Hash
     - Stream stage 2, reduced start times L
     - ``cal_cand_stream.sv:227``
     - 8
     - stage 1 registers, shift by ``p1_cand_q.level``
     - yes
     - yes
     - Yes
   * - Tracker
     - Node address and CCE chunk mask ×2 (candidate, undo)
     - ``cal_tracker.sv:168``
     - 10, 16
     - hash output queue head, ``undo`` register
     - yes, change only with a new operation
     - yes (queue read, register)
     - Yes
   * - Tracker
     - Hazard compares, node address ×3 and chunk ×2
     - ``cal_tracker.sv:221``
     - 10
     - stage registers
     - yes
     - yes
     - Yes
   * - Tracker
     - New-variant and new-CCE popcounts
     - ``cal_tracker.sv:358``
     - 16
     - stage C register
     - yes
     - yes
     - Yes
   * - Tracker
     - Limit compares
     - ``cal_tracker.sv:286``
     - 16, 12
     - room and stage D registers
     - yes
     - yes
     - Yes (their result is a select, see the next table)
   * - Tracker
     - Totals and rooms, add on accept, subtract on undo
     - ``cal_tracker.sv:388``
     - 12 to 17
     - totals, rooms, stage D counts
     - yes
     - yes
     - Yes (its load enable is the tracker decision in the next table)
   * - Budget
     - Exceeds-limit compares
     - ``cal_budget.sv:100``
     - 16, 12
     - ``set_end`` from the tracker, ``limits``
     - yes
     - yes
     - Yes
   * - Budget
     - Pending list fill and its compares
     - ``cal_budget_pending.sv:43``
     - 11
     - pointers
     - yes, pointers move only with work
     - yes
     - Yes
   * - Budget
     - Pointer incrementers ×4
     - ``cal_budget_pending.sv:110``
     - 11
     - pointers
     - yes
     - yes
     - Yes
   * - Budget
     - Pointer compares
     - ``cal_budget_pending.sv:74``
     - 11
     - pointers
     - yes
     - yes
     - Yes
   * - Budget
     - Set order compares ×90
     - ``cal_budget_setup.sv:148``
     - 4
     - set summaries of ``plan_cell``
     - yes, loaded once a plan
     - yes
     - Yes
   * - Budget
     - Set popcounts (sets, user-specific sets)
     - ``cal_budget_setup.sv:139``, ``:488``
     - 10
     - carrier mask, set summaries
     - yes
     - yes
     - Yes
   * - Budget
     - Variant lookup compares ×32
     - ``cal_budget_setup.sv:385``
     - 9
     - variant map, captured row
     - No, the captured row loads on every response, CORESET rows included
     - yes
     - No. Load class and sizes into lookup registers only for set rows that look up.
   * - Budget
     - Lowest-bit clears of symbols, carriers and readers
     - ``cal_budget_setup.sv:223``, ``:565``
     - 14
     - set buffer (picked by ``emit_buffer``), walk registers
     - yes
     - yes
     - Yes
   * - Emitter
     - CE count popcount
     - ``cal_emitter.sv:252``
     - 16
     - issue-stage entry
     - yes
     - yes
     - Yes
   * - Emitter
     - Variant count popcount
     - ``cal_emitter.sv:292``
     - 16
     - issue-stage entry
     - yes
     - yes
     - Yes
   * - Emitter
     - Lane balance, outstanding difference plus step
     - ``cal_emitter.sv:387``
     - 15
     - ``outstanding_diff`` and a step from the same cycle's grants
     - yes, loads only on a step
     - No, the step comes from the grant logic
     - No. Register the push and free flags and add them a cycle later.
   * - Emitter
     - Lane balance tie compare
     - ``cal_emitter.sv:349``
     - 15
     - ``outstanding_diff``
     - yes
     - yes
     - Yes (its result is a select, see the next table)
   * - Emitter
     - Outstanding-id compares ×3 per lane
     - ``cal_lane_out.sv:104``
     - 13
     - held job, queue entries, ``check_index_q``
     - No, they toggle with every job that moves and are used only during an id check
     - yes
     - No. AND the id fields with a check-pending input.
   * - Emitter
     - Lowest free id ×2
     - ``cal_id_pool.sv:153``
     - 64
     - ``cur_word``
     - yes, changes only on allocation
     - yes
     - Yes
   * - Emitter
     - Prefetch search ×2
     - ``cal_id_pool.sv:266``, ``:273``
     - 128
     - free-word summary, ``cur_addr``
     - yes, once per 64 allocations
     - yes
     - Yes (its final pick is in the next table)
   * - Feedback
     - Cell counter adders ×13
     - ``cal_fb_counter.sv:47``
     - 32
     - counters (AND-OR selected by the hit flops), amount flops
     - yes, the selected count is zero without a hit
     - yes
     - Yes
   * - Feedback
     - Global counter incrementers ×3
     - ``cal_feedback.sv:461``
     - 32
     - counters, event flops
     - yes
     - yes
     - Yes
   * - Feedback
     - Deadline elapsed time
     - ``cal_feedback.sv:370``
     - 16
     - stamp and arrival registers loaded at plan completion
     - yes
     - yes
     - Yes
   * - Feedback
     - Late compare
     - ``cal_feedback.sv:358``
     - 16
     - ``elapsed_q``, ``deadline``
     - yes
     - yes
     - Yes
   * - Feedback
     - Fallback timer decrement ×8
     - ``cal_fb_cell.sv:91``
     - 16
     - ``timer``, the cell's fallback setting
     - yes, the operands move only at a tick or result
     - yes
     - Yes
   * - Feedback
     - Skip count decrement ×8
     - ``cal_fb_cell.sv:110``
     - 8
     - ``skip_count``, the cell's skip durations
     - yes
     - yes
     - Yes

Wide muxes
~~~~~~~~~~

The muxes and load enables below are 16 bits or wider and either take a select computed in the
same cycle or pass data that changes while their output is unused. Every other mux of 16 bits or
more in the RTL takes a flop, a state decode or a flop pointer as its select.

.. list-table::
   :header-rows: 1
   :widths: 10 26 18 30 16

   * - Unit
     - Mux
     - Location
     - Select and data
     - Needed
   * - Tracker
     - Decision loads: totals and rooms (58 bits), bitmap chunk, node write, entry register
     - ``cal_tracker.sv:290``
     - ``d_accept`` comes out of the two limit compares in the same cycle, once per candidate
     - Compare in stage C against the room with and without the operation in stage D, register
       both results, and pick in stage D with that operation's registered accept.
   * - Emitter
     - Variant fields of a job (DCI size, class, RNTI, scrambling id)
     - ``cal_emitter.sv:88``, ``:290``
     - the variant pick is a lowest-bit network on ``ent.vids``, once per job
     - Keep the two picks in flops, computed from the remaining variants when ``ent.vids`` is
       written.
   * - Emitter
     - Job of each lane (about 100 bits before packing)
     - ``cal_emitter.sv:418``
     - ``first_lane`` comes from the tie compare, the room flags and a 64-bit full test of the id
       word, once per job
     - Keep the tie flag and the full flag of the current id word in flops.
   * - Emitter
     - Id check word and RAM write data (64 bits)
     - ``cal_id_pool.sv:149``, ``:156``
     - selects are two address compares and the full test of ``cur_word``, and both follow
       ``cur_word`` at every allocation although they are used only during a check or a write-back
     - Force the check word to zero outside ``check_pending``, register the two address hits at the
       read, and keep the write data still while no write is due.
   * - Emitter
     - Prefetch pick (128 bits)
     - ``cal_id_pool.sv:273``
     - an OR over ``search_upper_q`` picks between two lowest-bit results, once per 64
       allocations
     - Register that OR together with ``search_upper_q``.
   * - Hash
     - Multiplier preset value ×3 (17 bits)
     - ``cal_y_datapath.sv:217``
     - a zero compare of the exponent, once per Y request
     - Register the zero flag, as for the exponent shift in the table above.
   * - Budget
     - Variant id picks (16-bit one-hot)
     - ``cal_budget_setup.sv:395``
     - the lookup compares, once per set row
     - Register the two hit vectors and pick a cycle later.
   * - Feedback
     - Fallback timer step ×8 (16 bits)
     - ``cal_fb_cell.sv:91``
     - ``counting`` comes from zero and one compares of the timer, once per tick of the cell
     - Keep the nonzero and one flags of the timer in flops.
   * - Feedback
     - Register read data (12 counters, state, events and last plan of a cell)
     - ``cal_fb_regs.sv:204``
     - selects are decodes of the request register, and ``cell_hit`` is qualified with
       ``req_valid_q``, so the mux is still between accesses
     - yes
   * - Store
     - Shadow settings of the addressed cell (8 to 1)
     - ``cal_store_apb.sv:220``
     - ``decoded_cell`` depends on a feedback-range compare of ``addr_q``, once per APB access
     - Register the range decision with ``addr_q``.

RAM enables
~~~~~~~~~~~

Every RAM read and write enable is qualified by work, so all four RAMs are quiet in an idle unit
even while its clock runs.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - RAM
     - Read enable
     - Write enable
   * - Table RAM (one port)
     - ``client_valid`` or an internal grant (``cal_store_table.sv:166``)
     - start-up clear, or an internal write grant
   * - Node table
     - an operation in stage A that is not a set end (``cal_tracker.sv:302``)
     - ``node_write``, an accepted candidate with new variants or an undo
   * - Pending list
     - a replay or a pending read that has credit (``cal_budget_pending.sv:76``)
     - an entry or the plan-end entry
   * - Outstanding ids
     - an id check or a prefetch (``cal_id_pool.sv:192``)
     - start-up clear, a check write-back, or the write-back of a full current word

Scope of this review
--------------------

We read every file under ``rtl/``, the architecture page, the clock-enable and lane-balance parts
of the interface specification, the requirements, and sections 2.4.3, 3.6 and the opening of
chapter 4 of the reference thesis. We ran the ``idle_slots`` test once on the flagship build (seed
1) to see which enables rise in slots without occasions. We ran no power analysis, captured no
switching activity and give no power figure here. The reduced build was not reviewed apart from
the flagship, and the RAM macros were treated as black boxes.
