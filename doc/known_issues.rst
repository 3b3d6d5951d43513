Known issues
============

Each line is an open point with its reason, under the block that it belongs to. The failing tests
that are known issues are listed in ``dv/known_failures.list``, with a reason each. No test of
``dv/tests.list`` is among them.

Planner
-------

Features and rules
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Settings of a commit refused at the swap are used by the ticks accepted before the refusal.
     - The feedback unit takes a commit's delays, skip durations and fallback timer from the tick
       after the carrying tick, before the swap has decided. The outcome is specified (interface
       specification, "Results and indications"), and indications already in the delay lines stay.
       A rule that waited for the swap would delay every tick behind a held carrying tick.
   * - A withdrawn commit's settings reach one tick when a new commit is pending at that tick.
     - The copy of the pending settings is taken at the carrying tick. The outcome is specified.
   * - A lane has no id for at least one cycle whenever its id allocator moves to a new block of 64,
       and a job of such a cycle goes to the other lane whatever the counts.
     - The allocator takes ids from its current word until the word is full and only then swaps in
       the prefetched word (architecture, "Emitter"). The gap is one cycle. It is two cycles when
       the block filled in the first cycle after the lane's previous move, up to three at the first
       move after reset or when the lane had no other free block, and longer while id checks of the
       lane's results hold back the prefetch or the swap, or when the lane has no free id left. A
       lane that finds its blocks empty moves once in 64 of its jobs, so with the lanes level at
       most about one job in 64 goes against the counts. The interface specification ("Decode
       jobs") states the rule with these cycles. Waiting for the lower lane instead would give
       neither lane a job in that cycle.

Performance and implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A Y jump after a long gap takes up to about 370 cycles per CORESET, not the 210 cycles
       first estimated.
     - Each modular multiply takes 18 cycles plus one per set multiplier bit, and the remainders
       of the five levels take 17 more. Target 1 still holds with this (``target1`` variant (c)).
   * - The tracker's decision compares take a popcount of stage C flops, not flops directly.
     - Stage C adds the popcounts of its own operation and of the one in stage D and compares both
       against the room flops. The operands are registered one adder level earlier.
   * - The flagship's layout estimate at synthesis leaves 48 ps (``make synth``, commit
       ``c8cd2f6``).
     - Its worst path runs from the feedback unit's registered kept-candidate hit
       (``kept_count_hit_q``) into the carry chain of the kept-candidate counter. The estimate
       moves by tens of ps from one synthesis to the next with no change of the unit (22 ps at
       ``ee51e5c``, 0 to 68 ps over earlier runs). The routed layout of the whole flagship meets
       the clock by 608.7 ps at the slow corner (``make pnr``, commit ``b47c333``).
   * - Lateness relies on the calendar's stamp counter and on one decision event per popped tick,
       in order.
     - These are checked by assertions only.

Layout
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The two-port arrays take about 2.5 times the macro area they took on the register file.
     - No layout of the tracker or budget engine with ``fakeregfile_128x64`` got through the router.
       Its M4 pins sit on every third track beside the ends of the macro's own supply stripes
       (``pnr/README.rst``), and keeping access vias inside the pins changed nothing. Two banks of
       the one-port ``fakeram_256x64`` route clean, at 5,618 um² of macros per node table
       against 2,247 um². Banks of the one-port ``fakeram7_128x64`` route clean as well
       (``make pnr``, commit ``14b4568``, no router violation in five unit layouts), but a
       node table then takes 5,778 um², and its address nets, with eight tiles to a column, missed
       the clock at synthesis by 56 ps in the flagship and 7 ps in the reduced build
       (``make synth``, commit ``8745eeb``). Only the flagship emitter's 128-word bitmaps use the
       short macro, at 1,445 um² against 2,809 um².
   * - A reset loses the contents of a two-port array on macros, and a write during reset is lost
       when a read comes with it.
     - The live value table is reset and names bank 0. The flop arrays of simulation keep their
       words, so only the gate-level tests and the RAM bench see the difference. The tracker and
       budget engine clear their valid flops and pointers at reset, and the emitter rewrites its
       bitmaps with writes alone.
   * - The fast corner times the memories with slow-corner data.
     - The platform's memories have a single Liberty view. The flagship's worst hold path at the
       fast corner ends at a pin of the configuration store's macro, so its margin rests on
       slow-corner data.

