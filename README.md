# Witney-LPM

Witney-LPM is an algorithmic longest-prefix-match engine for IPv4 and IPv6
routes in 1,024 VRFs, written in Verilog-2005 to replace an external TCAM. The
table lives in 16 single-port SRAM banks of 4,096 sets by four SECDED-protected
72-bit slots, a 128-entry overflow store and a per-family, per-VRF default
table. Every search reads one set in every bank of its family, compares all
slots in parallel and picks the longest matching length, so it takes the same
12 cycles whatever the table holds. Inserts, deletes and modifies borrow
single pipeline cycles, at most one in 16 while searches saturate the port.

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

## What works today

- The complete search path at full size and at the reduced proof size: key and
  skew formation for both families, 16 banks, 64 SECDED decoders correcting in
  the search path, IPv4, two-way and four-way IPv6 entries, the overflow store,
  the per-family default table with its own check bits, and length arbitration.
  Latency is one constant of 12 cycles.
- The slot scheduler: one search per cycle, maintenance in idle cycles, and at
  most one forced maintenance cycle in any 16 while a search waits.
- Commands on s_cmd with in-order completions on m_cpl: insert, delete,
  modify, read-slot, write-slot and flush-VRF, with every status code of the
  specification. Insert expands short routes in the shortest class and hides
  the copies behind the pending register until every copy is placed.
- The displacement walk: when every candidate row of a copy is full, the insert
  moves resident entries of the class to their rows in other banks, up to 8
  moves deep, recovering each victim's index through the inverse skew. Every
  moved route stays visible to searches, and one copy costs at most 19
  maintenance cycles.
- Registers on s_axil: control and the enable check, class table and bank
  ownership, density warnings, the default-table window, counters, the fault
  queue and interrupts. The C register header is `sw/wtn_regs.h`.
- Memory errors: repair queues per bank and for the default table, the
  background scrubber, the fault queue and the known-poison list. A walk moves
  a corrected victim with its corrected data and never moves or reuses an
  uncorrectable slot.

Not built yet: the SymbiYosys proofs of the requirements, coverage and make
pnr.

## Using it

