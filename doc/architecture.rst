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
5. The budget engine orders the sets, reads the rows it needs, assigns occasion and variant ids,
   fills the plan context and sends one descriptor per (set, occasion, carrier) to the hash engine.
6. The hash engine streams candidates, one per cycle, followed by one set-end marker per set.
7. The tracker checks each candidate against the plan's bitmaps and node table, keeps the running
   totals, squashes after an overflow, writes new entries into the pending list and reports each
   set end.
8. The budget engine decides each set at its set end. It admits, or rolls back by replay and drops
   the rest. When the last set is decided it writes a plan-end entry and releases the plan.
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
  ``active_bank`` is one flop per cell. The shadow is the other bank.
* Two row read ports (calendar, budget). A request returns the active-bank row exactly
  ``RowReadLatency`` (2) cycles after its handshake, and clients always take the response. Priority
  on the RAM: calendar, budget, then the store's own work (clear, validation, copy, APB).
* ``cell_cfg``, ``set_sum``, ``cell_active``, ``commit_pending``, ``epoch`` and ``deadline`` are
  flops. ``cell_cfg`` and ``set_sum`` change only at a swap.
* Swap: ``swap_req`` names a cell with a pending commit. The store runs the cross-cell checks, flips
  the bank and loads the active settings and summaries, or refuses. It answers with one
  ``swap_rsp_valid`` pulse, then copies the new active bank into the shadow in the background.
* ``commit_refused_valid`` pulses for each refusal, at the commit bit or at the swap.

Calendar
~~~~~~~~

* Always clocked. Owns the tick queue, the 16-bit free-running stamp ``now``, the 24 Y valid flags
  (one per cell and CORESET), the four plan tags and the occasion resolution.
* ``event_out.tick`` pulses one cycle after a tick is accepted, with its cell and queue index.
  ``event_out.tick_error`` pulses for a dropped tick and ``event_out.plan`` when a plan request
  completes its handshake. ``feedback_wake_pending`` is high while any of these is about to be sent.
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
  compare-subtract a cycle. The result is written to ``Y[tag][coreset]``. A request clears that entry's
  valid flag at its handshake.
* Candidate pipeline: a descriptor of a user-specific set waits until ``Y[tag][coreset]`` is valid.
  One candidate per cycle. Every reduction is a chain of compare-subtract stages with one stage per
  pipeline register, every adder takes its operands from flops and every select comes from a flop.
* After the last candidate of a descriptor with ``set_last``, one ``cand_t`` with ``set_end`` = 1 is
  sent. ``level_empty_valid`` pulses for a level with floor(N/L) = 0 and M > 0.

Tracker
~~~~~~~

* Eight 256-bit CCE bitmaps in flops (``Cfg.CcesPerOccasion`` wide) and a node table of 8 × 496
  nodes × 16 variant bits, as 992 words of four nodes in ``cal_ram_1r1w``, with one valid flop per
  word. ``plan_start`` clears the bitmaps, the valid flops, the totals and the squash flag, and loads
  ``limits``. The budget pulses it only when the tracker is idle.
* For each candidate: new variants = vids not yet set in its node, new CCEs = bits of its CCE range
  not yet set in its occasion's bitmap. Bit *i* of an entry's ``cce_delta`` stands for CCE
  start + *i*. For a user-specific candidate, if the totals after it would
  exceed a limit, or the plan is already squashed, it writes nothing and sets the squash flag.
  Otherwise it updates the node and bitmap, adds popcount(new vids) and popcount(new CCEs) to the
  totals and, if any variant is new, outputs an entry (``entry_valid``). Common candidates are never
  squashed.
* A ``set_end`` marker outputs ``set_end`` with the totals and ``overflow`` = squash flag (for a
  user-specific set also set when the totals already exceed a limit). Entries and set ends leave in
  candidate order, at most one per cycle.
* ``room`` from the budget says the pending list can take every entry that the tracker could still
  produce from candidates in flight. ``cand_ready`` is low without it.
* ``undo``: clears the entry's new variants from its node and its CCE delta from the bitmap and
  subtracts both from the totals. Undo operations and candidates never mix, because the budget
  sends undos only once the plan's candidates have all drained.

Budget engine
~~~~~~~~~~~~~

* Runs one plan at a time from its plan request to its plan-end entry. ``planning_idle`` is high when
  it holds no plan.
* Order: common sets by index, then user-specific sets by ``prio``, from ``set_sum`` of the plan cell.
  For each set it reads the scheduling cell's set row, the carriers' set rows and the CORESET row,
  maps (CORESET, first symbol) to an occasion id and (class, DCI size) to a variant id, and fills the
  context for the emitter. Descriptors of later sets go out while earlier sets wait for their
  decision.
* Pending list: ``cal_ram_1r1w`` of ``Cfg.PendingDepth`` entries with a write, an admitted and a read
  pointer. Entries of common sets are admitted as written. At a set end a fitting set is admitted up
  to the write pointer. An overflowing set stops all further descriptors of the plan, waits for the
  set ends of sets already sent, replays its entries from the admitted pointer as ``undo``
  operations, and moves the write pointer back.
* ``pend`` presents admitted entries in order. After the last decision the plan-end entry
  (``plan_end`` = 1) is written and admitted, and ``plan_sum`` pulses.
* The context of a tag stays valid from the plan request until ``ctx_free_valid`` for that tag.

Emitter
~~~~~~~

* Takes one entry at a time. It first queues the entry's CE beats (up to four CCEs each) and then its
  jobs, one per new variant. A job goes to the lane with fewer outstanding jobs among the lanes that
  can take it, ties to the lane not used last. Each lane holds back one job until it knows whether it
  is the plan's last on that lane.
* Ids: per lane ``Cfg.IdsPerLane`` ids tracked by an outstanding bitmap in ``cal_ram_1r1w``. A job
  never takes an outstanding id. The feedback unit checks a result's id with ``ret_valid``. The answer
  ``ret_rsp_valid`` with ``ret_rsp_outstanding`` comes exactly ``IdCheckLatency`` (2) cycles later,
  and an outstanding id is freed by the same check.
* At a plan-end entry it releases the held jobs with ``tlast``, sends the empty CE end beat if the
  plan sent any CE request, waits until both have been accepted, and pulses ``ctx_free_valid`` and
  ``emit_event.plan_done``.

Feedback unit
~~~~~~~~~~~~~

* Takes at most one result a cycle and never waits on the emitter. It keeps tick events and results
  in arrival order through a fixed pipeline, so the id check latency does not reorder them.
* Per cell: group, skip count, fallback timer, and delay lines of 16 positions for switches, skips
  and fallbacks. At each tick event it steps the cell as the interface specification says and sends
  ``snap_state`` with the tick's queue index.
* Owns ``IRQ_STATUS``, ``IRQ_ENABLE``, the global error counters, the per-cell counters,
  ``CELL_STATE``, ``CELL_EVENTS`` and ``LAST_PLAN``, served on the register bus.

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
   * - Node table
     - 992 × 64 bits
     - 1R1W RAM
   * - Pending list
     - 1,024 × 57 bits
     - 1R1W RAM
   * - Outstanding ids
     - 8,192 bits per lane
     - 1R1W RAM
   * - CCE bitmaps
     - 8 × 256 bits
     - flops
   * - Y store
     - 24 × 34 bits plus 12 × 17 bits per tag table
     - flops
