Interface specification
=======================

Callington-PDCCH plans the PDCCH monitoring of the next slot for up to eight serving cells. For
each slot tick it works out which search-space sets monitor, generates their candidates with the
NR search-space hash, merges duplicates, holds the cell to its limits on candidates and
non-overlapped CCEs, and sends one decode job per distinct candidate and DCI size and one
channel-estimation (CE) request per distinct CCE. This page gives everything that can be seen at
the ports and in the registers. The testbench and the reference model are written from it.

Builds
------

Both builds come from one source and differ only in the values below.

.. list-table::
   :header-rows: 1

   * - Value
     - Flagship (``cal_flagship``)
     - Reduced (``cal_reduced``)
   * - Cells
     - 8
     - 1
   * - Cross-carrier scheduling
     - yes
     - no
   * - Decode lanes
     - 2
     - 1
   * - Job stream width
     - 128 bits
     - 64 bits
   * - Job ids per lane
     - 8,192
     - 2,048
   * - CORESETs and search-space sets per cell
     - 3 and 10
     - 3 and 10

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The one clock, 425 MHz. Every port is synchronous to it.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously and released through a synchronizer.
   * - ``test_mode``
     - in
     - 1
     - Holds every internal clock gate open and drives reset straight from the pin.
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 16, 1, 1, 1, 32, 4, 3
     - APB4 completer. ``pprot`` is ignored.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response.
   * - ``tick_valid``, ``tick_cell``, ``tick_frame``, ``tick_slot``, ``tick_numerology``
     - in
     - 1, 3, 10, 7, 3
     - Slot tick. There is no ready, so a tick that cannot be taken is dropped and counted.
   * - ``job_tvalid``, ``job_tready``, ``job_tdata``, ``job_tlast``
     - out, in, out, out
     - per lane 1, 1, 128 or 64, 1
     - Decode jobs, one AXI4-Stream per lane, one job per beat.
   * - ``ce_tvalid``, ``ce_tready``, ``ce_tdata``, ``ce_tkeep``, ``ce_tuser``, ``ce_tlast``
     - out, in, out, out, out, out
     - 1, 1, 32, 4, 16, 1
     - CE requests, up to four per beat.
   * - ``res_tvalid``, ``res_tready``, ``res_tdata``
     - in, out, in
     - 1, 1, 64
     - Decode results, one per beat.
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high.
   * - ``unit_clk_en``
     - out
     - 6
     - Clock enables of the gated units, in the order store, hash engine, tracker, budget engine,
       emitter, feedback unit (bit 0 is the store).

Reset and start-up
------------------

There is one clock domain and one reset. Reset returns every register to its reset value, clears
every counter, drops queued ticks and all unsent jobs and CE requests, forgets every outstanding
job id and returns every cell to unconfigured with group 0, no skip and a stopped fallback timer.

After reset is released the store clears its table memory. With ``test_mode`` low this takes 210
cycles from the release of ``rst_n`` in the flagship and 28 in the reduced build (two for the reset
synchronizer and 26 for each cell). Until it is done ``STATUS.init_done`` reads 0, ``pready`` and
``res_tready`` stay low, every tick is dropped and counted in ``TICK_ERRORS``, and no stream is
valid. An APB access started in this time simply waits. The first cycle after ``init_done`` rises
takes ticks, APB accesses and results normally.

The decode lanes may hold jobs across our reset. Firmware should write a new ``EPOCH`` after each
reset, so that results of jobs issued before it are discarded.

Slot ticks
----------

A tick names the slot to plan. The timing unit sends it one slot ahead and ticks every slot of every
configured cell, including slots in DRX. A tick is accepted when it passes these checks, and is
otherwise dropped, counted in ``TICK_ERRORS`` and flagged in ``IRQ_STATUS.tick_error``:

* the block has finished its start-up clear,
* ``tick_cell`` is below the build's cell count,
* ``tick_numerology`` is at most 3, and equals the cell's numerology if the cell is configured,
* ``tick_slot`` is below 10·2^µ for that numerology,
* the tick queue has room. It holds 16 accepted ticks that wait to be planned.

Ticks that planning has already taken out of the queue are not among the 16. Up to six such ticks
can be unfinished at once: one in evaluation, one waiting to issue its plan and those of up to four
open plans, which free their places in plan order as the plans complete. While the streams hold a
plan, at most 21 ticks that plan something are therefore accepted behind it before ticks are
dropped. How many are taken in a given case depends on how much of the later plans fits in the
block's buffers.

An accepted tick is counted in the cell's ``TICKS`` counter and advances the cell's feedback state
(see `Results and indications`_). At acceptance the tick also samples the cell's ``CELL_ACTIVE``
bit and whether the cell has a pending commit. Ticks are planned strictly in the order they were
accepted.

