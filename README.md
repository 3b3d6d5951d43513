# Callington-PDCCH

Callington-PDCCH holds two blocks of the PDCCH receiver of a 5G NR smartphone modem, each usable
on its own and written in SystemVerilog for one 425 MHz clock: the candidate planner and the polar
decoder, its first companion block.

## Candidate planner

For up to eight serving cells the planner turns each slot's CORESETs and search-space sets into a
deduplicated list of blind-decode jobs and channel-estimation requests, holds each cell to its
firmware limits on monitored candidates and non-overlapped CCEs, drops user-specific sets in
priority order, and keeps its units clocked only in slots that need them.

```
            APB4                          slot tick
             |                                |
   +---------v----------+          +----------v---------+   unit_clk_en
   | configuration store|<-------->| occasion calendar  |-----------------> clock gates
   | registers, tables, |  rows,   | tick queue, sets   |
   | commit, validation |  swap    | on time, requests  |
   +----+-----------+---+          +----+----------+----+
        |           | rows      plan    |          | Y requests
        |     +-----v--------------v----+    +-----v-----------+
        |     | budget and drop engine  |--->| hash engine     |
        |     | order, admit, rollback, |desc| Y jump, one     |
        |     | pending list, contexts  |    | candidate/cycle |
        |     +-----+-------------^-----+    +-----+-----------+
        |           |  entries    | entries        | candidates
        |           |             |          +-----v-----------+
        |           |             +----------| occupancy       |
        |           |               undo --->| tracker         |
        |     +-----v-------------------+    +-----------------+
        |     | job emitter             |---> decode jobs, one AXI4-Stream per lane
        |     | lanes, ids, CE packing  |---> CE requests, AXI4-Stream
        |     +-----^-------------------+
        |           | id checks
        |     +-----+-------------------+
        +---->| feedback unit           |<--- decode results, AXI4-Stream
   registers  | groups, skips, fallback,|---> irq
              | interrupt, counters     |
              +-------------------------+
```

### Features

- Two builds from one source: the flagship (`cal_flagship`, eight cells, cross-carrier scheduling,
  two 128-bit decode lanes) and the reduced-capability build (`cal_reduced`, one cell, one 64-bit
  lane).
- APB4 configuration with double-buffered tables of three CORESETs and ten sets per cell, validated
  at the commit request and swapped at the cell's next tick.
- Occasion resolution across numerologies 0 to 3 with firmware periodicity, offset, duration and
  first-symbol bitmap.
- The NR search-space hash at one candidate per cycle for any descriptor mix. Y mod floor(N/L) of
  the five levels is worked out once per Y and kept beside it, so a new descriptor is set up every
  cycle by adding n_CI and three conditional subtractions. The Y jump over skipped slots runs by
  square-and-multiply on three datapaths.
- Exact counting of candidates and non-overlapped CCEs per occasion, duplicates merged across
  sets, DCI sizes and carriers. Every carrier of a plan, the scheduling cell's own and each
  scheduled cell, is held to its own cell's limits, with part-by-part admission, rollback and drops
  as a suffix per carrier. Each plan's outcome per cell is readable in `LAST_PLAN` and
  `LAST_PLAN_SLOT`.
- Decode jobs balanced over the lanes with 8,192 job ids per flagship lane, and CE requests packed
  up to four per beat.
- Search-space set group switching, PDCCH skipping and the group fallback timer, each after its
  firmware delay, plus the interrupt and per-cell counters.
- Six clock-gated units and a C register header (`include/cal_pdcch_regs.h`).

The specification is `doc/interface.rst`. `doc/architecture.rst` explains the units,
`doc/power.rst` the clock gating and arithmetic, `doc/test_plan.rst` the cover points and the
tests that reach them and `doc/design_review.rst` the review findings. Layout is described in
`pnr/README.rst`.

## Polar decoder

The polar decoder (`cal_polar_decoder`) takes one PDCCH candidate at a time, as a request and a
packet of soft bits, tries the DCI sizes that the request lists with a CRC-aided
successive-cancellation list decoder of list size 8, and answers with the DCI it found or with
none. It has its own APB4 registers, clock gates and testbench, and shares only the library
wrappers of `rtl/lib` with the planner.

