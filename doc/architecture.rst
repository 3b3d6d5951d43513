Architecture
============

The block is seven units on one clock. The calendar and the power controller are always clocked.
The configuration store, hash engine, tracker, budget engine, emitter and feedback unit each sit
behind a clock gate. ``cal_top`` masks every valid and ready that leaves a gated unit with that
unit's enable, so a handshake never completes on a side whose clock is stopped.

.. code-block:: text

              APB4                        tick
               |                            |
      +--------v---------+         +--------v---------+  power
      | cal_cfg_store    |<------->| cal_calendar     |  controller --> unit_clk_en
      | regs, table RAM, |  rows,  | tick queue,      |
      | commit, validate |  swap   | occasions        |
      +--+------+--------+         +--+----------+----+
         |      | rows        plan req|          | Y req
         |      |            +--------v------+   |   +-------------+
         |      +----------->| cal_budget    |---+-->| cal_hash    |
         |  reg bus          | order, admit, | desc  | Y unit,     |
         |                   | rollback,     |       | candidates  |
         |                   | pending list  |       +------+------+
         |                   +--+-------^----+              | candidates
         |                      |       | entries,   +------v------+
         |                      |       +------------| cal_tracker |
         |                      |  undo, limits ---->| bitmaps,    |
         |                      | entries            | node table  |
         |                   +--v------------+       +-------------+
         |                   | cal_emitter   |--> job lanes, CE stream
         |                   | jobs, CE, ids |
         |                   +--^------------+
         |                      | id check
         |                   +--+------------+
         +------------------>| cal_feedback  |<-- results
                             | indications,  |--> irq
                             | irq, counters |
                             +---------------+

The external behaviour is specified in the interface specification. This page describes how the
units split the work and the contracts between them. All records are in ``cal_pkg``.

A slot, step by step
--------------------

1. The calendar checks a tick, pushes it into its 16-entry queue with its arrival stamp, its
   ``active`` bit and whether the cell had a pending commit, and sends a tick event to the feedback
   unit. The feedback unit steps the cell's group and skip state and returns a snapshot of every
   cell's state with the queue index. The calendar pops a tick only after its snapshot has arrived.
2. At the pop, a tick that carries a still-pending commit waits for ``planning_idle`` and
   ``y_idle`` and then asks the store for the swap. A successful swap clears the cell's three Y
   valid flags.
3. The calendar reads the rows of the sets that could join the plan (enabled, in the group of a
   carrier, not muted by a skip) and evaluates each with a serial modulo (one compare-subtract a
   cycle). It builds the per-carrier masks of the plan request from the snapshot
   and the set summaries. If no set is in the plan, the tick ends here.
4. The calendar takes a free plan tag (four plan contexts), sends one Y request for each CORESET used
   by a user-specific set of the plan, and then the plan request. Every Y request of a plan completes
   its handshake before the plan request is presented.
5. The budget engine orders the set parts carrier by carrier, reads the rows it needs, assigns
   occasion and variant ids, fills the plan context and sends one descriptor per (part, first
   symbol) to the hash engine. Before the first part of each carrier it loads that carrier's limits
   into the tracker.
6. The hash engine streams candidates, one per cycle, followed by one set-end marker per part.
7. The tracker checks each candidate against the plan's bitmaps and node table and against the
   carrier's own copy of them, keeps the carrier's running totals, squashes after an overflow,
   writes entries for what is new to the plan into the pending list and reports each set end.
8. The budget engine decides each part at its set end. It admits, or rolls back by replay and drops
   the rest of the carrier. When a carrier is decided it sends that carrier's plan summary, and
   after the last carrier it writes a plan-end entry and releases the plan.
9. The emitter turns admitted entries into CE beats and jobs, and frees the plan context after the
   plan-end entry. The feedback unit counts and handles results.

Unit contracts
--------------

Every stream between units is valid/ready with the usual rule: a valid, once raised, holds with
stable data until ready. Pulses (``plan_start``, events) are single-cycle. A unit's ``idle`` output
is high only when it holds no work, no pending output and nothing in flight. The power controller
relies on it, and an idle unit may have its clock stopped at any cycle.

Configuration store
~~~~~~~~~~~~~~~~~~~