A tick plans nothing when its cell is unconfigured, inactive at acceptance, or scheduled by another
cell. Otherwise it plans the sets that monitor in the slot.

Which sets monitor
------------------

Let cell *c* tick for frame *f* and slot *n* at numerology µ, and let *a* = *f*·10·2^µ + *n*. Set *k*
of cell *c* is on time in that slot when it is enabled, its first-symbol bitmap is not empty and

   ((*a* − offset) mod periodicity) < duration,

with the modulo taken into 0 to periodicity − 1. The cell's own carrier joins the plan for set *k*
when the set is on time, the set's group mask contains the cell's current group, and either the set
is common or the cell is not skipping.

In the flagship build a cell *d* is scheduled by *c* when *d* is configured with ``scheduled`` = 1
and ``sched_cell`` = *c*. For each user-specific set *k* of *c* that is on time, carrier *d* joins
when set *k* of *d* is enabled, *d* was active when *c*'s tick was accepted, the group mask of *d*'s
set *k* contains *d*'s current group, and *d* is not skipping. For *d* these are the group and skip state
captured at *d*'s own latest tick accepted before *c*'s tick (step 4 of the feedback steps below). A
cell that has not ticked since reset is in group 0 and not skipping. A scheduled cell's own set rows supply
only the enable, group mask, M values and DCI sizes, and everything else comes from set *k* of the
scheduling cell. Common sets never have other carriers.

A set is in the plan when at least one carrier joins. A tick with no set in the plan sends nothing.

Candidates
----------

