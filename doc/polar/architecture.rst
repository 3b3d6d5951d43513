Polar decoder architecture
==========================

The polar decoder works on one candidate at a time through four stages, each with its own
buffer, so the core can decode back to back. While job n decodes, the packet of job n + 1 is
written into the other job buffer, and the code tables and channel LLRs of the next decode are
prepared in the other table set and channel buffer. The specification is the interface
specification of the polar decoder. This page explains how the units meet it.

.. code-block:: text

    requests ----+
                 v
    LLR packets ->+-------------+  job   +---------------+ descriptor +----------------+
                  | intake      |------->| search and    |----------->| list decoder   |
                  | pairing,    |        | code set-up,  |  tables,   | core, L = 8,   |
                  | checks, two |<-------| rate recovery |  channel   | 16 elements a  |
                  | job buffers | buffer | (two channel  |<-----------| path           |
                  +-------------+ free   |  buffers)     |  outcome   +----------------+
                                         +-------+-------+
    APB4 --> registers, counters, irq            | entry fill
                                                 v
                                         +---------------+
                                         | two response  |--> responses
                                         | entries       |
                                         +---------------+

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Storage
   * - Intake
     - ``cal_polar_intake``, ``cal_polar_req_check``
     - Three FIFOs of two entries, two job buffers of 256 x 64 bits (one-port macros)
   * - Search and code set-up
     - ``cal_polar_search``, ``cal_polar_code_params``, ``cal_polar_setup``
     - Two job slots, two table sets of 512 leaves and 164 roles
   * - Rate recovery
     - ``cal_polar_rate``, ``cal_polar_chan_buffer``
     - Two channel buffers of 512 x 7 bits
   * - List decoder core
     - ``cal_polar_core`` and its units below
     - Path LLR memories, partial sums, metrics and path state
   * - Output and registers
     - ``cal_polar_output``, ``cal_polar_regs``
     - Two response entries, nine counters

Configuration
-------------

The build is set by one record, the parameter ``Cfg`` of ``cal_polar_decoder`` (type
``cal_polar_pkg::cal_polar_cfg_t``, default ``PolarCfg``). The top hands ``Cfg`` to every unit
whose sizes or widths depend on it, and every such unit takes its own widths from it. Package
constants such as ``NumPaths`` or ``SizeIdxW`` describe the shipped build only, for the
testbenches and the model, and no unit reads them.

The records that cross between units have widths that follow the configuration, so they are
built where the configuration is known, by two macros of ``cal_polar_typedef.svh``.
``CAL_POLAR_TYPEDEF_PORTS(cfg)`` declares ``req_t`` and ``rsp_t``, and
``CAL_POLAR_TYPEDEF_INTERNAL(cfg, log_max_n)`` declares ``decode_req_t``, ``decode_rsp_t``,
``code_table_t`` and ``events_t``. The package declares its shipped records with the same macros
from ``PolarCfg``, and the top declares its internal records from its own ``Cfg``. The request
and response stay type parameters of the top, which a user builds with the first macro. Each unit
takes the records that it uses as type parameters with the package records as defaults, so a unit
synthesized alone is the shipped one. The core also takes the largest code length as ``LogMaxN``,
which the top sets to 9, the proofs to 3 and the small core bench to 3 or 4 (4 by default).

Elaboration refuses a configuration outside these values. The core checks its own sizes and
widths (list size, elements per path, RNTIs, and the channel, internal, metric and limit widths
against each other), so it refuses them wherever it is built, and the top checks the rest:

.. list-table::
   :header-rows: 1

   * - Field
     - Shipped
     - Legal
     - Reason
   * - ``ListSize``
     - 8
     - 2, 4 or 8
     - Sizes at which the core is built
   * - ``PePerPath``
     - 16
     - 4, 8 or 16
     - A channel row is made of groups of four LLRs
   * - ``Sizes``
     - 4
     - 1, 2 or 4
     - A power of two, so no size index reads past its array
   * - ``Rntis``
     - 8
     - 2 to 15
     - The core's RNTI index needs a bit, and ``BUILD`` has four bits for the count
   * - ``LlrBits``
     - 8
     - 8
     - A beat carries eight LLRs of one byte
   * - ``ChanBits``
     - 7
     - 2 to ``LlrBits``, below ``IntBits``
     - The clamp of rate recovery, and a channel LLR stays above the most negative internal value
   * - ``IntBits``
     - 8
     - Above ``ChanBits``, at most 15
     - Field of ``BUILD``
   * - ``MetricBits``
     - 12
     - At least ``IntBits`` - 1 + log2(``PePerPath``)
     - A row's penalty fits the metric
   * - ``LimitBits``
     - 11
     - 1 to ``MetricBits`` - 1
     - The metric's largest value is above every limit