* APB4 completer for every address outside the feedback ranges (0x0100 to 0x01FF and 0x8000 to
  0x87FF). Accesses in those ranges are forwarded on the register bus (``fb_req_valid`` pulse with
  ``fb_req``) and completed with the ``fb_rsp`` that comes back. The store checks the cell index of
  forwarded counter accesses and returns ``pslverr`` itself for cells outside the build.
* Table RAM: one-port, 256 words of 128 bits at address {cell, bank, row}, behind ``cal_ram_1p``.
  ``active_bank`` is one flop per cell. The shadow is the other bank. An APB write clears the
  reserved bits of its word before the word is merged into the row (``CoresetRowWritable`` and
  ``SetRowWritable`` in ``cal_pkg``), so reserved bits are 0 in both banks and row reads need no
  mask. CORESET words 2 and 3 are stored whole.
* Two row read ports (calendar, budget). A request returns the active-bank row exactly
  ``RowReadLatency`` (2) cycles after its handshake, and clients always take the response. Priority
  on the RAM: calendar, budget, then the store's own work (clear, validation, copy, APB).
* ``cell_cfg``, ``set_sum``, ``coreset_n_cce``, ``cell_active``, ``commit_pending``, ``epoch`` and
  ``deadline`` are flops. ``cell_cfg``, ``set_sum`` and ``coreset_n_cce`` change only at a swap.
  ``pending_cfg`` shows the shadow's settings to the feedback unit, which reads them only while a
  commit is pending.
* ``coreset_n_cce`` holds N of every CORESET of every cell for the hash engine's Y unit. The
  validation keeps the N of each CORESET row it reads (0 for a disabled CORESET) with the commit's
  other pending values, and the swap copies them to the active array.
* Swap: ``swap_req`` names a cell with a pending commit. The store runs the cross-cell checks, flips
  the bank and loads the active settings and summaries, or refuses. It answers with one
  ``swap_rsp_valid`` pulse, then copies the new active bank into the shadow in the background.
* ``commit_refused_valid`` pulses for each refusal, at the commit bit or at the swap.

Calendar
~~~~~~~~

* Always clocked. Owns the tick queue, the 16-bit free-running stamp ``now``, the 24 Y valid flags
  (one per cell and CORESET), the four plan tags and the occasion resolution.
* The tick port and the cell settings that the checks read are registered in the port cycle, and
  the checks run on those flops in the next cycle. ``event_out.tick`` pulses in that cycle for an
  accepted tick, with its cell and queue index, so it still reaches the feedback unit one cycle
  after the port cycle.
  ``event_out.tick_error`` pulses for a dropped tick and ``event_out.plan`` when a plan request
  completes its handshake. ``event_out.tick_commit`` marks an accepted tick that carries a commit.
  ``event_out.decided`` pulses a cycle after the evaluator leaves a tick, with ``decided_plan`` set
  when the tick went to the issue stage as a plan. ``feedback_wake_pending`` is high while any of
  these is about to be sent.
* A tag is in use from its plan request until ``ctx_free_valid`` from the emitter. Tags are handed
  out in order 0, 1, 2, 3, 0, and plans are released in the same order.
* ``y_req.restart`` is set when the cell and CORESET's valid flag is clear. The flag is set by the
  request and cleared by a successful swap of the cell.

Hash engine
~~~~~~~~~~~

* Y unit: three datapaths, one per CORESET index. Each keeps per cell the last Y with its frame and
  slot. A request in the same frame with a later slot jumps by exponent (slot − stored slot). A
  restart, a new frame or an earlier slot restarts from the C-RNTI with exponent slot + 1.
  Square-and-multiply over at most 11 modular multiplies, each an interleaved shift-and-add with one
  compare-subtract a cycle. The leading-one position and the zero flag of the exponent are
  registered a cycle before the first multiply. The datapath reads N of the request's cell and
  CORESET from the active settings when it takes the request. Once Y is known, it works out
  Y mod floor(N/L) for the five levels side by side, a restoring reduction that takes one bit of Y
  a cycle (17 cycles). A level with floor(N/L) = 0 stores 0. The five remainders are written to the
  tag table entry ``[tag][coreset]`` and the entry turns valid in the same write. The datapath
  takes its next request only after that write, so a late result can never mark a newer request's
  entry valid. A request clears its entry's valid flag at its handshake.