For each set in the plan, each first symbol *s* of its bitmap, each joined carrier, each aggregation
level *L* in 1, 2, 4, 8 and 16, and each *m* from 0 to M\ :sub:`L` − 1 of that carrier, the
candidate starts at CCE

   *L* · ((*Y* + floor(*m*·*N* / (*L*·Mmax\ :sub:`L`)) + n\ :sub:`CI`) mod floor(*N*/*L*))

of the set's CORESET *p*, where:

* *N* is the CORESET's CCE count,
* Mmax\ :sub:`L` is the largest M\ :sub:`L` over the carriers configured for the set, which are the
  cell itself and every cell it schedules whose set *k* is enabled, whether or not they joined. For a
  common set it is the set's own M\ :sub:`L`,
* n\ :sub:`CI` is the carrier's ``n_ci`` setting for a user-specific set, also in a build or cell
  without cross-carrier scheduling, and 0 for a common set,
* *Y* is 0 for a common set. For a user-specific set it is *Y*\ :sub:`p`\ (*n*) of the scheduling
  cell, with *Y*\ :sub:`p`\ (−1) = C-RNTI and *Y*\ :sub:`p`\ (*n*) = (*A*\ :sub:`p` · *Y*\ :sub:`p`\
  (*n* − 1)) mod *D*. It restarts in every frame.

A level with floor(*N*/*L*) = 0 and M\ :sub:`L` > 0 generates nothing and sets the
``level_empty`` event bit of the scheduling cell, also for a part of a scheduled carrier. A part
dropped after the first drop of its carrier, or after a common overflow, may or may not set it. The
candidate occupies CCEs start to start + *L* − 1 of occasion (*p*, *s*). Its variants are the
carrier's DCI sizes for the set (``dci_size0`` and, when not zero, ``dci_size1``), each paired with
the scrambling class of the scheduling cell's set *k*.

A set part is one set of the plan for one joined carrier. Generation order is carrier-major: first
the parts of the scheduling cell's own carrier, then the parts of each scheduled carrier by ascending
cell index. Within a carrier the parts follow the plan order, and within a part the candidates go by
first symbol ascending, then *L* ascending, then *m* ascending. The plan order lists common sets by
set index, then user-specific sets by ``prio``, 0 first. Only the scheduling cell's own carrier has
common sets.

Counting and admission
----------------------

Counting is exact. An occasion is a CORESET at one first symbol, and a CCE is identified by
(CORESET, first symbol, CCE index). A monitored candidate is identified by (occasion, *L*, start CCE,
scrambling class, DCI size). A candidate with two DCI sizes counts as two monitored candidates, but
its CCEs count once. Duplicates merge wherever they come from.

Limits belong to the scheduled cell. Every carrier of a plan, the scheduling cell's own carrier and
each scheduled carrier, has its own candidate total and CCE total, counted over the candidates
monitored for that carrier only, and is held to ``cand_limit`` and ``cce_limit`` of its own cell. A
candidate or CCE that two carriers both monitor counts once for each of them, but still gives one
job and one CE request.

Parts are decided in generation order, one carrier after the other. The totals of a carrier after a
part are the numbers of distinct monitored candidates and distinct CCEs of that carrier in its parts
kept so far together with this part.

* A common part is always kept.
* If the own carrier's totals after its last common part exceed either of the scheduling cell's
  limits, the plan has a common overflow. ``COMMON_OVERFLOWS`` of the scheduling cell counts it,
  ``IRQ_STATUS.common_overflow`` and the scheduling cell's ``common_overflow`` event are set, and
  every user-specific part of the own carrier is dropped. Scheduled carriers are still judged on
  their own limits.
* Otherwise a user-specific part is kept when both totals of its carrier after it are within that
  carrier's limits. The first one that is not is dropped together with every later user-specific
  part of the same carrier. Parts of other carriers are not affected.

A dropped part is counted in ``DROPPED_SETS`` of its carrier's cell and sets that cell's
``set_dropped`` event. Kept totals of a carrier never exceed its limits unless the common parts
alone do, and the drops of each carrier form a suffix of the scheduling cell's priority order.

Note that a part whose candidates all duplicate those of another carrier gives the same jobs and CE
requests whether it is kept or dropped. The outcome of every plan is therefore reported per carrier
in ``LAST_PLAN`` and ``LAST_PLAN_SLOT`` of the carrier's cell. A carrier takes part in a plan when at
least one of its parts is in the plan, and both registers of its cell are written once for each plan
it takes part in, within 16 cycles of the decision of its last part. A cell that takes part in no
plan keeps its registers.

Decode jobs
-----------

There is exactly one job for each distinct monitored candidate of the kept sets. The job takes its
set, carrier and common bit from the first kept candidate in generation order that produced it. A
candidate of a dropped or rolled-back part can come earlier and does not count. The job record
layouts follow, with bit 0 the least significant bit of ``job_tdata``.

.. list-table:: Flagship job record
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 12:0
     - id.index
     - Job id index within the lane
   * - 13
     - id.lane
     - Lane the job was sent on
   * - 15:14
     - id.epoch
     - ``EPOCH`` at the time the job was sent
   * - 18:16
     - cell
     - Scheduling cell, the cell of the plan
   * - 21:19
     - carrier
     - Scheduled cell of the candidate
   * - 25:22
     - set
     - Set index
   * - 26
     - common
     - Set is common
   * - 28:27
     - coreset
     - CORESET index *p*
   * - 32:29
     - first_symbol
     - First symbol *s*
   * - 35:33
     - level
     - log2 *L*
   * - 43:36
     - start
     - Start CCE
   * - 51:44
     - dci_size
     - DCI size in bits
   * - 52
     - scrambling_class
     - 0 cell default, 1 user specific
   * - 68:53
     - scrambling_id
     - ``scrambling_id`` of CORESET *p* of the scheduling cell for class 1, ``cell_id`` of the
       scheduling cell for class 0
   * - 84:69
     - rnti
     - C-RNTI of the scheduling cell for class 1, 0 for class 0
   * - 94:85
     - frame
     - Frame of the plan
   * - 101:95
     - slot
     - Slot of the plan
   * - 127:102
     - reserved
     - 0

.. list-table:: Reduced job record
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - id, as in the flagship record (index 10:0 used)
   * - 19:16
     - set
   * - 20
     - common
   * - 22:21
     - coreset
   * - 26:23
     - first_symbol
   * - 29:27
     - level
   * - 37:30
     - start
   * - 45:38
     - dci_size
   * - 46
     - scrambling_class
   * - 53:47
     - slot
   * - 63:54
     - reserved, 0

A job id is never reused while it is outstanding on its lane. It stays outstanding from the cycle
after the job's handshake until a result with that id and the current epoch is accepted, so a result
accepted in the same cycle as the handshake does not count for that job. A lane hands out its ids a
block of 64 at a time (indices 64k to 64k + 63). It hands out the free ids of one block until none
is left and then moves to another block that has a free id. Which free id of the block a job gets,
and which block comes next, is not specified. A lane that has no free id waits.

Each job goes to the lane with the lower count among the lanes that can take it now, and a tie goes
to the lane not used last. A lane's count is the number of jobs given to it, including those not yet
accepted at its port, less the results that have freed its ids. The counts trail the lanes. A job
given to a lane counts from the second cycle after it was given, and a result from the sixth cycle
after its handshake, because the result first passes the feedback unit and the id check. A lane
takes one job a cycle, so when two jobs are chosen in one cycle and both lanes can take one, they go
one to each lane. The lane used last is the lane of the latest job given, from the cycle after it
was given. After a cycle that gave one job to each lane it is the lane with the higher count, or on
a tie the lane that was used last before. After reset it is lane 1.

A lane can take a job when its queue has room (one job held back for ``job_tlast`` and two queued)
and it has an id ready. It has no id ready from the cycle after it hands out the last free id of a
block up to and including the cycle in which it moves to the next block, and takes ids from the new
block from the cycle after. The move happens in the first of those cycles, or in the third cycle
after the lane's previous move if that is later. It can come one cycle later than that at the first
move after reset and when the lane had no other block with a free id at its previous move. Each
result whose id the lane checks since its previous move can delay the move by a cycle, so a
back-to-back run of results for the lane holds it until the run ends, and a result that frees an id
of the full block before the move ends the wait without a move. For example, while no result
arrives, a lane that took k ids from a block since moving to it is without an id for at most
max(1, 3 - k) cycles once the block is full, or max(1, 4 - k) in the two cases above. A job of those
cycles goes to the other lane whatever the counts, and when neither lane can take a job, the job
waits. A lane that is not ready never blocks the other.

Plans never interleave on a lane. ``job_tlast`` is set on the last job of each plan on each lane. A
plan that sends no job on a lane sends no ``tlast`` there. A lane's jobs leave its port in the order
they were given to it, but which jobs of a plan are given first is not specified.

Decode lane contract
~~~~~~~~~~~~~~~~~~~~

The block relies on the decode lanes for the three rules below. No lane that keeps to them can stop
a plan for good.

* A lane accepts every job presented to it after a finite wait. It may hold ``job_tready`` low for
  any number of cycles, but a plan completes only once its jobs have been accepted.
* A lane decodes and returns one result for every job it has accepted, without waiting for
  ``job_tlast``, for later jobs or for jobs on the other lane. It may hold a result until the slot
  that the job plans is on air, and it may return results in any order.
* A lane returns a result only for a job it has accepted, and only after the handshake.

A plan can need more jobs than a lane has ids, for example a common overflow of more than 2,048 jobs
in the reduced build or of eight cells at once in the flagship. Its later jobs then wait for the
results of its earlier ones, so the plan completes only after those results have returned. With a
lane that holds its results until the slot is on air this is long after ``DEADLINE``, and the plan is
counted late like any other (see `Plan completion and deadline`_). At most three ids of a lane belong
to jobs that the lane has not accepted yet, one held back for ``job_tlast`` and two queued, so a lane
that is out of ids always has accepted jobs whose results free them.

CE requests
-----------

There is exactly one CE request for each distinct CCE of the kept sets. A beat carries one to four
requests of one occasion of one plan. Byte *i* of ``ce_tdata`` holds a CCE index when ``ce_tkeep``\
[*i*] is set, and the set bytes are the low ones. ``ce_tuser`` describes the occasion:

.. list-table::
   :header-rows: 1

   * - ``ce_tuser`` bits
     - Field
   * - 2:0
     - cell of the plan
   * - 4:3
     - CORESET
   * - 8:5
     - first symbol
   * - 15:9
     - slot

Plans never interleave on the CE stream. Every plan that sends at least one request ends with one
empty beat, ``ce_tkeep`` = 0 and ``ce_tlast`` = 1, and no other beat has ``ce_tlast`` set. The end
beat carries the plan's cell and slot in ``ce_tuser``, and 0 in ``ce_tdata`` and the other
``ce_tuser`` bits. The order of requests within a plan is not specified. The CE requests of a
candidate are presented no later than its jobs, and none is held back to wait for a later candidate.
Jobs can therefore wait for the CE stream, and the block relies on the CE receiver to accept every
beat after a finite wait, whatever the decode lanes do.

Plan completion and deadline
----------------------------

A plan is complete in the cycle in which the last of its beats is accepted: its last job on each lane
it uses and the empty end beat of its CE requests. Each plan is measured on its own beats, so a plan
can complete before an older plan whose last beat still waits on another stream. A plan that sends
nothing is complete once the block has decided it.

A plan is late when more than ``DEADLINE`` cycles pass from the cycle its tick was accepted to the
cycle it completes, judged against the ``DEADLINE`` value a few cycles after completion (see
`Where requests meet`_). The wait is measured exactly however long it is. A plan that completes
2\ :sup:`16` cycles or more after its tick is always late, for example one that waits for results
through a whole slot at numerology 0 (425,000 cycles). A late plan still completes, and is counted
in ``LATE_PLANS`` of the scheduling cell, flagged in ``IRQ_STATUS.late_plan`` and in that cell's
``late_plan`` event.

Results and indications
-----------------------

.. list-table:: Result record, ``res_tdata``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - id
     - Job id as sent
   * - 18:16
     - cell
     - Cell that the DCI addresses
   * - 19
     - found
     - A DCI was found
   * - 22:20
     - indication
     - 0 none, 1 switch to group 0, 2 switch to group 1, 4 to 6 skip with duration index 0 to
       2. Values 3 and 7 mean none.
   * - 63:23
     - reserved
     - Ignored

``res_tready`` is high whenever the block is out of start-up and the feedback unit is clocked, and it
never waits on the job streams. While the feedback unit's clock is stopped, a result that arrives
wakes it and is accepted in the next cycle. An accepted result is handled as follows.

* If its epoch differs from ``EPOCH`` it is discarded and counted in ``STALE_RESULTS``. Nothing else
  happens.
* If its lane is not in the build or its id is not outstanding on that lane, it is dropped, counted in
  ``BAD_RESULTS`` and flagged in ``IRQ_STATUS.bad_result``.
* Otherwise its id is freed. If its cell is not in the build, it is then counted in ``BAD_RESULTS``
  and flagged, and has no other effect.
* Otherwise, if ``found`` is set, the cell's ``RESULTS_FOUND`` is counted, the cell's fallback timer
  restarts at ``fallback_timer``, and the indication, if any, is scheduled. If ``found`` is clear the
  indication is ignored.

An indication takes effect after the cell's delay for its kind, in slots: ``switch_delay`` for group
switches, ``skip_delay`` for skips. A result accepted after the tick of slot *n* of its cell, and
before the tick of slot *n* + 1, with delay *d*, first changes the plan of slot *n* + 1 + *d*. A
result accepted in the same cycle as a tick of its cell counts as accepted after that tick. Two
indications of one kind that fall due at the same tick resolve to the one accepted last.

At each accepted tick of a cell, the cell's feedback state steps in this order:

1. The switch, fallback and skip that fall due at this tick are taken.
2. A due switch sets the group and is counted in ``SWITCHES``. A switch to group 1 also restarts the
   fallback timer at ``fallback_timer``. If no switch is due, a due fallback while the cell is in
   group 1 sets group 0 and is counted in ``FALLBACKS``. A fallback that falls due in group 0 has no
   effect.
3. A due skip loads the skip count with ``skip_duration`` of its index and is counted in ``SKIPS``.
   A later skip replaces a running one.
4. The group and skip state are captured for this tick's plan. The cell is skipping while the skip
   count is not zero.
5. A non-zero skip count decreases by one.
6. In group 1 a non-zero fallback timer decreases by one. When it reaches zero, a fallback is
   scheduled with the cell's ``fallback_delay``, so with delay 0 it takes effect at the next tick.
   A ``fallback_timer`` of 0 disables the fallback.

So a skip of duration 3 that first changes the plan of slot *n* mutes the user-specific sets of
slots *n*, *n* + 1 and *n* + 2. The state survives commits and is cleared only by reset.

A few consequences of these rules are worth spelling out. Delay lines count accepted ticks of the
cell, not slot numbers. A switch to the group the cell is already in still counts in ``SWITCHES``,
and a switch to group 1 always restarts the timer. A found result restarts the timer in group 0 as
well, where it does not count. A restart does not cancel a fallback that is already scheduled.
Results of an unconfigured cell are handled like any other cell's.

The feedback rules use the delays, skip durations and fallback timer taken at each tick of the cell.
A tick's own step, and every result accepted after it up to the cell's next tick, use the settings
active when that tick was accepted. For this rule a commit counts as active from the first tick
after the one that carries it, however long the tick queue holds the carrying tick. For example, if
tick *n* carries a commit that changes ``skip_delay`` from 2 to 0 and tick *n* + 1 is accepted
before tick *n* is planned, tick *n* still steps with the old settings, and tick *n* + 1 and the
results after it already use a ``skip_delay`` of 0.

If the commit is refused at the swap, the ticks of the cell accepted between the carrying tick and
the refusal, and the results after them, have used the refused settings. Indications already
written into the delay lines stay where they are. The first tick of the cell accepted after the
refusal, and every later one, use the active settings again. A withdrawal that stops the swap of
a carrying tick leaves the active settings in use from the next tick on. If a new commit is
already pending when that next tick is accepted, that tick still uses the withdrawn settings.

Registers
---------

All registers are 32 bits wide at word addresses. Reads of reserved bits return 0 and writes to them
are ignored. ``pstrb`` selects the bytes written. An access gets ``pslverr`` and has no effect when it
is to an unmapped address, writes a read-only register, addresses a cell outside the build, writes a
cell's shadow while the cell has a pending commit, or writes ``EPOCH`` after the first commit request
since reset. An access whose address is not a multiple of 4 also gets ``pslverr``. ``prdata`` is
0 when a write completes and when a read gets ``pslverr``. Accesses may be
held with ``pready`` low for a number of cycles, for example while planning reads the table memory,
while a commit is validated or while a swap and its copy run.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x43414C31
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - [3:0] cells, [7:4] lanes, [15:8] job width in bits / 8, [16] cross-carrier
   * - 0x0008
     - ``EPOCH``
     - RW
     - 0
     - [1:0] epoch of new job ids. Writable only until the first commit request after reset.
   * - 0x000C
     - ``DEADLINE``
     - RW
     - 8000
     - [15:0] plan deadline in cycles
   * - 0x0010
     - ``CELL_ACTIVE``
     - RW
     - 0
     - [7:0] one bit per cell, live. Bits of cells outside the build read 0.
   * - 0x0014
     - ``STATUS``
     - RO
     - 0
     - [0] init_done, [15:8] commit pending per cell, [23:16] configured per cell
   * - 0x0100
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] commit_refused, [1] tick_error, [2] common_overflow, [3] late_plan, [4] bad_result
   * - 0x0104
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [4:0] enables, same bits. ``irq`` is the OR of status AND enable.
   * - 0x0110
     - ``TICK_ERRORS``
     - RO
     - 0
     - Dropped ticks
   * - 0x0114
     - ``STALE_RESULTS``
     - RO
     - 0
     - Results with another epoch
   * - 0x0118
     - ``BAD_RESULTS``
     - RO
     - 0
     - Results with an id not outstanding or a cell outside the build