The top also refuses ``req_t`` and ``rsp_t`` whose widths, or those of their fields that follow the
configuration, differ from the records that ``CAL_POLAR_TYPEDEF_PORTS`` builds from ``Cfg``. These
checks stand outside any ``ifndef SYNTHESIS``, so synthesis refuses the same builds as simulation.
The core compares its own records with those that ``CAL_POLAR_TYPEDEF_INTERNAL`` builds from
``Cfg`` and ``LogMaxN`` in the same way, and the schedule checks the field widths of its operation
record. ``make lint`` elaborates the builds of ``lint/cal_polar_refusals.sv`` (three sizes, a limit as wide
as the metric, the second configuration's records under the shipped ``Cfg``, and a response whose
``sizes_decoded`` alone differs, and a core and a schedule at N = 32 with the shipped records) and
passes only when each fails with its message.

Lint and elaboration (``make lint``, ``make elab``) also check the top at a second configuration
(``lint/cal_polar_l4_pkg.sv``, wrapper ``lint/cal_polar_decoder_l4.sv``): list size 4, 8 elements
per path, 2 sizes, 4 RNTIs, 6-bit channel LLRs, an 11-bit metric and a 10-bit limit, with its
``req_t`` and ``rsp_t`` built by ``CAL_POLAR_TYPEDEF_PORTS``. The top-level bench also runs this
configuration (``polar_decoder_l4`` in ``dv/polar/tests.list``). Only the shipped build is
synthesized.

Intake
------

``cal_polar_intake`` pairs requests with packets and fills the two job buffers. It keeps three
FIFOs of two entries, all ``cal_fifo``, which move together:

* The request FIFO holds each accepted request, checked on the way in, until the search takes its
  job. ``req_ready`` is its ``in_ready``, so at most two requests are in the intake at once.
* The waiting FIFO holds the job id, the AL and the request-error flag of every request still
  without its packet. Its head is the request that the next packet pairs with, and it pops at that
  packet's ``tlast``.
* The done FIFO holds the status and buffer of every request whose packet has ended. Its head, with
  the head of the request FIFO, is the job offered to the search.

The request checks are a module of their own, ``cal_polar_req_check``, which gives each rule of
the specification a flag. The intake uses it on the way in, and the search uses it again in an
assertion that every good job it takes is well formed.

A packet is classified at its first beat. An id other than the waiting request's makes it a discard,
a matching request error makes it a skip, and otherwise the beats are written. A write packet takes
the lower free job buffer at its first beat. ``llr_tready`` is computed from flops only: a request
must wait, and it must be a request error, have a free buffer, or already be in its packet.

Beats are checked against the AL of the waiting request as they arrive. The beat count check looks
only at the beat index and ``tlast`` (a ``tlast`` before or after the beat ``ceil(E/8) - 1`` fails),
and every beat before it must have ``tkeep`` all ones. The error is sticky until ``tlast``, and
writes stop at the first failed beat. A failed packet gives its buffer back at ``tlast``.

Every accepted beat is registered once before it reaches the RAM, so the port has a flop between
``llr_tdata`` and the macro. The same stage pushes the ended job into the done FIFO, in the cycle of
the last write. A job is therefore offered one cycle after its last word is in the buffer, and rate
recovery can never read a word that is still being written. For example, an AL 1 packet whose
``tlast`` is accepted in cycle 20 is written in cycles 8 to 21 and is offered to the search from
cycle 22.

Each job buffer is one ``cal_ram_1p`` of 256 words of 64 bits (one ``fakeram_256x64``). The intake
muxes its enable, write and address between the registered beat and the ``jb_read`` port of rate
recovery. The search reads only buffers that it owns, so a write and a read of one buffer never meet,
and an assertion checks this. A flop remembers which buffer was read last, and ``jb_rdata`` follows
it until the next read.

The events ``ev_req_error``, ``ev_llr_error`` and ``ev_id_discard`` come from the registered stage.
``ev_job`` is the request handshake itself, so a write to ``JOBS`` in the cycle of an accepted
request wins exactly as the specification says.

Search, code set-up and rate recovery
-------------------------------------