| Command | What it does |
| --- | --- |
| `make test` | builds and runs every unit and top-level test with Verilator, assertions on, from random initial state, on fixed seeds, at the full and the reduced configuration; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the full, reduced and macro builds, and slang on every test harness |
| `make elab` | Yosys `read_slang` of the whole design at the reduced and full sizes; fails on a latch, a combinational loop, an undriven or multiply driven net, or an initial value |
| `make mutants` | applies each row of `mutants/table.tsv` to a copy of `rtl/` and runs that row's test (the rows are deliberate test bugs, never applied to the product); a survivor listed in `mutants/equivalent.tsv` must also pass a SymbiYosys equivalence proof against the original unit |
| `make churn` | the churn of the requirements in full, 20,000 operations at full size (outside CI) |
| `make fill` | the four full-size dense fills one insert at a time, for the exact occupancy of the first FULL (outside CI) |
| `make synth` | ASAP7 synthesis and OpenSTA timing at 320 MHz of every unit of `wtn_top` at full size, one unit per run (outside CI) |
| `make synth-units` | generic Yosys cell count of every unit at full size |
| `make synth-pnr` | ASAP7 synthesis and timing of the whole design at the make pnr size |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make elab`, `make test` and `make mutants`. The tools it expects on the path
are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys (for the mutant
equivalence proofs), and the OpenROAD flow scripts for the synthesis targets.

The files are laid out as follows: `rtl/` holds the design (`rtl/wtn.f` lists
it, `rtl/wtn_defs.vh` holds every shared width, opcode and offset), `dv/` the
testbenches, bound checkers and fakeram simulation models, `doc/` the
specification (`interface.rst`), the microarchitecture (`design.rst`), the
review table (`design_review.rst`) and the test plan (`verification.rst`),
`syn/` the flow configuration and `sw/` the register header. Every build
product goes under `build/` (or `BUILD_DIR`).

## Measured results

Every figure below was measured at the full configuration on seed 1 by the
make target and test named in the last column.

| Figure | Requirement | Measured | Target, test |
| --- | --- | --- | --- |
| Search latency | one constant, at most 16 cycles | 12 cycles on every result | `make test`, every top-level test |
| Searches accepted under saturating load while updates run | at least 15 in every 16 cycles | at least 15 in all 26,630 windows (lookup), 168,486 windows (churn) | `make test`, top_lookup, top_churn |
| Results against the reference model | every result | 63,626 of 63,626 with 2,404 routes of the clustered length mix | `make test`, top_lookup |
| Maintenance cycles per operation, churn of 20,000 operations at 75% occupancy | at most 20 | 4.82 over 20,000 operations, occupancy 74.9% to 75.1%, at least 15 searches accepted in all 1,646,886 16-cycle windows, 2 scrub passes | `make churn`, top_churn_long |
| Cycles per operation in that churn | at most 320 | 82.3 | `make churn`, top_churn_long |
| The same churn over 2,000 operations | at most 20 and 320 | 4.93 maintenance cycles and 84.2 cycles per operation, occupancy 74.9% to 75.1% | `make test`, top_churn |
| First FULL in a dense fill, after the overflow store is full: IPv4 class on two banks | at least 85% of the class's slots | 89.15% (first spill to the overflow store at 78.45%, store full at 89.12%) | `make fill`, top_fill_v4_exact |
| The same, four-way IPv6 class on four banks | at least 85% | 90.53% (first spill at 80.46%) | `make fill`, top_fill_v6l_exact |
| The same, two-way IPv6 class on three banks | at least 85% | 82.93% (first spill at 64.80%) (missed, see known issues) | `make fill`, top_fill_v6s_exact |
| The same, one IPv4 table in VRFs 0 to 63 | at least 85% | 70.49% (first spill at 11.77%) (missed, see known issues) | `make fill`, top_fill_vrf_exact |
| Maintenance cycles for one copy of an insert, walk included | at most 19 (specification) | 19 for copy 0 of a two-copy route walking 8 deep, 288 cycles under one slot in 16 | `make test`, engines_full |
| Walks under saturating searches | every route visible, at most 304 cycles per copy | depths 1 to 7, rows met twice, every result correct, at most 247 cycles | `make test`, top_walk_revisit, top_walk_depth3 |
| Single-bit flip corrected in place | within 4,096 cycles | worst 252 cycles | `make test`, top_ecc |
| Repair with every repair queue full at saturating load | within 4,096 cycles | worst 2,162 cycles | `make test`, ecc (unit) |
| Deliberate test bugs (mutants) | 30 drawn (34 rows now, with the walk's and the sequencer's share), each caught, proved equivalent, or at most 2 waived | 31 caught, 1 proved equivalent (m17), 2 waived (m09, m18); m31 survived `engines` and was then caught by `engines_full`, now its test | `make mutants` |

Synthesis (`make synth`, ASAP7, slow corner WC, 320 MHz, before placement).
Every unit of `wtn_top` is synthesized and timed alone at full size from the
same configuration and SDC, with input and output delays of 625 ps (maximum)
and 50 ps (minimum) standing in for its neighbours. A whole-design run has not
finished: it was killed at the script's 10 GB cap in technology mapping while
a variable part-select in `wtn_ins_pick` still blew up `wtn_del`, and once
that was cut a run passed technology mapping at 3.6 GB but was stopped after
15 minutes in ABC. `wtn_top`'s own glue logic is only timed inside the
pnr-size run.

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) |
| --- | --- | --- | --- | --- |
| wtn_bank (one of 16) | 4,494 | 50,170.0 | 32 | +2,245.9 |
| wtn_cmp | 99,521 | 14,136.9 | 0 | +1,542.3 |
| wtn_ovf | 155,833 | 22,536.4 | 0 | +1,793.5 |
| wtn_arb | 7,291 | 3,466.8 | 32 | +1,225.6 |
| wtn_key | 18,210 | 2,235.7 | 0 | +1,728.5 |
| wtn_ecc | 28,125 | 3,441.3 | 0 | +1,024.5 |
| wtn_ins | 41,523 | 5,331.9 | 0 | +1,281.8 |
| wtn_del | 17,429 | 2,208.5 | 0 | +1,603.2 |
| wtn_csr | 9,876 | 1,202.2 | 0 | +1,694.8 |
| wtn_cmd | 3,868 | 548.9 | 0 | +1,792.7 |
| wtn_slot_pipe | 5,675 | 1,439.3 | 0 | +2,270.7 |
| wtn_sched | 71 | 8.8 | 0 | +1,655.8 |

With 16 banks that is about 459,300 cells, 859,277 um2 of which 794,471 um2
are the 544 fakeram7 macros. The worst paths are in wtn_ecc, from the error
report input to the lost-fault counter. No path fails, so no RTL change was
needed for timing, and the only exception is the reset input, which has no
buffer tree before placement. The make pnr size (two banks of 512 sets, 512
VRFs, a 16-entry overflow store) synthesizes whole to 117,362 cells and
30,526 um2 with 24 macros and +1,689.3 ps worst slack (`make synth-pnr`).

## Known issues

Each line is a missed target, a failing or missing test, or a weakness found
by review, with its reason.

- The dense fill of a two-way IPv6 class on three banks, at the density
  minimums, reaches its first FULL at 82.9% to 84.8% of the class's slots,
  short of 85% (top_fill_v6s, listed in `dv/known_issues.txt`), while the IPv4
  and four-way IPv6 fills pass at about 90%. A two-way entry has only two
  positions per row, so the random walk of depth 8 explores fewer rows.
- The same IPv4 table loaded into VRFs 0 to 63 reaches its first FULL at 59% to
  70% (top_fill_vrf, listed). The skew folds VRF bits 5 and 4 onto the low
  index bits, which are the bits that expansion of short routes varies, so the
  copies of one route in many VRFs crowd into few rows. The skew function of
  the specification has to change to fix it.
- No whole-design synthesis at full size has finished, so `make synth` times
  each unit alone, before placement. Paths between units and the glue logic of
  `wtn_top` at full size are not timed.
- The make pnr size synthesizes to 117,362 cells, past the 40,000 cells at
  which the flow would take a block at reduced sizes or unit by unit; make pnr
  is not written.
- The SymbiYosys proofs of the requirements and make coverage are not written.
- A multi-copy insert of n copies costs at least 2n + 2 maintenance cycles and
  at most 20n, against a target of two per copy, because of the pending-register
  set and clear and the walks.
- When one scrub read finds errors in the default entries of both families of
  one VRF, wtn_top passes the IPv4 report first and the IPv6 one waits for the
  next scrub pass.
- A continuous stream of new correctable errors can hold the maintenance grant
  in wtn_ecc and delay commands without bound. The known-poison list only covers
  uncorrectable rows.
- Under heavy repair load the scrubber drops rate ticks, so a scrub pass can
  take longer than SCRUB_RATE times 2^SET_BITS cycles.
- The engines testbench and the walk cases are compiled at -O0, because
  Verilator turns their directed cases into one coroutine that gcc takes most
  of half an hour to compile with optimization.
- Only seed 1 is run.