* Port: a descriptor is taken into a port register. One without items, that is without
  ``set_last`` and without a level of M > 0 and floor(N/L) > 0, is dropped there and costs the
  stream no cycle. The others queue two deep. ``level_empty_valid`` pulses in the cycle after the
  handshake for every descriptor with a level of floor(N/L) = 0 and M > 0, once per descriptor,
  with its ``cell_index``.
* Set-up: the head moves into a capture register once it is common or its tag table entry is
  valid, and takes the five kept remainders with it (0 for a common set). In the next stage each
  of the five level lanes adds n_CI (0 to 7) to its remainder r. With K = floor(N/L) and r < K the
  sum stays below 8K, so three conditional subtractions of 4K, 2K and K, one a stage, bring it to
  (Y + n_CI) mod K. A subtraction stage has a single subtractor and registers the trial value, the
  difference and the borrow, and the next stage picks with that registered borrow (Omura's
  correction). For example, with N = 6 at L = 2 (K = 3), Y mod 3 = 2 and n_CI = 7, the sum 9 is
  below 12, becomes 3 after the 2K step and 0 after the K step. The last 9 − log2(L) stages of a
  lane divide K by Mmax in the same way, one bit of K a stage, for floor(K/Mmax) and K mod Mmax.
  The descriptor's fields travel along with the stages.
* Stream: one item a cycle, a candidate or a set-end marker, in level and m order. Every reduction
  is a chain of compare-subtract stages with one stage per pipeline register, every adder takes its
  operands from flops and every select comes from a flop. The stream takes the next set-up result
  in the cycle of its current descriptor's last item.
* After the last candidate of a descriptor with ``set_last``, one ``cand_t`` with ``set_end`` = 1 is
  sent.

The set-up pipeline is 11 stages deep (capture, the n_CI addition and nine division stages of
K) and takes a new descriptor every cycle. The three subtraction stages run beside the division
of K. A stage takes the descriptor of the stage before it whenever a later stage
is empty or the stream takes the last one, so gaps left by parts without items or by a late Y
close up while the stream is busy. A stage loads only when the one before it holds a descriptor,
so the subtractors of empty stages see no new operands. With the port register, the queue, the
stream's descriptor register, its two stages and its output queue, 16 registers lie between the
descriptor port and the candidate port. A descriptor's first candidate is therefore presented 16
cycles after its handshake when the engine is otherwise empty and its remainders are valid.

The remainders depend on the CORESET alone, so they are worked out once per Y request and never
per descriptor. A descriptor's N must be the N its remainders were worked out with. This holds
because the store swaps a cell's settings only while no plan runs and the Y unit is idle, and an
assertion at the capture register checks it. Mmax is a set's own value, so K / Mmax stays in the
set-up.

The unit bench measures the stream with ``cand_ready`` held high. It sends the Y requests of a
batch of four plans first, waits until the Y unit is idle and then sends the descriptors back to
back. A run fails if any cycle from the batch's first candidate to its last carries neither a
candidate nor a set-end marker. The candidates per cycle fall short of one only by the share of
set-end markers.

.. list-table::
   :header-rows: 1

   * - Stream, ``cand_ready`` held high
     - Measured
     - Measured by
   * - Small descriptors, each with its own Mmax and the N of its cell and CORESET, new every
       batch, 1 to 15 candidates, one part in eight preceded by a part without items
     - 0.916 candidates a cycle (4,256 candidates and 390 set-end markers in 4,646 cycles), no
       idle cycle
     - ``make test`` (hash unit bench, ``throughput_small``, seed 1)
   * - Descriptors of one candidate each, with their own Mmax, level and n_CI, taking turns over
       the three CORESETs of their cell, whose N values differ and change every batch
     - 0.838 candidates a cycle (2,023 candidates and 390 set-end markers in 2,413 cycles), no
       idle cycle
     - ``make test`` (hash unit bench, ``throughput_single``, seed 1)
   * - Target 1 mix: eight cells, ten sets on three CORESETs, five levels of eight candidates
     - 0.976 candidates a cycle (3,200 candidates and 78 set-end markers in 3,278 cycles), no idle
       cycle
     - ``make test`` (hash unit bench, ``throughput_target1``, seed 1)

Tracker
~~~~~~~