The search takes a job from the intake when it can allocate the job's response entry, so
entries are allocated in request order. A request error or an LLR error fills its entry right away
and takes nothing else. A good job goes into one of two job slots, which hold its
request and, per size, the code parameters. These come from a five-stage pipeline that takes one
size a cycle and computes K, E, n, the rate-matching mode and the two bounds of the pre-frozen
set with shifts, adds and compares, as TS 38.212 sections 5.3.1 and 5.4.1 state them. From the
parameters we also know which sizes need new channel LLRs: the first size to decode, and every
later one whose N or mode differs from the size before it. A job whose sizes are all skipped
fills its entry as not found and gives its job buffer back at once.

A walker prepares the sizes of the oldest job in order, one size ahead of the core. For each
size it starts the set-up into the table set that the core does not hold and, when the size needs
new channel LLRs, a rate recovery into the channel buffer that the core does not read. Otherwise
the size reuses the channel buffer of the size before it. Once both are done the descriptor waits
until the core is free, and it is handed over in the cycle after the previous outcome was taken.
An outcome that finds the DCI ends the job, fills its entry and drops whatever the walker has
prepared for that job, so the walker moves to the next job. A not-found outcome of the last size
to decode ends the job as not found. The job buffer is given back after the job's last rate
recovery, which at AL 4, 8 and 16 is its only one, so the intake can take the next packet while
the job still decodes. A job that ends earlier gives its buffer back at its end, but never while a
rate recovery still reads it.

The set-up reads the reliability sequence from its most reliable end, eight entries a cycle.
Each entry is checked against N and the pre-frozen set (through the inverse of the sub-block
pattern), and the first K free entries set their information leaves. The all-frozen node map is an
AND tree over the inverted leaves, so only the 512 leaves are stored per table set. In parallel
the interleaver pattern streams four entries a cycle, and each entry at or above 164 - K becomes
the role of the next information bit: payload bit Pi(k) below 140, CRC bit Pi(k) - 140 above,
where 140 = 164 - 24 because K = A + 24.

Rate recovery reads one job buffer word of eight soft bits a cycle. Under repetition we read the
copies of each eight code positions back to back (word u, then u + N/8, and so on, up to four
words at AL 16), so an accumulator of 10 bits per lane holds the whole sum, and each channel LLR
is clamped once to -63..63 and written once. Under puncturing and shortening the target buffer is first filled
with 0 or 63 in one cycle, and each word then covers two aligned groups of four positions of the
circular buffer, because N - E is a multiple of four. Each group maps to one aligned group of four
code bits through the sub-block pattern, so a buffer takes at most two group writes a cycle.
The core reads two rows a cycle from either buffer through plain multiplexers. A row holds one
LLR per processing element, 16 in the shipped build.

The storage is all flops: two job slots (request and four size records), two table sets of 512
information leaves and 164 roles of 9 bits, and two channel buffers of 512 LLRs of 7 bits. The
search and rate recovery share one clock gate and report idle only when no slot holds a job and
no parameter pass, set-up, rate recovery, decode or fill is in flight.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Hidden behind
   * - Code parameters of a job, four sizes
     - 9 (four issues and five stages)
     - the previous job's decode
   * - Set-up of one size, from the walker's start
     - at most 71 (64 reads, pipeline and start)
     - the previous size's decode
   * - Rate recovery, from the request to its end
     - ceil(E/8) + 3, so 17 at AL 1 and 219 at AL 16
     - the previous size's decode
   * - Hand-over after an outcome is taken
     - 1
     - not hidden

List decoder core
-----------------

The core (``cal_polar_core``) decodes one size of a job on one shared successive-cancellation
schedule for all eight paths. It takes a descriptor from the search, reads the code tables and
the channel buffer that the descriptor names, and returns an outcome (``decode_rsp_t``) that it
holds until the search takes it. Everything it keeps is in flops: the path LLR memories, the
partial sums, the metrics and the path state.

.. code-block:: text

   descriptor -->+-----------+ rows  +----------------+ operands +---------------------+
   zero heap --->| sched     |------>| issue          |--------->| 8 x cal_polar_pe    |
                 | tree walk |       | memories, chan,|          | 16 elements a path  |
                 +-----------+       | forward, remap |<---------+----+-----------+----+
                                     +-------^--------+  result       |           | leaf LLRs
                                             |                        | zero rows v
                            pointers, psum   |               +--------v--+  +-----------+
                                     +-------+--------+      | metric    |  | select    |
                                     | llr_mem, psum  |<-----| penalties,|<-| (2 cycles)|
                                     +----------------+ list | stops,    |  +-----+-----+
                                                             | winner    |        | new list
                                                             +-----------+  +-----v-----+
                                                                            | paths     |
                                                                            +-----------+