Each cell *c* has a configuration block at 0x1000 + 0x400·*c*. Its settings and table rows are
shadowed. Reads return the shadow and writes go to the shadow.

.. list-table:: Cell configuration block, offsets from 0x1000 + 0x400·c
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``COMMIT``
     - RW
     - [0] commit request. Writing 1 validates the shadow (the access completes when validation is
       done) and, if it passes, leaves the commit pending. Writing 0 withdraws a pending commit. The
       bit clears when the commit takes effect or is refused.
   * - 0x004
     - ``CELL_STATUS``
     - RO
     - [0] commit pending, [1] configured, [2] last commit refused, [3] refused at the swap,
       [7:4] refusal reason, [8] scheduled by another cell
   * - 0x010
     - ``LIMITS``
     - RW
     - [10:0] ``cand_limit``, [27:16] ``cce_limit``
   * - 0x014
     - ``IDENTITY``
     - RW
     - [15:0] C-RNTI, [25:16] ``cell_id``
   * - 0x018
     - ``HASH_D``
     - RW
     - [16:0] *D*
   * - 0x01C, 0x020, 0x024
     - ``HASH_A0`` to ``HASH_A2``
     - RW
     - [16:0] *A*\ :sub:`p` for CORESET *p*
   * - 0x028
     - ``SCHEDULING``
     - RW
     - [2:0] numerology, [6:4] ``n_ci``, [10:8] ``sched_cell``, [12] ``scheduled``
   * - 0x02C
     - ``DELAYS``
     - RW
     - [3:0] ``switch_delay``, [7:4] ``skip_delay``, [11:8] ``fallback_delay``, [31:16]
       ``fallback_timer``
   * - 0x030
     - ``SKIP_DURATIONS``
     - RW
     - [7:0], [15:8], [23:16] ``skip_duration`` 0 to 2, in slots
   * - 0x100 + 0x10·p + 4·w
     - CORESET row *p*, word *w*
     - RW
     - *p* from 0 to 2, layout below
   * - 0x200 + 0x10·k + 4·w
     - Set row *k*, word *w*
     - RW
     - *k* from 0 to 9, layout below

