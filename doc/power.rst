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
The budget engine pulses ``plan_start`` and ``carrier_start`` to the tracker and ``plan_sum`` to the
feedback unit, the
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
requests and responses, commit refusals, entries and set ends, ``plan_start``, ``carrier_start``,
``plan_sum``,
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
     - the three Y datapaths hold no request and are idle, the port register and the descriptor
       queue are empty, no set-up stage holds a descriptor and no level-empty pulse is out, and the
       stream is idle with no candidate in its pipeline or output queue
   * - Tracker
     - stages A to D are empty and no entry or set end is being output
   * - Budget engine
     - no plan is running, the pending list is empty with nothing in its output or replay queues,
       no ``plan_start`` or ``plan_sum`` pulse is out, the undo drain count is zero and set-up is
       idle
   * - Emitter
     - both id pools are ready and not busy, the input queue and issue stage are empty, no lane
       holds a job, the CE queue is empty, no plan waits for completion, no completion report, free
       pulse or id check is in flight, and no entry or id check is arriving
   * - Feedback unit
     - no input is arriving, the result and tick pipeline is empty, the event registers are clear,
       the register block has no access in flight and ``irq`` has caught up with its causes, and
       neither age watcher has a step to take or is due to look again. While a tick or a plan is in
       flight a watcher looks again every 2,048 cycles of ``now``.

We checked every term against the unit's state machines and output flops by reading the RTL and
found no case in which ``idle`` is high while the unit holds work.

A slot without occasions
~~~~~~~~~~~~~~~~~~~~~~~~

Inside the calendar nothing changes between ticks. The stamp counter ``now`` runs only while a
tick or a plan is in flight and for 15 cycles after, because stamps are taken only then. A tick of a cell whose sets are all off time goes through these steps:

1. The calendar registers the tick with the stamp of its port cycle, checks it in the next cycle
   and queues it. ``tick_valid`` wakes the feedback unit, and the tick event reaches it in the
   cycle of the check.
2. The feedback unit runs the tick down its pipeline, steps the cell's group, skip and fallback
   state, returns the snapshot five cycles after the event and counts the tick.
3. The calendar pops the tick. If no set of the cell can join (the cell is inactive, or every set
   is off, outside the current group or skipped), the tick ends here. Otherwise the calendar reads
   the rows of the sets that can join back to back through the store and tests each set on its
   serial modulo unit, 18 cycles a set, on the free clock.
4. No set is on time, so no plan tag is taken and no Y or plan request is sent. The hash engine,
   tracker and budget engine stay stopped.