Its units are these.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cal_polar_sched``
     - The tree walk, one row of work per advance
   * - ``cal_polar_pe``
     - 16 processing elements of one path with their operand registers (eight instances)
   * - ``cal_polar_llr_mem``
     - Stage memories of stages 1 to 8, eight physical copies, and the pointers
   * - ``cal_polar_psum``
     - Partial sums of every path
   * - ``cal_polar_metric``
     - Metrics, zero-node penalties, the stop conditions and the winner
   * - ``cal_polar_select``
     - Selection of the new list, two cycles
   * - ``cal_polar_paths``
     - Pass flag, RNTI mask, syndrome and payload of each path

Schedule and pipeline
~~~~~~~~~~~~~~~~~~~~~

``cal_polar_sched`` walks the tree depth first, left child first, and hands out one row of work
at a time: f for a left child, g for a right child, 16 output values a row. A node of stage *s*
writes 2\ :sup:`s-1` values, so it takes one row up to stage 5 and 2\ :sup:`s-5` rows above.
The walk looks up the two children of the current node in the ``zero`` heap (heap index
2\ :sup:`9-s` + *j* for node (s, j)). A zero child is not descended into: its row is computed
only for the penalty. When a node's right child is done, the walk returns to the nearest ancestor
whose right child is still to do, which is the heap index with its trailing ones stripped. The
walk depends on the code alone, so it runs ahead of the datapath.

Every row passes two pipeline stages. In the issue cycle the operands of every live path are
loaded into the operand registers of its processing elements. In the execute cycle the elements
compute min-sum f or g, and the result is written to the child stage of the path's own memory.
The operands come from one of three places:

* the channel buffer for the root, through ``chan_row_a`` and ``chan_row_b``, which are set when
  the row enters the issue stage;
* the stage memory of the node's input, through the path's pointer;
* the executing row, when it is the one being read. Descending through small nodes is then one
  row a cycle with no memory round trip, because each f reads what the previous row computes.

Elements of paths that are not live, and elements above the row's width, keep their operands.

Decision step
~~~~~~~~~~~~~

A row whose child is an information leaf leaves its value of element 0 in the leaf register of
each path. Issue stops, and in the next cycle the leaf LLRs, metrics and live mask go from flops
to ``cal_polar_select``. Its new list comes back two cycles later. In that cycle we update the
metrics, the live mask, the partial sums (copied by parent slot, with the decided bit added), the
LLR memory pointers and ``cal_polar_paths``, and the row after the leaf issues through the new
slots' parents. The parents come from the selection's flops late in that cycle, so they pick
among the rows already read through the old slots' pointers rather than among the pointers. The next node thus starts its execute cycle three cycles after the leaf LLRs are
ready. The role of the bit is registered from ``role[k]`` before the selection starts and held
until the update.

The cycle after an update checks the stops on the state it left: a CRC stop when no live path
passes, otherwise a metric stop when the limit is not 0 and every live metric is above it. A stop
flushes the pipeline and returns ``stop_bit`` = *k*.

Lazy copy
~~~~~~~~~

Every stage has eight physical memories, one per slot, and every path has a pointer per stage.
A new path copies its parent's pointers, and a write always goes to the path's own memory and
points the stage back at it. All live paths write a stage in the same rows, so a memory that two
paths share is never overwritten while one of them still reads it. ``cal_polar_llr_mem`` checks
this in simulation: each memory counts its writes per stage, each path keeps the count it last
saw, and a read through a pointer whose memory was written since then fails an assertion.

Partial sums
~~~~~~~~~~~~

Each path keeps the partial sum of the current node of every stage, 511 bits in all. A decided
bit u at leaf *i* is added into every stage at once: bit *m* of stage *c* takes u when *m* has no
bit outside *i* mod 2\ :sup:`c` (the row *i* of the polar transform). A stage is cleared when a
left child of that stage is entered, so a g reads the finished sum of its left child. Zero nodes
contribute nothing.

Zero nodes and metrics
~~~~~~~~~~~~~~~~~~~~~~

The penalty of a zero row is summed in a short pipeline: the negative values are picked in the
execute cycle, the row is summed in the next cycle, and the saturating add to the 12-bit metric in the
one after. A frozen leaf (one value) skips the tree and reaches the metric one cycle after its
execute cycle, which the g that follows it needs. The selection starts only when no penalty is in
flight.

At the end the winner is found in two cycles (four pairs to two, then the last compare, the lower
slot winning ties), and its payload and RNTI index are read from ``cal_polar_paths``.

