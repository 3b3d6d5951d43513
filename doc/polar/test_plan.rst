Polar decoder test plan
=======================

The decoder is verified at the top level by ``tb_polar_decoder``, a module-based testbench that
drives ``cal_polar_decoder`` through its ports only. Its tests are the ``polar_decoder`` lines of
``dv/polar/tests.list``. The registers have a bench of their own (``polar_regs`` in
``dv/polar/unit_tests.list``), described after the cover points. The core has its own bench
(``polar_core``), which this page does not describe.

Every expected value comes from the reference model ``cal_polar_ref_pkg``, which is written from
the interface specification, or from the specification directly. The model's ``ref_job`` gives
the response and the counter increments of a job from its request, its soft bits and whether its
packet is well formed. The testbench also applies the search rules of the specification itself to
the model's per-size decode (``ref_code``, ``ref_rate_recover``, ``ref_decode``) and fails the
test where the two disagree, so a fault in the model's search is caught too.

Targets
-------

Two decoders, one for each decode lane of the planner, must keep up with 80 blind decodes in a
slot of 53,125 cycles. The tests below measure these four targets.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Target
     - Name
     - Figure
   * - 1
     - Throughput and latency
     - Back-to-back worst-case jobs (AL 16, one size with A = 140, a clean codeword, response always
       ready) take at most 1,328 cycles each on average over 50 jobs. One such job on an idle
       decoder, its request accepted before its first LLR beat, answers within 1,600 cycles of its
       last LLR beat.
   * - 2
     - Exactness
     - Over 20,000 random jobs every response equals the model's, every clean codeword of the
       independent encoders decodes to its payload and RNTI, and 20,000 noise-only single-RNTI
       decodes find no DCI.
   * - 3
     - Fixed-point loss
     - In AWGN with QPSK LLRs, at most 0.25 dB worse at BLER 1% than the same algorithm in
       floating point without saturation, for A = 40 at AL 2 and A = 140 at AL 8.
   * - 4
     - Early stop
     - On noise-only jobs of those two codes, with a metric limit that costs at most 0.1 dB at
       BLER 1%, the core spends at most 60% of the cycles that it spends with the limit off.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``tb_polar_decoder.sv``
     - Clock (2.353 ns), DUT, port rules, watchdog and verdict
   * - ``tb_polar_decoder_tests.svh``
     - The tests, one task each, picked by ``+TEST=``
   * - ``tb_polar_decoder_config.svh``
     - ``config_edges``, written from the configuration, for both builds of the bench
   * - ``tb_polar_decoder_tasks.svh``
     - Reset, APB helpers, counter checks, job building
   * - ``tb_polar_decoder_model.svh``
     - Calls into the reference model, with the cross-check of its search
   * - ``cal_polar_tb_pkg.sv``
     - Job record, packet builder with the LLR faults, Gaussian noise
   * - ``cal_polar_tb_apb.sv``
     - APB4 manager, random ``pstrb`` and ``pprot``, and the register timing monitor. A transfer
       can be kept through a reset.
   * - ``cal_polar_tb_req.sv``
     - Request driver with random gaps
   * - ``cal_polar_tb_llr.sv``
     - LLR packet source with random gaps. An offered beat holds through a reset.
   * - ``cal_polar_tb_rsp.sv``
     - Response sink with random backpressure. It checks that a response holds until taken.
   * - ``cal_polar_tb_scoreboard.sv``
     - Expected responses in request order, counter sums, core cycles per job

A job is a request, its soft bits and a packet built from them. The scoreboard holds the jobs in
request order and compares every response, field by field, with the model's. At the end of a test
the testbench waits until every job is answered and ``STATUS.idle`` reads 1, and then compares
every counter with the sum of the model's increments over the responses seen since the last reset
or counter clear. Packets discarded by id are added by the test that sends them.

These rules are checked in every test:

- a response holds, with ``rsp`` stable, until ``rsp_ready`` is seen;
- while ``rst_n`` or its synchronized copy is low, ``req_ready``, ``llr_tready``, ``rsp_valid`` and
  ``pready`` are low (the synchronized copy rises at the second rising edge after the pin, or
  with the pin in test mode);