The tracker keeps two views of the running plan. The global view (eight CCE bitmaps of
``Cfg.CcesPerOccasion`` bits in flops, and a node table of 8 × 496 nodes × 16 variant bits stored
as 992 words of four nodes in ``cal_ram_1r1w``, with one valid flop per word) says what the plan
has already written to the pending list. The carrier-local view has the same layout and says what the
current carrier monitors. Each view answers for every candidate which variants and which CCEs are
new to it. The local answer is counted against the carrier's limits, and the global answer goes
into the entry. Because every bit set in the local view is also set in the global view, a candidate
that is new for the plan is always new for the carrier, and a candidate that another carrier
already brought counts for this carrier but writes no entry.

In the reduced build (``Cfg.CrossCarrier`` = 0) every plan has one carrier, so every carrier start
follows a ``plan_start`` and the local view always equals the global view. The second bitmap set,
node table and valid flops are then left out, and the counts are taken from the global view.

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``cand_valid``, ``cand_ready``, ``cand``
     - in, out, in
     - ``cand_t``
     - Candidates and set-end markers from the hash engine. ``cand_ready`` is low while ``room`` is
       low or an undo is offered.
   * - ``plan_start``
     - in
     - 1
     - Clears the global view (bitmaps and node valid flops). Pulsed only while the tracker is
       idle.
   * - ``carrier_start``, ``carrier_info``
     - in
     - 1, ``carrier_start_t``
     - Clears the local view and the squash flag, sets both totals to zero and loads the limits and
       rooms from ``cell_cfg[carrier_info.carrier]``. Pulsed only while the tracker is idle, once
       for every carrier of a plan, the first one included. ``carrier_info.cell_index`` is the
       scheduling cell.
   * - ``cell_cfg``
     - in
     - ``cell_cfg_t`` × 8
     - Active settings of every cell. Only ``cand_limit`` and ``cce_limit`` are read.
   * - ``undo_valid``, ``undo_ready``, ``undo``
     - in, out, in
     - ``undo_t``
     - Rollback replay. ``undo_ready`` is always high.
   * - ``room``
     - in
     - 1
     - The pending list can take every entry that candidates in flight could still produce.
   * - ``entry_valid``, ``entry``
     - out
     - ``entry_t``
     - One pulse per candidate with a variant that is new for the plan.
   * - ``set_end_valid``, ``set_end``
     - out
     - ``set_end_t``
     - One pulse per set-end marker, with the carrier's totals after the part.
   * - ``idle``
     - out
     - 1
     - Stages A to D are empty and no entry or set end is being output.

* For each candidate, new variants are the vids not yet set in its node and new CCEs are the bits
  of its CCE range not yet set in its occasion's bitmap, once for each view. Bit *i* of an entry's
  ``cce_delta`` stands for CCE start + *i*.
* A user-specific candidate whose locally new counts would take either total past its limit, or
  that arrives after the squash flag is set, writes nothing and sets the squash flag. Otherwise the
  candidate sets its bits in both views, adds its locally new counts to the totals and, if a variant
  is new for the plan, outputs an entry with the globally new variants and CCEs. Common candidates
  are never squashed.
* A set-end marker outputs ``set_end`` with the carrier's totals and ``overflow``, which is the
  squash flag or either total above its limit. For a common part, ``overflow`` is the common
  overflow. Entries and set ends leave in candidate order, at most one per cycle.
* ``undo`` clears the entry's variants from its node and its CCE delta from the bitmap in the global
  view only. The totals and the local view stay as they are, because a rollback always ends its
  carrier. Undo operations and candidates never mix in the pipeline.
* The decision is pipelined so that its selects come from flops. Stage C compares the counts of its
  candidate against the rooms as they are and as they will be if the candidate in stage D is
  accepted, and registers both answers. Stage D picks one with the registered accept of the
  candidate ahead of it.
* Once in, an operation never stalls, so stage B sees every write still in flight. The node word
  comes from the youngest write to the same word (stage C, then D, then the write of the cycle
  before), else from the table, and the bitmap chunk adds the bits of candidates in stages C and D
  to the flops. Both views share this forwarding (``forward_word`` and ``forward_chunk``).

Budget engine
~~~~~~~~~~~~~

The budget engine runs one plan at a time and, inside it, one carrier at a time. A set part is one
set of the plan for one carrier, and it reaches the hash engine as one descriptor per first symbol
with ``set_last`` on the last one. Parts go out carrier-major: the scheduling cell's own carrier
first (common sets by index, then user-specific sets by ``prio``), then each scheduled carrier by
ascending cell index. Within a carrier the parts run speculatively behind each other, and the
engine decides each part at its set end. A carrier boundary waits until every started part of the
carrier has its set end and the carrier's rollback, if any, has finished.

