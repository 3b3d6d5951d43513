# Callington-PDCCH

Callington-PDCCH is a 5G NR PDCCH candidate planner for a smartphone modem. For up to eight serving
cells it turns each slot's CORESETs and search-space sets into a deduplicated list of blind-decode
jobs and channel-estimation requests, holds each cell to its firmware limits on monitored
candidates and non-overlapped CCEs, drops user-specific sets in priority order, and keeps its units
clocked only in slots that need them. It is written in SystemVerilog for one 425 MHz clock.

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

## Features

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
tests that reach them, `doc/design_review.rst` the review findings and `doc/known_issues.rst` what
is still open. Layout is described in `pnr/README.rst`.

## Running the checks

```
make ci          # lint, elab, test, mutants, coverage and formal: the CI set
make test        # unit and top-level tests only
make synth       # synthesis and timing of both builds at the slow corner
make formal      # proof of admission and rollback in the budget engine
make coverage    # line and branch coverage of the RTL and the test plan's cover points
make pnr         # layout, routed equivalence and gate-level tests, outside CI
```

`.ci/run` runs `make ci`. The tools that each step uses, and their versions, are listed in
`tools/README.rst`. `make synth` and `make pnr` need `FLOW_HOME` set to the flow folder of
OpenROAD-flow-scripts, and the other targets do not.

## Measured results

Each figure comes from the make target named beside it, on the RTL of this commit unless the row
says otherwise. A slot of the flagship is a round in which every one of the eight cells ticks once.
A slot of the reduced build is one tick of its one cell.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Worst-case flagship plan, tick to last accepted beat: eight cells, ten sets, five levels of eight candidates, two DCI sizes, all kept, no result returned before the slot is on air | 4,366 cycles | 8,000 cycles | `make test` (`target1`, variant a) |
| The same with every cell on 8 occasions of N = 256 | 4,766 cycles | 8,000 cycles | `make test` (`target1`, variant b) |
| The same in the first slot after a long DRX gap | 4,358 cycles | 8,000 cycles | `make test` (`target1`, variant c) |
| The same with one cell scheduling all eight carriers | 3,316 cycles | 8,000 cycles | `make test` (`target1`, variant d) |
| One cell scheduling all eight carriers, every set one or two candidates at each of two levels, and the candidates per cycle at the tracker's input | 1,069 cycles, 0.289 candidates a cycle | 8,000 cycles | `make test` (`target1`, variant e) |
| Random slots with every job and CE request matching the reference model, flagship, four shards summed | 20,004 slots, 54,247 plans, 1,308,546 jobs, 3,194,937 CE requests, 0 mismatches | 20,000 slots | `make test` (`random_slots`, seeds 19, 60, 61, 62) |
| Slots of that run with a dropped part, with one on a scheduled carrier, with a rollback and with a common overflow, and APB transfers from the two bus sources back to back | 12,401, 6,673, 11,695 and 6,478 slots, 29,398 transfers | | `make test` (`random_slots`) |
| Random slots, reduced build | 20,001 slots, 8,452 plans, 188,733 jobs, 465,196 CE requests, 0 mismatches, 1,943 slots with a drop, 1,624 with a rollback, 1,318 with a common overflow | 20,000 slots | `make test` (`random_slots`, seed 20) |
| Clock enables of the gated units over 1,000 slots without occasions, eight cells at 53,125 cycles a slot | 0.262% for the union, emitter and feedback, 0.196% store, 0 for the rest (the calendar's stamp counter steps in 2.9%) | under 1% | `make test` (`idle_slots`) |
| Hash engine, candidates per cycle over small descriptors with changing N and Mmax, over descriptors of one candidate each and over the target 1 mix, with no idle cycle in any batch | 0.916, 0.838 and 0.976 | one item (candidate or set-end marker) a cycle | `make test` (hash unit bench, `throughput_small`, `throughput_single` and `throughput_target1`, seed 1) |
| Worst setup slack at the slow corner, 425 MHz, flagship and reduced | +242 ps and +272 ps | 0 or more | `make synth` |
| Flagship size | 147,813 cells, 35,486 flops, 29 RAM macros, 23,157 um² of cells | | `make synth` |
| Mutants | 42 of 43 killed, 1 waived as equivalent with a reason | at most 2 waived | `make mutants` |
| RTL line and branch coverage over the test lists, after listed exclusions, and the test plan's cover points | 99.6% of lines, 99.2% of branches, every one of the 24 RTL cover points and of the port covergroup bins hit | 90% | `make coverage` |
| Admission and rollback in the budget engine with the tracker, two carriers at 16 CCEs per occasion | every bounded proof passes (depths 30 to 46 from reset), and the same properties hold in random simulation | | `make formal` |
| Layout of each unit of both builds | 14 of 14 unit layouts pass: every net routed, no router violation, positive setup and hold slack at the slow and fast corners, and every routed unit proved equal to its RTL (sources of commit ee51e5c for the hash engine, tracker, budget engine, emitter and feedback unit, and of 97bfcb2 for the configuration store and calendar, which have not changed since) | | `make pnr` |
| Gate-level tests of the synthesized netlists, one top-level test and a start from unknown values | pass in both builds (commit ee51e5c) | | `make pnr` (gate-level step) |

`make pnr` lays out each of the seven units of both builds on its own, from one config
(`pnr/config.mk`) and one SDC (`syn/cal.sdc`), because both builds are past 40,000 cells at
synthesis while every unit stays under 40,000 (the largest, the flagship tracker, has 38,577).
Reduced sizes were no option, because the reduced build is already the smallest configuration of the
RTL. The logic of `cal_top` and the wires between units are not laid out. `pnr/README.rst` has the
flow and the figures, and the open points are listed in `doc/known_issues.rst`.

## Release

This is release 1.0. Every feature listed above is built, `make pnr` passes for all fourteen unit
layouts, and the known-issues list holds no missing feature, hang or data corruption. The figures
above are those of the release, with the make target beside each.