- after the first reset no control output is unknown;
- ``pready`` is high in every access cycle outside reset and low in every other cycle, except
  that an access phase that reaches the first cycle after reset waits there for one cycle, and
  ``prdata`` and ``pslverr`` are 0 outside the cycle that completes a transfer (``prdata`` also
  on a write and on an error);
- no response arrives with no job waiting, and none is missing at the end;
- ``irq`` is low while ``IRQ_ENABLE`` is 0, and high while an enabled ``IRQ_STATUS`` bit is known
  to be set, which is the case after an error response whose request was accepted no earlier
  than the last write clearing that bit;
- a read of ``STATUS`` with idle set finds every request accepted before its setup cycle
  answered, a response taken in that cycle counting as answered.

Every test starts with a reset and runs under a cycle watchdog that fails it (``+WATCHDOG=``
overrides the bound). The DUT starts from a random state (``SIM_RANDOM_START``), so the power-on
reset falls before the first rising edge. A test passes when it ends with ``N passed, 0 failed``
and no assertion of the design has failed. ``+TRACE`` prints every accepted request, last beat,
response and change of ``unit_clk_en`` with its cycle.

Stimulus
--------

Clean codewords come from the model's encoder (``ref_encode``), sent as soft bits of one
amplitude. Noisy soft bits are either that amplitude with Gaussian noise in LLR steps, or the
model's QPSK channel and quantizer (``ref_channel``) at a given Es/N0 and gain. A noise-only job
is the model's channel with zero amplitude. Packets are built from the soft bits. Bytes past E
carry random data with their keep bits low, and the faults below change the beats:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Fault
     - Packet
   * - short
     - one or two beats fewer, ``tkeep`` all ones on the new last beat
   * - long
     - one beat more
   * - keep, mid-packet
     - a random ``tkeep`` other than all ones on a beat before the last
   * - keep, last beat
     - a wrong ``tkeep`` on the last beat, ``8'hFF`` for AL 1

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it does
   * - ``al_sizes``
     - Clean single-size jobs at every AL with A = 12 and A = 140 (AL 1 at 140 is skipped), AL 1
       at A = 23 and 24 (puncturing to shortening), 84 (K = E) and 85 (skipped), and AL 2 at
       A = 70 and 71. It also checks the model's N and rate matching against the
       specification's table for every AL and A, and its CRC columns against the
       specification's examples.
   * - ``req_errors``
     - A = 11 and 141, ``al_log2`` 5 to 7, ``num_sizes`` 0 and 5 to 7, and an empty mask of a used
       size, each followed by a good job. An empty mask past ``num_sizes`` is no error.
       ``IRQ_STATUS`` reads 1.
   * - ``search``
     - A DCI at the first of two sizes (the second not decoded, ``DECODES`` counts one) and at the
       second, a skipped size ahead of the DCI, a DCI under RNTI index 5 with and without bit 5 in
       the mask, two equal RNTIs at indices 3 and 6 (index 3 answers), and a job with every size
       skipped.
   * - ``llr_errors``
     - Short, long, keep mid-packet and keep on the last beat, and at AL 1 short and a last beat
       of ``8'hFF``, each followed by a good job. ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``irq``.
   * - ``pairing``
     - A foreign packet ahead of the waiting request's own, two foreign packets of other lengths,
       a packet that arrives 600 cycles before its request (it must wait), and jobs with random
       gaps on both streams.
   * - ``order``
     - An AL 16 decoding job followed by two request errors and a job with every size skipped,
       once with ``rsp_ready`` always high and once with 30% ready. All four answer in order.
   * - ``reset_packet``
     - Reset at beat 100 of an AL 16 packet. The source sends the other 116 beats after it (old
       id), then ten jobs that must all decode. ``ID_DISCARDS`` reads 1.
   * - ``reset_request``
     - Reset with a request accepted and its packet not started. The packet follows (old id),
       then ten jobs that must all decode.
   * - ``reset_decode``
     - Reset 200 cycles into an AL 16 decode. No response may follow for it, then ten jobs.
   * - ``reset_first_cycle``
     - Three times: a request offered so that the first cycle after the synchronized reset takes
       it, and an APB read of ``ID`` whose setup phase is that cycle. Then twice a read of
       ``IRQ_ENABLE`` kept through a reset, set up in reset and cut in its access phase. It must
       wait one cycle in the first cycle after reset and read 0 in the second.
   * - ``registers``
     - ``ID``, ``BUILD``, reset values, ``pslverr`` on read-only and unlisted addresses,
       ``IRQ_ENABLE`` width, W1C of ``IRQ_STATUS`` and ``irq`` with each enable, counters and
       clear by write, ``STATUS`` with a response held, and writes of ``IRQ_STATUS`` and ``JOBS``
       swept across the acceptance of a request error (see below). Transfers run back to back
       wherever the test issues them in a row, and some must.
   * - ``metric_limit``
     - Limit just below and at the winner's metric of a codeword with 1, 3 and 8 inverted low
       code bits (not found, then found), and codewords whose metric reaches 3,906, 4,032 and,
       with 66 and 90 inverted bits, 4,095, each with the limit off and at 2,047.
   * - ``idle_clock``
     - 10,000 cycles after reset with no request and 40 APB reads. Every ``unit_clk_en`` bit
       stays low.
   * - ``test_mode``
     - Jobs with ``test_mode`` high, through a second reset. Every ``unit_clk_en`` bit stays high
       outside reset.
   * - ``reset_random``
     - Random jobs as in ``random``, with a reset of 1 to 6 cycles after about one job in 25, at
       a random cycle up to 1,500 cycles later. The sources are reset with the decoder, and a read
       of ``JOBS`` set up in the first cycle after each reset must return 0. Ten clean jobs follow
       the last reset and must all decode.
   * - ``clean_set``
     - The 589 clean codewords of ``dv/polar/tests/cases/clean_codewords.txt``, made by an
       independent implementation of the chain, sent at amplitude 40 under a random RNTI slot
       among random RNTIs. Every response must carry the file's payload and that slot, which ties
       the decoder to the independent encoder and not only to the model. The 92 punctured and
       shortened codewords of ``dv/polar/tests/cases/sionna_codewords.txt`` (sionna-no-rt 2.2.0)
       follow under the same checks.
   * - ``four_sizes``
     - Jobs of four sizes. The DCI is at the last size at AL 1 (every size punctured) and AL 8,
       and at the second at AL 2 (every size shortened) and AL 16, so rate recovery serves every
       size of the job. At AL 1 and 2 the DCI is also at the last or second size behind sizes of
       another mode, and one AL 1 size is skipped. An AL 4 job of noise decodes all four sizes.
   * - ``select_tie``
     - Jobs of zero soft bits at every AL (punctured sizes at AL 1 and 2), in which every LLR of
       the tree and every metric is 0. From information bit 3 on, all 16 candidates tie and the
       kept eight are the first eight by candidate index. The model must reach information bit 3
       before its CRC stop. Clean codewords at amplitude 1 at AL 2 and 8 follow.
   * - ``metric_stops``
     - For each sweep code, the first signal frame (at -1.5 dB for A = 40 and -3.2 dB for
       A = 140) that is found and whose last list holds a failed path with a lower metric than
       the winner. It is sent with the limit off, with the limit one below the winner's metric and
       at that failed path's metric (the model must stop at the winner, after the last bit), and
       with the limit one below the lowest metric of the list at the middle information bit (the
       model must stop by that bit). The lowest metrics come from the model's trace.
   * - ``job_buffers``
     - Six AL 16 jobs queued at once. A packet must be held, with its request accepted and
       waiting, for at least 100 cycles in a row, which by the specification means that both job
       buffers are taken. ``llr_tready`` must not fall inside a packet.
   * - ``entries_full``
     - Twelve short jobs, a request error and a job with every size skipped among them, with
       ``rsp_ready`` low. ``req_ready`` must stay low for 1,000 cycles, no response may be taken,
       and ``STATUS`` must read not idle with a response valid. Then the sink takes everything in
       order.
   * - ``found_next_prepared``
     - A DCI at AL 1 and A = 12, the smallest N and K, while the next size of its job is prepared
       with a set-up that reads the whole reliability sequence (A = 84, where K = E) and a new
       rate recovery, since its mode is shortening. The same case runs behind two skipped sizes,
       behind an earlier size and behind an AL 2 job, and at AL 2 with A = 140 next. Each found
       outcome must drop the prepared size, so ``DECODES`` counts no size after the DCI.
   * - ``target1``
     - Target 1, below.
   * - ``random``
     - Random jobs against the model, below. ``+JOBS=`` sets the count of a line.
   * - ``noise_only``
     - Noise-only single-RNTI decodes, below. ``+JOBS=``, ``+LIMIT=``, ``+ESN0=``, ``+GAIN=``,
       ``+AL=`` and ``+A=`` set the run.
   * - ``early_stop``
     - Core cycles of noise-only sweep frames with the limit off and on, below.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