For example, cell 0 schedules cell 1 and both have sets 2 and 5 in the plan. The parts go out as
(set 2, cell 0), (set 5, cell 0), then carrier start for cell 1, then (set 2, cell 1) and (set 5,
cell 1). If (set 2, cell 0) overflows, (set 5, cell 0) is dropped with it and cell 1 is judged on
its own limits.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``plan_valid``, ``plan_ready``, ``plan``
     - in, out, in
     - ``plan_req_t``
     - Plan request from the calendar.
   * - ``cell_cfg``, ``set_sum``
     - in
     - ``cell_cfg_t`` × 8, ``set_sum_t`` × 8 × 10
     - Active settings and set summaries of every cell.
   * - ``row_req_*``, ``row_rsp_*``
     - out, in
     - ``row_req_t``, ``row_rsp_t``
     - Table row reads, answered ``RowReadLatency`` cycles after the handshake.
   * - ``desc_valid``, ``desc_ready``, ``desc``
     - out, in, out
     - ``desc_t``
     - Descriptors to the hash engine.
   * - ``plan_start``
     - out
     - 1
     - Pulses the cycle after a plan request is accepted.
   * - ``carrier_start``, ``carrier_info``
     - out
     - 1, ``carrier_start_t``
     - Pulses once before the first descriptor of each carrier, two cycles after ``plan_start`` for
       the first carrier, while the tracker is idle.
   * - ``undo_valid``, ``undo_ready``, ``undo``
     - out, in, out
     - ``undo_t``
     - Rollback replay to the tracker.
   * - ``room``
     - out
     - 1
     - Space in the pending list for everything the tracker holds.
   * - ``entry_valid``, ``entry``, ``set_end_valid``, ``set_end``
     - in
     - ``entry_t``, ``set_end_t``
     - Tracker outputs.
   * - ``pend_valid``, ``pend_ready``, ``pend``
     - out, in, out
     - ``entry_t``
     - Admitted entries to the emitter.
   * - ``ctx``, ``ctx_free_valid``, ``ctx_free_tag``
     - out, in, in
     - ``ctx_t`` × 4, 1, 2
     - Plan contexts, freed by the emitter.
   * - ``plan_sum_valid``, ``plan_sum``
     - out
     - 1, ``plan_sum_t``
     - Outcome of one carrier of a plan.
   * - ``planning_idle``, ``idle``
     - out
     - 1, 1
     - No plan running, and no work at all.

* ``cal_budget`` runs the plan and carrier states and holds four blocks. ``cal_budget_order``
  works out the parts of every carrier and hands them out in order. ``cal_budget_fetch`` reads the
  rows of a part into one of two buffers while ``cal_budget_emit`` sends the descriptors of the
  part in the other. ``cal_budget_pending`` holds the pending list.
* For each part it reads the scheduling cell's set row and the CORESET row. The first part of a set
  in the plan also reads the set row of every cell that the scheduling cell schedules with the set
  enabled, and keeps the largest M of each level as the set's Mmax. A later part of the set reads
  only its own carrier's set row and takes the kept Mmax. With one cell scheduling seven others, a
  user-specific set costs 9 reads on the own carrier and 3 on each scheduled carrier, 30 in all.
  The kept values are cleared at every plan start, and the store swaps a bank only while
  ``planning_idle`` is high, so they always come from the bank of the part's own rows.
* It maps (CORESET, first symbol) to an occasion id and (class, DCI size) of the part's carrier to
  a variant id, and fills the context for the emitter.
* Pending list: ``cal_ram_1r1w`` of ``Cfg.PendingDepth`` entries with a write, an admitted and a read
  pointer. Entries of common parts are admitted as written. At a set end a fitting part is admitted
  up to the write pointer. An overflowing part stops the further parts of its carrier, waits for the
  set ends of the parts already sent, replays the entries from the admitted pointer as ``undo``
  operations and moves the write pointer back. Parts of the carrier that were fetched but not sent
  are discarded.
* ``plan_sum`` pulses once for every carrier with at least one part, two cycles after the carrier's
  last set end and before its rollback. It carries the scheduling cell, the carrier, the frame and
  slot, the carrier's kept totals, its dropped parts and, on the own carrier only, the common
  overflow. Two pulses are always at least four cycles apart.
