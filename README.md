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
                  │ ◄── wtn_ins, wtn_del ◄── wtn_cmd ◄── s_cmd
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
- Commands on s_cmd with in-order completions on m_cpl: insert (with prefix
  expansion in the shortest class, hidden behind the pending register until
  every copy is placed), delete, modify, read-slot, write-slot and flush-VRF,
  with every status code of the specification.
- Registers on s_axil: control and the enable check, class table and bank
  ownership, density warnings, the default-table window, counters, the fault
  queue and interrupts. The C register header is `sw/wtn_regs.h`.
- Memory errors: repair queues per bank and for the default table, the
  background scrubber, the fault queue and the known-poison list.

Not built yet: the displacement walk of an insert (an insert whose candidate
rows are full goes straight to the overflow store), the SymbiYosys proofs,
coverage and make pnr.

## Using it

| Command | What it does |
| --- | --- |
| `make test` | builds and runs every unit and top-level test with Verilator, assertions on, from random initial state, on fixed seeds; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the full, reduced and macro builds, and slang on every test harness |
| `make elab` | Yosys `read_slang` of the whole design at the reduced and full sizes; fails on a latch, a combinational loop, an undriven or multiply driven net, or an initial value |
| `make mutants` | applies each row of `mutants/table.tsv` to a copy of `rtl/` and runs that row's test (the rows are deliberate test bugs, never applied to the product); a survivor listed in `mutants/equivalent.tsv` must also pass a SymbiYosys equivalence proof against the original unit |
| `make synth` | ASAP7 synthesis of the full-size design with the fakeram7 macros, then OpenSTA at 320 MHz (outside CI) |

CI runs `.ci/run`, which installs what it needs and calls `make lint`,
`make elab`, `make test` and `make mutants`. The tools it expects on the path
are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys (for the mutant
equivalence proofs), and the OpenROAD flow scripts
for `make synth`.

The files are laid out as follows: `rtl/` holds the design (`rtl/wtn.f` lists
it, `rtl/wtn_defs.vh` holds every shared width, opcode and offset), `dv/` the
testbenches, bound checkers and fakeram simulation models, `doc/` the
specification (`interface.rst`), the microarchitecture (`design.rst`), the
review table (`design_review.rst`) and the test plan (`verification.rst`),
`syn/` the flow configuration and `sw/` the register header.

## Measured results

Every figure below was measured by `make test` (the test named in the last
column) at the full configuration on seed 1, unless the row says otherwise.

| Figure | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Search latency | one constant, at most 16 cycles | 12 cycles on every result (49,133 results) | top_lookup, and every top-level test |
| Searches accepted under saturating load while updates run | at least 15 in every 16 cycles | at least 15 in all 19,768 windows | top_lookup |
| Results against the reference model | every result | 49,133 of 49,133 with 2,404 routes of the clustered length mix | top_lookup |
| Maintenance cycles per operation, churn at 77% occupancy | at most 20 | 2.00 over 2,000 operations | top_churn |
| Cycles per operation in the churn | at most 320 | 34.1 | top_churn |
| Single-bit flip corrected in place | within 4,096 cycles | worst 345 cycles | top_ecc |
| Repair with every repair queue full at saturating load | within 4,096 cycles | worst 2,162 cycles | ecc (unit) |
| Maintenance cycles per copy, insert without displacement, delete, modify | at most 2 per copy | 2 per copy; a multi-copy insert adds 2 (pending set and clear) | engines (unit) |
| Deliberate test bugs (mutants) | 30 drawn, each caught, proved equivalent, or at most 2 waived | 27 caught, 2 proved equivalent, 1 waived | make mutants |

Not measured yet: the dense-fill figure (first insert failure at 85% of a
class's slots), timing at 320 MHz and the cell count (make synth did not
finish, see below), and make pnr.

## Known issues

Each line is a missed target, a failing or missing test, or a weakness found
by review, with its reason.

- Insert has no displacement walk. An insert whose candidate rows are all full
  goes to the overflow store, so the dense-fill figure of 85% is not expected to
  hold yet and no dense-fill test exists.
- make synth did not finish at full size. Yosys was killed on memory twice on
  this 24 GB machine (peak 15.4 GB flat and 18.0 GB with hierarchical
  synthesis, both in the technology mapping step), so there is no timing or
  cell-count figure for 320 MHz yet.
- make pnr, the SymbiYosys proofs of the requirements, and make coverage are
  not written.
- A multi-copy insert costs 2n + 2 maintenance cycles for n copies, against a
  target of two per copy, because of the pending-register set and clear.
- When one scrub read finds errors in the default entries of both families of
  one VRF, wtn_top passes the IPv4 report first and the IPv6 one waits for the
  next scrub pass.
- A continuous stream of new correctable errors can hold the maintenance grant
  in wtn_ecc and delay commands without bound. The known-poison list only covers
  uncorrectable rows.
- Under heavy repair load the scrubber drops rate ticks, so a scrub pass can
  take longer than SCRUB_RATE times 2^SET_BITS cycles.
- The churn test runs 2,000 measured operations, not the 20,000 of the
  requirement, to keep it near a minute of simulation.
- Top-level tests run at the full configuration. At the reduced configuration
  only top_smoke_reduced runs.
- wtn_ins and wtn_del carry the same operation sequencer as two copies.
