# Witney-LPM

Witney-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6
routes in 1,024 VRFs, written in Verilog-2005 to replace an external TCAM. The
table lives in 16 single-port SRAM banks of 4,096 sets by four SECDED-protected
72-bit slots, a 128-entry overflow store and a per-family, per-VRF default
table. Every search reads one set in every bank of its family, compares all
slots in parallel and picks the longest matching length, so it takes the same
12 cycles whatever the table holds. Inserts, deletes and modifies borrow
single pipeline cycles, at most one in 16 while searches saturate the port.

This is release 1.0 (register VERSION reads 1.0). Every one of the twelve
units is routed on this RTL with every criterion of `make pnr` met, reported
together from one work folder, the gate-level check passes on its netlist,
and every long release run below was made on it. The interface
specification also describes ACL classification for version 1.1, which this
RTL does not have yet.

```
 s_search ──► wtn_sched ──► wtn_key ──► wtn_bank x16 ──► wtn_cmp ──► wtn_arb ──► FIFO ──► m_result
                  ▲   (slot      │  cycles 1-2   cycle 3-4      cycles 5-6    cycles 7-11
                  │   choice)    └──► wtn_ovf (overflow store, compared in cycle 3) ──┘
                  │                                  default table in wtn_arb ──┘
  maintenance ────┤ ◄── wtn_ecc (init sweep, repair, scrub, faults)
  requests        │ ◄── wtn_csr (default-table window)
                  │ ◄── wtn_ins (walk), wtn_del ◄── wtn_cmd ◄── s_cmd
                  │                            └──────────► m_cpl
  responses (cycle 7) ──► every agent
 s_axil ──► wtn_csr ──► class table, bank ownership, enable, counters, irq
```

## Features

- The complete search path at full size and at the reduced proof size: key and
  skew formation for both families, 16 banks, 64 SECDED decoders correcting in
  the search path, IPv4, two-way and four-way IPv6 entries, the overflow store,
  the per-family default table with its own check bits, and length arbitration.
  Latency is one constant of 12 cycles. A search accepted while the engine is
  disabled reads neither the banks nor the default table and returns a clean
  miss.
- The slot scheduler: one search per cycle, maintenance in idle cycles, and at
  most one forced maintenance cycle in any 16 while a search waits. The
  maintenance agents take turns, so every one of them has a stated longest
  wait for the grant, and every insert, delete, modify and flush a stated
  longest time, under any search load and any repair traffic.
- Commands on s_cmd with in-order completions on m_cpl: insert, delete,
  modify, read-slot, write-slot and flush-VRF, with every status code of the
  specification. Insert expands short routes in the shortest class and hides
  the copies behind the pending register until every copy is placed.
- The displacement walk: when every candidate row of a copy is full, the insert
  moves resident entries of the class to their rows in other banks, up to 8
  moves deep, recovering each victim's index through the inverse skew. Each
  bank mixes the folded VRF and fixed tag through its own matrix, so the
  dense fills reach 88% to 91% of a class's slots (`make fill`).
- FLUSH_VRF writes each bank of a set once, checks the row with the next read
  and sends any way that reads back wrong (a stuck bit) to the fault queue, so
  it ends within its stated bound under any fault.
- Registers on s_axil: identity and VERSION (1.0), control and the enable
  check, class table and bank ownership, density warnings, the default-table
  window, counters, the fault queue and interrupts. The C register header is
  `sw/wtn_regs.h`, checked against the register map by the `regs` test.
- Memory errors: repair queues per bank and for the default table, the
  background scrubber, the fault queue and the known-poison list. Slots that
  read wrong after every write (stuck bits) are handled as the specification's
  hard-fault rules state, and no agent livelocks on them. A slot whose
  repaired bit reads wrong again after the repair's write is listed as stuck:
  it costs one repair and one fault-queue entry of its own kind
  (FAULT_HEAD.kind), COUNTER STUCK counts it, and its later reports of that
  bit are ignored until an update rewrites it, while any other error in it is
  still repaired.