``target1`` sends 50 worst-case jobs (AL 16, one size with A = 140, clean codeword, response
always ready) with every request and packet queued ahead, so the decoder never waits on input.
The figure is the cycle of the 50th response minus the cycle at which the first request was
accepted, over 50. It must be at most 1,328 cycles. Set-up and rate recovery of the next job must
hide behind the current decode, so the core must be clocked (``unit_clk_en`` bit 2) in at least 95%
of the cycles of that run. Then one such job runs on the idle decoder,
its request accepted before the first LLR beat is offered. The latency is the first cycle of
``rsp_valid`` minus the cycle of the last LLR beat, and it must be at most 1,600 cycles. The log
gives both figures, the cycles per information bit (over K = 164) and the core cycles of the
single job.

Random jobs
~~~~~~~~~~~

Each job draws its AL, 1 to 4 distinct sizes with A from 12 to 140 (sizes with K > E occur
naturally at AL 1), a random RNTI set with equal values in one job in eight, random masks, and a
metric limit in one job in three. The soft bits are a clean codeword, a codeword with Gaussian
noise, the model's channel at Es/N0 from -4 to 4 dB, or the model's channel with noise alone, a
quarter each. The DCI sits at a random decodable size under a random RNTI, which is in the size's
mask three times in four. A request error goes into 3% of the jobs and a packet fault into
another 3%, and 2% of the jobs are preceded by a foreign packet. Both streams have random gaps
and the sink random backpressure, and the pace changes every 500 jobs. Every 200 to 2,200
cycles an APB access writes ``IRQ_ENABLE``, clears ``IRQ_STATUS`` bits or reads ``STATUS``, for the
port monitor above. The log gives the number
of jobs, found, not found, request errors, LLR errors, id discards, sizes skipped and decodes.
The 20,000 jobs of target 2 are 20 lines of 1,000 with different seeds.

