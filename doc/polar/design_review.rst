Polar decoder design review
===========================

The architecture plan of the polar decoder was reviewed before any design work by engineers who
had no part in it, working from the requirements and the plan alone. Each row keeps a fault that
they showed with a concrete case, its severity, the fix that is now in the design, and the test or
run that covers it. Test names are entries of ``dv/polar/tests.list`` (bench ``polar_decoder``).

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