- SymbiYosys proofs at the reduced size of the five properties of the
  requirements, within the limits in the known issues, each property also
  written as concurrent SVA in a bound checker that runs in every Verilator
  test that binds its unit.
- Line, branch and cover-point coverage of `rtl/` from the test runs, and 66
  planted one-line faults (mutants), each caught by a test, proved equivalent
  or, for two, waived with a reason.

## Using it

| Command | What it does |
| --- | --- |
| `make test` | the test command: builds and runs the unit and top-level tests of CI with Verilator, assertions on, from random initial state, on fixed seeds, at the full and the reduced configuration; ends with `N passed, N failed`; `COVERAGE=1` builds them for coverage |
| `make regress` | every registered test: those of `make test` and the longer or duplicate runs it leaves out (listed as REGRESS_ONLY in the Makefile), with the random full-size top-level tests again on seeds 2 and 3 |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points over `make test COVERAGE=1`; fails below 90%, on an unhit cover point, on an exclusion that matches nothing or on a missing data file; `COVERAGE_REUSE=1` reports on the run just made |
| `make lint` | Verilator `-Wall` with its Verilog-2005 grammar and slang on the full, reduced and macro builds, Icarus `-g2005` at the reduced size with and without the macros, and slang on every test harness |
| `make elab` | Yosys `read_slang` of the whole design at the reduced and full sizes; fails on a latch, a combinational loop, an undriven or multiply driven net, or an initial value |
| `make formal` | the SymbiYosys proofs of CI under `dv/formal`; an undecided or timed-out proof fails; ends with `N passed, N failed` |
| `make formal-long` | the longer proofs and cover runs under `dv/formal/*/long` (outside CI) |
| `make mutants` | applies mutant rows of `mutants/table.tsv` to a copy of `rtl/` and runs each row's test (the rows are deliberate test bugs, never applied to the product); CI runs the rows of `mutants/ci_rows.txt`, `MUTANT_IDS=all` runs every row |
| `make churn` | the churn of the requirements in full, 20,000 operations at full size (outside CI); `CHURN_TIMEOUT` sets its run limit, an hour by default |
| `make fill` | the four full-size dense fills one insert at a time, for the exact occupancy of the first FULL (outside CI) |
| `make flood` | the scrub pass at the reset rate under the full-size memory-error flood, about two million cycles (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 320 MHz of the whole `wtn_top` at full size, about half an hour and 5 GB on a quiet machine (outside CI); `SYNTH_UNITS="wtn_cmp ..."` times units alone |
| `make synth-units`, `make synth-units-pnr` | generic Yosys cell count of every unit at the full and the pnr size |
| `make synth-pnr` | ASAP7 synthesis and timing of the whole design at the make pnr size |
| `make pnr` | the OpenROAD flow on every unit at the pnr size, `PNR_JOBS` units side by side, and `scripts/pnr_report.py` on all twelve (outside CI) |
| `make gatesim` | the gate-level checks of the pnr-size netlist of `make synth-pnr`: `gate-rtl` (top_smoke on the RTL as synthesis reads it), `gate-smoke` (top_smoke on the netlist, its cells as their Liberty functions, in Verilator) and `gate-reset` (Icarus, the platform's cell models, from unknown state); `make gate-equiv` runs the netlist-against-RTL check outside it |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make elab`, `make test COVERAGE=1`, `make coverage COVERAGE_REUSE=1`,
`make mutants` and, beside the mutants, `make formal`, and prints its wall
and CPU time. What CI leaves out, for time:

- tests: the full-size `top_smoke` (CI runs `top_smoke_reduced`), the
  full-size churn, floods, fills and hard-fault churn, the directed full-size
  walks other than the two chain walks, and the `engines_full`, `cmp_full`,
  `ovf_full`, `cmd_reduced` and `csr_reduced` unit runs. `make regress` runs
  them.
- seeds: every test runs on seed 1. `make regress` also runs top_lookup,
  top_churn, top_corner, top_ecc, top_flood, top_flood_defaults,
  top_flood_scrub and top_hard_churn on seeds 2 and 3 (`<test>_seed2`,
  `<test>_seed3`). All sixteen of these runs pass on the present RTL.
- mutants: CI runs 31 of the 66 rows (`mutants/ci_rows.txt`), at least one in
  every unit of more than 100 lines and half of them control rows; the rows on
  the other top-level tests, the full-size unit runs and the other engines rows
  run with `make mutants MUTANT_IDS=all`.
- proofs: the insert engine's limits, copies and cover runs, the delete
  engine's cover run, the four-bank proofs and slot_leak_resident run in
  `make formal-long`.

The tools it expects on the path are Verilator 5.052 with verilator_coverage,
slang, Icarus Verilog 13, Yosys with read_slang, SymbiYosys with yices,
bitwuzla and abc, eqy for the mutant equivalence proofs, and the OpenROAD flow
scripts for the synthesis and layout targets, whose folder `FLOW_HOME` must
name.

The files are laid out as follows: `rtl/` holds the design (`rtl/wtn.f` lists
it, `rtl/wtn_defs.vh` holds every shared width, opcode and offset), `dv/` the
testbenches, bound checkers, fakeram simulation models, proofs and coverage
exclusions, `doc/` the specification (`interface.rst`, with an integration
section), the microarchitecture (`design.rst`), the review table
(`design_review.rst`), the known issues (`known_issues.rst`), the test plan (`verification.rst`) and the sign-off
notes (`signoff.rst`), `syn/` the flow configuration and SDC, and `sw/` the
register header. Every build product goes under `build/` (or `BUILD_DIR`).

## Measured results

Every figure below was measured on seed 1 by the make target and test named
in the last column. Every test of `make regress`, on seeds 1, 2 and 3, the
proofs of `make formal` and slot_leak_resident, `make fill`, `make flood`,
`make churn` and every mutant row (`make mutants MUTANT_IDS=all`) ran on the
present RTL and passed, and the figures of `make test`, `make regress`,
`make fill`, `make flood` and `make churn` below are from those runs (the
fills and the churn gave the same figures as before).
So did the six proofs of `make formal-long` besides slot_leak_resident
(536 CPU seconds in all), and `make synth` at full size.

| Figure | Requirement | Measured | Target, test |
| --- | --- | --- | --- |
| Search latency | one constant, at most 16 cycles | 12 cycles on every result | `make regress`, every top-level test |
| Searches accepted under saturating load while updates run | at least 15 in every 16 cycles | at least 15 in all 24,842 windows (lookup), 155,398 windows (churn) | `make regress`, top_lookup, top_churn |
| Search rate | 297.6 Mpps, minimum-size traffic at 200 Gb/s | 300 Mpps (at least 15 searches in every 16 cycles at 320 MHz), with 320 MHz met in every unit layout and in the synthesis runs below | `make regress`, top_lookup, top_churn, `make pnr`, `make synth` |
| Results against the reference model | every result | 56,991 of 56,991 with 2,404 routes of the clustered length mix | `make regress`, top_lookup |
| Maintenance cycles per operation, churn of 20,000 operations at 75% occupancy | at most 20, and every search returns the longest match among routes committed before it | 4.74 over 20,000 operations, occupancy 74.9% to 75.1%, at least 15 searches accepted in all 1,618,838 16-cycle windows, 1 scrub pass, 1,660,734 results checked | `make churn`, top_churn_long |
| Cycles per operation in that churn | one million operations a second (320 cycles an operation at 320 MHz) | 80.9 | `make churn`, top_churn_long |
| The same churn over 2,000 operations | at most 20, and one million operations a second | 4.55 maintenance cycles and 77.6 cycles per operation, occupancy 74.9% to 75.1% | `make regress`, top_churn |
| First FULL in a dense fill, after the overflow store is full: IPv4 class on two banks | at least 85% of the class's slots, each failure printed with its prefix | 89.37% (first spill to the overflow store at 78.59%), every FULL printed with its prefix and the occupancy (`run_batch` in `dv/tests/top_fill/top_fill.sv`) | `make fill`, top_fill_v4_exact |
| The same, four-way IPv6 class on four banks | at least 85% | 90.55% (first spill at 75.98%) | `make fill`, top_fill_v6l_exact |
| The same, two-way IPv6 class on three banks | at least 85% | 88.34% (first spill at 70.69%) | `make fill`, top_fill_v6s_exact |
| The same, one IPv4 table in VRFs 0 to 63 | at least 85% | 91.15% (first spill at 78.54%) | `make fill`, top_fill_vrf_exact |
| Maintenance cycles for one copy of an insert, walk included | at most 19 (specification) | 19 for copy 0 of a two-copy route walking 8 deep, 288 cycles under one slot in 16 | `make regress`, engines_full |
| Single-bit flip corrected in place | within 4,096 cycles | worst 360 cycles | `make regress`, top_ecc |
| Double-bit error in a bank slot or a default entry | enters the fault queue with bank, set and way | one FAULT_HEAD entry of the uncorrectable kind with the bank, set and way of the slot, for a slot of a hot route with commands running and for an IPv6 default entry (bank NUM_BANKS + 1, the VRF as set). Repair leaves the slot as it is, and WRITE_SLOT or a new default rewrites it | `make test`, top_ecc |
| Repair with every repair queue full at saturating load | within 4,096 cycles | worst 2,162 cycles | `make regress`, ecc (unit) |
| Repair during a flood of single-bit errors with commands and saturating searches | within 4,096 cycles, counted from the reporting read as the specification does (the known issues give the case of a dropped report) | worst 2,507 cycles (top_flood), 2,953 cycles with the scrubber at rate 64 (top_flood_scrub) | `make regress`, top_flood, top_flood_scrub |
| Command time under that flood, from the last beat to the completion | INSERT 10,142n + 32, DELETE and MODIFY 4,728n + 48 cycles (specification) | INSERT 4,268 (one copy), DELETE 4,140 (one copy), MODIFY 4,348 (four copies), over 607 commands | `make regress`, top_flood |
| FLUSH_VRF with stuck bits in rows it writes, idle and under saturating searches | 4,728 (4,101 + n) + 48 cycles at full size, 760 (13 + n) + 48 reduced (specification) | full size: 46,483 cycles over 119 rows idle, 134,478 over 99 rows loaded, every stuck way in the fault queue; reduced: 208 idle, 494 loaded | `make regress`, top_hard_flush, top_hard_flush_reduced |
| Commands with stuck bits in route rows, defaults and the scrubber under saturating searches | within their stated bounds | 3,000 operations, longest INSERT 1,500, DELETE 925, MODIFY 876 cycles (bounds 1,310n + 32 and 760n + 48), closing flush 604 against 12,968 | `make test`, top_hard_churn_reduced |
| Closing FLUSH_VRF of the full-size hard-fault churn, 100 operations with stuck bits in routes and defaults under saturating searches | 4,728 (4,101 + n) + 48 cycles, every command within its bound | seed 1: 146,112 of 20,226,432 cycles (1,137,058 before the stuck-slot rule); longest INSERT 252, DELETE 141, MODIFY 124 cycles; at least 15 searches in all 154,586 16-cycle windows; 145,810 results checked. Seeds 2 and 3: 145,836 and 146,640 cycles | `make regress`, top_hard_churn, top_hard_churn_seed2, top_hard_churn_seed3 |
| Commands beside a stuck bit in a hot row, and in a default entry read by every search of its VRF, under saturating searches | the no-fault figures | worst INSERT 92, DELETE 60, MODIFY 44 cycles with and without the stuck bit in both cases (341 commands each); one repair, one STUCK fault-queue entry and COUNTER STUCK 1 per stuck slot; at least 15 searches in all 55,092 windows | `make test`, top_stuck |
| Searches while disabled over faulty default entries | hit 0, error 0 | 800 searches, none flagged | `make regress`, top_hard_disabled_reduced |
| Longest grant wait of each maintenance agent | 863, 5,199, 4,911 and 4,687 cycles (specification) | 862, 5,198, 4,910 and 4,686 with every agent at its longest transactions | `make regress`, sched (unit) |
| Scrub pass at the reset rate of 256, full size, with 41,082 flips and 11,522 commands | 1,048,576 cycles a pass, a read at most 15 ticks late | pass ended 1,047,049 to 1,047,068 cycles after the rate was written, bound 1,046,272 to 1,052,176; worst repair 2,580 cycles after its reporting read | `make flood`, top_flood_scrub_long |
| Management | per-VRF /0 defaults, VRF flush and slot read-back work, and per-class occupancy counters equal the number of valid slots | passes. The IPv4 and IPv6 /0 defaults of one VRF are inserted, the IPv4 one again (EXISTS) and then deleted and the IPv6 one modified, and an IPv6 default is written and read back through the default-table window, with every search checked against the model. FLUSH_VRF of a VRF holding IPv4, IPv6 and /0 routes completes under searches, and its searches then miss. READ_SLOT of a bank slot matches the backdoor, and of every overflow entry the model. CLASS_OCC of every class equals a backdoor count of valid slots after loading, after the counter checks, after re-enables and after a layout change | `make test`, top_corner, top_mgmt |
| RTL line and branch coverage | at least 90% each | 99.6% of lines (2,568 of 2,579) and 99.4% of branches (946 of 952), merged over the 54 runs of `make test` at both configurations (two of them, the ACL model's self-test, reach no RTL), 9 exclusions with their reasons in `dv/coverage/exclusions.txt`, in the last `.ci/run` | `make test COVERAGE=1`, `make coverage COVERAGE_REUSE=1` |
| Test plan cover points | every point hit | 222 of 222 hit | `make coverage` |
| Deliberate test bugs (mutants) | 30 drawn, each caught, proved equivalent, or at most 2 waived | 66 rows (draws of 30, 30 and 2, and 4 rows that followed the walk and the sequencer): 61 caught, 3 proved equivalent (m17, m54, m55), 2 waived (m09, m18), no errors. All 66 rows ran on the present RTL in 49.2 CPU minutes with the baselines and 21 minutes of wall time, two rows at a time on an 8-core machine beside a layout and the full-size synthesis | `make mutants MUTANT_IDS=all`, `make mutants MUTANT_IDS="…"` (rows in `doc/verification.rst`) |
| Proofs of the requirements at the reduced size | the five proofs at two banks of eight sets, two ways and 8-bit addresses, with the depth of every bounded proof stated | the 10 runs of CI pass (4.4 CPU minutes in the last `.ci/run`); the delete engine's limit is also proved at four banks, and the DELETE half of the no-leak proof within depth 26 (slot_leak_resident, 29 minutes); depths and abstractions in `doc/verification.rst` | `make formal`, `make formal-long` |
| CI time | aims at half an hour | 9.5 minutes of wall time and 52.2 CPU minutes on the 8 cores of an otherwise idle machine (lint 1.1, elab 0.4, test 39.4, coverage 0.0, mutants 6.9 for 31 rows and formal 4.4 CPU minutes, as `.ci/run` prints them; user and system time of the whole run 52.2 minutes), and 26.0 minutes and 46.3 CPU minutes of the tree before the last model and document changes held to two cores (`taskset`) beside two layouts; both within our own limit of 100 CPU minutes, which keeps a 2-core machine within CI's limit; each on a clean clone with an empty HOME, 59 passed, 0 failed | `.ci/run` |

Synthesis of the whole design at full size (`make synth`, ASAP7, slow corner
WC, 320 MHz, before placement, input and output delays of 625 ps maximum and
50 ps minimum on every port), run on the present RTL: 469,853 cells and
860,610.2 um2, of which the 544 fakeram7 macros are most, worst setup slack
+917.1 ps and no failing path. The run took 26 minutes at a peak of 5.1 GB
beside one layout. The worst paths, all crossing units:

| Path | Slack (ps) |
| --- | --- |
| `wtn_slot_pipe` write row to the RAM write data of every bank | +917.1 |
| `wtn_slot_pipe` search VRF to `wtn_arb`, flop to flop | +1,123.1 |
| `wtn_ecc` poison list to its lost-fault count | +1,223.4 |
| `wtn_cmp` error report to the walk's row register in `wtn_ins` | +1,372.3 |

These three groups hold all of the 200 worst paths into flops, the last at
+1,398.3 ps, so every other path, the glue of `wtn_top` among them, has more
slack.

No path fails, so no RTL change was needed for timing, and the only exception
is the reset input, which has no buffer tree before placement. On the present
RTL the make pnr size synthesizes whole to 120,709 cells and 31,021.5 um2 with
24 macros and +1,578.6 ps worst slack (`make synth-pnr`), and that netlist
passes `make gatesim` (3,135 searches against the reference model with 0
errors, and every control output known after reset from unknown state).

`make pnr` lays out the twelve units alone at the pnr size (two banks of 512
sets, as the requirements ask, with 512 VRFs and a 16-entry overflow store,
every other parameter at full size), because the whole pnr size is past the
40,000 cells at which the flow takes a block unit by unit. Every routed unit
meets every criterion at 320 MHz: all nets routed, no router DRC violation,
and no negative setup or hold slack at WC or BC. The twelve were laid out on
this RTL by the per-unit targets of `make pnr` into one work folder, two at a
time, and `scripts/pnr_report.py` printed all twelve from it, as `make pnr`
does. `doc/signoff.rst` gives area, nets, run time and memory.

| Unit | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) | Result, `make pnr` |
| --- | --- | --- | --- | --- |
| wtn_sched | 186 | +1,498.1 / +1,706.9 | +91.6 / +52.6 | routed, passes |
| wtn_bank | 1,853 and 4 macros | +2,269.0 / +2,371.3 | +34.8 / +13.3 | routed, passes |
| wtn_cmd | 4,099 | +1,603.7 / +1,752.4 | +66.3 / +47.1 | routed, passes |
| wtn_arb | 5,842 and 16 macros | +1,418.2 / +1,794.0 | +37.0 / +8.7 | routed, passes |
| wtn_slot_pipe | 7,426 | +2,002.8 / +2,236.0 | +35.0 / +24.2 | routed, passes |
| wtn_csr | 8,487 | +1,624.1 / +1,767.5 | +76.3 / +43.5 | routed, passes |
| wtn_del | 10,225 | +1,300.4 / +1,933.3 | +76.0 / +35.5 | routed, passes |
| wtn_key | 11,841 | +1,002.6 / +1,794.7 | +37.3 / +27.3 | routed, passes |
| wtn_ecc | 13,178 | +1,066.7 / +1,833.8 | +79.3 / +48.0 | routed, passes |
| wtn_cmp | 15,244 | +1,394.2 / +2,001.6 | +35.1 / +31.0 | routed, passes |
| wtn_ovf | 19,935 | +1,478.0 / +1,995.4 | +56.3 / +23.3 | routed, passes |
| wtn_ins | 29,142 | +1,222.4 / +1,852.3 | +64.3 / +37.8 | routed, passes |

## Known issues

The known issues stand in one list, `doc/known_issues.rst`: the tests that
fail, with the reason each is listed, the targets missed, the parts of sign-off
not yet passed, the departures from the requirements and the weaknesses found
by review.