Noise-only decodes
~~~~~~~~~~~~~~~~~~

``noise_only`` sends noise-only single-RNTI jobs one at a time at a random AL and A (one size,
limit 0 unless ``+LIMIT=``), through the model's channel at 0 dB and gain 4 unless set. No job may
be found (fault D1 of the design review). The log gives the count, the decodes ended by a CRC
stop and by a metric stop, and the core cycles per decode (cycles with ``unit_clk_en`` bit 2
high) in all and per AL. Twenty lines of 1,000 make the 20,000 decodes of target 2.

Early stop on the RTL
~~~~~~~~~~~~~~~~~~~~~

``early_stop`` rebuilds the first 200 noise-only frames of a sweep code with the sweep's own
generator (``ref_sweep_frame``), at the Es/N0 and with the limit of the code's ``chosen`` line of
the sweep, kept in ``dv/polar/tests/cases/early_stop_chosen.txt``. It decodes them one at a time
with the limit off, then again with the limit, and counts core cycles (``unit_clk_en`` bit 2 high)
for each pass. The test fails when the file has no chosen limit for the code, or when the cycles
with the limit are above 60% of those without it (target 4). Code 0 is A = 40 at AL 2 and code 1
is A = 140 at AL 8. ``sweep_frames`` runs the first 100 signal frames of each code at the same
Es/N0, with the limit off and with the chosen limit, so the RTL decodes a subset of the sweep's
own frames and every response is compared with the model.

Writes and events in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification fixes the outcome of a counter write and a counted event in one cycle, and of
an ``IRQ_STATUS`` write and an error event of the same bit. The testbench cannot see the cycle of
an event, only that it comes no earlier than the acceptance of its request. ``registers`` therefore
moves a write across the acceptance of a request error, from four cycles before to four after,
once for ``IRQ_STATUS`` bit 0 and once for ``JOBS``. Bit 0 must read set whenever the write
completes no later than the acceptance, and ``JOBS`` must read 1 whenever the write completes
before it. The log gives the outcome at every offset, including the offset at which the write and
the acceptance share a cycle.

