Polar decoder design review
===========================

The architecture plan of the polar decoder was reviewed before any design work by engineers who
had no part in it, working from the requirements and the plan alone. Each row keeps a fault that
they showed with a concrete case, its severity, the fix that is now in the design, and the test or
run that covers it. Test names are entries of ``dv/polar/tests.list`` and
``dv/polar/unit_tests.list``. Rows R1 and R2 were found later, when the RTL was read against the
requirements, rows R3 to R5 when a reviewer who had no part in the fix of R1 worked cases through
it, and rows R6 to R8 on a second read of the same change. They are kept here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - AL 2, one size with A = 40, one RNTI, noise-only LLRs. The last CRC bits come in a run with
       no payload bit between them. Removing each kept child whose CRC bit is wrong always leaves
       its consistent sibling, so some path survives every check and is reported found. The false
       find rate approaches one, and a false find at the first size hides a real DCI at the second.
     - high
     - A CRC check never removes a path. Each path carries a pass flag and an RNTI mask that its
       children inherit, the winner is the passing path of lowest metric, and a decode stops early
       only when no path still passes.
     - ``noise_only`` (20,000 decodes, none found), ``search`` (DCI at the second of two sizes)
   * - D2
     - Job 1 (AL 16) decodes while jobs 2 and 3, both request errors, fill both output entries.
       Job 1 finishes, finds no entry and waits, and the output waits for job 1, so the decoder
       hangs with the response always ready. Sending in arrival order instead breaks request
       order.
     - high
     - The search takes each job's output entry in request order when it takes the job, and
       waits when none is free. A job that needs no decode fills its entry at once and never
       passes an older one.
     - ``order``, with the response always ready and with backpressure
   * - D3
     - Job 1's packet is at beat 100 of 216 when our reset pulses. The source sends the other 116
       beats after the reset, they pair with job 2, and every later request pairs with the
       previous job's packet.
     - high
     - Every beat carries its job id in ``llr_tuser``. A packet pairs with the oldest waiting
       request only when the ids match, and any other packet is discarded through ``tlast`` and
       counted.
     - ``reset_packet``, ``reset_request`` (ten jobs after each must decode), ``pairing``
   * - D4
     - Metrics normalized by subtracting the minimum after each selection keep the best metric at
       0, so the limit never stops a decode and the response's metric means nothing.
     - medium
     - Path metrics are absolute, saturate at 4,095 and are never normalized.
     - ``metric_limit`` (limit just below and at the winner's metric, metrics up to saturation)
   * - D5
     - The noise-only LLRs of the early-stop target had no scale, so the quantizer gain alone
       could move the cycle ratio between about 20% and 100%, and no SNR grid or frame count made
       the fixed-point and early-stop targets decidable.
     - medium
     - A noise-only job is the fixed-point target's channel and quantizer at the Es/N0 of BLER 1%
       with zero signal. The SNR grid, frames per point, interpolation rule and number of
       noise-only jobs are fixed in the test plan before the first run.
     - ``make polar-sweep``, outside CI, with its settings in the test plan
   * - R1
     - The top's ``Cfg`` parameter drove nothing, and every unit read ``PolarCfg`` through package
       constants. A top built with list size 4 and 8 elements per path would still hold eight paths
       of 16 elements, and its ``BUILD`` register would still read 8 and 16. The core could not
       be built at N = 8 or 16 for the proofs either.
     - medium
     - Every unit takes ``Cfg`` and the records that it uses as parameters, and the largest code
       length of the core is a parameter too. The top builds its internal records from its own
       ``Cfg`` with the macros of ``cal_polar_typedef.svh``, and refuses a configuration outside
       the limits of the architecture.
     - ``make lint`` and ``make elab`` of the top at list size 4 with 8 elements per path, two
       sizes, four RNTIs and narrower channel, metric and limit widths (``polar_decoder_l4``), and
       the proofs of ``make formal``, which build the core at small sizes
   * - R2
     - ``prdata`` was a mux from ``paddr``, a path from port to port through the whole register
       decode, with the input and output delays of both ports on it. It was the decoder's worst
       path at synthesis (+174 ps).
     - medium
     - The registers sample the addressed register at the end of the setup phase, so ``prdata``
       and ``pslverr`` leave from flops and ``pready`` from a flop masked by the reset. A transfer
       still takes two cycles.
     - ``polar_regs`` cases of back-to-back reads and writes and of a read in the first cycle after
       reset, and the worst path of the synthesis notes
   * - R3
     - A top with 8-bit channel LLRs and 8-bit internal LLRs, or with a limit as wide as the metric,
       passed the top's configuration check. Only the core's own width check refused it, and that
       check sat in the simulation-only block, so synthesis built a core outside the widths for
       which the specification states the arithmetic.
     - medium
     - The core's own checks of its sizes and widths stand outside the simulation-only block, so
       every flow that builds the core refuses them, and the top checks the fields that the other
       units need. The rules are in the architecture's configuration table.
     - ``make elab`` of both decoder tops, the configuration of ``polar_decoder_l4``, and the
       refusals ``cal_polar_refuse_sizes`` and ``cal_polar_refuse_limit`` of ``make lint``
   * - R4
     - A top built with two sizes and four RNTIs but the shipped ``req_t`` and ``rsp_t`` elaborated
       without a message. The units cut the 128-bit RNTI field to 64 bits, and the request check
       read the RNTI mask of size 0 as the masks of sizes 0 and 1.
     - medium
     - The top compares ``req_t`` and ``rsp_t``, whole and field by field, with the records that
       ``CAL_POLAR_TYPEDEF_PORTS`` builds from its ``Cfg``, and stops elaboration on a difference.
       The lint configuration now changes the sizes, RNTIs and widths too.
     - ``make lint`` and ``make elab`` of ``polar_decoder_l4``, whose records are built by the
       macro, and the refusal ``cal_polar_refuse_records`` of ``make lint``
   * - R5
     - The schedule's operation record defaulted to a plain bit, so the unit did not elaborate on
       its own, unlike every other unit.
     - low
     - The core package holds the shipped operation record as the schedule's default. The core
       still passes its own record.
     - Elaboration of ``cal_polar_sched`` alone with slang and Verilator, run once when the fault
       was fixed. No make target builds the unit alone.
   * - R6
     - The top's comparison of the port records left out ``rsp.sizes_decoded``. A response record
       with two bits there and two more payload bits, under the shipped ``Cfg``, has the shipped
       width and elaborated without a message, and the search then cut the field.
     - low
     - The comparison takes ``sizes_decoded`` too, so it now covers every field whose width
       follows the configuration.
     - The refusal ``cal_polar_refuse_decoded`` of ``make lint``
   * - R7
     - The core and the schedule took their records as type parameters with the shipped records
       as defaults, and nothing compared them with ``Cfg`` and ``LogMaxN``. A core built at list
       size 4 and N = 32 with the default records elaborated without a message, cutting the zero
       map, the RNTIs and the limit. The core also accepted a limit of no bits.
     - low
     - The core compares its three records, whole and in each field whose width follows the
       configuration, with those of ``CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)``, the schedule
       checks the field widths of its operation record, and the core's width check refuses
       ``LimitBits`` below 1.
     - The refusals ``cal_polar_refuse_core_records`` and ``cal_polar_refuse_sched_record`` of
       ``make lint``
   * - R8
     - The penalty adder of ``cal_polar_metric`` holds one row sum or one frozen leaf's value. Both
       at once can reach 16 x (-127) - 127, below what its 12 bits hold, and the metric would then
       fall. Only the order of the schedule's operations keeps them apart, and no check said so.
     - low
     - An assertion states that a row sum and a frozen leaf's value never arrive in the same
       cycle, with the reason.
     - Every core and decoder test, whose runs would fail on the assertion