Verification
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The proof of admission and rollback is bounded, and only one configuration reaches a
       rollback.
     - Each task checks 30 to 44 cycles from reset at small sizes (two cells, 16 CCEs per
       occasion, a 16-entry pending list, three of the ten sets, candidate limits of at most 8).
       That covers one plan up to the first decision of each carrier and the start of the second
       carrier. Only the roll tasks, with one set for each carrier, reach a whole rollback, and the
       node table after it is checked in simulation only. The decisions of a second carrier, a
       common overflow followed by a scheduled carrier that fits and a second plan are checked by
       the simulation twin and the unit testbench only. Two unbounded attempts (k-induction and
       ABC's pdr, with invariants on totals, pending pointers and open parts) timed out after 15
       minutes each. The RTL's own assertions are not part of the proof. The formal README gives
       the depths and the rest of what is left out.
   * - The carrier-local view is checked only through the carrier totals.
     - Neither the unit testbench nor the proof compares it bit by bit.
   * - The results case of ``reset_traffic`` can reset with no result in flight.
     - It waits at most 64 slots for a job, with results held. Skips already scheduled when the
       wait starts can mute the user-specific sets for up to 27 slots (a delay of up to 15 and a
       drawn duration of up to 12), and a drawn cell may have few slots with a set on time. None
       of the runs tried (seeds 8 and 9 of the test list and seeds 201 to 216) took this path.
   * - The ports do not show that the parts of ``small_parts_burst`` reach the hash engine as a
       burst, or that ``sched_own_overflow_mmax`` never fetches cell 0's dropped parts.
     - The tests check the jobs, CE requests and outcomes that follow. The long *Y* jump is seen
       only in the plan time, at most 1,200 cycles in the flagship (``make test-top``,
       ``small_parts_burst``).
   * - In the hash unit bench, common descriptors and parts without items do not always carry the
       N of their cell and CORESET.
     - The directed test gives the common sets of one CORESET several N values, and
       ``throughput_small`` gives some parts without items an N of 4 to 7. Neither reaches the kept
       remainders, because a common set uses none and a part without items is dropped at the port.
       The assertion that a descriptor's N is the N of its remainders covers user-specific
       descriptors only.
   * - The closing irq check of the top-level tests falls back to the status registers.
     - When a common overflow was cleared while an overflowing plan ran, the model cannot say
       whether the cause is set again. The pin is then compared with ``IRQ_STATUS`` and
       ``IRQ_ENABLE`` as read back, which checks the pin logic but not the cause.
   * - The random simulation of the formal properties holds reset low from time zero.
     - A reset that is low from the start gives no falling edge, so its flops keep their random
       start values until the first clock edge, and the tracker's node tables can take one write of
       random data there. At its sizes every table address is in range and the written words stay
       behind their cleared valid flops, so no check sees them. The top-level and gate-level
       testbenches start with reset released and assert it before the first clock edge.
   * - ``LAST_PLAN`` and ``LAST_PLAN_SLOT`` are compared only between slots, once a plan is known
       to be decided.
     - ``random_slots`` prints how many carrier outcomes were compared (``outcomes_compared``) and
       the test's closing note gives how many were recorded. A register written late but inside
       the model's settling bound is not caught.
   * - The model does not predict a commit withdrawn or refused between its carrying tick's
       acceptance and its planning.
     - The model swaps at the carrying tick's acceptance. Such cases are counted as hazards and left
       unchecked.
   * - The scoreboard's limit check on jobs seen at the ports is against the sum of the carriers'
       limits.
     - Jobs cannot be attributed to a carrier at the ports. The exact per-carrier check is made on
       ``LAST_PLAN``.
   * - Two emitter cover points count both lanes together.
     - Verilator sums a labelled cover property over generate iterations, so ``cov_job_backpressure``
       and ``cov_lane_out_of_ids`` do not show each lane. The port covergroups count stalls per
       lane.
   * - ``cov_context_wait`` and ``cov_pending_full`` approximate their states.
     - The first watches plan-end entries leaving the pending list, because the context-free pulse
       can arrive while the budget engine's clock is stopped. The second counts the list within its
       credit margin of full.
   * - Five mutant rows name text that occurs more than once in their file.
     - M06 (plan issue), M22 (pending list), M38 (tracker), M49 (Y datapath) and M55 (set-up) are
       found only at their recorded line, so an edit above them makes them gone and fails
       ``make mutants`` until the line number is updated.
   * - Coverage runs the random tests shortened, and leaves out runs that add nothing to it.
     - A converted flagship random run covers about 15 us of simulated time a second, so coverage
       runs one shard of 100 slots (``dv/coverage/plusargs.list``), which was measured to reach the
       same lines, branches and cover points as 400. Nine more planner runs were measured to add
       no line, branch or cover point to the others, and run in ``make test`` only
       (``dv/coverage/skip.list``). The macro form of the memory wrapper bench is left out of
       coverage, because it needs its define when the bench is built.
   * - The proofs of ``make formal`` have wall-clock limits.
     - On a heavily loaded machine ``cover_roll`` once reached its limit of 1,200 s, which fails the
       run. Inside ``make ci`` on this machine it took 635 s.
   * - ``make -n ci`` and ``make -n test`` run jobs.
     - The steps of ``make ci`` share one set of job slots through recursive make, so their recipes
       are marked to run under ``-n`` as well.
   * - A ``$stable`` check on a wire declared inside a generate block fails under Verilator although
       the stream holds.
     - The emitter's lane check takes its wire from module level instead. Seen with Verilator 5.052
       only.
   * - Under Verilator an assignment to a field of a packed record that crosses a 32-bit word
       evaluates its right side once per word.
     - A random draw written straight into such a field mixes the bits of two draws. In the
       random generator this gave DCI sizes outside the cell's pool and scheduling groups past 16
       variants, and it could give limits, ``n_cce`` or periodicities that the specification
       refuses. The generators of random cells, scheduled members, broken rules and member limits
       therefore draw into a local first, and ``random_slots`` checks its drawn configurations
       before the first commit. Direct draws into records elsewhere in the tests were not audited.
   * - Back-to-back APB transfers come only from two different processes.
     - The APB manager drops ``psel`` when its queue is empty, and a process queues its next
       access only after the last one has completed. So the outcome reads and the random
       firmware meet back to back (``apb_handovers`` of ``random_slots``), but the accesses of
       one process never do.
   * - The candidates a cycle of ``target1`` are counted through the hierarchy.
     - The probe reads the tracker's ``cand_valid``, ``cand_ready`` and ``cand.set_end``, so it
       depends on the instance names in ``cal_top``. Gate-level runs leave it out.
   * - The CE order is checked at the ports only for its first half.
     - The port check (``dv/cal_ce_order.sv``) finds a job presented before a request for one of
       its CCEs, but not a request held back to wait for a later candidate, because the ports do
       not show when a request could first have been presented.
   * - The port check of the CE order matches a job to a plan by cell and slot alone.
     - Neither the CE stream nor the reduced build's job record carries the frame. In the
       flagship, a lane that gets no job for more than ten plans of a cell whose candidates are the
       same in every slot (common sets only) could match its next job to the plan of the previous
       frame and miss a request that was never presented. The emitter's own assertion still holds
       in that case.
   * - ``lane_choice`` shows only that some emitter timing gives each plan's split.
     - The ports do not show the cycle in which each job was given, and any cycle may be idle, so
       the test replays the rule over every timing. An emitter that holds a job during a lane's move
       instead of sending it to the other lane, or that counts jobs without the one-cycle lag, still
       passes whenever its split is one that some timing gives.
   * - ``lane_choice`` never has a block fill soon after the lane's previous move.
     - The gaps of two and three cycles need a block with one or two free ids to come next, and
       the test cannot choose which block comes next. In both lines of ``make test-top`` a lane's
       fills within a plan are 64 or more of its jobs apart. Where such a fill happens, the replay also accepts a move in
       the fourth cycle after the previous one as well as in the third, because the ports do not
       show whether the lane had another free block.
   * - ``lane_choice`` leaves parts of the lane choice unexercised.
     - The replay assumes lanes with room and one job a cycle. The plans with a lane held not ready
       and the plans with a pair of jobs are checked only by their own directed checks, once for
       each lane. Results are held while a plan is checked, so no id check delays a move, and the
       counts are read only at quiet points, so the six-cycle lag of results is not checked.
   * - The decode-lane model holds results until the cell ticks again.
     - A test that stops ticking a cell while results are held waits for the cycle watchdog.
   * - Random rounds in which firmware held a cell for a commit are not counted as slots.
     - ``random_slots`` counts a slot only when every cell ticked, and reports the held rounds apart.

Polar decoder
-------------

Features and targets
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The early-stop target is missed. With the metric limit that costs at most 0.1 dB at BLER 1%,
       noise-only jobs spend 100% of the core cycles that they spend with the limit off, against
       at most 60%.
     - The CRC stop already ends every noise-only decode, on average after information bit 37.6 of
       64 (A = 40, AL 2) and 109.1 of 164 (A = 140, AL 8), before the lowest metric of the list
       passes any limit that a real DCI near BLER 1% stays under. ``make polar-sweep`` tried every
       multiple of 16 as the limit: the smallest limits that save work (240 and 480) cost 0.162 dB
       and 0.108 dB. On the RTL (``make test``, ``early_stop``, 200 noise-only jobs a code) the
       chosen limits 256 and 496 give 303.8 and 770.4 core cycles a decode with and without the
       limit. Limits of 144 and 352 reach 50.5% and 56.3%, at a cost well above 0.1 dB
       (``make polar-sweep``). The two
       ``early_stop`` lines are listed in ``dv/known_failures.list``.
   * - The second configuration (list size 4) runs nine lines of the top-level bench, and the
       core at small sizes runs in its small testbench and the proofs. Only the shipped build is
       synthesized and laid out.
     - The directed tests other than ``registers``, ``metric_limit``, ``select_tie``,
       ``clean_set``, ``req_errors`` and ``config_edges`` are written around the shipped sizes, and
       the others were left out for CI time. Both configurations use 8-bit internal LLRs, so that
       width is never varied in simulation, and random jobs alone catch a model at the wrong list
       size only weakly (1 to 6 mismatches in 900 jobs, ``config_edges`` catches it at once).
       There is no throughput check at list size 4. The model holds at most 8 paths, 4 sizes and 8
       RNTIs, while the top accepts up to 15 RNTIs. The small core testbench compares the decided
       bits of clean codewords exactly, and random codes only against range checks and the RTL's
       assertions.
   * - A configuration must have at least two RNTIs, and 1, 2 or 4 sizes.
     - With one RNTI the core's RNTI index has no bits, and at three sizes the search's arrays
       indexed by size can be read past their end. Elaboration refuses these values (the core a
       single RNTI, the top three sizes).
   * - At the small sizes of the proofs a code cannot hold all A payload bits.
     - Payload bits that are no information bit keep old values in the outcome. The shipped codes
       always hold K = A + 24 bits, so this never shows there.
   * - When a size is found while the next size of the same job was already prepared, the next
       job's set-up (up to 71 cycles) and rate recovery (up to 219) are not hidden.
     - The walker prepares one size ahead. Target 1 holds, because a single size is prepared
       there.
   * - The core takes a new descriptor only once its outcome has been taken, which costs one
       cycle a decode.
     - Target 1 holds at 1,057 cycles a job (``make test``, ``polar_decoder target1``).

Implementation
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The packing selects of the list selection settle more than once a cycle, and its first
       stage compares unregistered sums.
     - Registered compare inputs and registered packing selects do not both fit in the two cycles
       of the selection at 425 MHz. The glitches end at the output flops.
   * - The elaboration check warns that registers feeding the clock-gate enables clock blocks that
       read registers of the same edge.
     - The clock gate is a black box in that check. The gate latches its enable while the clock is
       low, so the enable settles before the edge it gates. The planner shows the same warnings.
   * - The decoder's gate-level test is a 100-job random run.
     - ``clean_set`` had not ended after 17 minutes on the netlist and runs on the RTL only.
   * - ``rsp`` is unknown after reset until the first response fills an entry.
     - The response entries hold data flops without a reset, and ``rsp_valid`` is low while they
       are unknown. The specification says nothing of ``rsp`` without ``rsp_valid``, and the
       gate-level reset test checks the control outputs only.
   * - The core refuses channel LLRs as wide as its internal ones.
     - The core alone needs the rule, because its proofs drive the channel freely. Behind rate
       recovery, which clamps to plus or minus ``ChanMax``, equal widths would be safe.
   * - ``pready`` still depends on the reset pin through a gate.
     - No port takes or offers a transfer while the pin or its synchronized copy holds reset, as
       the specification states, so the pin masks the registered ``pready``. ``prdata`` and
       ``pslverr`` leave from flops.

Verification
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The clean codewords of AL 1, 2 and 4 in ``clean_codewords.txt`` share the pre-frozen set and
       bit selection with the model's reading of the standard.
     - py3gpp has no puncturing or shortening. The 92 codewords of ``sionna_codewords.txt`` cover
       A = 12, 23, 24, 40, 70, 71, 84 and 140 at those levels with the rate matching of
       sionna-no-rt 2.2.0, whose CRC step leaves out the 24 leading ones and the RNTI, so its
       generator adds those two steps. The package's puncturing pattern and its extra frozen range
       differ slightly from the standard's text, which changes no information set at AL 1, 2 or 4
       for any A (checked by the generator for A = 12 to 140).
   * - The decoder's proofs are bounded.
     - ``make formal`` proves each property to the depth that ``dv/formal/README.rst`` gives, with
       the reason for each. K-induction of the lazy-copy property did not close and ABC's pdr had
       not finished after three minutes. The lazy copy with four paths is proved to depth 24, about
       half a decode, and N = 16 runs in simulation only. Two decoded jobs in a row are ordered in
       simulation only, and a response that never leaves cannot fail a bounded check. The clock
       gates, the handshake masks and the RTL's own assertions are outside the harnesses.
   * - No found response with a metric of 4,095 is reached at the top level.
     - A codeword far enough from the channel to saturate every path makes every path tie and fail.
       The core's unit testbench reaches a found outcome at 4,095 with hand-made tables
       (``polar_core saturated``).
   * - Counter saturation is checked only by the register bench, which presets the counters through
       the hierarchy.
     - 2^32 events cannot be simulated.
   * - ``unit_clk_en`` is checked at rest, during reset and in test mode, not during traffic.
     - The top-level testbench measures core cycles from it but does not check each enable
       against the unit's work.
   * - M83 is proved equivalent, not killed.
     - It weakens a concurrent assertion of the LLR memories, and a weaker check never fails more
       often, so no test can kill it. ``make mutant-proofs`` proves the synthesized logic of the
       mutated unit equal to the unchanged one, which shows that the fault cannot change the
       hardware and nothing about what the assertion catches. The proof runs outside ``make ci``,
       which counts the row as proved from ``dv/mutants/proofs.tsv``, so it must be run again
       whenever the LLR memories change.
   * - M73 is waived.
     - Since register reads are registered, the fault reaches the write strobe only in back-to-back
       setup phases, which APB4 does not allow. The decoder's two waived rows are M67 and M73.
       M79 and M80 are killed by the hold assertions of the selection's output slots and of the
       leaf values, which check the power rule that removed paths hold their operands.
   * - Ties at the eighth place of the selection are confirmed at the ports only for all-zero soft
       bits (``select_tie``) and saturated metrics (``metric_limit``).
     - The model does not report ties. The RTL cover point ``cov_select_tie_last`` shows the tie
       under ``make coverage``.
   * - Both job buffers taken and both response entries full are inferred at the ports.
     - ``job_buffers`` holds a packet for at least 100 cycles with its request waiting, and
       ``entries_full`` holds ``rsp_ready`` low while jobs finish. ``cov_job_buffers_full`` and
       ``cov_entries_full`` confirm them under ``make coverage``.
   * - A register read that meets a counted event in its setup or access cycle is checked only by
       the register bench.
     - The ports of the top do not show the cycle of an event.
   * - The cancel of a size still in preparation (``cal_polar_search.sv``, state ``WalkPrepare``)
       is reached by no test of the decoder's ports and is excluded from its coverage.
     - The core's timing rules it out: a found decode takes at least 108 cycles, and the next size
       of the same job is prepared within 75 cycles of the hand-over (245 and 75 cycles measured
       over every decodable code and the whole top-level list). ``found_next_prepared`` comes as
       close as the ports allow, and the flow proofs' simulation bench, whose core has free timing,
       reaches the arm.
   * - The small core testbench decodes only codes of N = 2^``LogMaxN``.
     - Shorter codes in a small build are decoded only at ``LogMaxN`` = 9, by the shipped core's
       benches.
   * - A covergroup in the decoder's top-level bench stops Verilator 5.052 with an internal error
       unless the ``std`` package is imported.
     - ``cal_polar_coverage`` imports it.
   * - M76 and M80 name text that occurs more than once in ``cal_polar_core.sv``.
     - They are found only at their recorded line, like the five planner rows above.
   * - An error reported at elaboration counts as a kill in ``make mutants``.
     - The runner tells a build error from a test failure by the simulator's exit and the bench's
       failure lines. An elaboration ``$error`` of a mutated configuration check would pass for a
       kill. No row of the table sits on such a check.

Both blocks
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The processor time of ``.ci/run`` varies by about a factor of two between runs of nearly the
       same sources on machines of the same kind.
     - The passing run of these tests took 94 processor minutes (13 min 7 s of wall time on
       eight cores) and a later one 136 minutes (20 min 5 s), the one before it 86 minutes (12 min 31 s) with two tests fewer, and an
       earlier one 186 minutes (25 min 42 s), with the same tool versions and a few tests fewer.
       The cause was not found. At the higher figure a run is above the 180
       processor minutes aimed at, so that a two-core machine ends well inside CI's limit
       (``tools/README.rst``).
   * - Hold slack at the fast corner is below the 20 ps that repair aims for, in all three tops.
     - Repair stops short of its margin at the fast corner: the decoder keeps 14.5 ps, the
       flagship 17.6 ps and the reduced build 18.1 ps (``make pnr``, commit ``b47c333``). The slack is positive, so the
       layout check accepts it, but little is left for a later change of the RTL or the layout.
   * - The gate-level tests are functional, and they run on the synthesized netlist, not the
       routed one.
     - They run without timing on the typical-corner cell models, with our own models of the
       memories. The clock tree, buffers and repair cells of the layout are not simulated.
   * - The proof of a whole top against its RTL runs without the control rule of the equivalence
       check, and from a reset.
     - With the rule on, no run gave a proof. The decoder and the reduced build stopped at the reset
       synchronizer's last stage with no answer, and the flagship found no relation in its budget
       (``tools/README.rst`` lists the settings tried). Glitches on clock and reset nets are
       therefore looked for only by the second proof, which pairs every register of the routed
       netlist with the synthesized one and keeps the rule. The clock gates and the test-mode
       multiplexer in front of the clears come from synthesis without that check. The proof
       against the RTL starts from four cycles of ``rst_n`` low, where a unit laid out alone is
       proved from any power-up state, because synthesis of a top drops registers that are
       constant from reset on.
   * - The fanout count of the layout check holds no limit.
     - ASAP7 gives no fanout limit and ``syn/cal.sdc`` sets none, so the count stays at zero
       whatever the fanout.