Second configuration
~~~~~~~~~~~~~~~~~~~~

The same bench, built with ``CAL_POLAR_CFG_L4`` defined (``dv/polar/polar_decoder_l4.f``), runs the
decoder at the second configuration of ``lint/cal_polar_l4_pkg.sv`` as ``tb_polar_decoder_l4``,
and the model decodes with that configuration's list size, clamps, sizes and RNTIs. Its lines in
``dv/polar/tests.list`` are ``registers`` (``BUILD`` reads the configuration back),
``metric_limit``, ``select_tie``, ``clean_set``, ``req_errors``, ``config_edges`` and three
``random`` lines of 300 jobs. ``config_edges`` (``tb_polar_decoder_config.svh``), which also runs
on the shipped build, is written from the configuration: a DCI at the last size under the last
RNTI, one size more than the build holds, equal first and last RNTIs, the largest limit just at
and just above a winner's metric, metrics just below and past the clamp, and sweep frames whose
outcome at the build's list size differs from that at half and at twice the size. The other
directed tests are written around the shipped sizes and do not run at this configuration, and
coverage is taken from the shipped build only.

Cover points
------------

Each point has the test meant to reach it, named first, and other tests that reach it as well.
Where the designers put a cover property on the state in the RTL, its label is given, and the
first test named is the one that must hit it.

.. list-table::
   :header-rows: 1
   :widths: 32 24 44

   * - Point
     - RTL label
     - Tests that reach it
   * - Every AL
     -
     - ``al_sizes``, ``select_tie``, ``random``
   * - Repetition
     - ``cov_mode_repetition``
     - ``al_sizes`` (AL 8 and 16), ``four_sizes``
   * - Puncturing
     - ``cov_mode_puncturing``
     - ``al_sizes`` (AL 4, AL 1 at A = 23), ``four_sizes``
   * - Shortening
     - ``cov_mode_shortening``
     - ``al_sizes`` (AL 1 at A = 24, AL 2 at A = 71), ``four_sizes``
   * - K = E
     -
     - ``al_sizes`` (AL 1, A = 84)
   * - CRC stop
     - ``cov_crc_stop``
     - ``search`` (DCI at the second size), ``noise_only``, ``random``
   * - Metric stop before the last bit
     - ``cov_metric_stop_run``
     - ``metric_stops`` (limit below the middle bit's lowest metric), ``metric_limit`` (limit
       2,047 at saturation), ``early_stop``, ``random``
   * - Metric stop at the winner, after the last bit
     - ``cov_metric_stop_winner``
     - ``metric_stops`` (limit between a failed path's metric and the winner's)
   * - A size skipped
     - ``cov_size_skipped``
     - ``search``, ``al_sizes``, ``four_sizes``, ``order``, ``random``
   * - A DCI found at the second size
     - ``cov_found_second_size``
     - ``four_sizes``, ``search``, ``random``
   * - A DCI found at the last of four sizes
     - ``cov_found_last_of_four``
     - ``four_sizes``
   * - Rate recovery reused across the sizes of a job
     - ``cov_rate_reused``
     - ``four_sizes``
   * - A tie at the eighth place of the selection
     - ``cov_select_tie_last``
     - ``select_tie``, ``metric_limit`` (66 and 90 inverted bits, every candidate at 4,095)
   * - A saturated metric
     - ``cov_metric_saturated``
     - ``metric_limit``
   * - Lowest of equal RNTIs
     -
     - ``search``, ``random``
   * - Request error: AL, number of sizes, A, empty mask
     - ``cov_req_error_al``, ``cov_req_error_sizes``, ``cov_req_error_a``, ``cov_req_error_mask``
     - ``req_errors`` (each rule alone), ``random``
   * - LLR error: beat count, ``tkeep``
     - ``cov_llr_error_beats``, ``cov_llr_error_keep``
     - ``llr_errors`` (each rule alone), ``random``
   * - Packet discarded by id
     - ``cov_id_discard``
     - ``pairing``, ``reset_packet``, ``reset_request``, ``random``
   * - Packet ahead of its request
     -
     - ``pairing``, ``reset_packet``
   * - Both job buffers taken, with ``llr_tready`` low
     - ``cov_job_buffers_full``
     - ``job_buffers``
   * - Both response entries full under backpressure
     - ``cov_entries_full``
     - ``entries_full``
   * - Reset in mid-packet
     -
     - ``reset_packet``, ``reset_random``
   * - Reset with a request waiting
     -
     - ``reset_request``, ``reset_random``
   * - Reset in mid-decode
     -
     - ``reset_decode``, ``reset_random``
   * - Transfers in the first cycle after reset
     -
     - ``reset_first_cycle``, ``reset_random``
   * - An APB transfer kept through reset
     -
     - ``reset_first_cycle``

