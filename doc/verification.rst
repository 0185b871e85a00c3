Witney-LPM verification plan
============================

The top-level testbench drives ``wtn_top`` through its own ports and checks
every result and every completion against a transaction-level reference model.
The model and the tests were written from the interface specification alone.
Where the two disagree, the specification decides which side is fixed.

Testbench
---------

The harness (``dv/tb/wtn_tb_top.sv``) instantiates ``wtn_top`` with the common
parameter set and holds the drivers, monitors, scoreboard and backdoor. Tests
are small top modules in ``dv/tests/<name>/`` that instantiate the harness and
call its tasks. Everything runs on fixed seeds with ``$urandom``, and every
test has a cycle watchdog.

=============== ==============================================================
Part            Job
=============== ==============================================================
search driver   valid/ready stream, random gaps or saturating, directed
                searches first; addresses inside committed routes, or random
command driver  packets built beat by beat as in the header and beat tables,
                random tvalid gaps, malformed packets on request
AXI4-Lite       ``write32`` and ``read32`` return the response code
ready patterns  random ``m_result_ready`` and ``m_cpl_tready``
monitors        one clocked block that records accepted searches, checks
                results in order, collects completions and measures
                acceptance
backdoor        reads and writes bank rows and default entries in the RAM
                models, decodes slots with the entry formats of the
                specification and finds every copy of a route
=============== ==============================================================

Reference model
~~~~~~~~~~~~~~~

The model (``wtn_model`` in ``dv/tb/wtn_tb_pkg.sv``) keeps routes per family,
VRF, length and prefix with their next hops and has no notion of placement.
A /0 route is the default of its family and VRF. A search returns the longest
route of its family and VRF that covers the address, and a miss while the
engine is disabled.

Command outcomes are decided when the completion header is taken, in order,
from the committed state. INSERT of a present route is EXISTS, DELETE and
MODIFY of an absent one NOT_FOUND, a malformed packet BAD_COMMAND and a
well-formed one while disabled DISABLED. FULL depends on placement, so the
model only bounds it. It counts the routes that are certainly in the overflow
store (no enabled class covers their length, or they would need more than 256
copies) and those that may be (class routes whose insert could have spilled),
and it bounds the occupancy of every bank row by the committed copies whose
candidate rows include it, since an entry only ever sits in one of its
candidate rows.

* FULL is required when the certain overflow entries fill the store.
* FULL is refused while the certain and possible overflow entries number fewer
  than OVF_DEPTH, when every copy of the route certainly has a free position,
  and, in a class that meets the density minimums of the specification, below
  85% of the class's slots.
* OK and FULL are both accepted otherwise.

From then on the model follows what the completion said. READ_SLOT and
WRITE_SLOT are checked against the backdoor, and a test that writes a slot
updates the model itself.

Search checking
~~~~~~~~~~~~~~~

When a search is accepted the scoreboard computes the set of results it may
see: the committed state with the first k commands in flight applied, for k
from 0 to the number of commands whose header beat was taken and whose
completion header was not. Each prefix is taken once with inserts applied and
once with inserts left out, because an insert may still complete FULL. While
the engine is changing its enable the miss is added, and while an enable after
a layout change runs, so is the answer of the defaults alone, since the banks
are cleared before the testbench sees the enable. The result must be in the
set, with the right tag, and in order.

The error flag must be 0 unless a test has injected a fault. After a
single-bit flip the flag may be set on any result and must be set on every
search whose address lies in the block of the flipped copy, until the
backdoor shows the row repaired. After a double-bit flip a flagged result may
also be the longest match of a subset of the routes, or a miss.

Stuck bits are held by the harness in the RAM models: every falling edge puts
them back after the rising-edge write, and the harness keeps the word last
written to each way, so it knows how many stuck bits disagree with it. A
search that reads a row or default entry with a stuck bit may set the flag at
any time, and must set it while a stuck bit disagrees with the word written
there. A slot with two stuck bits is a double-bit error, so a flagged result
that reads its row may have lost its routes, and a command on a route with a
candidate row holding such a slot may find the route absent. The model then
accepts NOT_FOUND for DELETE and MODIFY and OK for INSERT of a committed
route, and follows the completion. A slot stuck in three bits or more is
beyond SECDED and may keep an entry that was cleared, so results read through
its row are counted but not compared, and commands near it may complete with
either outcome.