The calendar's decision on the tick wakes the feedback unit for one more cycle, in which it drops
the tick from its age watch. The store is clocked for the row reads, and the feedback unit for its
tick steps. Through the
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
     - ``cal_calendar.sv:108``
     - 16
     - its own flop
     - yes, counts only while a tick or a plan is in flight and 15 cycles after
     - yes
     - yes
   * - Calendar
     - Tick slot check against slots per frame
     - ``cal_calendar.sv:164``
     - 7
     - ``tick_in_q``, the tick port registered in its own cycle
     - yes, once a tick
     - yes (shift by ``tick_in_q.numerology``)
     - Yes
   * - Calendar
     - Frame times 10
     - ``cal_calendar.sv:542``
     - 14
     - ``tick_q``
     - yes
     - yes
     - Yes
   * - Calendar
     - Slot count, frame slots shifted by numerology plus slot
     - ``cal_calendar.sv:545``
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
     - ``cal_store_validate.sv:195``
     - 12
     - row stage registers
     - yes
     - yes
     - Yes
   * - Store
     - Settings rule compares (limits, A against D)
     - ``cal_store_validate.sv:212``
     - 17
     - settings registers loaded at start
     - yes
     - yes
     - Yes
   * - Store
     - Occasion popcount and sum
     - ``cal_store_validate.sv:322``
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
     - ``cal_y_datapath.sv:162``
     - 8
     - request and store registers loaded at the take
     - yes
     - yes
     - Yes
   * - Hash
     - Y frame compare ×3
     - ``cal_y_datapath.sv:166``
     - 10
     - same
     - yes
     - yes
     - Yes
   * - Hash
     - Y restart exponent, slot plus 1 ×3
     - ``cal_y_datapath.sv:169``
     - 8
     - ``slot_q``
     - yes
     - yes
     - Yes
   * - Hash
     - Y exponent leading one and zero test ×3
     - ``cal_y_datapath.sv:179``, ``:190``
     - 8
     - exponent candidates, picked by ``use_store_q``
     - yes, once a request
     - yes, both results go only into ``lead_q`` and ``zero_q`` in ``YLead``
     - Yes
   * - Hash
     - Y exponent normalize shift ×3
     - ``cal_y_datapath.sv:208``
     - 8
     - exponent candidates, picked by ``use_store_q``
     - yes, once a request
     - yes, the amount is ``lead_q``
     - Yes
   * - Hash
     - Y remainder step, trial minus K ×15 (five levels of three datapaths)
     - ``cal_y_datapath.sv:285``
     - 10 to 6
     - the partial remainder (picked by its registered borrow), a bit of ``reduce_y_q`` and
       ``n_cce_q``
     - yes, the registers change only at the take and in ``YReduce``
     - yes (registered borrow)
     - Yes
   * - Hash
     - Y level without positions, floor(N/L) = 0 ×15
     - ``cal_y_datapath.sv:289``
     - 9 to 5
     - ``n_cce_q``, loaded at the take
     - yes, once a request
     - yes, the result goes only into ``no_positions_q`` as the reduction starts
     - Yes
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
     - Port check, floor(N/L) above zero ×5
     - ``cal_cand_setup.sv:55``
     - 9
     - the ``desc`` port, driven from the budget engine's descriptor register
     - yes, the port changes once a descriptor
     - yes, the results go only into the port register and the level-empty flop
     - Yes
   * - Hash
     - Set-up start, kept remainder plus n_CI ×5
     - ``cal_level_setup.sv:37``
     - 9 to 5
     - capture register, whose remainders are read from the tag table by the queue head and are 0
       for a common set
     - yes, loads only when the capture register holds a descriptor
     - yes
     - Yes
   * - Hash
     - Offset fold, trial minus 4K, 2K or K ×15 (three stages of five lanes)
     - ``cal_level_setup.sv:58``
     - 12 to 8
     - the stage's trial value and difference (picked by its registered borrow) and N, all
       registers of the stage before
     - yes, a stage loads only when the one before it holds a descriptor
     - yes (registered borrow)
     - Yes
   * - Hash
     - Level offset mod K minus K ×5
     - ``cal_level_setup.sv:146``
     - 11
     - last-stage registers, the folded remainder in its own register
     - yes, the last stage holds until the stream takes it
     - yes
     - Yes
   * - Hash
     - Level minus K ×5
     - ``cal_level_setup.sv:147``
     - 11
     - last-stage N register
     - yes, same
     - yes
     - Yes
   * - Hash
     - Level remainder minus span ×5
     - ``cal_level_setup.sv:150``
     - 9
     - last-stage registers, K mod Mmax picked by its registered borrow, Mmax
     - yes, same
     - yes
     - Yes
   * - Hash
     - Stream floor-term step adders
     - ``cal_cand_stream.sv:82``, ``:161``
     - 9
     - step registers (picked by ``step_below_q``), level constants (picked by ``level_q``)
     - yes, move only on issue
     - yes
     - Yes
   * - Hash
     - Stream floor base accumulate
     - ``cal_cand_stream.sv:164``
     - 11
     - ``floor_base_q``, level constants, ``step_below_q``
     - yes
     - yes
     - Yes
   * - Hash
     - Stream stage 0, floor and floor minus K
     - ``cal_cand_stream.sv:196``
     - 11
     - same
     - yes
     - yes
     - Yes
   * - Hash
     - Stream stage 1, floor mod K plus offset, and less K
     - ``cal_cand_stream.sv:214``, ``:230``
     - 11
     - stage 0 registers, picked by their registered borrow
     - yes, stage 0 loads only on issue
     - yes
     - Yes
   * - Hash
     - Stream stage 2, reduced start times L
     - ``cal_cand_stream.sv:246``
     - 8
     - stage 1 registers, shift by ``p1_cand_q.level``
     - yes
     - yes
     - Yes
   * - Tracker
     - Node address and CCE chunk mask ×2 (candidate, undo)
     - ``cal_tracker.sv:213``
     - 10, 16
     - hash output queue head, ``undo`` register
     - yes, change only with a new operation
     - yes (queue read, register)
     - Yes
   * - Tracker
     - Hazard compares, node address ×3 and chunk ×2
     - ``cal_tracker.sv:270``
     - 10
     - stage registers
     - yes
     - yes
     - Yes
   * - Tracker
     - Popcounts of the variants and CCEs new to the carrier
     - ``cal_tracker.sv:332``
     - 16
     - stage C register
     - yes
     - yes
     - Yes
   * - Tracker
     - Limit compares in stage C, against the rooms alone and after the stage D counts ×2
     - ``cal_tracker.sv:336``
     - 17, 13
     - rooms, stage C popcounts, stage D counts (their six-bit sum for the second pair)
     - yes, stage C loads only with an operation
     - yes
     - Yes (both answers are registered into stage D, see the next table)
   * - Tracker
     - Totals and rooms, add on accept
     - ``cal_tracker.sv:566``
     - 12 to 17
     - totals, rooms, stage D counts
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
     - ``cal_budget_order.sv:58``
     - 4
     - set summaries of ``plan_cell``
     - yes, loaded once a plan
     - yes
     - Yes
   * - Budget
     - Part popcounts of the running carrier (parts, user-specific parts)
     - ``cal_budget_order.sv:87``
     - 10
     - ``part_mask`` read by ``run_carrier``, set summaries
     - yes, registered at the carrier start
     - yes (flop pointer)
     - Yes
   * - Budget
     - Variant lookup compares ×32
     - ``cal_budget_emit.sv:74``
     - 9
     - variant map, lookup registers (``part_lookup``)
     - yes, the lookup registers load only for the set row of the part's carrier
     - yes
     - Yes
   * - Budget
     - Lowest-bit clears of symbols and readers
     - ``cal_budget_fetch.sv:193``, ``cal_budget_emit.sv:210``
     - 14
     - part buffer (picked by ``emit_buffer``), walk registers
     - yes
     - yes
     - Yes
   * - Emitter
     - CE count popcount
     - ``cal_emit_entry.sv:187``
     - 16
     - issue-stage entry
     - yes
     - yes
     - Yes
   * - Emitter
     - Lane balance, outstanding difference plus step
     - ``cal_emit_lanes.sv:106``
     - 15
     - ``outstanding_diff`` and a step from the push and free flags, registered a cycle earlier
     - yes, loads only on a step
     - yes
     - Yes
   * - Emitter
     - Lane balance tie compare
     - ``cal_emit_lanes.sv:134``
     - 15
     - the new difference, into the flop ``lanes_tied``
     - yes, only on a step
     - yes
     - Yes
   * - Emitter
     - Outstanding-id compares ×6 per lane (held job, two queue entries, three recent ids)
     - ``cal_lane_out.sv:136``, ``:142``
     - 13
     - job ids ANDed with the id pool's check-pending flop, ``check_index_q``
     - yes, the ids are zero outside a check
     - yes
     - Yes
   * - Emitter
     - Lowest free id ×2
     - ``cal_id_pool.sv:132``
     - 64
     - ``cur_word``
     - yes, changes only on allocation
     - yes
     - Yes
   * - Emitter
     - Prefetch search ×2, lowest free word within each group of 16 and the group ORs
     - ``cal_id_pool.sv:256``, ``:258``
     - 128
     - free-word summary, ``cur_addr``
     - yes, once per 64 allocations
     - yes
     - Yes
   * - Emitter
     - Prefetch pick ×2, lowest group with a free word
     - ``cal_id_pool.sv:266``
     - 8
     - group flops of the search
     - yes
     - yes, ``upper_found_q`` is a flop
     - Yes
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
     - ``cal_fb_events.sv:231``
     - 32
     - counters, event flops
     - yes
     - yes
     - Yes
   * - Feedback
     - Deadline elapsed time, finish plus inverted arrival
     - ``cal_fb_age.sv:248``
     - 16
     - the emitter's completion report flops, loaded once per plan
     - yes
     - yes
     - Yes
   * - Feedback
     - Late compare
     - ``cal_fb_age.sv:231``
     - 16
     - ``elapsed_q``, ``deadline``, the plan's age classes
     - yes
     - yes
     - Yes
   * - Feedback
     - Age of the watched tick or plan ×2
     - ``cal_fb_age.sv:159``
     - 16
     - ``watch_now`` (loaded at a tick and every 2,048 cycles of ``now``) and the registered target
     - yes, both move only at a tick, a step of the watcher or every 2,048 cycles
     - yes
     - Yes
   * - Feedback
     - Fallback timer decrement ×8
     - ``cal_fb_cell.sv:100``
     - 16
     - ``timer``, the fallback setting of the tick
     - yes, the operands move only at a tick or result
     - yes, ``counting`` comes from the timer flags and the settings flags
     - Yes
   * - Feedback
     - Timer zero and one tests ×8
     - ``cal_fb_cell.sv:176``
     - 16
     - the next timer value, into the flops ``timer_nonzero`` and ``timer_one``
     - yes, only when the timer is written
     - yes
     - Yes
   * - Feedback
     - Skip count decrement ×8
     - ``cal_fb_cell.sv:121``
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
     - Decision loads: totals and rooms (58 bits), bitmap chunks of both views, node writes, entry
       register
     - ``cal_tracker.sv:354``
     - ``d_accept`` comes from the two registered stage C answers, picked by ``e_accept`` (the
       registered accept of the candidate ahead), and from ``squash``, all flops
     - None, complies
   * - Emitter
     - Closed plans (4 entries of 26 bits)
     - ``cal_emit_close.sv:103``
     - ``end_ok`` places a new entry, once per plan
     - yes, because the plan's tag and streams must be taken in the cycle its end entry leaves the
       issue stage. The entries are still otherwise.
   * - Hash
     - Set-up stage loads (about 150 bits a stage, 11 stages)
     - ``cal_cand_setup.sv:118``
     - each stage's enable is the stream's ``setup_ready`` (a state decode with the narrow credit
       compare) or a free stage among its own and the later ones, one AND reduction of the valid
       flops per stage
     - None, complies: valid and ready gates only, and a stage loads only from a stage that holds
       a descriptor
   * - Budget
     - Variant id picks (16-bit one-hot)
     - ``cal_budget_emit.sv:84``
     - the hit vectors are registered after the lookup compares, and the pick is made from those
       flops a cycle later
     - None, complies
   * - Feedback
     - Register read data (12 counters, state, events and last plan of a cell)
     - ``cal_fb_regs.sv:204``
     - selects are decodes of the request register, and ``cell_hit`` is qualified with
       ``req_valid_q``, so the mux is still between accesses
     - yes
   * - Store
     - Shadow settings of the addressed cell (8 to 1)
     - ``cal_store_apb.sv:224``
     - ``setting_cell``, three address bits of ``addr_q``, once per APB access. Only a setting
       access uses the image, and its cell is always in those bits, so the feedback-range decode
       no longer reaches the select.
     - yes

