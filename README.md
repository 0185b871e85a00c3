# Witney-LPM

Witney-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6
routes in 1,024 VRFs, written in Verilog-2005 to replace an external TCAM. The
table lives in 16 single-port SRAM banks of 4,096 sets by four SECDED-protected
72-bit slots, a 128-entry overflow store and a per-family, per-VRF default
table. Every search reads one set in every bank of its family, compares all
slots in parallel and picks the longest matching length, so it takes the same
12 cycles whatever the table holds. Inserts, deletes and modifies borrow
single pipeline cycles, at most one in 16 while searches saturate the port.

Register VERSION reads 1.0. The RTL holds release 1.0 and the first part of
ACL classification, which is specified for version 1.1 and runs beside every
search. Banks owned by ACL classes are read with the ACL key in the search's
own slot, and each result carries the highest-priority matching rule at the
same constant latency. Its registers, ACL_INSERT, ACL_DELETE and
ACL_MODIFY work. Two parts are not built yet: an ACL_INSERT that finds no free
set goes straight to the ACL overflow store, with no displacement walk, and
FLUSH_ACL completes BAD_COMMAND. VERSION will read 1.1 when both are in.

```
 s_search ──► wtn_sched ──► wtn_key ──► wtn_bank x16 ──► wtn_cmp ──► wtn_arb ──► FIFO ──► m_result
                  ▲   (slot      │  cycles 1-2   cycle 3-4      cycles 5-6    cycles 7-11
                  │   choice)    │  route key or ACL key per bank,  rule or route compare per bank
                  │              ├──► wtn_ovf (overflow store, compared in cycle 3) ──────┤
                  │              └──► wtn_acl_ovf (ACL overflow store, cycle 3) ──────────┤
                  │                      default table, length and priority pick in wtn_arb ┘
  maintenance ────┤ ◄── wtn_ecc (init sweep, repair, scrub, faults)
  requests        │ ◄── wtn_csr (default-table window)
                  │ ◄── wtn_ins (walk), wtn_del ◄── wtn_cmd ◄── s_cmd
                  │                            └──────────► m_cpl
  responses (cycle 7) ──► every agent
 s_axil ──► wtn_csr ──► class table, bank ownership, enable, counters, irq
```

## Features

- The complete search path: key and skew formation for both families, 16 banks
  with 64 SECDED decoders correcting in the search path, IPv4, two-way and
  four-way IPv6 entries, the overflow store, the per-family default table with
  its own check bits, and length arbitration, at one constant latency of 12
  cycles. A search accepted while the engine is disabled returns a clean miss.
- One search per cycle and at most one forced maintenance cycle in any 16 while
  a search waits. The maintenance agents take turns, so each has a stated
  longest grant wait and every command a stated longest time, under any search
  load and repair traffic.
- Insert, delete, modify, read-slot, write-slot and flush-VRF on s_cmd,
  completed in order on m_cpl with every status code of the specification.
  Short routes are expanded in the shortest class and stay hidden behind the
  pending register until every copy is placed. An INSERT reads every copy
  before it raises that register, so a route already present stays visible
  while the INSERT completes EXISTS. DELETE and MODIFY reach every copy, also
  those that WRITE_SLOT has stored beside an entry, in a bank of another class
  of the family or twice in the overflow store. FLUSH_VRF sends any way that
  reads back wrong to the fault queue, so it ends within its bound under any
  fault.
- When every candidate row of a copy is full, the insert moves resident entries
  to their rows in other banks, up to 8 moves deep, through the inverse skew.
  Each bank mixes the folded VRF and fixed tag through its own matrix, so the
  dense fills reach 87% to 91% of a class's slots (`make fill`).
- Registers on s_axil for identity and VERSION, control and the enable check,
  classes and bank ownership, density warnings, the default-table window,
  counters, the fault queue and interrupts, with the C header `sw/wtn_regs.h`.
- Repair queues per bank and for the default table, the background scrubber,
  the fault queue and the known-poison list, under the hard-fault rules of the
  specification, so that no agent livelocks on a stuck bit. A slot whose
  repaired bit reads wrong again within the stuck window is listed as stuck and
  costs one repair and one fault-queue entry of its own kind (STUCK), while a
  bit that flips again only after the window is repaired as usual.