Latency is checked on every result whose ``m_result_ready`` was high from
acceptance on, and must be 12 cycles. Acceptance is counted in every 16-cycle
window in which ``s_search_valid`` was high and the result FIFO had not been
stalled for 32 cycles.

Tests
-----

The top-level tests run the full configuration with the bound checkers of
``dv/checkers``, and those named ``*_reduced`` run the same test at the reduced
configuration (two banks of eight sets by two ways, 8-bit addresses, a
four-entry overflow store), where every full row, walk and overflow case comes
within a few hundred commands.

============ ==================================================================
Test         What it checks
============ ==================================================================
model        The reference model on hand-worked cases: nested IPv4 routes,
             per-family defaults, IPv6 /48 and /128, status codes, a search
             during an insert, copy counts, the overflow limit, flush, and the
             slot decoder and skew on an entry worked out by hand.
top_lookup   Use case 1. IPv4 routes drawn from the length mix of
             ``dv/tests/cases/v4_length_mix.txt`` and IPv6 routes from
             ``v6_length_mix.txt`` in four VRFs with defaults in two, loaded
             under light search load. Then saturating searches while inserts,
             deletes and modifies run, then mostly misses and defaults.
             Measures latency and the minimum accepts per 16-cycle window.
top_churn    Use case 2. One IPv4 class [16,32] with P = 20 on two banks,
             filled to 75% of its slots from the length mix (routes of /16 to
             /19 are expanded), then mixed inserts, deletes and modifies of
             every length in the class under saturating searches, steered to
             stay at 75%, then more with backpressure on ``m_result`` and
             ``m_cpl`` and gaps on ``s_cmd``. Measures COUNTER MAINT_CMD and
             cycles per operation, checks the per-command bounds of the
             specification, and reports the scrub passes. CI runs 2,000
             operations (``top_churn``), ``make churn`` runs 20,000
             (``top_churn_long``), and ``top_churn_reduced`` runs 20,000 at
             the reduced size.
top_fill     Use case 3. A class filled with random prefixes of the length mix
             until its first FULL, at the density minimums of the
             specification: IPv4 on two banks (``v4``), two-way IPv6 on three
             (``v6s``), four-way IPv6 on four (``v6l``), and one IPv4 table in
             VRFs 0 to 63 (``vrf``). After every insert CLASS_OCC and
             OVF_COUNT must move by exactly what the completion implies, no
             FULL may come before the overflow store is full, the first must
             come at or above 85% of the class's slots, and a FULL must leave
             every route where it was. Every FULL is printed with its prefix
             and the occupancy. CI sends inserts in batches until the first
             spill; ``make fill`` runs the same fills one insert at a time.
top_walk     Directed walks built from the specification's skew so that
             candidate rows collide: a four-way IPv6 entry displaced, walks
             that meet a row twice, a single-bit error in a moved slot next to
             a double-bit error in its row, saturating searches of every route
             of a depth-3 walk, a walk that fails at depth 8 with the overflow
             store free and full, and repeated inserts of existing expanded
             routes under searches that hit them (``top_walk_exists``). Checks
             the 19-cycle and 304-cycle bounds per copy.
top_corner   Expansion onto more-specific routes and its deletion, one prefix
             in 64 VRFs, searches while a route is rewritten, /0 /32 /127
             /128 routes, both defaults in one VRF and the delete of one,
             every status code and every kind of malformed packet, DISABLED,
             READ_SLOT and WRITE_SLOT against the backdoor, every overflow
             entry against the model, the overflow store filled to FULL, and
             FLUSH_VRF under search load.
top_ecc      Use case 4. Single-bit flips in slots holding IPv4 and IPv6
             routes, alone and several at once across banks, and in both
             default tables, each repaired within 4,096 cycles with the flag
             on every search that reads it. A double-bit flip in a hot slot
             with commands running, one FAULT_HEAD entry with bank, set and
             way, the poison kept through repair and cleared by WRITE_SLOT.
             A double-bit flip in a default entry, which then counts as
             absent.