* After the last carrier the plan-end entry (``plan_end`` = 1) is written and admitted.
* The context of a tag stays valid from the plan request until ``ctx_free_valid`` for that tag.

Emitter
~~~~~~~

``cal_emitter`` is built from three modules. ``cal_emit_entry`` holds the entry queue, the issue stage, the
CE packing and the CE queue. ``cal_emit_lanes`` chooses the lanes and holds one ``cal_id_pool`` and
one ``cal_lane_out`` per lane, with the id check. ``cal_emit_close`` tracks closed plans to their
completion, reports them and frees their contexts.

* Takes one entry at a time. It first queues the entry's CE beats (up to four CCEs each) and then
  hands out its jobs, one per new variant. The jobs wait until the entry has queued its last beat
  and at most one beat stays in the CE queue after that cycle, so the entry's last beat is on the CE
  port by the time a job can be seen and no older beat waits behind it. An entry whose CCEs all came
  with earlier entries waits the same way. While ``ce_tready`` is high the jobs go in the cycle of
  the last beat. A job goes to the lane with fewer outstanding jobs among the lanes that can take
  it, ties to the lane not used last. The outstanding counts are updated a cycle after the pushes
  and frees. Each lane holds back one job until it knows whether it is the plan's last on that lane.
  The two lowest variants of the issue-stage entry are picked into flops whenever its variant mask
  is written, and the lane grants mask them off instead of counting the variants.
* Ids: per lane ``Cfg.IdsPerLane`` ids tracked by an outstanding bitmap of 64-bit words in
  ``cal_ram_1r1w``. A job never takes an outstanding id. The feedback unit checks a result's id with
  ``ret_valid``. The answer ``ret_rsp_valid`` with ``ret_rsp_outstanding`` comes exactly
  ``IdCheckLatency`` (2) cycles later, and an outstanding id is freed by the same check.
* The allocator hands out the lowest free id of a current word kept in flops until the word is
  full, and then swaps in the next word, already prefetched into flops, and writes the old one
  back. From the cycle after the word fills up to and including the swap the lane has no id and
  takes no job, so a job of those cycles can only go to the other lane. The swap waits for the
  prefetch and for a cycle in which no id check writes the RAM, because the write-back needs the
  write port. If a result frees an id of the full word while the swap still waits for the
  prefetch, the lane takes ids from that word again.
* At a plan-end entry it releases the held jobs with ``tlast`` and sends the empty CE end beat if
  the plan sent any CE request. The plan then waits among at most four closed plans. Streams keep
  plan order, so the n-th unmatched last beat of a stream belongs to the n-th closed plan that uses
  it, and each plan completes on its own last beats even ahead of an older plan. A completion is
  stamped with ``now`` a cycle after the handshake and reported once in ``emit_event`` (plan
  sequence number modulo 8, cell, arrival and finish stamps). The oldest plan leaves, and pulses
  ``ctx_free_valid``, once it has reported, so contexts are still freed in order.
* The prefetch picks the lowest word with a free id above the current word, or the lowest of all
  when there is none above, leaving out the current word, the prefetched one and the one being
  fetched. A first stage finds the lowest free word of each group of 16 words and a second the
  lowest group. The fetch reads the RAM only in a cycle without an id-check read. The next word is
  then ready in the third cycle after a swap, or in the fourth when the pick must run afresh (at
  the first swap after reset, or when the previous pick found no free word), unless id checks of
  the lane's results hold the read back. For example, a lane that takes all 64 ids of a word with
  none of its results arriving is without an id for exactly one cycle, the cycle of the swap.

Feedback unit
~~~~~~~~~~~~~

Results and tick events run down one pipeline in ``cal_fb_pipe``, which ends at stage p5 with
both decoded to their cells. ``cal_feedback`` then steps one ``cal_fb_cell`` per cell and sends the
snapshot. ``cal_fb_age`` holds the age watch and the deadline check, ``cal_fb_events`` registers
and counts every event in ``cal_fb_counter`` instances (one per counter kind and one per global
counter) and forms the interrupt causes, and ``cal_fb_regs`` serves the registers.

* Takes at most one result a cycle and never waits on the emitter. It keeps tick events and results
  in arrival order through a fixed pipeline, so the id check latency does not reorder them.