- ACL classification beside every search: the ACL key (source and
  destination, protocol, ports, L4-valid, ACL table), four ACL classes with
  their fixed material and a per-bank GF(2) set function, two pools of range
  checkers, a rule compare in every bank owned by an ACL class, a 32-entry
  ACL overflow store, and priority arbitration beside the length arbitration,
  so both results leave together after 12 cycles. s_cmd takes ACL_INSERT
  (into a free set of the rule's class, else the ACL overflow store),
  ACL_DELETE and ACL_MODIFY, and READ_SLOT and WRITE_SLOT reach ACL banks and
  the ACL overflow store. The ACL class, checker, occupancy and counter
  registers are on s_axil. Memory errors in ACL banks raise acl_error and are
  repaired as in route banks.
- SymbiYosys proofs of the five properties of the requirements at the reduced
  size, within the limits in the known issues, each also a concurrent SVA
  property in a bound checker. Line, branch and cover-point coverage, and 86
  planted one-line faults (mutants), whose outcomes and the RTL they ran on
  are under Measured results.

## Using it

| Command | What it does |
| --- | --- |
| `make test` | the test command: builds and runs the unit and top-level tests of CI with Verilator, assertions on, from random initial state, on fixed seeds, at the full and the reduced configuration. It ends with `N passed, N failed`, and `COVERAGE=1` builds the tests for coverage |
| `make regress` | every registered test: those of `make test` and the longer or duplicate runs it leaves out (REGRESS_ONLY in the Makefile), with the random full-size top-level tests again on seeds 2 and 3 |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points over `make test COVERAGE=1`. It fails below 90%, on an unhit cover point, on an exclusion that matches nothing or on a missing data file. `COVERAGE_REUSE=1` reports on the run just made |
| `make lint` | Verilator `-Wall` with its Verilog-2005 grammar and slang on the full, reduced and macro builds, Icarus `-g2005` at the reduced size with and without the macros, and slang on every test harness |
| `make elab` | Yosys `read_slang` of the whole design at the reduced and full sizes. It fails on a latch, a combinational loop, an undriven or multiply driven net, or an initial value |
| `make formal`, `make formal-long` | the SymbiYosys proofs of CI under `dv/formal`, and the longer proofs and cover runs under `dv/formal/*/long` (outside CI). An undecided or timed-out proof fails, and `make formal` ends with `N passed, N failed` |
| `make mutants` | applies mutant rows of `mutants/table.tsv` to a copy of `rtl/` and runs each row's test (the rows are deliberate test bugs, never applied to the product). CI runs the rows of `mutants/ci_rows.txt`, and `MUTANT_IDS=all` runs every row |
| `make churn` | the churn of the requirements in full, 20,000 operations at full size (outside CI). `CHURN_TIMEOUT` sets its run limit, an hour by default |
| `make fill` | the four full-size dense fills one insert at a time, for the exact occupancy of the first FULL (outside CI) |
| `make flood` | the scrub pass at the reset rate under the full-size memory-error flood, about two million cycles (outside CI) |
| `make budgets` | checks that the boundary budgets of `syn/constraint.sdc`, by which each unit is laid out alone, add up over every connection of `wtn_top` at the pnr size |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 320 MHz of the whole `wtn_top` at full size, 52 minutes at a peak of 7.4 GB on two cores (outside CI). `SYNTH_UNITS="wtn_cmp ..."` times units alone |
| `make synth-pnr`, `make synth-units`, `make synth-units-pnr` | ASAP7 synthesis and timing of the whole design at the make pnr size, and a generic Yosys cell count of every unit at the full and the pnr size |
| `make pnr` | the OpenROAD flow on every unit at the pnr size, `PNR_JOBS` units side by side, and `scripts/pnr_report.py` on all thirteen (outside CI) |
| `make gatesim` | the gate-level checks of the pnr-size netlist of `make synth-pnr`: `gate-rtl` (top_smoke on the RTL as synthesis reads it), `gate-smoke` (top_smoke on the netlist, its cells as their Liberty functions, in Verilator) and `gate-reset` (Icarus, the platform's cell models, from unknown state). `make gate-equiv` runs the netlist-against-RTL check outside it |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make elab`, `make budgets`, `make test COVERAGE=1`, `make coverage COVERAGE_REUSE=1`,
`make mutants` and, beside the mutants, `make formal`, and prints its wall
and CPU time. What CI leaves out and the tools that the targets expect are in
the verification plan (section Running), synthesis and layout in the physical
sign-off. Both are in `doc/`. The design is in `rtl/`, its tests and proofs in
`dv/`, the flow setup in `syn/`, and builds go under `build/` (or `BUILD_DIR`).

## Measured results

Every figure was measured on seed 1 by the make target and test in the last
column, unless its row names another seed, and on this tree unless its row
says otherwise. The runs that `make regress` adds to `make test` ran as one
`make test TESTS_ONLY=...` together with the tests of `make churn`, `make
fill` and `make flood` (102 passed, 0 failed), and the runs of `make test` in
CI's instrumented build (92 passed, 0 failed). The proof and mutant rows name
the runs they come from, and the layout row the RTL of each layout.

| Figure | Requirement | Measured | Target (tests) |
| --- | --- | --- | --- |
| Search latency | one constant, at most 16 cycles | 12 cycles on every result | `make regress` (every top-level test) |
| Searches accepted under saturating load while updates run | at least 15 in every 16 cycles | at least 15 in all 35,798 windows (lookup), 179,766 windows (churn) | `make regress` (top_lookup, top_churn) |
| Search rate | 297.6 Mpps, minimum-size traffic at 200 Gb/s | 300 Mpps (at least 15 searches in every 16 cycles at 320 MHz). 320 MHz is met in both synthesis runs below and in every unit layout under the boundary budgets. Skew between the units is not covered (see the layout row and the known issues) | `make regress` (top_lookup, top_churn), `make pnr-unit-<unit>`, `make synth`, `make synth-pnr` |
| Results against the reference model | every result | 78,514 of 78,514 with 2,404 routes of the clustered length mix | `make regress` (top_lookup) |
| Churn at 75% occupancy | over 20,000 operations, at most 20 maintenance cycles and 320 cycles (one million operations a second at 320 MHz) per operation, and every search returns the longest match among routes committed before it | 20,000 operations: 5.32 maintenance cycles and 90.7 cycles per operation, occupancy 74.9% to 75.1%, at least 15 searches accepted in all 1,814,326 16-cycle windows, 2 scrub passes, 1,874,459 results checked. 2,000 operations: 5.26 and 89.8, occupancy 74.9% to 75.1% | `make churn` (top_churn_long), `make regress` (top_churn) |
| First FULL in a dense fill, after the overflow store is full | at least 85% of the class's slots, each failure printed with its prefix | IPv4 class on two banks 88.89% (first spill to the overflow store at 76.28%), four-way IPv6 class on four banks 91.23% (78.85%), two-way IPv6 class on three banks 87.53% (74.33%), one IPv4 table in VRFs 0 to 63 90.56% (82.28%). Every FULL was printed with its prefix and the occupancy | `make fill` (top_fill_v4_exact, top_fill_v6l_exact, top_fill_v6s_exact, top_fill_vrf_exact) |
| Maintenance cycles for one copy of an insert, walk included | at most 19 (specification) | 19 for copy 0 of a two-copy route walking 8 deep, 288 cycles under one slot in 16 | `make regress` (engines_full) |
| Single-bit flip corrected in place | within 4,096 cycles, under a flood counted from the reporting read as the specification does (the known issues give the case of a dropped report) | worst 328 cycles, and 2,162 with every repair queue full at saturating load. 2,538 under a flood with commands and saturating searches and 3,138 with the scrubber at rate 64, both floods flipping a repaired bit again once its stuck window has passed (319 and 619 times). The same bit of a hot slot flipped twice 4,099 cycles apart was repaired 27 and 33 cycles after its first read, with no STUCK entry | `make regress` (top_ecc, the ecc unit test, top_flood, top_flood_scrub, top_ecc_window) |
| Double-bit error in a bank slot or a default entry | enters the fault queue with bank, set and way | one FAULT_HEAD entry of the uncorrectable kind with the bank, set and way of the slot, for a slot of a hot route with commands running and for an IPv6 default entry (bank NUM_BANKS + 1, the VRF as set). Repair leaves the slot as it is, and WRITE_SLOT or a new default rewrites it | `make regress` (top_ecc) |
| Command time under that flood, from the last beat to the completion | INSERT 10,174 for one copy and 10,158n + 4,911 ceil(n/8) + 32 for n copies, DELETE and MODIFY 4,728n + 48 cycles (specification) | INSERT 6,220 (four copies), DELETE 4,141 (one copy), MODIFY 4,140 (one copy), over 538 commands | `make regress` (top_flood) |
| FLUSH_VRF with stuck bits in rows it writes, idle and under saturating searches | 4,728 (4,101 + n) + 48 cycles at full size, 760 (13 + n) + 48 reduced (specification) | full size: 46,318 cycles over 104 rows idle, 134,574 over 103 rows loaded, every stuck way in the fault queue; reduced: 208 idle, 462 loaded | `make regress` (top_hard_flush, top_hard_flush_reduced) |
| Commands with stuck bits in route rows and defaults (and, reduced, the scrubber) under saturating searches, closed by a FLUSH_VRF | every command within its stated bound, the flush within 4,728 (4,101 + n) + 48 cycles at full size | reduced, 3,000 operations: longest INSERT 1,260, DELETE 813, MODIFY 780 cycles (bounds 1,342 for an INSERT of one copy, 1,326n + 495 ceil(n/8) + 32 of n copies, 760n + 48 for DELETE and MODIFY), closing flush 734 against 19,808. Full size, 100 operations: closing flush 146,478 of 20,401,368 cycles on seed 1, 146,590 and 145,874 on seeds 2 and 3; longest INSERT 236, DELETE 141, MODIFY 140 cycles; at least 15 searches in all 154,031 16-cycle windows; 145,270 results checked | `make test` (top_hard_churn_reduced), `make regress` (top_hard_churn, top_hard_churn_seed2, top_hard_churn_seed3) |
| Commands beside a stuck bit in a hot row, and in a default entry read by every search of its VRF, under saturating searches | the no-fault figures plus the one repair that the slot costs, 64 cycles (specification, Stuck slots, and test plan) | worst INSERT 236, DELETE 140, MODIFY 124 cycles with and without the stuck bit in both cases (322 commands each). Each stuck slot cost one repair, one STUCK fault-queue entry and COUNTER STUCK 1, and at least 15 searches were accepted in all 55,434 windows. Seed 2 gave the same with and without the stuck bit (worst INSERT 236), and seed 3 the same except DELETE, worst 60 cycles without the stuck bit and 76 with it, within the one repair of 64 cycles that the test allows | `make regress` (top_stuck, top_stuck_seed2, top_stuck_seed3) |
| Searches while disabled over faulty default entries | hit 0, error 0 | 800 searches, none flagged | `make test` (top_hard_disabled_reduced) |
| Longest grant wait of each maintenance agent | 863, 5,199, 4,911 and 4,687 cycles (specification) | 862, 5,198, 4,910 and 4,686 with every agent at its longest transactions | `make test` (the sched unit test) |
| Scrub pass at the reset rate of 256, full size, with 40,892 flips (6,363 of them a repaired bit flipped again after its stuck window) and 11,268 commands | 1,048,576 cycles a pass, a read at most 15 ticks late | pass ended 1,047,041 to 1,047,060 cycles after the rate was written, bound 1,046,272 to 1,052,176. The worst repair came 2,438 cycles after its reporting read, and the fault queue was empty at the end. Seeds 2 and 3 pass too (pass end 1,047,313 to 1,047,335 and 1,046,788 to 1,046,822, worst repair 2,441 and 2,474) | `make flood` (top_flood_scrub_long and its seeds 2 and 3) |
| Management | per-VRF /0 defaults, VRF flush and slot read-back work, and per-class occupancy counters equal the number of valid slots | passes. /0 defaults of both families are inserted, refused as EXISTS, modified and deleted, and written and read back through the default-table window. FLUSH_VRF runs under searches. READ_SLOT of bank slots is checked against the backdoor and of every overflow entry against the model, and CLASS_OCC of every class against a backdoor count of valid slots, also after DELETE and MODIFY of a route whose copies WRITE_SLOT stored beside its entry | `make regress` (top_corner, top_mgmt, top_copies), `make test` (top_corner_reduced, top_mgmt_reduced, top_copies_reduced) |
| Coverage | at least 90% of lines and of branches, and every cover point of the test plan | 99.8% of lines (3,123 of 3,128) and 99.5% of branches (1,118 of 1,124) over the 92 runs of `make test` at both configurations, 228 of 228 cover points hit, on this RTL's tests built for coverage | `make test COVERAGE=1`, `make coverage COVERAGE_REUSE=1` |
| Deliberate test bugs (mutants) | 30 drawn, each caught, proved equivalent, or at most 2 waived | 86 rows (draws of 30, 30, 2 and 20, the last over the ACL units, and 4 rows that followed the walk and the sequencer): 81 caught, 3 proved equivalent (m17, m54, m55), 2 waived (m09, m18), no errors. All rows but m03 ran on this tree (m03, whose full-size build was stopped, on release 1.0), as the verification plan gives in section Mutants | `make mutants` in CI, `make mutants MUTANT_IDS=...`, `make mutants MUTANT_IDS=all` |
| ACL results against the reference model, both sizes | every LPM and ACL result checked, latency constant | top_acl (500 rules in 48 tables, 400 ACL operations, mixed with routes, saturating searches) and its directed, checker, overflow, flip and reset cases pass at full and reduced size, with both results at 12 cycles | `make regress` (top_acl, top_acl_directed, top_acl_checker, top_acl_ovf, top_acl_flip, top_acl_reset), `make test` (their reduced runs) |
| Proofs of the requirements at the reduced size | the five proofs at two banks of eight sets, two ways and 8-bit addresses, with the depth of every bounded proof stated | the 10 proofs of CI pass. `make formal-long` also proves the delete engine's limit at four banks and the DELETE half of the no-leak proof within depth 26 (slot_leak_resident, 29 minutes), on the RTL of release 1.0. Depths and abstractions are in the verification plan, section Proofs | `make formal`, `make formal-long` |
| CI time | aims at half an hour | 40.5 minutes and 75.4 CPU minutes, 98 passed, 0 failed, held to two cores beside other runs at a load of 8 to 13 on 8 cores (every step in the verification plan, section Continuous integration) | the CI script `.ci/run` |
| Full-size synthesis and timing | the whole design synthesized and timed at 320 MHz, failing paths fixed in the RTL | 659,280 cells and 885,167.9 um2 with 544 macros, worst setup slack +587.3 ps at WC before placement (`s_search_valid` to `s_search_ready`), no failing path (worst paths in the physical sign-off, section Results) | `make synth` |
| Gate-level check | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known | the pnr-size netlist of this RTL (166,652 cells, 37,593.1 um2, 24 macros, worst setup slack +488.2 ps under the block's port budgets) passes top_smoke against the reference model (3,135 searches, 0 errors), and every control output is known 4 cycles after reset from unknown state. The netlist is proved sequentially equivalent to the RTL (28,211 flop pairs, 30,238 miter outputs, all 152 slices proved in one run, the longest in 769 s) | `make synth-pnr`, `make gatesim` (gate_rtl, gate_smoke, gate_reset), `make gate-equiv` |
| Layout at the pnr size, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, at 320 MHz | all thirteen units routed under the boundary budgets of `syn/constraint.sdc`, which `make budgets` checks, each meeting every criterion. Seven units were laid out on the RTL of commit 90ba611, whose `rtl/` differs from this tree's in comments only, and the six others on the RTL of commit 0de83ef, their sources unchanged since. The worst setup slack is +164.2 ps (wtn_csr, WC) and the worst hold slack +4.9 ps (wtn_bank, BC). Skew between the units and the glue of `wtn_top` are not covered (see the known issues). Every unit's figures are in the physical sign-off, section Results | `make pnr-unit-<unit>` for each unit, `scripts/pnr_report.py` (what `make pnr` runs), `make budgets` |

The known issues, from failing tests to departures from the requirements,
stand in one list, the Known issues in `doc/`.