```
 requests ----+
              v
 LLR packets ->+-------------+  job   +---------------+ descriptor +----------------+
 (AXI4-Stream) | intake      |------->| search and    |----------->| list decoder   |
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
```

### Features

- Requests with up to four DCI sizes (A from 12 to 140), eight RNTIs with a mask per size and a
  path-metric limit, and LLR packets of 108 x AL soft bits paired with them in order and by the
  job id in `tuser`. A packet with another id is discarded and counted.
- N, rate matching, the pre-frozen set and the information set worked out per size from the rules
  of TS 38.212 ("NR; Multiplexing and channel coding"), with the information set found by a scan
  of the reliability sequence at eight entries a cycle. Rate recovery at eight soft bits a cycle into two channel buffers.
- One shared successive-cancellation schedule for eight paths with 16 min-sum elements each,
  all-frozen subtrees skipped, a three-cycle decision step and lazy copy of the path LLR memories.
- A distributed CRC per path with a pass flag and an RNTI mask, absolute saturating metrics, and
  two exact early stops (no path still passing, and every metric above the limit).
- The next size and the next job prepared while the current one decodes, responses in request
  order under backpressure, request and LLR errors answered in order, and sizes with K > E skipped.
- Three clock-gated units, saturating counters, an interrupt and a C register header
  (`include/cal_polar_regs.h`). Register reads are sampled in the setup phase, so `prdata` and
  `pslverr` leave from flops and `pready` from a flop masked by the reset, with no wait state.
- One configuration struct (`Cfg`) sets the list size, elements per path, sizes, RNTIs and every
  width of each unit, and the records between units are built from it by the macros of
  `rtl/polar/cal_polar_typedef.svh`. Elaboration refuses a configuration or a record that the
  units cannot hold. One build ships, with the values of `cal_polar_pkg::PolarCfg`, and the
  top-level tests also run a second configuration at list size 4.

The specification is `doc/polar/interface.rst`. `doc/polar/architecture.rst` explains the units,
`doc/polar/test_plan.rst` the tests and the fixed settings of the fixed-point and early-stop
sweep, and `doc/polar/design_review.rst` the review findings. The standard tables are written by
`rtl/polar/gen_polar_tables.py`, and the clean codewords of two independent encoders by
`dv/polar/tests/gen_clean_cases.py` (the py3gpp package, every AL) and
`dv/polar/tests/gen_sionna_cases.py` (the sionna-no-rt package, with its own rate matching, AL 1,
2 and 4).

The open points of both blocks are listed, block by block, in `doc/known_issues.rst`.

## Running the checks

```
make ci          # lint, elab, test, mutants, coverage and formal: the CI set
make test        # unit and top-level tests only
make synth       # synthesis and timing of both planner builds and the decoder, slow corner
make formal      # bounded proofs of the planner's budget engine and of the decoder
make coverage    # line and branch coverage and cover points of each block, with its own figure
make pnr         # layout of each whole top, routed equivalence and gate-level tests, outside CI
make mutant-proofs # equivalence proofs of the mutants that no test can kill, outside CI
make polar-sweep # fixed-point loss and early stop of the decoder's model, outside CI
```

`.ci/run` runs `make check-tools` and `make ci`. The tools that each step uses, and their versions, are listed in
`tools/README.rst`. `make synth`, `make pnr` and `make mutant-proofs` need `FLOW_HOME` set to the flow
folder of OpenROAD-flow-scripts, for the platform's libraries, and the other targets do not.

## Measured results

Each figure comes from the make target named beside it, on the RTL of this commit unless the row
says otherwise.

### Planner