* Per cell: group, skip count, fallback timer, and delay lines of 16 positions for switches, skips
  and fallbacks. At each tick event it steps the cell as the interface specification says and sends
  ``snap_state`` with the tick's queue index.
* The settings of a tick are taken at its event and travel with it down the pipeline. A tick that
  carries a commit (``cal_event.tick_commit``) leaves a copy of the store's ``pending_cfg`` for its
  cell, and the next tick of the cell takes that copy while a commit is still pending, so a new bank
  reaches the feedback rules at the first tick after the carrying one however long the queue holds
  it. A refusal at the swap drops the copy.
* Age watch: the unit follows every accepted tick until the calendar's decision event
  (``cal_event.decided``, with ``decided_plan`` when it became a plan) and every plan until the
  emitter reports its completion. Two watchers mark entries once they are 2^15 and 2^16 cycles old,
  and the deadline check combines these marks with the 16-bit wait, so lateness is exact for any
  wait. The watchers wake the unit every 2,048 cycles of ``now`` while anything is in flight.
* Owns ``IRQ_STATUS``, ``IRQ_ENABLE``, the global error counters, the per-cell counters,
  ``CELL_STATE``, ``CELL_EVENTS``, ``LAST_PLAN`` and ``LAST_PLAN_SLOT``, served on the register bus.
  A plan summary goes to the carrier's cell, and its common overflow to the scheduling cell.

Power controller
~~~~~~~~~~~~~~~~

``cal_power`` registers each enable from the unit's idle output and its wake terms: the APB setup
phase and row or swap requests for the store, Y requests for the hash engine, plan requests for the
budget engine, and ticks, results, feedback-range APB accesses and calendar events for the feedback
unit. The units that exchange pulses are chained, so the hash engine, tracker, emitter and feedback
unit are clocked whenever the budget engine is, and the emitter whenever the feedback unit is.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Table RAM
     - 256 × 128 bits
     - one-port RAM
   * - Node table, global view
     - 992 × 64 bits, plus 992 valid flops
     - 1R1W RAM on two banks of one-port macros, with a live value table of 992 flops
   * - Node table, carrier-local view (flagship only)
     - 992 × 64 bits, plus 992 valid flops
     - 1R1W RAM on two banks of one-port macros, with a live value table of 992 flops
   * - Pending list
     - 1,024 × 57 bits
     - 1R1W RAM on two banks of one-port macros, with a live value table of 1,024 flops
   * - Outstanding ids
     - 8,192 bits per lane (flagship), 2,048 (reduced)
     - 1R1W RAM, on two banks of one-port macros with a live value table of 128 flops in the
       flagship build and in flops in the reduced build
   * - CCE bitmaps, global view
     - 8 × 256 bits
     - flops
   * - CCE bitmaps, carrier-local view (flagship only)
     - 8 × 256 bits
     - flops
   * - Y store
     - 24 × 34 bits (Y, frame and slot per cell and CORESET), plus 12 × 30 bits (five remainders
       per tag and CORESET)
     - flops
   * - CORESET N, pending and active
     - 2 × 24 × 9 bits
     - flops

Every RAM sits behind a wrapper (``cal_ram_1p`` or ``cal_ram_1r1w``) that is a plain flop array in
simulation and maps arrays over 4,096 bits onto the platform's macros in synthesis. A 1R1W array
takes two banks of one-port macros and a live value table with one flop per word that names the
bank holding the word's latest value. The banks are built from ``fakeram7_128x64`` for an array
of up to 128 words (the flagship id bitmaps) and from ``fakeram_256x64`` for a longer one. In
every cycle the read goes to the bank that the table names and the write to the other bank, and
the table then names the bank written. A write with no read in its cycle goes to bank 0. So a
992-word node table takes eight macros (four in each bank), and a read and a write can go to any
two addresses in the same cycle.

Both forms of the wrapper behave alike at their ports. A read returns its word in the next cycle
and ``rdata`` holds it until the next read. A read of the address being written returns the old
word, so callers forward the new one. The live value table is reset with the unit, because from
unknown values a read of a word never written would leave the enables of both banks unknown. The
reset also makes every word's content unknown, which suits the callers: the tracker clears its
valid flops, the budget engine its pointers, and the emitter rewrites its bitmap. While reset is
asserted a write is kept only in a cycle without a read, because the table stays at bank 0. The
emitter's clear runs during reset in this way, and the tracker and budget engine neither read nor
write then.