Cycle budget
~~~~~~~~~~~~

For N = 512 and K = 164 (AL 16, A = 140) the schedule has 548 rows, and every information bit
adds three cycles of decision step.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - f, g and zero rows
     - 548
   * - Decision steps, 3 x 164
     - 492
   * - Start (descriptor to first execute) and end (penalties, winner, outcome)
     - 7
   * - Handshake to ``out_valid``
     - 1,047

The count is the core's unit testbench figure for a clean codeword (``make test``, test
``polar_core throughput``), 6.38 cycles per information bit. It is below the core's share of
target 1, about 1,150 cycles. A decode that stops early ends a few cycles after the decision step
that stopped it.

Start and outcome
~~~~~~~~~~~~~~~~~

``dec_ready`` is high only when no decode runs and no outcome waits. ``idle`` also waits until
no step is inside the selection and no penalty is in flight, so nothing is frozen halfway when the
clock gate closes. The core copies what it needs of the descriptor at the handshake, because the search may change it
afterwards. The code tables and the channel buffer are read in place until the outcome is taken.
The first row executes three cycles after the handshake, and the outcome follows the last row by
about five cycles: the end marker, the last penalty, two cycles of winner and the payload
register.

Output entries
--------------

``cal_polar_output`` holds the two response entries in a ring. The allocation pointer hands out
the entries in turn and ``alloc_ready`` is high while the entry under it is free. The search may
fill an entry in the cycle that allocates it. The send pointer offers the oldest entry once it is
filled, so a request error allocated after a decoding job waits behind it. The entries and their
responses are flops on the free clock, and ``rsp`` is the entry under the send pointer, stable until
it is taken.

Registers
---------

``cal_polar_regs`` decodes the 12-bit address in the setup phase and registers the read value and
the error flag at its end, so ``prdata`` and ``pslverr`` come from flops that no port reaches
through logic. ``pready`` comes from a flop too, and the top masks it with the reset. The flop behind ``pready`` is set by that sample and marks the next
cycle as the completing one. An access phase that finds it clear, because its setup phase fell in
reset, samples in its first cycle and completes in the next. A write acts at the end of its
completing cycle. Counter writes take priority over the events of that cycle,
and an ``IRQ_STATUS`` set is ORed in after the clear. The events come late in the cycle (``JOBS``
counts the request handshake itself), so a counter adds its event (``sizes_skipped`` can add up to
4) to its low three bits only. The upper 29 bits and their increment are computed from the counter
alone, and the carry of the low sum chooses between them, or saturates the counter when the upper
bits are all ones.

Clock gating
------------

The intake, the search with rate recovery, and the core each run on their own ``cal_clock_gate``.
The registers and the output entries run on the free clock. The enables are combinational and
reach the gate latch, which is open while the clock is low, so an input valid in a cycle clocks the
unit at the end of that cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Enable
   * - Intake
     - not idle, ``req_valid``, ``llr_tvalid``, ``jb_read``, ``release_valid`` or reset
   * - Search and rate recovery
     - search or rate recovery not idle, ``job_valid``, the core's ``out_valid`` or reset
   * - Core
     - not idle, ``dec_valid`` or reset

The enable terms use the raw outputs of the other units. A stopped unit is idle and drives no
valid, so the raw and masked values agree. Masked terms would also make a loop, because the intake
enable would depend on the search enable through ``jb_read`` and the search enable on the intake
enable through ``job_valid``. Every valid and ready that crosses between domains, and every event
pulse, is masked with the enable of the unit that drives it. A job and the registered intake events
imply a busy intake, so they are masked with the intake's busy term alone (its idle output
inverted), which keeps ``req_valid`` and ``llr_tvalid`` off the paths into the search and into
every counter but ``JOBS``, which counts the request handshake itself. ``req_ready``, ``llr_tready``, ``rsp_valid`` and ``pready`` are also held low while
``rst_n`` or the synchronized reset is low.

Every gated unit is also clocked while the synchronized reset is low, so ``unit_clk_en`` reads
``3'b111`` during reset. In silicon the asynchronous reset alone clears the flops. A simulation that
starts from random state, however, can begin with the synchronized reset already low, so the reset
never falls and only a clock edge applies it. Without the clock, a unit whose gate stayed closed
would come out of reset with its random state (a phantom job in the intake, for example). ``unit_clk_en`` is the
three enables ORed with ``test_mode``.

``STATUS.idle`` is the AND of the idle outputs of the four units and of the output entries, and
``STATUS`` core busy is the core's idle output inverted.