A slot of the flagship is a round in which every one of the eight cells ticks once. A slot of the
reduced build is one tick of its one cell.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Worst-case flagship plan, tick to last accepted beat: eight cells, ten sets, five levels of eight candidates, two DCI sizes, all kept, no result returned before the slot is on air | 4,366 cycles | 8,000 cycles | `make test` (`target1`, variant a) |
| The same with every cell on 8 occasions of N = 256 | 4,766 cycles | 8,000 cycles | `make test` (`target1`, variant b) |
| The same in the first slot after a long DRX gap | 4,358 cycles | 8,000 cycles | `make test` (`target1`, variant c) |
| The same with one cell scheduling all eight carriers | 3,316 cycles | 8,000 cycles | `make test` (`target1`, variant d) |
| One cell scheduling all eight carriers, every set one or two candidates at each of two levels, and the candidates per cycle at the tracker's input | 1,069 cycles, 0.289 candidates a cycle | 8,000 cycles | `make test` (`target1`, variant e) |
| Random slots with every job and CE request matching the reference model, flagship, four shards summed | 20,007 slots, 53,882 plans, 1,298,681 jobs, 3,183,697 CE requests, 0 mismatches | 20,000 slots | `make test` (`random_slots`, seeds 19, 60, 61, 62) |
| Slots of that run with a dropped part, with one on a scheduled carrier, with a rollback and with a common overflow, and APB transfers from the two bus sources back to back | 12,406, 6,679, 11,683 and 6,490 slots, 29,137 transfers | | `make test` (`random_slots`) |
| Random slots, reduced build | 20,011 slots, 8,407 plans, 191,336 jobs, 474,518 CE requests, 0 mismatches, 1,844 slots with a drop, 1,538 with a rollback, 1,401 with a common overflow | 20,000 slots | `make test` (`random_slots`, seed 20) |
| Clock enables of the gated units over 1,000 slots without occasions, eight cells at 53,125 cycles a slot | 0.262% for the union, emitter and feedback, 0.196% store, 0 for the rest (the calendar's stamp counter steps in 2.9%) | under 1% | `make test` (`idle_slots`) |
| Hash engine, candidates per cycle over small descriptors with changing N and Mmax, over descriptors of one candidate each and over the target 1 mix, with no idle cycle in any batch | 0.916, 0.838 and 0.976 | one item (candidate or set-end marker) a cycle | `make test` (hash unit bench, `throughput_small`, `throughput_single` and `throughput_target1`, seed 1) |
| Worst setup slack at the slow corner, 425 MHz, flagship and reduced, with ideal clocks | +123 ps and +269 ps, and +48 ps and +99 ps by the layout estimate (commit c8cd2f6) | 0 or more | `make synth` |
| Worst path from one unit into another at synthesis, with ideal clocks | +629 ps and +643 ps (commit c8cd2f6) | 0 or more | `make synth` (`crossing.txt`) |
| Flagship size | 147,667 cells, 35,486 flops, 29 RAM macros, 23,141 um² of cells (commit c8cd2f6) | | `make synth` |
| Mutants | 43 of 44 killed, 1 waived as equivalent with a reason | at most 2 waived | `make mutants` |
| RTL line and branch coverage over the test lists, after listed exclusions, and the test plan's cover points | 99.7% of lines, 99.3% of branches, every one of the 24 RTL cover points and of the port covergroup bins hit | 90% | `make coverage` |
| Admission and rollback in the budget engine with the tracker, two carriers at 16 CCEs per occasion | every bounded proof passes (depths 30 to 44 from reset), and the same properties hold in random simulation | | `make formal` |
| Layout of the whole flagship, slow and fast corners on the extracted routed design | every net routed, no router violation, worst setup slack +608.7 ps (slow corner), worst hold slack +17.6 ps (fast corner), 162,027 cells and 24,455.9 um² of cells (commit b47c333) | 0 or more | `make pnr` |
| Layout of the whole reduced build, as above | every net routed, no router violation, worst setup slack +628.0 ps (slow corner), worst hold slack +18.1 ps (fast corner), 108,315 cells and 15,944.1 um² of cells (commit b47c333) | 0 or more | `make pnr` |
| Equivalence of each routed build, against its RTL from a reset and register by register against its synthesized netlist | both proofs pass in both builds (commit b47c333) | | `make pnr` (equivalence step) |
| Gate-level tests of the synthesized netlists, one top-level test and a start from unknown values | pass in both builds: 1,695 and 1,501 checks, every watched output known for 200 cycles after reset (commit b47c333) | | `make pnr` (gate-level step) |

`make pnr` lays out each build whole, from one config (`pnr/config.mk`) and one SDC
(`syn/cal.sdc`). Both builds are past 40,000 cells, and we take the requirements' option of a
whole layout over reduced sizes or unit layouts. The layout therefore holds the logic of `cal_top`,
the clock gates with their gated trees and every wire between units, and the paths from one unit
into another are timed for setup and hold at both corners. The synthesis figure of those paths
(`crossing.txt`) is still reported by `make synth`. Each routed build is proved equal to its RTL
from a reset, and register by register to the netlist it was laid out from. The first proof runs
without the equivalence check's rule for glitches on clock and reset nets, which gives no answer at
the reset synchronizer, and the second keeps it. `pnr/README.rst` has the flow,
the checks of the layout and the figures, and the open points are listed in
`doc/known_issues.rst`.

### Polar decoder

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Back-to-back worst-case jobs: AL 16, one size with A = 140, clean codeword, response always ready, 50 jobs | 1,057 cycles a job (6.45 an information bit), core clocked in 99.1% of the cycles | at most 1,328 cycles | `make test` (`polar_decoder target1`) |
| One such job on an idle decoder, its request accepted before its first LLR beat, last beat to response | 1,284 cycles | at most 1,600 cycles | `make test` (`polar_decoder target1`) |
| The core alone on that code, descriptor to outcome | 1,047 cycles (6.38 an information bit) | | `make test` (`polar_core throughput`) |
| Random jobs (every AL, 1 to 4 sizes, random RNTIs and masks, clean, noisy and noise-only LLRs, metric limits, stream gaps, backpressure, errors), every response and counter equal to the reference model's | 20,000 jobs, 0 mismatches: 9,529 found, 9,239 not found, 550 request errors, 682 LLR errors, 405 packets discarded by id, 3,643 sizes skipped, 36,132 decodes | 20,000 jobs | `make test` (`polar_decoder random`, seeds 101 to 120) |
| Noise-only single-RNTI decodes, every AL | 20,000, none found, all ended by the CRC stop | no DCI found | `make test` (`polar_decoder noise_only`, seeds 201 to 220) |
| Clean codewords of the independent encoder (py3gpp 0.6.0), every AL and every A that fits | 589 of 589 decoded to their payload and RNTI, and the testbench's encoder gives the same bits for all 589 | all | `make test` (`polar_decoder clean_set`, `polar_model encoder_vs_clean`) |
| Punctured and shortened codewords of a second independent encoder (sionna-no-rt 2.2.0, downlink `Polar5GEncoder`), AL 1, 2 and 4 at A = 12, 23, 24, 40, 70, 71, 84 and 140 where they fit, four payloads each | 92 of 92 decoded to their payload and RNTI, and the testbench's encoder gives the same bits for all 92 | all | `make test` (`polar_decoder clean_set`, `polar_model encoder_vs_clean`) |
| Fixed-point loss at BLER 1% against the same algorithm in floating point, A = 40 at AL 2 and A = 140 at AL 8 | 0.019 dB and 0.016 dB | at most 0.25 dB | `make polar-sweep` |
| Core cycles of noise-only jobs with the metric limit that costs at most 0.1 dB, against the limit off, the same two codes | 100% and 100% (limits 256 and 496), missed | at most 60% | `make polar-sweep` (model), `make test` (`polar_decoder early_stop`, a listed known failure) |
| The first 100 signal frames of each sweep code at its BLER-1% Es/N0, on the RTL, with the limit off and on | 400 responses equal to the model's, 98 and 97 found (A = 40), 99 and 99 (A = 140) | | `make test` (`polar_decoder sweep_frames`) |
| Noise-only decodes without a limit that the CRC stop ended, and after which information bit on average | all 2,000 of each code, after bit 37.6 of 64 and 109.1 of 164 | | `make polar-sweep` |
| Clock enables over 10,000 cycles without requests | high in 0 cycles | all low | `make test` (`polar_decoder idle_clock`) |
| The second configuration (list size 4, 8 elements per path, 2 sizes, 4 RNTIs, 6-bit channel LLRs, 11-bit metrics, 10-bit limits) against the model at that configuration | 9 lines pass, among them 900 random jobs and all 681 independent codewords, each decoded to its payload | | `make test` (`polar_decoder_l4`) |
| Builds that elaboration must refuse (three sizes, a limit as wide as the metric, port records of another configuration, a response whose `sizes_decoded` alone differs, a core and a schedule with the shipped records at N = 32) | 6 of 6 refused with their messages | all | `make lint` |
| Worst setup slack at the slow corner, 425 MHz, with ideal clocks and registered APB read data (the worst path was `paddr` to `prdata` at +174 ps before) | +226 ps, +2 ps by the layout estimate (commit c8cd2f6) | 0 or more | `make synth` |
| Worst path from one unit into another at synthesis, with ideal clocks | +714 ps (commit c8cd2f6) | 0 or more | `make synth` (`crossing.txt`) |
| Size | 328,559 cells, 57,681 flops, 2 RAM macros (`fakeram_256x64`), 3 clock gates, 46,580 um² of cells (commit c8cd2f6) | | `make synth` |
| Mutants of the intake, search, output and core | 30 rows: 27 killed, M83 proved equivalent, M67 and M73 waived with their reasons | at most 2 waived | `make mutants`, `make mutant-proofs` (M83) |
| RTL line and branch coverage over the decoder's test lists, after listed exclusions, and the test plan's cover points | 100% of lines (1,417 of 1,417) and of branches (549 of 549) after 9 exclusions, all 21 RTL cover points and the 24 bins of the port covergroups hit | 90% | `make coverage` |
| Lazy copy, list size, pass flags and RNTI masks, and progress of the core at N = 8 with two and four paths, request order and buffer ownership across intake, search and output | 8 bounded proofs pass (depths 20 to 48 from reset, each with its reason in `dv/formal/README.rst`), their covers are reached, and the same properties hold in random simulation at N = 8 and 16 | | `make formal` |
| Layout of the whole decoder, slow and fast corners on the extracted routed design | every net routed, no router violation, worst setup slack +223.2 ps (slow corner), worst hold slack +14.5 ps (fast corner), 372,618 cells and 50,268.4 um² of cells (commit b47c333) | 0 or more | `make pnr` |
| Gate-level tests of the synthesized decoder, `random` with 100 jobs and a start from unknown values | pass: 100 responses and every counter equal to the model's, every control output known for 200 cycles after reset (commit b47c333) | | `make pnr` (gate-level step) |
| Equivalence of the routed decoder, against its RTL from a reset and register by register against its synthesized netlist | both proofs pass, in 392 s and 26 s (commit b47c333) | | `make pnr` (equivalence step) |

`make pnr` lays out the decoder whole as well, from the same config and SDC as the planner. The
handshake masks, the clock gates and the wires between units, the 5,000 table wires from the
search to the core among them, are routed and timed at both corners. The routed decoder passes the
same two proofs as the planner builds.
`pnr/README.rst` has the flow and the figures.

## Release

The planner is at release 1.0. Every feature listed for it is built, and both builds are laid out
whole with every net routed, no router violation and positive setup and hold slack at both corners
(`make pnr`). Both routed builds are proved equal to their RTL, and both synthesized builds pass
their gate-level tests. The known-issues list holds no missing feature, hang or data corruption
for it.

The polar decoder is at release 1.0. Every feature listed for it is built and tested at its own
top level, and its coverage, proofs and mutants are in `make ci`. It is laid out whole with every
net routed, no router violation and positive setup and hold slack at both corners (`make pnr`),
the routed decoder is proved equal to its RTL, and the synthesized decoder passes its gate-level
tests. The
known-issues list holds no missing feature, hang or data corruption for it. Its early-stop target is missed, with the best figures above and in
`doc/known_issues.rst`.