.. list-table:: CORESET row
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [8:0]
     - ``n_cce``, CCEs in the CORESET, 1 to 256
   * - 0
     - [17:16]
     - ``duration`` in symbols, 1 to 3
   * - 0
     - [31]
     - ``enable``
   * - 1
     - [15:0]
     - ``scrambling_id`` for user-specific scrambling
   * - 2, 3
     - all
     - reserved, stored and read back

.. list-table:: Search-space set row
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [13:0]
     - ``symbols``, first-symbol bitmap, bit *s* for symbol *s*
   * - 0
     - [19:16]
     - ``prio``, unique among enabled user-specific sets, 0 is highest
   * - 0
     - [21:20]
     - ``coreset``
   * - 0
     - [22]
     - ``common``, 1 for a common set
   * - 0
     - [23]
     - ``scrambling_class``, 1 for user-specific scrambling
   * - 0
     - [25:24]
     - ``group_mask``, bit *g* for group *g*
   * - 0
     - [31]
     - ``enable``
   * - 1
     - [11:0]
     - ``periodicity`` in slots, 1 to 2560
   * - 1
     - [27:16]
     - ``offset`` in slots, below the periodicity
   * - 2
     - [11:0]
     - ``duration`` in slots, 1 to the periodicity
   * - 2
     - [23:16], [31:24]
     - ``dci_size0`` (not 0) and ``dci_size1`` (0 for none)
   * - 3
     - [19:0]
     - M for *L* = 1, 2, 4, 8, 16 in four bits each from bit 0, each 0 to 8