top_mgmt     Use case 5. Register reset values, DECERR and SLVERR rules, the
             enable check (overlap, bank of a disabled class), density_warn,
             class writes refused while enabled, counters against the
             testbench's own counts, CLASS_OCC against a backdoor count of
             valid slots, the default-table window, disable during a long
             insert, searches while disabled, re-enable keeping the table and
             a layout change clearing it.
top_flood    Single-bit flips injected without pause across many rows of every
             bank and both default tables while inserts, deletes and modifies
             (walks included, on a cluster of routes sharing few rows) run
             under saturating searches, then with every repair queue kept
             full, then over-full so that reports are dropped. Every command
             must complete within the bound of the specification, counted
             from its last beat, every flip must be corrected in place within
             4,096 cycles of the first search certain to read it (measured
             again from a later read when its report was dropped), and
             DEF_CMD accesses within their stated wait.
             ``top_flood_defaults`` flips both default entries of one VRF and
             has one scrub read find them, idle and under load, then two
             searches. ``top_flood_scrub`` checks the scrub pass time under
             the flood against SCRUB_RATE x 2^SET_BITS with the stated lag of
             15 ticks; ``make flood`` runs it at the reset rate.
top_hard     Hard faults. ``top_hard_disabled`` flips and sticks bits in both
             default entries of two VRFs and in rows of their routes while
             the engine is disabled, with the scrubber stopped. Every search
             must miss with the error flag clear, and no entry may be
             repaired or enter the fault queue. Enabled again, the same
             searches are flagged. ``top_hard_flush`` sticks one and two
             bits, and every bit of one slot, in slots and default entries of
             one VRF, and of neighbours in other VRFs, then flushes the VRF
             idle and, refilled, under saturating searches. The flush must
             complete within its bound for the rows that hold the VRF, every
             stuck way it wrote that reads back bad must be in the fault
             queue (unless an earlier report left it on the known-poison
             list), no healthy slot may be, the VRF must miss and the others
             are checked route by route. The slot stuck in every bit still
             holds the flushed entry, so it is released after the first
             flush, before any search. ``top_hard_churn`` sticks slots of
             every kind in rows holding routes and in default entries, then
             runs inserts, deletes and modifies one at a time (walks on a hot
             cluster at full size) under saturating searches with the
             scrubber on. Every command must complete within its bound, the
             scrubber must keep its pass time (reduced size), and the run
             ends with a flush of a VRF with stuck slots of its own. CI runs
             the three at the reduced size and the first two at full size.
             The full-size churn is run with
             ``TESTS_ONLY=top_hard_churn``.
top_reset    Reset with searches, commands and stalled outputs in flight, and
             in the middle of a command packet. Every ready and valid output
             low during reset, no stale result or completion, an s_axil read
             in the first cycle after reset, and a search and a command
             offered from that cycle and accepted in the first cycle after
             the init sweep.
============ ==================================================================

Figures
~~~~~~~

=========================== ============ ================ ====================
Figure                      Requirement  Limit            Measured by
=========================== ============ ================ ====================
result latency              use case 1   12 cycles        every test
accepts per 16 cycles       use case 1   at least 15      top_lookup, top_churn
maintenance slots per op    use case 2   at most 20       top_churn
cycles per op               use case 2   at most 320      top_churn
first FULL, dense fill      use case 3   at least 85%     top_fill
maintenance slots per copy  walk bound   at most 19       top_walk, engines
repair time                 use case 4   4,096 cycles     top_ecc, top_flood
command time                interface    stated bound     top_flood, top_hard_churn
flush time                  interface    stated bound     top_hard_flush
grant wait per agent        interface    stated bound     sched
scrub pass time             interface    rate x sets      top_flood_scrub
occupancy counters          use case 5   equal            top_mgmt
=========================== ============ ================ ====================

CI runs the churn with 2,000 measured operations and the fills in batches,
to keep each run within a few minutes; ``make churn`` and ``make fill`` give
the figures of the requirements.

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit with logic of its own has a testbench in ``dv/unit/<unit>``, with
expected values from a model in the testbench. Among them, ``sched`` drives
the four maintenance agents as random transaction generators up to their
longest transactions, with full, random, gapped and no search load, sweeps,
resets and a flood of repair transactions, and checks every grant wait against
the bound it computes from the turn rule. ``ecc`` covers both default entries
of a VRF found by one read, a default queue with one free place, and the scrub
rate under a continuous repair load, below and above the rate at which a repair
and a scrub read fit in one tick.