RAM enables
~~~~~~~~~~~

Every RAM read and write enable is qualified by work, so all five RAMs of the flagship are quiet
in an idle unit even while its clock runs.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - RAM
     - Read enable
     - Write enable
   * - Table RAM (one port)
     - ``client_valid`` or an internal grant (``cal_store_table.sv:166``)
     - start-up clear, or an internal write grant
   * - Node table, global view
     - an operation in stage A that is not a set end (``cal_tracker.sv:367``)
     - ``node_write``, an accepted candidate with variants new to the plan, or an undo
   * - Node table, carrier-local view (flagship)
     - a candidate in stage A (``cal_tracker.sv:398``)
     - ``local_node_write``, an accepted candidate with variants new to the carrier
   * - Pending list
     - a replay or a pending read that has credit (``cal_budget_pending.sv:76``)
     - an entry or the plan-end entry
   * - Outstanding ids
     - an id check or a prefetch (``cal_id_pool.sv:221``)
     - start-up clear, a check write-back, or the write-back of a full current word

With the platform's memories, each of the last four is built from two banks of one-port macros
and a live value table (``cal_ram_1r1w.sv``). The bank enables follow the table entry of the read
address, and that address is formed in the same cycle by the caller (in the tracker, the stage A
node address). We accept this select because the lookup is one level of muxing on an address the
memory needs anyway, and because the enables are already qualified by the read and write enables
above, so an idle memory does not toggle.

Scope of this review
--------------------

We read every file under ``rtl/``, the architecture page, the clock-enable and lane-balance parts
of the interface specification, the requirements, and sections 2.4.3, 3.6 and the opening of
chapter 4 of the reference thesis. We ran the ``idle_slots`` test once on the flagship build (seed
1) to see which enables rise in slots without occasions. We ran no power analysis, captured no
switching activity and give no power figure here. The reduced build was not reviewed apart from
the flagship, and the RAM macros were treated as black boxes. The rows of the emitter and the
feedback unit were checked again against their RTL after the lane-balance, variant-pick, id-pool,
completion and age-watch changes in those units, and ``idle_slots`` was run again on the flagship
build (seed 21).