Register bench
--------------

``tb_polar_regs`` drives ``cal_polar_regs`` alone, with the event record and the status inputs as
the decoder's units would drive them. Its APB task starts the next setup phase in the cycle after
a completing one, so accesses issued in a row run back to back. A monitor checks the register
timing of the specification in every cycle after the first reset, as the top-level monitor does,
with the register's reset input standing for the synchronized reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it does
   * - ``access``
     - ``ID``, ``BUILD``, ``STATUS``, reset values, unlisted and unaligned addresses, writes to
       read-only registers and the two bits of ``IRQ_ENABLE``
   * - ``events``
     - Counting, the level interrupt, and writes that meet an event in their access cycle
   * - ``saturate``
     - Counters preset near the top through the hierarchy, then saturation and clearing
   * - ``reset``
     - Reset in an access phase with events during reset, then an access in the first cycle
   * - ``back_to_back``
     - Write then read of ``IRQ_ENABLE`` and of ``JOBS``, reads of two registers with an unlisted
       address and a read-only write among them, read, write and read of ``IRQ_ENABLE``, and
       reads of ``JOBS`` and ``IRQ_STATUS`` with events in the setup or access cycle of the read
       before or of the read itself. A read must count the events up to the cycle before its
       setup cycle and no later one. ``STATUS`` changed in an access cycle must read its old
       value. Then every unlisted address of the 12-bit space is read and written, each with
       ``pslverr`` and no effect. At least 20 transfers must follow another with no idle cycle.
   * - ``first_cycle``
     - Eight resets in a stream of back-to-back transfers, at a random point of a setup cycle, of
       an access cycle, or before a transfer. In the first four the transfer is dropped and the
       next one is set up in the first cycle after reset, with no wait state, reading 0 from
       ``IRQ_ENABLE`` or ``JOBS``. In the last four the transfer is kept through the reset, waits
       exactly one cycle and completes. A kept write of ``IRQ_ENABLE`` must take effect.

Fixed-point loss and early stop
-------------------------------

Targets 3 and 4 are measured on the reference model (``dv/polar/model/cal_polar_ref_pkg.sv``) by
``make polar-sweep``, which runs ``dv/polar/sweep/run_sweep.sh`` outside CI and writes
``build/polar_sweep/results.txt``. The fixed-point model is the bit-exact algorithm of the interface
specification. The floating-point model runs the same decoder with real LLRs and real metrics:
rate recovery adds soft bits without a clamp, shortened code bits get an LLR of 10\ :sup:`9`, g()
does not saturate and metrics do not clamp. The settings below were fixed before the first full
run. Only the list of candidate limits changed after a trial of the script at 1/100 of the
frames, from ten hand-picked values to the finer list given below.

Codes and frames
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - A
     - AL
     - E
     - K
     - N
     - Rate matching
   * - 0
     - 40
     - 2
     - 216
     - 64
     - 256
     - puncturing
   * - 1
     - 140
     - 8
     - 864
     - 164
     - 512
     - repetition