Proofs
------

``make formal`` runs the SymbiYosys proofs at the reduced size of the
requirements (two banks of eight sets, two ways, 8-bit addresses). Only PASS
counts: FAIL, an undecided induction, an error or the time limit fails. Each
property is also written as concurrent SVA in a bound checker, so it runs in
every Verilator test that binds the unit. Each proof was shown to fail on a
copy of the RTL with one line broken.

=================== ================================= ===================== ======================================
Proof               Property                          Engine, depth         Abstraction and what it leaves out
=================== ================================= ===================== ======================================
walk_visible        a resident route R is whole, with smtbmc bitwuzla, bmc  the insert engine against a model of
(1)                 its next hop, in one of its       depth 38              the two banks holding a free but
                    candidate rows in every cycle of                        consistent table; walks of up to four
                    an insert                                               moves are inside the depth (task
                                                                            ``full``, depth 62, covers eight and is
                                                                            run by hand); the search's hit is left
                                                                            to arb_longest and the tests; R's place
                                                                            is fixed per task
key_sets (1)        READ_KEY and READ_MOVE give the   abc pdr, unbounded    free key and class fields
                    candidate rows of the
                    specification's skew
arb_longest (2)     the result is the longest         smtbmc k-induction,   wtn_cmp, wtn_ovf and wtn_arb with free
                    covering entry of the banks, the  depth 10 (every       rows, overflow entries and default
                    overflow store and the default,   pipeline register is  words; the set choice, the pending and
                    with the specification's tie      rewritten within 9    flush logic and the SECDED decoder are
                    rule                              cycles)               taken as given
engine_bound_* (3)  the insert and delete engines'    abc pdr, unbounded    grant within W cycles and responses 7
                    operations per transaction,                             cycles after issue with free data; the
                    transactions per copy, copy                             delete limit of 2 x banks + 1 is
                    order and promptness                                    proved at two banks
sched_wait (3)      every agent is granted within     smtbmc k-induction,   agents keep their stated transaction
                    its stated wait                   depth 2, with an      lengths and promptness (checked by
                                                      inductive invariant   engine_bound and the checkers)
slot_occ (4)        class occupancy equals the valid  smtbmc k-induction,   agents free, bound by the WRITE_ROW
                    slots of the banks it owns        depth 8               obligation on old_valid, which the
                                                                            leak checker asserts in every test
slot_leak (4)       a slot holding a copy of R means  smtbmc bmc, depth 28  ``wtn_top`` without the register block
                    R is committed or its insert or                         and ``wtn_ecc``, IPv4 commands only;
                    delete is in flight                                     one INSERT completes within the depth,
                                                                            a following DELETE does not
cmd_order (5)       each command completes exactly    smtbmc k-induction,   engines free, each done only while it
                    once, in order                    depth 4, with         holds a command; eventual completion
                                                      invariants            rests on engine_bound
=================== ================================= ===================== ======================================

The per-command bound of the specification is composed from sched_wait and
engine_bound: every transaction of a command waits at most its engine's turn,
and its maintenance cycles come at most 16 cycles apart.

Cover points
------------

The harness counts the result kinds, the searches with a command in flight
and the stalled handshakes, and prints them at the end of every test. The
other points are steps of the directed tests above.

* Every completion status, and every malformed kind (unknown opcode, early
  tlast, late tlast, length, VRF, bank, set, way and overflow entry out of
  range).
* Searches that hit a route, hit a default and miss, in both families.
* A search accepted while a command on the same route is in flight.
* Results taken with ``m_result_ready`` stalled and completions with
  ``m_cpl_tready`` stalled.
* Single-bit flips in data and check bits, double-bit flips, several rows of
  one bank queued at once, flips in both default tables.
* Reset during a command packet, during a result burst, and with completions
  waiting.

Running
-------

Each test registers itself through its ``test.mk``, so ``make test`` runs
them all and ``make test TESTS_ONLY=top_ecc`` runs one. A failing case is
kept in ``dv/tests/cases/failures.md`` as its stimulus, the expected result
and the result seen.