Each cell *c* also has a counter block at 0x8000 + 0x100·*c*. Every counter is 32 bits, read-only,
wraps, and is updated within 16 cycles of its event.

.. list-table:: Cell counter block, offsets from 0x8000 + 0x100·c
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``TICKS``
     - Accepted ticks of the cell
   * - 0x04
     - ``PLANNED_SLOTS``
     - Plans of the cell, one per tick with at least one set in the plan, counted when the plan
       request is taken and before its parts are decided
   * - 0x08
     - ``KEPT_CANDIDATES``
     - Kept monitored candidates of the cell's carrier, summed over plans and counted when the
       carrier's last part is decided
   * - 0x0C
     - ``JOBS``
     - Jobs accepted by the lanes, counted for the cell of the plan
   * - 0x10
     - ``CE_REQUESTS``
     - CE requests accepted
   * - 0x14
     - ``DROPPED_SETS``
     - Dropped user-specific parts of the cell's carrier, counted when the carrier's last part is
       decided
   * - 0x18
     - ``COMMON_OVERFLOWS``
     - Plans of the cell, as scheduling cell, with a common overflow, counted when the last part of
       the cell's own carrier is decided
   * - 0x1C
     - ``RESULTS_FOUND``
     - Results with ``found`` set, by addressed cell
   * - 0x20
     - ``SWITCHES``
     - Group switches that took effect
   * - 0x24
     - ``SKIPS``
     - Skips that took effect
   * - 0x28
     - ``FALLBACKS``
     - Fallbacks that took effect
   * - 0x2C
     - ``LATE_PLANS``
     - Late plans
   * - 0x40
     - ``CELL_STATE``
     - RO. [0] in group 1, [1] skipping as captured at the cell's latest tick, [15:8] skip count, [31:16] fallback timer
   * - 0x44
     - ``CELL_EVENTS``
     - W1C. [0] common_overflow, [1] set_dropped, [2] level_empty, [3] late_plan
   * - 0x48
     - ``LAST_PLAN``
     - RO. [15:0] kept candidates, [27:16] kept CCEs, [31:28] dropped parts of the cell's carrier
       in the latest plan it took part in
   * - 0x4C
     - ``LAST_PLAN_SLOT``
     - RO. [6:0] slot, [25:16] frame, [30:28] scheduling cell of that plan, [31] set once
       ``LAST_PLAN`` has been written since reset