Every frame carries a random payload, one RNTI (``16'h4A3C``, mask bit 0 only) and no metric limit
unless stated. Frame *f* of a code is drawn from a seed made of the code and *f* alone, so every
grid point sees the same payloads and the same normalized noise, and the fixed-point and
floating-point models decode the same received values. The generator is a 64-bit mixer of the
model's own (``ref_rand64``), not ``$urandom``, so the top-level bench can rebuild exactly the same
frames in any simulator with ``ref_sweep_frame``. The unit test ``polar_model sweep_frames`` holds
known sums of the first frames, and they were seen equal in the simulator and in Verilator. A block
error is a decode that does not end found with the payload that was sent.

Channel and quantizer
~~~~~~~~~~~~~~~~~~~~~

Each coded bit e\ :sub:`k` goes on one real dimension of a QPSK symbol with amplitude +1 for a 0
and -1 for a 1, and real Gaussian noise of variance sigma\ :sup:`2` is added per dimension
(Box-Muller draws). A QPSK symbol then has Es = 2 and N0 = 2 sigma\ :sup:`2`, so Es/N0 = 1 /
sigma\ :sup:`2`. The exact LLR of a received value *r* is L = 2r / sigma\ :sup:`2`, which the
floating-point model takes as it is. The soft bit at the decoder's port is
q = clamp(round(G x L), -127, 127) with G = 4, rounding halves away from zero. A noise-only job
uses the same channel and quantizer with the signal amplitude set to 0.

Grid, frames and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Es/N0 grid
     - from -6.00 dB in steps of 0.25 dB, up to +6.00 dB at most. A code's run stops after the
       first point at which the fixed-point BLER without a limit and the floating-point BLER are
       both below 0.2%.
   * - Frames per point
     - until both the fixed-point and the floating-point model have 100 block errors, or 20,000
       frames
   * - BLER of a point without errors
     - 0.5 / frames
   * - Es/N0 at BLER 1%
     - between the first two neighbouring grid points whose BLER is at least 1% and then below
       1%, with log10(BLER) linear in dB
   * - Noise-only jobs
     - 2,000 per code, at the fixed-point Es/N0 of BLER 1% (as interpolated, not rounded to the
       grid)

Target 3 is met for a code when its fixed-point Es/N0 at BLER 1% is at most 0.25 dB above the
floating-point one.

Metric limit and early stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate limits are every multiple of 16 from 16 to 2,032. Because both stops are exact, a
decode with limit *L* is found exactly when the decode without a limit is found with a winner's
metric of at most *L*, so every candidate's BLER curve comes from the same frames as the
fixed-point curve. The cost of a candidate is its Es/N0 at BLER 1% less that of the fixed-point
model without a limit. Of the candidates that cost at most 0.1 dB, the one with the largest saving
on the noise-only jobs (the lowest work ratio below) is chosen.

The model cannot count core cycles, so it counts tree steps as a proxy. The f() or g() pass of a
node of 2\ :sup:`s` leaves counts ceil(2\ :sup:`s-1` / 16) steps, a zero node
ceil(2\ :sup:`s` / 16) and a decision step 3, in the spirit of 16 processing elements per path
and a three-cycle selection. The work ratio of a limit is the total tree steps of the noise-only
jobs with the limit over the total without it (the CRC stop is active in both). A metric stop
fires after the first decision step at which the lowest metric of the list is above the limit,
so the work of every candidate is read off the trace of one decode without a limit. Real decodes
with the limit check that trace on the first 200 noise-only jobs at every eighth candidate, and
any difference in outcome or steps fails the run.

Target 4 is met for a code when the chosen limit's work ratio is at most 60%. The proxy is no
core-cycle figure: the top-level testbench runs a subset of the same noise-only jobs on the RTL,
with the limit and Es/N0 of the sweep's ``chosen`` lines, and measures core
cycles from ``unit_clk_en`` bit 2. The ``noise`` lines also give how many of the noise-only
decodes without a limit the CRC stop ended, and after which information bit on average.

Results
~~~~~~~

The figures below were measured by ``make polar-sweep`` on the reference model (``results.txt``
holds every grid point and candidate). Es/N0 values are at BLER 1%.

.. list-table::
   :header-rows: 1

   * - Code
     - Floating point
     - Fixed point
     - Loss (target 3, at most 0.25 dB)
     - Chosen limit
     - Its cost
     - Work ratio (target 4, at most 60%)
   * - A = 40, AL 2
     - -0.898 dB
     - -0.878 dB
     - 0.019 dB, met
     - 256
     - 0.019 dB
     - 100%, missed
   * - A = 140, AL 8
     - -2.853 dB
     - -2.837 dB
     - 0.016 dB, met
     - 496
     - 0.026 dB
     - 100%, missed

No noise-only job was found, with or without a limit. Without a limit the CRC stop ended all 2,000
noise-only decodes of each code, on average after information bit 37.6 of 64 (A = 40) and 109.1 of
164 (A = 140), counting from 0. This early CRC stop is why the metric limit saves nothing within the
allowed cost. Before the CRC stop ends it, the lowest metric of a noise-only list rarely exceeds the
winner's metric of a real DCI near BLER 1%, so a limit that stops noise-only decodes earlier also
rejects real ones. The smallest limits that save anything (240 and 480) already cost 0.162 dB and
0.108 dB, and a work ratio of 60% needs a limit of 144 (A = 40) or 352 (A = 140), whose BLER
stays above 1% over the whole grid that was run. Target 4 is therefore missed on the model's proxy,
and it is a known issue. On the limit lines of ``results.txt`` an Es/N0 of 99 means that the curve
did not cross 1% within the points run.

Coverage
--------

``make coverage`` measures the decoder beside the planner under Verilator, with the benches and
tests of ``make test``, and gives each block its own figure. The decoder's figure counts the lines
and branches of ``rtl/polar`` and of the library wrappers in ``rtl/lib``, as the decoder's own
benches reach them. It is merged from the passing runs of ``tb_polar_decoder`` and of the unit
benches ``polar_core``, ``polar_select`` and ``polar_regs``. The planner's figure is merged from
the planner's runs alone, so a wrapper line reached only by the decoder does not count for the
planner. The target is 90% of lines and 90% of branches for each block, after the exclusions of
``dv/coverage/exclusions.txt``, each of which gives its reason.

Most tests run as in ``make test``. These differ:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Tests of ``make test``
     - In ``make coverage``
     - Reason
   * - ``random``, seeds 101 to 120, 1,000 jobs each
     - seed 101, 400 jobs
     - A shard of 1,000 jobs takes about 90 CPU seconds under Verilator, and seeds 102 and 103 at
       400 jobs were measured to add no line, branch or cover point.
   * - ``noise_only``, seeds 201 to 220, 1,000 jobs each
     - seed 201, 200 jobs
     - A noise-only decode always ends by the CRC stop, which other tests reach too.
   * - ``early_stop``, seeds 301 and 302
     - not run
     - Both are listed known failures, and the data of a failing run is never merged.
   * - every ``polar_model`` test
     - not run
     - The model bench holds no RTL module.
   * - ``polar_core_small``, seeds 1 and 2
     - not run
     - The same RTL as the shipped core at small sizes, whose own runs count its lines.

The cover points are those of the table above. Each RTL label is listed in
``dv/coverage/cover_points.list`` with the run meant to hit it. The points without a label are
port-level covergroups of ``cal_polar_coverage``, which the top-level bench instantiates. They
sample the ports only:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Group
     - Bins
     - Sampled
   * - ``cg_requests``
     - ``al_log2`` 0 to 4 each, and 5 to 7
     - at each accepted request
   * - ``cg_responses``
     - status not found, found, request error and LLR error
     - at each response taken
   * - ``cg_found``
     - ``size_index`` 0 to 3
     - at each found response taken
   * - ``cg_skipped``
     - the index of each bit set in ``sizes_skipped``, 0 to 3
     - at each response taken
   * - ``cg_rsp_stalls``
     - a request held off by ``req_ready``, a beat held off by ``llr_tready``
     - in each cycle with ``rsp_valid`` high and ``rsp_ready`` low
   * - ``cg_resets``
     - a packet open or not, a job waiting in decode or not
     - at each fall of ``rst_n``

A packet is open from its first accepted beat until its ``tlast`` beat is accepted. The monitor
pairs packets with requests as the specification does, so a job waits in decode from the end of
its own packet until its response is taken. For example, a reset 200 cycles into an AL 16 decode
(``reset_decode``) counts as a cut job, while the reset that starts every test counts as idle.

``make coverage`` measures the decoder at 100% of lines (1,417 of 1,417) and of branches (549 of
549) after nine exclusions, with all 21 RTL cover points and all 24 covergroup bins hit, each RTL
point also in its named run. One exclusion is the cancel of a size in preparation
(``cal_polar_search.sv``, ``WalkPrepare``), which the core's timing rules out at the ports
(``found_next_prepared`` comes as close as they allow).