Commits
-------

Firmware edits a cell's shadow and writes 1 to ``COMMIT``. The write completes once the shadow has
been validated. A shadow that fails validation is refused at once: ``COMMIT`` clears,
``CELL_STATUS`` shows the refusal and its reason, and ``IRQ_STATUS.commit_refused`` is set. A shadow
that passes leaves the commit pending and clears the refusal bits of ``CELL_STATUS``, and from then
on every write to that cell's shadow gets ``pslverr`` until the commit takes effect, is refused or is
withdrawn. A write to ``COMMIT`` with ``pstrb[0]`` clear does nothing. Every write of 1 to a
``COMMIT`` of a cell in the build locks ``EPOCH``, even when the cell already has a pending commit or
the request is refused. ``COMMIT`` itself is not part of the shadow, so it stays writable while a
commit is pending. The refusal bits of ``CELL_STATUS`` also clear when a swap succeeds, and a
withdrawal leaves them as they are.

A pending commit takes effect at the next accepted tick of the cell that finds it pending at
acceptance, unless a withdrawal completes before that tick is planned. The swap waits until no
earlier plan is still reading the tables. The rules that span cells are then checked against the
banks active at that moment. If they pass, the new settings and tables become active, ``COMMIT``
clears, ``CELL_STATUS.configured`` sets, the shadow becomes a copy of the new active bank, and the
tick is planned with the new tables. If they fail, ``COMMIT`` clears, ``CELL_STATUS`` shows the
refusal at the swap, the interrupt is raised, the old tables stay active and the tick is planned
with them. Either way ``COMMIT`` clears before the plan of the carrying tick, or of any later tick,
sends its first job or CE request. APB accesses to the cell wait while the copy runs.

.. list-table:: Validation at the commit request, on the shadow
   :header-rows: 1

   * - Reason
     - Code
     - Refused when
   * - numerology
     - 1
     - numerology above 3
   * - periodicity
     - 2
     - an enabled set has periodicity 0 or above 2560
   * - offset
     - 3
     - an enabled set has offset at or above its periodicity
   * - duration
     - 4
     - an enabled set has duration 0 or above its periodicity
   * - M
     - 5
     - an enabled set has an M above 8
   * - n_cce
     - 6
     - an enabled CORESET has ``n_cce`` of 0 or above 256
   * - limit
     - 7
     - ``cand_limit`` above 1000 or ``cce_limit`` above 2048
   * - symbol
     - 8
     - an enabled set has a first symbol *s* with *s* + ``duration`` of its CORESET above 14. The
       CORESET row's ``duration`` is used also when that CORESET is disabled. A set that names
       CORESET 3 fails rule 13 only.
   * - hash
     - 9
     - *D* below 2, or an *A*\ :sub:`p` at or above *D*
   * - priority
     - 10
     - two enabled user-specific sets share a ``prio``
   * - occasions
     - 11
     - the enabled sets use more than 8 distinct (CORESET, first symbol) pairs
   * - DCI size
     - 12
     - an enabled set has ``dci_size0`` of 0
   * - CORESET
     - 13
     - an enabled set names a disabled CORESET or CORESET 3, or an enabled CORESET has duration 0
   * - variants
     - 15
     - the enabled sets use more than 16 distinct (scrambling class, DCI size) pairs

When several rules fail, the lowest code is reported. At the swap two more rules are checked, against
the cell's new bank and the active banks of the other cells:

.. list-table:: Rules checked at the swap
   :header-rows: 1

   * - Reason
     - Code
     - Refused when
   * - scheduling
     - 14
     - the cell becomes scheduled and its ``sched_cell`` is itself, outside the build, unconfigured or
       itself scheduled, or another configured cell is scheduled by it, or the build has no
       cross-carrier scheduling
   * - variants
     - 15
     - the scheduling group of the cell uses more than 16 distinct variants. The group's variants are
       the scrambling class of the scheduling cell's set *k* paired with the DCI sizes of set *k* of
       every member whose set *k* is enabled, over every *k* where the scheduling cell's set *k* is
       enabled

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB access and planning on the table memory
     - Planning reads first. The APB access waits a few cycles and then completes normally.
   * - Commit request and a tick of the same cell
     - A commit is pending from the cycle in which its ``COMMIT`` write completes, so a tick in that
       cycle carries it and a tick in an earlier cycle does not.
   * - Commit withdrawal and a tick that carries the commit
     - A withdrawal after the carrying tick was accepted stops the swap only if it completes before
       that tick is planned. A later one has no effect. ``COMMIT`` clears in both cases, and for a
       cell that is already configured ``CELL_STATUS`` reads the same after a withdrawal as after a
       successful swap, so only a refusal at the swap shows there.
   * - ``DEADLINE`` write and a plan that completes
     - A plan is judged four to seven cycles after it completes, against the value of that cycle. A
       plan that completes in the setup cycle of the write or later is judged against the new value,
       and one that completes in the three cycles before the setup cycle may be judged against
       either.
   * - ``CELL_ACTIVE`` write and a tick
     - A tick in the completing cycle of the write, or later, samples the new bit. An earlier tick
       samples the old one.
   * - Event and a write of 1 to its bit in ``IRQ_STATUS`` or ``CELL_EVENTS``
     - A bit is set within 16 cycles of its event. A write of 1 clears it only if it was set two or
       more cycles before the write's completing cycle, and a bit set later stays set.
   * - Result and tick of its cell in the same cycle
     - The tick comes first.
   * - Two indications of one kind due at one tick
     - The one accepted last wins.
   * - Switch and fallback due at one tick
     - The switch wins and the fallback is discarded.
   * - Reset during traffic
     - Everything queued or unsent is dropped. Results of older jobs are discarded by epoch once
       firmware has written a new one.
   * - Tick when the queue is full
     - The tick is dropped and counted as a tick error.

Clock enables
-------------

Bit *u* of ``unit_clk_en`` is high in every cycle in which unit *u* is clocked. With ``test_mode``
low a unit is clocked only while it has work or an input is about to arrive. In a slot with no
occasion only the store, for the calendar's row reads, the feedback unit, for its tick
bookkeeping, and the emitter, which answers the feedback unit's id checks and is clocked with it,
run for a few cycles per tick.
