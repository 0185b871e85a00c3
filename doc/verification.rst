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
top_smoke    Bring-up on a small harness of its own (``tb_top_smoke``), which
             ``make gatesim`` also runs on the netlist. Routes of one IPv4
             class are placed through the backdoor and searched back to back,
             beside default-table reads and under random backpressure on
             ``m_result``. Every result is checked against the test's own
             routes, with 12-cycle latency and at least 15 accepts in every
             16 cycles. SEARCHES and HITS must equal the test's counts, and
             after a reset in mid-traffic ID must read back in the first
             cycle and the engine must come up again and answer searches.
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
             cycles per operation, requires MAINT_CMD to stay within the sum
             of the maintenance-cycle bounds of the commands sent, and reports
             the scrub passes. ``make regress`` runs 2,000 operations at full
             size (``top_churn``), ``make churn`` runs 20,000
             (``top_churn_long``), and CI runs ``top_churn_reduced``, 20,000
             at the reduced size.
top_fill     Use case 3. A class filled with random prefixes of the length mix
             until its first FULL, at the density minimums of the
             specification: IPv4 on two banks (``v4``), two-way IPv6 on three
             (``v6s``), four-way IPv6 on four (``v6l``), and one IPv4 table in
             VRFs 0 to 63 (``vrf``). After every insert CLASS_OCC and
             OVF_COUNT must move by exactly what the completion implies, no
             FULL may come before the overflow store is full, the first must
             come at or above 85% of the class's slots, and a FULL must leave
             every route where it was. Every FULL is printed with its prefix
             and the occupancy. ``make regress`` sends inserts in batches
             until the first spill, ``make fill`` runs the same fills one
             insert at a time, and CI runs the IPv4, two-way and VRF fills at
             the reduced size (the four-way fill has no reduced run).
top_walk     Directed walks built from the specification's skew so that
             candidate rows collide: a four-way IPv6 entry displaced, walks
             that meet a row twice, a single-bit error in a moved slot next to
             a double-bit error in its row, saturating searches of every route
             of a depth-3 walk, a walk that fails at depth 8 with the overflow
             store free and full, repeated inserts of existing expanded
             routes under searches that hit them (``top_walk_exists``), and
             chains of four-way and two-way entries that walk every depth
             from 0 to 8 and fail one past (``top_walk_chain``,
             ``top_walk_chain_two_way``). Checks the 19-cycle and 304-cycle
             bounds per copy. ``top_walk_fail_reads`` runs the failing walk
             again and also requires all 9 reads of a walk to depth 8.
top_corner   Expansion onto more-specific routes and its deletion, one prefix
             in 64 VRFs, searches while a route is rewritten, /0 /32 /127
             /128 routes, both defaults in one VRF and the delete of one,
             every status code and every kind of malformed packet, DISABLED,
             READ_SLOT and WRITE_SLOT against the backdoor, every overflow
             entry against the model, the overflow store filled to FULL, and
             FLUSH_VRF under search load. At the reduced size, a two-copy
             /4 whose second copy finds its row full with the overflow store
             full must complete FULL while 300 searches of the first copy's
             block see no /4 hit and its row ends unchanged.
top_copies   A route with copies that WRITE_SLOT stores beside its own entry:
             a second entry in a free position of the same row, one in its
             candidate row of another bank of the class, and both. The entry
             is found by READ_SLOT over its candidate rows and each copy is
             written with the same words and another next hop. After MODIFY
             every copy must read back with the new next hop, and after
             DELETE every copy must read back empty, a search accepted after
             the completion must return the VRF's default (IPv4, two-way) or
             a miss (four-way), and CLASS_OCC and a backdoor count must equal
             the valid slots that WRITE_SLOT and the commands leave. The
             words are built from the slot format. Full size: IPv4 in a
             class [16,32] with P = 24 on three banks, two-way IPv6 in the
             other way pair and in another bank, four-way IPv6 in another
             bank. Reduced size: IPv4 in a class [5,8] with P = 5 on both
             banks, and two-way IPv6 in the other bank only, since it fills
             its set. CI runs the reduced size and ``make regress`` the full
             size.
top_copies_* Copies that commands must still find, each case at both sizes
(cases)      (``+top_copy_faults +CASE=...``). exists_lost inserts a
             two-copy route again after WRITE_SLOT has emptied its copy 0,
             with searches of copy 1 sent back to back from before the INSERT
             until after its completion. The INSERT must complete EXISTS and
             leave both rows as they were, and every search must hit the
             route. ovf_twice_modify and ovf_twice_delete write the overflow
             entry of a route that no class covers into a second, free entry,
             so that OVF_COUNT reads 2. After MODIFY both entries must read
             back with the new next hop, and after DELETE both must be
             invalid, OVF_COUNT must read 0 and a search must miss.
             other_class_modify and other_class_delete store a route of the
             longer of two IPv4 classes and write its slot into the row of a
             bank of the shorter class that searches of the route read.
             MODIFY and DELETE must act on that copy as well. Full size:
             classes [16,24] and [25,32] with P = 17 on four banks each, with
             a /16, a /12 and a /26. Reduced size: classes [4,5] and [6,8]
             with P = 5 on one bank each, with a /4, a /3 and a /7.
             exists_poison repeats exists_lost with copy 0 left in place and
             two of its slot bits flipped through the backdoor, so the slot
             reads uncorrectable. The INSERT must complete EXISTS, every
             search must hit the route (the error flag is allowed), and the
             slot must still read uncorrectable afterwards. other_class_exists
             writes the entry that the shorter class forms for a route of the
             longer class into a bank of the shorter class, at the set that
             class's index field and skew give, and then inserts the route.
             The INSERT must complete EXISTS and leave the candidate rows of
             the route's own class empty. ovf_and_bank inserts a route of the
             longer class into its bank and writes two overflow entries of it.
             MODIFY must rewrite all three and DELETE must clear all three,
             with OVF_COUNT back at 0. other_class_v6 runs at full size only,
             because four-way entries need four ways. It inserts a /48 of a
             two-way class [24,64] with P = 32 and writes its four-way entry
             into a set of the lowest bank of a four-way class [65,128] with
             P = 65, which owns banks below the two-way class, so that the
             copy wins the tie. After MODIFY both must read back with the new
             next hop, each in its own format, and a search of the prefix
             must return it. After DELETE both must read back empty and the
             search must miss. other_class_split_modify and
             other_class_split_delete repeat the other-class cases on two
             classes of different index ends, so the copy sits at the set and
             in the format of the bank's own class, which differ from those of
             the route's class. Full size: [8,19] with P = 19 on bank 0 and
             [20,32] with P = 20 on banks 1 and 2, with a /24. Reduced size:
             [1,4] with P = 4 on bank 0 and [5,8] with P = 5 on bank 1, with a
             /7. exists_group inserts a 16-copy route again after WRITE_SLOT
             has emptied copies 0 to 7, so that only the second transaction
             of check reads finds it, with searches of copy 8 throughout.
             Every MODIFY, DELETE and second INSERT of these cases runs under
             back-to-back searches of the route, each result checked against
             the model, and a case fails if no search was accepted while the
             command ran.
top_ecc      Use case 4. Single-bit flips in slots holding IPv4 and IPv6
             routes, alone and several at once across banks, and in both
             default tables, each repaired within 4,096 cycles with the flag
             on every search that reads it. A double-bit flip in a hot slot
             with commands running, one FAULT_HEAD entry with bank, set and
             way, the poison kept through repair and cleared by WRITE_SLOT.
             A double-bit flip in a default entry, which then counts as
             absent, and a write of the other family's default of that VRF,
             which must leave the bad entry flagged and listed.
             ``top_ecc_window`` flips one bit of a hot slot, lets the
             repair's write pass, and flips the same bit again so that its
             first read comes just after the stuck window (STUCK_WINDOW + 3
             cycles). Both flips must be repaired in place within 4,096
             cycles, and the fault queue and COUNTER STUCK stay at 0.
top_mgmt     Use case 5. Register reset values, DECERR and SLVERR rules, the
             enable check (overlap, bank of a disabled class), density_warn,
             class writes refused while enabled, counters against the
             testbench's own counts, CLASS_OCC against a backdoor count of
             valid slots, the default-table window, disable during a long
             insert, searches while disabled, re-enable keeping the table and
             a layout change clearing it, a read beside a SCRUB_RATE write at
             every offset of the access timing, SEARCHES beside CNT_CLEAR at
             full search load, and CTRL.enable set again while a long insert
             still runs.
top_flood    Single-bit flips injected without pause across many rows of every
             bank and both default tables while inserts, deletes and modifies
             (walks included, on a cluster of routes sharing few rows) run
             under saturating searches, then with every repair queue kept
             full, then over-full so that reports are dropped. Every command
             must complete within the bound of the specification, counted
             from its last beat, every flip must be corrected in place within
             4,096 cycles of the first search certain to read it (measured
             again from a later read when its report was dropped), and
             DEF_CMD accesses within their stated wait. Inside the stuck
             window of a repair the injector leaves the corrected bit alone
             while the slot still holds the word repair wrote, because the
             specification takes such a second flip for a stuck bit. Once
             the window has passed, one flip in eight goes back to the
             corrected bit of the bank's newest repaired slot, and the flood
             and scrub cases fail if none did. Every case ends with an empty
             fault queue and COUNTER STUCK at 0.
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
             ends with a flush of a VRF with stuck slots of its own. Every
             fault-queue entry must have a kind that fits its slot's history,
             and a last quiet window must see no repair and no write of any
             stuck slot. CI runs the three at the reduced size, and ``make
             regress`` runs all three at full size, the churn of 100
             operations (``top_hard_churn``) on three seeds. The
             churn's cycle watchdog follows the commands. At every last beat
             and every completion it is set to the stated bounds of the
             commands still open, added one after another, plus 20,000 cycles
             for the testbench's own steps, so a run that stops making
             progress fails within that time, however long the run. The
             harness's own wait for its oldest open command (400,000 cycles
             by default) is raised to the same sum, and the flush checker
             bounds each set at 80,376 cycles (17 transactions of 4,728), or
             2,280 at the reduced size (3 of 760). The test writes its
             progress every 50 operations and every 100,000 cycles of an open
             flush.
top_stuck    Stuck slots. One bit of a slot that searches read in most cycles
             sticks a third of the way into a run of inserts, deletes and
             modifies of other rows under saturating searches. The same
             command sequence runs after a reset with no fault, and again with
             the stuck bit in a /0 default entry read by every search of its
             VRF. The slot must cost one repair, one fault-queue entry of kind
             STUCK with its bank, set and way, COUNTER STUCK 1 and one write,
             and a later scrub pass must change nothing. No command may take
             more than 64 cycles longer than the same command without the
             fault (one repair, one more read and one misaligned slot), every
             command must keep its stated bound, and every result is checked
             against the model with the error flag on searches that read the
             slot. After an update of the row the slot must cost exactly one
             more repair and one more STUCK entry.
top_reset    Reset with searches, commands and stalled outputs in flight, and
             in the middle of a command packet. Every ready and valid output
             low during reset, no stale result or completion, an s_axil read
             in the first cycle after reset, and a search and a command
             offered from that cycle and accepted in the first cycle after
             the init sweep. ``top_reset_edge`` holds ``rst_n`` low for
             exactly one rising edge of ``clk``. At power-up from random
             state it drives no search and no command, polls STATUS until
             init_done reads 1, waits 20 cycles and reads every register
             against its reset value: every COUNTER, IRQ_STATUS, FAULT_STAT,
             FAULT_HEAD, CTRL, STATUS (0x3), the class, owner, ACL and range
             registers, with ``irq`` low. Then eight rounds (four at full
             size) load routes and give a slot of every route-bank row a
             single-bit error, empty IPv4 slots and empty default entries a
             double-bit error and the default entries that hold a route a
             single-bit error. Once COUNTER CORRECTED has moved, the
             one-edge reset comes under saturating searches with a DELETE or
             MODIFY running, so that reads with errors are in flight. After
             the register checks the round makes the fault-queue head's
             double-bit error and an already repaired single-bit flip again
             and searches them. The double-bit slot must enter the fault
             queue again and the flip must be repaired as a fresh one, so no
             list or remembered slot survives the reset. In alternate
             rounds every input stays idle after it and the registers are
             read as at power-up. In the others a search, a command and a
             STATUS read are offered in the first cycle after the reset. The
             read must be accepted within 8 cycles and show init_done 0, and
             the search and the command must both be accepted in cycle
             max(2^SET_BITS, 2^VRF_BITS) + 5, the first cycle with ``rst_n``
             high being cycle 0. The counters must then equal the
             testbench's own counts of those transfers, with MAINT_CMD 0
             because the command completes DISABLED without running. Every
             seed is a power-up state of its own, so the power-up case also
             runs alone on seeds 2 to 16
             (``top_reset_edge_power_reduced_seed<n>`` in ``make test``,
             ``top_reset_edge_power_seed<n>`` in ``make regress``).
top_checkers Legal command sequences run one command at a time with the
             checkers bound. ``top_checkers_flush`` inserts a route, flushes
             its VRF, inserts the neighbouring block (a prefix that differs
             only in the index field, so the leak checker gives it the same
             key), flushes the last VRF and modifies the new route.
             ``top_checkers_reflush`` inserts the first route again instead.
             ``top_checkers_acl_walk_reduced`` has an IPv4 class on one bank
             and an IPv6 ACL class on the other, and runs route inserts that
             walk, a MODIFY of a route the last walk moved and then an
             ACL_INSERT that moves nothing. Every status must be the one the
             specification gives, and every search is checked. At the end the
             route rows (all of the class at the reduced size, the candidate
             rows of the routes at full size), every overflow entry and every
             ACL set are read back with READ_SLOT and decoded. They must hold
             exactly the committed routes with their next hops, each with all
             its copies or one overflow entry, and the committed rules, each
             in one of its candidate sets, with ACL_OVF_COUNT equal to the
             rules held in no set. CI runs the three at the reduced size, and
             ``make regress`` runs the two flush cases at full size. The ACL
             case has no full-size run, because its route class's P of 5 is
             below SET_BITS there.
top_acl      ACL classification: the random test, its directed, checker,
             overflow, flip and reset cases, and top_acl_path, each at both
             sizes (see ACL classification).
============ ==================================================================

Figures
~~~~~~~

=========================== ============ ================ ==============================================
Figure                      Requirement  Limit            Measured by (test, make target)
=========================== ============ ================ ==============================================
result latency              use case 1   12 cycles        every top-level test (``make test``)
accepts per 16 cycles       use case 1   at least 15      top_lookup_reduced (``make test``),
                                                          top_lookup, top_churn (``make regress``),
                                                          top_churn_long (``make churn``)
maintenance slots per op    use case 2   at most 20       top_churn_long (``make churn``), top_churn
                                                          (``make regress``)
cycles per op               use case 2   at most 320      top_churn_long (``make churn``), top_churn
                                                          (``make regress``)
first FULL, dense fill      use case 3   at least 85%     top_fill_*_exact (``make fill``), top_fill_*
                                                          (``make regress``)
maintenance slots per copy  walk bound   at most 19       engines, top_walk_chain,
                                                          top_walk_chain_two_way (``make test``), the
                                                          other top_walk_* and engines_full
                                                          (``make regress``)
repair time                 use case 4   4,096 cycles     top_ecc_reduced (``make test``), top_ecc,
                                                          top_flood (``make regress``)
command time                interface    stated bound     top_flood, top_hard_churn (``make regress``)
command time, stuck slot    interface    no-fault + 64    top_stuck_reduced (``make test``), top_stuck
                                                          (``make regress``)
repairs per stuck slot      interface    exactly one      ecc_stuck, top_stuck_reduced (``make test``),
                                                          top_stuck (``make regress``)
flush time                  interface    stated bound     top_hard_flush_reduced (``make test``),
                                                          top_hard_flush (``make regress``)
grant wait per agent        interface    stated bound     sched (``make test``)
scrub pass time             interface    rate x sets      top_flood_scrub (``make regress``),
                                                          top_flood_scrub_long (``make flood``)
occupancy counters          use case 5   equal            top_mgmt_reduced, top_copies_reduced
                                                          (``make test``), top_mgmt, top_copies
                                                          (``make regress``)
=========================== ============ ================ ==============================================

``make regress`` runs the full-size churn with 2,000 operations and the fills
in batches, to keep each run within a few minutes, and CI runs them at the
reduced size. ``make churn`` and ``make fill`` give the figures of the
requirements.

Unit testbenches
~~~~~~~~~~~~~~~~

Every unit but wtn_bank, wtn_slot_pipe and ``wtn_top`` itself has a
testbench in ``dv/unit/``, with expected values from a model in the
testbench. Those three are driven only by the top-level tests. Among the
benches, ``sched`` drives the four maintenance agents as random transaction
generators up to their longest transactions, with full, random, gapped and no
search load, sweeps, resets and a flood of repair transactions, and checks
every grant wait against the bound it computes from the turn rule. ``ecc`` covers both default entries
of a VRF found by one read, a default queue with one free place, and the scrub
rate under a continuous repair load, below and above the rate at which a repair
and a scrub read fit in one tick. ``csr`` checks every register rule of the
interface specification, including each meeting of requests on one register
in the same cycle (a read beside a write at every offset of the access timing,
FAULT_POP beside a read and a new fault, CNT_CLEAR beside every counter's
increment, a write-1-to-clear beside a new event, CTRL.enable set again while
busy, DEF_ADDR and DEF_DATA refused while a default access is busy).
``ecc_stuck`` runs the stuck-slot cases against the bench's own model of
the rule: a stuck bit costing one repair and one STUCK entry while thousands
of reports follow, a probe search at every offset from ten cycles before to
three after the repair's write (only reads after the write may list the
slot), a flip of another bit of a repaired or listed slot, updates between
the repair and the repeat, the memory of two corrected slots per queue, a
full stuck list and a full fault queue, and stuck default entries. Three
cases cover the stuck window: the same bit flipped again so that it is read
one cycle after the window (repaired as a fresh flip, no STUCK entry, no
listing), read at 7/8 of the window (stuck, as before), and a stuck bit read
once every window plus a few cycles (one repair a read, never listed, while
flips in other banks keep their 4,096-cycle bound). At the reduced size the
first two run at every phase of the age tick.
``csr_fault`` runs the fault queue against a queue model for 200,000 random
cycles, with pops, pushes of the head's slot and pushes into a full queue.
The ACL cases of the unit testbenches are listed under ACL classification.

Proofs
------

``make formal`` runs the SymbiYosys proofs at the reduced size of the
requirements (two banks of eight sets, two ways, 8-bit addresses). Only PASS
counts: FAIL, an undecided induction, an error or the time limit fails. Each
property is also written as concurrent SVA in a bound checker, so it runs in
every Verilator test that binds the unit. A run against a copy of the RTL
with one line broken is described only for slot_leak_resident (below), and
the harness of sched_wait keeps a parameter (STRENGTHEN = 0) for bounded runs
on such a copy.

CI runs every proof in ``dv/formal/<group>/``: walk_visible, key_sets,
arb_longest, sched_wait, engine_bound_ins, engine_bound_ins_progress,
engine_bound_del, slot_occ, slot_leak and cmd_order. The runs in
``dv/formal/<group>/long/`` are left to ``make formal-long`` to keep CI within
its time: engine_bound_ins_limits, engine_bound_ins_copies, the cover runs of
both engines, engine_bound_del4 with its cover run, and slot_leak_resident.
``make formal-long`` has not been run on this RTL. On the RTL of release 1.0
the six besides slot_leak_resident passed in 536 CPU seconds in all, the
longest being engine_bound_ins_limits at 186 s. Both targets print the wall
and CPU time of each proof. ``scripts/formal.sh`` names no task, so
SymbiYosys runs only the default task of a file. In walk_visible and key_sets
that is ``prove``, and their other tasks are not run by any make target.

=================== ================================= ===================== ======================================
Proof               Property                          Engine, depth         Abstraction and what it leaves out
=================== ================================= ===================== ======================================
walk_visible        a resident route R is whole, with smtbmc bitwuzla, bmc  the insert engine against a model of
(1)                 its next hop, in one of its       depth 38 (task        the two banks holding a free but
                    candidate rows in every cycle of  ``prove``, in CI)     consistent table; walks of up to four
                    an insert                                               moves are inside the depth (task
                                                                            ``full``, depth 62, covers eight and
                                                                            was run once by hand); the search's
                                                                            hit is left to arb_longest and the
                                                                            tests; R's place is fixed per task.
                                                                            Tasks ``expand`` (an IPv4 class with
                                                                            expanded copies), ``wide`` (two-way
                                                                            IPv6 entries) and ``place`` (R in bank
                                                                            1, set 5, way 1) are bmc at depth 20,
                                                                            and ``cover`` runs to depth 26. None
                                                                            of these four is run by any make
                                                                            target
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
                    order and promptness                                    proved at two banks in CI, and at four
                                                                            banks with the other sizes reduced by
                                                                            engine_bound_del4 (long)
sched_wait (3)      every agent is granted within     smtbmc k-induction,   agents keep their stated transaction
                    its stated wait                   depth 2, with an      lengths and promptness (checked by
                                                      inductive invariant   engine_bound and the checkers)
slot_occ (4)        class occupancy equals the valid  smtbmc k-induction,   agents free, bound by the WRITE_ROW
                    slots of the banks it owns        depth 8               obligation on old_valid, which the
                                                                            leak checker asserts in every test
slot_leak (4)       a slot holding a copy of R means  abc bmc3, depth 28    ``wtn_top`` without the register
                    R is committed or its insert or                         block, ``wtn_ecc`` and the searches,
                    delete is in flight, and a                              SECDED code passed through; empty
                    committed R has every copy in                           banks, INSERT, DELETE and MODIFY of
                    one of its candidate rows, or                           any IPv4 route; one INSERT completes
                    its entry in the overflow store,                        (cycle 27) and the next command starts
                    unless its own DELETE or MODIFY
                    is in flight
slot_leak_resident  the same                          smtbmc yices, bmc     as slot_leak, but R starts committed,
(4)                                                   depth 26 (long)       each copy in one way of its candidate
                                                                            rows, the other slots free, and the
                                                                            commands are DELETEs of R; the DELETE
                                                                            of a one-copy R completes by cycle 24
cmd_order (5)       each command completes exactly    smtbmc k-induction,   engines free, each done only while it
                    once, in order                    depth 4, with         holds a command; eventual completion
                                                      invariants            rests on engine_bound
=================== ================================= ===================== ======================================

The per-command bound of the specification is composed from sched_wait and
engine_bound: every transaction of a command waits at most its engine's turn,
and its maintenance cycles come at most 16 cycles apart.

The no-leak proof is split by where the symbolic route R starts. slot_leak
starts from empty banks and takes any IPv4 INSERT, DELETE and MODIFY, and
within its depth one INSERT completes and the next command starts.
slot_leak_resident starts with R committed and runs DELETEs of R, so a DELETE
completes inside the depth and the banks are then checked to hold no copy of
R. On the RTL of release 1.0 it passed all 26 steps, so the DELETE half of
the property was proved there for a one-copy R within that depth. Steps 24
and 25 are the first in which the DELETE can have completed. On a copy of
the RTL whose DELETE leaves the entry in place, the same run with its first 23
steps skipped fails at step 24 within a minute. The cycles given were found by
cover runs with smtbmc yices, run by hand.

From empty banks, an INSERT of R and then a DELETE of R need about 48
cycles, because the DELETE's header is taken at cycle 25 and a DELETE takes 23
cycles from its header. That is past both depths.

The leak checker asserts both properties in every test that binds it. Each
written entry must be a committed route or one in flight. Each committed key
must keep its copies, counted from the rows and overflow entries written: the
slots holding the key plus its copies times its overflow entries must reach
the committed routes of the key times their copies. A DELETE, MODIFY or
FLUSH_VRF in flight that covers the key excuses it. The count stops until the
next clearing sweep after a reset, a raw way, a layout change or a WRITE_SLOT,
because the counts no longer follow the routes then.

Mutants
-------

Each row of ``mutants/table.tsv`` is a deliberate test bug: one line of one
unit changed by one operator, with the test that must catch it. ``make
mutants`` applies each row to a copy of ``rtl/`` under ``mutants/`` in the
build folder (``BUILD_DIR``) and runs that test on the copy, never on the
product. A row is caught when its test
fails a check or hits its cycle watchdog. A build error or a wall-clock time-out
counts as an error, not a catch, and every test must first pass on the
unchanged design.

``scripts/mutants_draw.py`` lists the lines of each unit that one of its
operators can change and splits them into control lines (conditions inside
always blocks, and assignments to valid, ready, state, count and similar
registers) and data lines. The operators are a swapped comparison or logic
operator (``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and
``-``, ``>`` and ``>=``, ``<`` and ``<=``), a flipped one-bit constant, an
inverted condition, and a complemented right side where no other operator
fits. ``shuf`` picks the lines and then each line's operator from a random
stream keyed by a fixed seed, so a draw repeats from the same sources.

The table holds 86 rows:

* m01 to m30, a draw of 30 lines from all units pooled, half of them control
  lines,
* m31 to m34, rows that followed the walk and the sequencer when they were
  split out of the insert engine,
* m35 to m64, a draw of 30 lines shared among the units (``--per-unit``),
* m65 and m66, a draw of two (``scripts/mutants_draw.py 2 --per-unit``) that
  gave wtn_ecc_stuck one control and one data row,
* m67 to m86, a draw of 20 over the thirteen files of the ACL leaf units
  (``scripts/mutants_draw.py 20 --per-unit``), 10 control and 10 data.

With ``--per-unit`` every unit file of more than 100 lines first gets the rows
it lacks to hold two in the table, and the rest go to the units furthest below
their share of the table by lines of logic, half of them control lines.
``scripts/mutants.py --check`` applies each row and elaborates its test with
slang, without running it.

A row leaves the table only if it does not build or its line is gone, and a
later draw only adds rows. When another change moves a line, its row follows
the line. A row is matched to its line with ``git blame``: the line now at the
row's number must be the very line that was drawn, unchanged since, and not
just another line with the same text. A row whose test does not catch it gets
a new test case, or an equivalence proof by eqy in ``mutants/equivalent.tsv``,
or one of at most two waivers in ``mutants/waivers.tsv``.

Most rows name the unit test of their unit, and the rows of units that only
the top level drives name a top-level test. The four-way compare of m38 is
only built with four ways, so m38 names ``cmp_full``. m61 makes idle slots
answer as maintenance responses. ``top_smoke_reduced`` sends no commands and
injects no errors, so the early answers that the scrubber takes change nothing
it checks, and m61 names ``top_lookup_reduced``. m65 and m66 name
``ecc_stuck``, which runs the stuck-slot cases on the ``ecc`` bench. The RAM
wrapper's rows (m54, m55) name ``ram_tiled``, its macro build, which runs both
the flop and the tiled shapes. The ACL rows name the full-size unit test of
their file (acl_key, acl_class, acl_rule or acl_ovf), because some faults of
an IPv4 width only show where V4_BITS is less than V6_BITS.

The runner takes its rows from ``MUTANT_IDS`` when it is set (``all`` for
every row), else from ``mutants/ci_rows.txt``, else every row of the units in
``mutants/ci_units.txt``. ``MUTANT_JOBS`` sets how many rows run at once
(half the cores by default). Rows on the top-level builds start first, then
the engines rows, so that a run does not end on a few long builds. Each row is
printed as it ends, and at the end every row with its outcome, the CPU time of
the build, the run and any proof, and the total with the baselines.
``mutants/ci_rows.txt`` names the rows CI runs, one id per line, without
touching the table. A selection that names no row fails the run.

The table below gives each row's outcome in its last run. In every run each
test first passed on the unchanged design, and no row gave an error or a
time-out.

============ ==================================================================
Outcome      Rows
============ ==================================================================
caught       m01 to m08, m10 to m16, m19 to m49, m51 to m53, m56 to m85
new test     m50 (``engines``, a two-way IPv6 insert where each candidate pair
             has one poisoned way), m86 (``acl_ovf``, a tie of equal
             priorities in the ACL overflow store, which the store's port
             table in the microarchitecture (ACL classification) gives to the
             lowest entry, checked against the bench's own scan of the
             entries)
equivalent   m17, m54, m55, with the reasons and wrapper options in
             ``mutants/equivalent.tsv``
waived       m09, m18 (``mutants/waivers.tsv``)
============ ==================================================================

``make mutants MUTANT_IDS=all`` on this tree ran every row but m03, whose
full-size top_mgmt build had not ended when the run was stopped. Of the 85
rows, 80 were caught, m17, m54 and m55 were proved equivalent and the waived
m09 and m18 survived, with no error. m03 was last caught on the RTL of
release 1.0. CI runs the 35 rows of ``mutants/ci_rows.txt`` on every change.

``scripts/mutant_equiv.py`` proves a surviving row equivalent with eqy. The
gold side is the unit from ``rtl/`` and the gate side the mutated copy, each
in the same small wrapper at the reduced configuration. The wrapper holds
``rst_n`` low in the first cycle. Only its ports are matched, so the whole
unit is one partition, and eqy's sby strategy proves it unbounded (abc
``&scorr`` and ``scorr`` pair the registers of the two sides, then ``pdr``).
Both sides start with every register and RAM word at zero, and eqy's
three-valued reading of the gold side is off (``xprop off``). The proofs for
m54 and m55 run on the macro build of the default table at 256 words (four
macros). For m54 the wrapper passes read data on only in the cycle after a
read and drives zero in every other cycle, because the RAM wrapper defines it
only then and wtn_arb samples it there. For m55 the zero start covers a read
of a word before its first write, which the init sweep rules out. For m17
every input is free after the reset. An undecided, failed or timed-out proof
(30 minutes) leaves the row survived. Each setup was also run against a copy
with a second change that is not equivalent (m17 with clear_pending_reg also
reset to one, m54 with the macro enable taking ``||``, m54 without its read
window, and m55 with the m54 change added), and eqy found a difference every
time.

A row's cost is nearly all the build of its test, because every row builds its
own copy, and the first rows of a test build it without help from the compiler
cache. A row on the shared top-level builds costs far more, because the
testbench classes are compiled again for every copy, and on a loaded machine
those builds can pass the 2,400 s build time-out (``BUILD_TIMEOUT``), which
counts as an error and never as a catch.

CI runs the 35 rows of ``mutants/ci_rows.txt``. Every unit file of more than
100 lines of logic has at least one of them, 18 are control rows, and all are
on unit tests and ``top_smoke_reduced``. Six units are driven only by the
``engines`` test (the insert and delete engines, the walk, the pick, the class
choice and the sequencer), so six of the rows are engines rows. m66 builds the
``ecc`` bench again for ``ecc_stuck``, as an ``ecc`` row does. Where a unit
has several caught rows on such tests, CI takes the one that rebuilds and runs
in the least CPU time. In CI the copies are built as ``make test COVERAGE=1``
built the tests (``MUTANT_COVERAGE=1``), and the runner lets one build of each
test finish before the other rows of that test start. A copy then compiles
again only the few C++ files that its row changes and takes the rest from the
compiler cache of the test run. In the last ``.ci/run`` the 35 rows gave 34
caught and 1 proved equivalent (m55), and each row took 3 to 113 CPU
seconds. The rows on ``top_lookup_reduced``, ``top_ecc_reduced``,
``top_mgmt``, ``cmp_full`` and ``engines_full`` and the other engines rows
run with ``make mutants MUTANT_IDS=all``.

Cover points
------------

Every point of the plan is a ``cover property`` in a bound checker, so it is
counted in the coverage data of each ``make test`` run (Verilator's
``--coverage-user``). ``dv/checkers/wtn_cover_chk.sv`` holds one checker per
unit, each bound in ``dv/checkers/wtn_bind.sv``: ``wtn_cover_top_chk`` on
``wtn_top``, ``wtn_cover_ins_chk`` on ``wtn_ins``, ``wtn_cover_del_chk`` on
``wtn_del``, ``wtn_cover_cmd_chk`` on ``wtn_cmd`` and ``wtn_cover_ecc_chk`` on
``wtn_ecc``. The unit checkers hold a few points of their own, listed below
the table. Each point is written out on its own line, because Verilator
merges the copies of a cover property in a generate loop into one count. The
harness still prints its own counts of result kinds and stalled handshakes at
the end of every test.

A reset point is hit in the cycle in which ``rst_n`` is first sampled low
while the unit holds that state, so it names the work that the reset cut
short. A walk's depth is the number of entries it moved, counted from the
copy's READ_MOVE operations, and a walk fails when its copy finds no room
after at least one move.

Most points are reached by the ordinary tests. The rest are reached by
``top_cover``, which runs at the reduced size on the shared reduced build,
and by the chain cases of ``top_walk``. ``top_cover_status`` sends every opcode disabled,
well-formed and malformed, fills the overflow store with routes no class
covers, searches a route, an expanded copy, an overflow entry and a default
in both families under backpressure, writes every register, and enables
eleven layouts that each break one condition of the enable check.
``top_cover_walk`` fills an IPv4 and a two-way IPv6 class with random routes
until three inserts complete FULL, 40 times over, and then builds chains of
two-way entries for walks of depth 4 to 6. ``top_cover_ecc`` flips a bit in
every slot of a full class with searches and scrub off, then deletes and
inserts so that walks move the flipped entries, and flips the defaults of
every VRF (one of them twice) and searches them back to back.
``top_cover_reset`` waits, under mixed commands, searches, flips and a fast
scrub, for each state in turn and applies reset in that cycle.
``top_walk_chain`` builds chains of rows at the full size, each row full of
four-way entries that share their other row with the entries of the next and
the last row free. The walk of a new route then moves exactly one entry per
row of the chain, for every depth from 0 to 8, and fails on a chain of 9.
``top_walk_chain_two_way`` does the same with two-way entries.

The last column lists the runs in which the point was seen. They were
measured on every reduced top-level test, ``top_walk_chain`` and
``top_walk_chain_two_way``. The full-size runs of the other tests were not
measured.

================================================ ========= ==========================================
Point                                            Checker   Hit by
================================================ ========= ==========================================
every opcode with every status the status        top       top_cover_status (all), top_corner (all
table allows it (22), and an unknown opcode                but MODIFY BAD_COMMAND and the DISABLED
completing BAD_COMMAND                                     completions of MODIFY, READ_SLOT,
                                                           WRITE_SLOT and FLUSH_VRF)
a result taken after ``m_result_ready`` was      top       top_cover_status, top_cover_reset,
low, a completion beat taken after                         top_churn, top_reset
``m_cpl_tready`` was low
result source crossed with family: bank entry,   top       top_cover_status (all but the IPv6
expanded copy, overflow entry, default, miss               expanded copy), top_lookup, top_reset
(10)                                                       (all)
a search finding a single-bit or a double-bit    top       top_ecc (both), top_flood and
error in a bank slot                                       top_cover_reset (single-bit)
a read finding a single-bit or a double-bit      top       top_cover_ecc (all but the IPv6
error in an IPv4 or IPv6 default entry (4)                 double-bit), top_ecc (all but the IPv4
                                                           double-bit), top_flood (single-bit)
the overflow store full                          top       top_cover_status, top_corner, top_fill
an overflow spill, and a spill after a failed    ins       top_cover_walk, top_fill, top_corner
walk
walk depth 0 to 8 for IPv4 entries (9)           ins       top_cover_reset, top_churn (all),
                                                           top_cover_walk (0 to 7)
walk depth 0 to 8 for two-way IPv6 entries (9)   ins       top_walk_chain_two_way (all),
                                                           top_cover_walk (0 to 6)
walk depth 0 to 8 for four-way IPv6 entries (9)  ins       top_walk_chain
a walk that fails, per entry kind (3)            ins       top_cover_walk, top_fill (IPv4, two-way),
                                                           top_walk_chain_two_way (two-way),
                                                           top_walk_chain (four-way)
a walk moving a victim with a corrected slot,    ins       top_cover_ecc, top_cover_reset and
and a walk pushing a row with an uncorrectable             top_flood (corrected), top_ecc
slot                                                       (uncorrectable)
a full repair queue (bank 0, default table)      ecc       top_flood (both), top_ecc (default)
a report dropped on a full repair queue (bank,   ecc       top_flood (bank), top_cover_ecc
default table)                                             (default)
a scrub read of a row waiting for or under       ecc       top_flood, top_flood_scrub (both),
repair (bank row, default entry)                           top_cover_reset (bank row)
a write to every register: the 17 single         top       top_cover_status; BANK_OWNER 2 to 15
registers, CLASS_CFG and CLASS_OCC of every                exist only at the full size, where every
class, BANK_OWNER of every bank, every COUNTER             test writes them as it configures
                                                           (seen in top_walk_chain)
each condition of the enable check alone         top       top_cover_status, top_mgmt (overlap and
failing it (11)                                            a bank of a disabled class)
reset in every step of ``wtn_ins`` (13) and of   ins       top_cover_reset
its sequencer (6), and in the walk (a response
in its pipeline, victims held while it
searches, victims held while it writes)
reset in every step of ``wtn_del`` (14) and of   del       top_cover_reset
its sequencer (6)
reset in every state of ``wtn_cmd`` (6)          cmd       top_cover_reset
reset in every state of ``wtn_ecc`` (6)          ecc       top_cover_reset
================================================ ========= ==========================================

The points in the unit checkers (a bank write after a read of its set,
back-to-back bank reads, a forced maintenance cycle, a long grant wait, a
spent repair turn, the repair agent held, a full result credit, a checked
move and a checked occupancy) are hit by most reduced top-level tests. The
overflow checker's point, one OVF_UPDATE emptying two entries, is hit by
ovf_reduced and top_copies_ovf_twice_delete_reduced. The flush checker has
two points (a set read again during a flush, and a fault that the flush
reports) and the ACL overflow checker four (an update that matches several
entries, a flush that finds entries of its table, a write in the cycle after
a search, and a search that matches more than one entry). All of these are
among the 228 points of Coverage.

Coverage
--------

Line and branch coverage of ``rtl/`` comes from the same runs as the tests.
``make test COVERAGE=1`` builds every test with Verilator's
``--coverage-line`` and ``--coverage-user`` into builds of its own under
``build/coverage/test``, and each run writes its own data file there. The
Verilator configuration file ``dv/coverage/coverage.vlt`` turns line coverage
off in ``dv/``, so the checkers, the testbench and the fakeram models add no
points of their own but keep their cover properties and covergroups.
``make coverage`` runs those tests, merges the data files with
``verilator_coverage --write`` and reports. CI runs ``make test COVERAGE=1``
once for the tally and then ``make coverage COVERAGE_REUSE=1``, which reports
on the data of that run instead of running the tests again.

``scripts/coverage.py`` folds every instance and both configurations onto the
source. A line is reached when any statement that Verilator places on it ran.
A branch is an arm of an ``if``, a ``case`` item or one side of a ``?:``, and
it is covered when it was taken at least once. The report is printed and
written to ``build/coverage/report.txt``. It gives both figures for every file
of ``rtl/`` and in total, lists every unreached line and branch with its
source text, and lists every cover point with its count. Any user coverage
point (a ``cover property``) and any covergroup bin in the merged data is a
cover point, because ``get_coverage()`` returns 0 in Verilator. Ignore bins
are listed but not required.

``make coverage`` fails when any of these holds:

* lines or branches in total are below 90%;
* a cover point was never hit, or an illegal bin was hit;
* an exclusion matches no point, or an excluded line or branch was reached;
* no line or no branch point of ``rtl/`` was counted at all;
* a file of ``rtl/`` has no points and no exclusion, or an exclusion of a
  whole file names one that has points;
* a test of the run left no data file. A failing test listed in the known
  issues (Failing tests) is named in the report and left out of the figures,
  because Verilator writes no data after ``$fatal``.

Every exclusion is one line of ``dv/coverage/exclusions.txt`` with the file,
the line or range of lines (``none`` for a whole file), and the reason. The
twenty exclusions are of three kinds. The constant functions of the SECDED coder, the skew matrices and the
ACL set function compute localparams, so Verilator runs them while elaborating and their
counters never move at run time. The default arms of the state cases of ``wtn_cmd``,
``wtn_ecc`` and ``wtn_eng_seq`` are reached only from codes 6 and 7 of their
3-bit state registers, which no transition assigns and reset clears. Nine
files hold only continuous assignments, generate blocks and instances, on
which Verilator places no line or branch point, so each is excluded whole.

The figures below were taken by ``make test COVERAGE=1`` and ``make coverage
COVERAGE_REUSE=1`` in the last ``.ci/run``, on seed 1 over the 92 runs of
``make test`` at both configurations (the two runs of the ACL model's
self-test reach no RTL). Every unit not in the table reached 100% of its lines
and branches. The SECDED encoder, the skew and the ACL set function have no
points left after the exclusions, and ``wtn_cmp_entry``, ``wtn_ovf_level``,
``wtn_popcount``, ``wtn_acl_mask``, ``wtn_acl_match``, ``wtn_acl_range``,
``wtn_cmp_acl``, ``wtn_prefix_care`` and ``wtn_prio_level`` have no points at
all. All 228 cover points were hit.

=============== =============== ================ =====================================
Unit            Lines           Branches         Unreached
=============== =============== ================ =====================================
wtn_ecc         281/284 (98.9%) 83/86 (96.5%)    the lost-fault count saturating, an
                                                 init-sweep request waiting for its
                                                 grant, a bank-row response that is
                                                 not OK
wtn_ins         329/329 (100%)  102/103 (99.0%)  the walk step writing its final row
wtn_slot_pipe   205/207 (99.0%) 37/39 (94.9%)    the FLUSH_ACL arms of the ACL flush
                                                 register, which no agent issues yet
total           3123/3128       1118/1124
                (99.8%)         (99.5%)
=============== =============== ================ =====================================

Running
-------

Each test registers itself through its ``test.mk``, so ``make test`` runs
them all and ``make test TESTS_ONLY=top_ecc`` runs one. A failing case is
kept in ``dv/tests/cases/failures.md`` as its stimulus, the expected result
and the result seen.

``make regress`` runs every registered test, both those of ``make test`` and
the longer or duplicate runs listed as REGRESS_ONLY in the Makefile, which CI
leaves out for time. These are every top-level test on the full-size build of
``dv/tests/top_tests`` (FULL_TOP_TESTS in the Makefile), the full-size
``top_smoke`` and ``top_hard_churn``, the directed full-size walks other than
the two chain walks, the ``engines_full``, ``cmp_full``, ``ovf_full``,
``cmd_reduced`` and ``csr_reduced`` unit runs, the full-size ``acl_ins`` and
``acl_del`` runs, the reduced runs of the five ACL unit tests (acl_hash,
acl_class, acl_rule, acl_ovf and acl_key, whose full-size runs CI keeps
because the ACL mutant rows use them), and the runs on other seeds below.
Every test of FULL_TOP_TESTS has its reduced run in ``make test``, apart from
the four-way fill and top_copies_other_class_v6, which have none.

Every test runs on seed 1, which ``scripts/run_test.sh`` passes as
``+verilator+seed+1``. ``make regress`` also runs the random full-size
top-level tests on seeds 2 and 3, registered in
``dv/tests/top_seeds/test.mk`` as ``<test>_seed2`` and ``<test>_seed3``:
top_lookup, top_churn, top_corner, top_ecc, top_flood, top_flood_defaults,
top_flood_scrub, top_hard_churn and top_stuck. Each adds
``+verilator+seed+N`` after the test's own arguments, and Verilator takes the
last seed it is given, so the runs share the builds of seed 1. A failure seen
on one of these seeds is repeated with ``TESTS_ONLY=<test>_seedN``. All 18
runs passed on this tree.

The make targets of this plan expect these tools on the path: Verilator 5.052
or later with verilator_coverage, slang, Icarus Verilog 13, Yosys with read_slang,
SymbiYosys with yices, bitwuzla and abc, and eqy for the mutant equivalence
proofs.

Continuous integration
----------------------

CI runs ``.ci/run``, which calls ``make lint``, ``make elab``,
``make budgets``, ``make test COVERAGE=1``, ``make coverage COVERAGE_REUSE=1``,
``make mutants`` and, beside the mutants, ``make formal``. So CI runs the
tests of ``make test`` on seed 1 and none of the REGRESS_ONLY runs of
Running, the 35 mutant rows of ``mutants/ci_rows.txt`` (see Mutants), and the
proofs of ``make formal`` but not those of ``make formal-long`` (see Proofs).
It stops with a failure before the first step when a command it needs is
still missing after apt-get, or when the Verilator on the path is older than
5.052. Above its closing tally it repeats any known issue that passed.

The last ``.ci/run`` of this tree was held to two cores beside other runs, at
a load of 8 to 13 on 8 cores. It ended with 98 passed and 0 failed (the 92
runs of ``make test`` and the six other steps) and took 40.5 minutes of wall
time. Its steps took the CPU time below, as ``.ci/run`` prints it.

========== ========================================
Step       CPU minutes
========== ========================================
lint       2.0
elab       0.8
budgets    0.6
test       47.5 (92 runs)
coverage   0.0
mutants    17.7 (35 rows)
formal     6.8 (10 proofs)
whole run  75.4 (user and system time of the steps)
========== ========================================


ACL classification
------------------

Version 1.1 adds ACL classification, which is built in part. Every search
makes the ACL lookup beside the route lookup, and the ACL registers, the range
checkers, ACL_INSERT without the move search, ACL_DELETE and ACL_MODIFY are in
the RTL. FLUSH_ACL completes BAD_COMMAND. The tests follow the section ACL
classification of the interface specification. Those of the parts not built
yet (the move search, FLUSH_ACL and the ACL figures) are planned below and not
written, and neither are the ACL cover points and proofs.

ACL reference model
~~~~~~~~~~~~~~~~~~~

The ACL model (``wtn_acl_model`` in ``dv/tb/wtn_acl_model.sv``) is written
from the specification alone, as the route model is. It holds the committed
rules by identity, each with its priority and result, and lists the identities
of every family and table. An identity is kept as ACL_INSERT stores it, with
prefix bits past each length and the value of every spec of kind any set to 0,
so two commands name one rule exactly when their identities are equal. The
model also holds both pools of range checkers (reset value 0x0000FFFF), the
ACL class plan, and the set matrices A_b computed with mix32 as the
specification gives them. The matrices only name the sets that a rule or a
search reads, for the backdoor and for the error flag. A result never depends
on placement. The model scans the rules of the search's family and table and
takes the largest priority among those that match.

For tests that use WRITE_SLOT or inject faults the model also keeps a
stored-row view. Sets written with WRITE_SLOT or loaded from the backdoor, and
ACL overflow entries written, are held as they stand. Searches compare them as
the specification's Rule layout describes, ACL commands find only copies
stored as ACL_INSERT stores them in a candidate set or the ACL overflow store,
and FLUSH_ACL empties every set holding a rule of its table. A way can be
marked correctable, uncorrectable or under repair, and the model tells for
each search whether acl_error must be 1, must be 0 or may be either.

The model's own test (``acl_model`` and ``acl_model_reduced`` in
``dv/unit/acl_model``) works hand-made cases of the matching, status and class
rules from the specification. It also checks the set function against the
vectors of ``dv/tests/cases/acl_hash_vectors.txt``, which an independent
Python implementation (``acl_hash_vectors.py`` beside it) writes, the worked
example of the specification among them (sets 0xD6C and 0x9E0, and 0x9CB for
a class that fixes only the table).

A result is checked against a set of acceptable ACL answers. An answer is a
hit with its result and priority, or the miss, with acl_hit, acl_result and
acl_priority all 0. The set is built like the route answers:

* When several matching rules share the largest priority, each of them gives
  an answer. The result must then carry that priority and the result of one of
  the tied rules.
* The set is taken over every prefix of the ACL commands whose header beat was
  taken and whose completion header was not, once with their ACL_INSERTs
  applied and once without, because an ACL_INSERT may still complete FULL. A
  command in flight is thus seen complete or not started.
* While a range checker write is open, a search may see either register. The
  harness's write task announces the new value when it takes the AXI4-Lite
  port, before it raises ``s_axil_awvalid``, and every search accepted from
  then until the response gets two sets, one built with the old register and
  one with the new, each over the commands in flight. With B the first cycle
  of the response, a search accepted in B - 4 or earlier must be in the old
  set, one accepted in B or later in the new set, and one in between in
  either. A result that arrives before B is known may be in either set.
* While the engine changes its enable the miss is added, and a search accepted
  while disabled must return the miss with acl_error 0.

A range put together from the lo and hi of two writes is in neither set when
the test's ports lie between the old and the new range, so such a mix fails
the check. A flagged result may also be a miss or any matching rule of the
stored view, because a set with an uncorrectable way can lose its rule.

Command outcomes are decided when the completion header is taken, in order,
from the committed state. EXISTS, NOT_FOUND, BAD_COMMAND and DISABLED are
exact. FULL depends on placement, so the model bounds it as the route model
does. A rule with no class (no stored shape, or no enabled class of its family
takes it) is certainly in the ACL overflow store. A class rule is there only
if its insert found no room, and it certainly had room when one of its
candidate sets was named by no committed class rule. A rule with no class must
complete FULL when the certain entries fill the store. Any rule may complete
FULL only when the certain and the possible entries together reach
ACL_OVF_DEPTH, and a class rule only when none of its candidate sets is
certainly free as well. Otherwise OK is required, and between the two bounds
both are accepted. A test can mark a class of four banks or more whose rules
draw their fixed material uniformly, and the model then refuses FULL below
85% of its slots. No present test marks a class, because that figure needs
the move search.

The route model and its checks stay as they are. The ACL model keeps its own
list of ACL commands in flight, and each completion is applied through the
model of its opcode. The route answer and the ACL answer of a search are each
checked against their own list, not as a pair from one prefix of all the
commands in flight. The error flag must stay 0 for a fault in an ACL bank,
and acl_error must stay 0 for a fault in a route bank, the overflow store or
the default table. The route model's bank lists hold route banks only, so
none of its error or stuck-slot expectations names an ACL bank. Every
top-level test runs on the widened harness, and with no ACL class enabled
each of its results must be the ACL miss with acl_error 0.

Harness
~~~~~~~

The ACL tests share the harness and the builds of the other top-level tests.
``dv/tb/wtn_acl_model.sv`` is among the harness sources, and each test is a
module in ``dv/tests/top_acl*/``, instantiated in ``tb_top_tests`` and started
by its plusarg.

===================== ==========================================================
Part                  ACL side
===================== ==========================================================
search driver         drives ``s_search_src_addr``, ``s_search_proto``,
                      ``s_search_sport``, ``s_search_dport``,
                      ``s_search_l4_valid`` and ``s_search_acl_id``. With ACL
                      traffic on, a share of the searches aims at a rule of the
                      test's list (both addresses inside its prefixes, its
                      protocol where the rule fixes one and else 1, 6, 17 or any
                      value, and ports that meet its specs most of the time and
                      otherwise fall just outside a checker's range or
                      anywhere). The others aim at routes or at nothing, with
                      random ACL fields of one of the test's tables. l4_valid is
                      0 on 5% of the searches. Directed searches give every
                      field
monitor               records the ACL fields of each accepted search and builds
                      its acceptable ACL answers at once, checks acl_hit,
                      acl_result, acl_priority and acl_error of every result,
                      records B of every checker write, and counts ACL hits,
                      flagged results, ties and searches met by a checker write
                      for the final summary
command builders      ``acl_insert``, ``acl_delete`` and ``acl_modify`` build
                      packets from the model's rule, and ``acl_flush`` builds
                      FLUSH_ACL, which the model expects to complete BAD_COMMAND
                      while FLUSH_ACL is not built. A test can change a built
                      packet and send it with its model command
                      (``acl_send_packet``) for the malformed cases. Every ACL
                      completion is held to the statuses the model allows, and
                      every FULL is printed with its rule
registers             the test sets the ACL class plan in the model, and
                      ``configure`` writes ACL_CFG and ACL_LEN of the four ACL
                      classes and BANK_OWNER with the four-bit class (8 + a)
                      beside the route classes, before the enable.
                      ``write_checker`` writes SRC_RANGE n or DST_RANGE n with
                      the announcement above and updates the model at B.
                      ``check_acl_occupancy`` holds ACL_OCC of every enabled ACL
                      class and ACL_OVF_COUNT to the model's bounds
ACL bank backdoor     reads and writes ACL sets through the bank backdoor, with
                      rows named bank x SETS + set. The model's own encoding of
                      the Rule layout table (``acl_row``, ``acl_row_state``)
                      turns a set into a rule and back, so a slip in the shared
                      offsets of ``wtn_defs.vh`` shows as a mismatch. Flips use
                      the present backdoor, and a test marks the way in the
                      model
ACL overflow store    has no backdoor yet. Tests see it through ACL_OVF_COUNT
                      and searches
error expectations    a way marked correctable or uncorrectable makes acl_error
                      required on every search whose set in that bank, computed
                      by the model from the search's own fields, is the marked
                      set, and a way under repair allows either value. A search
                      that reads no marked set must have acl_error 0
===================== ==========================================================

Top-level ACL tests
~~~~~~~~~~~~~~~~~~~

Each test runs at the full size and, as ``<test>_reduced``, at the reduced
size, with ACL_ID_BITS 2 (four tables), two checkers in each pool and an ACL
overflow store of four entries. The runs of ``top_acl`` take their case from
``+CASE``, so ``top_acl_directed`` is ``+top_acl +CASE=directed``. Every
search is checked against both models as above, and every result that was not
held up must come 12 cycles after its search.

At full size the tests write the example layout of the specification:

============== ============ ====================================================
Class          Banks        Holds
============== ============ ====================================================
route 0        0, 1         IPv4 /16 to /32, P = 24
route 4        2, 3         IPv6 /24 to /64, P = 32
ACL 0          4 to 7       IPv4, destination /24 to /32, any source
ACL 1          8, 9         IPv4, destination /23 or shorter, source /8 or
                            longer
ACL 2          10 to 13     IPv4, any lengths, exact protocol
ACL 3          14, 15       IPv6, destination /32 or longer, any source
============== ============ ====================================================

ACL classes 1 and 3 have two banks, so their density_warn bits are set. The
reduced size has two banks, and ``top_acl`` gives both to one IPv4 ACL class
that fixes the table and the protocol, so the routes live in the overflow
store and the defaults.

================= ==============================================================
Test              What it checks
================= ==============================================================
top_acl           The random test of the feature, the ACL side of
                  ``top_lookup``. After the layout, STATUS[19:16] must show the
                  bits that the model computes, and every checker of both pools
                  gets a random range. Under light search load the test loads
                  300 IPv4 routes of /22 to /32 and 60 IPv6 routes of /32 to /64
                  in four VRFs with defaults in two (6 and 2 at the reduced
                  size), then 500 rules (40) in 48 tables (4) of nine shapes:
                  permit tcp any host A eq 22, deny ip P/8 any, permit udp any
                  any eq a service port, permit icmp any any, permit tcp any
                  D/24 with a destination checker, permit tcp S any with
                  checkers on the ports, IPv6 rules with both prefixes at /64 or
                  shorter, IPv6 destination hosts eq 22 or 443, and IPv6 source
                  hosts, which no class of the layout takes. Lengths scale with
                  the address width at the reduced size. One priority in 20 is a
                  shared value, so overlapping rules tie. Then searches saturate
                  the port while 400 operations run (300), a quarter of them
                  route inserts, deletes and modifies and the rest ACL_INSERT,
                  ACL_DELETE and ACL_MODIFY, with a checker rewrite every 50
                  operations. A quarter as many ACL operations follow with
                  ``m_result_ready`` and ``m_cpl_tready`` low at random and gaps
                  in ``s_cmd``. The test requires at least 15 accepted searches
                  in every 16-cycle window of the saturated phase, over at least
                  1,000 windows, and an ACL hit on at least one result in ten.
                  ACL_OCC and ACL_OVF_COUNT must be within the model's bounds
                  after the load and at the end, and COUNTER ACL_HITS and
                  ACL_ERR_RESULTS must equal the harness's counts
top_acl_directed  Directed cases at light load. Before each search the model
                  must give the one answer that the case intends, so a model
                  fault cannot hide a design fault. VERSION (still 1.0), PARAM2,
                  ACL_CFG and ACL_LEN read as written. Three tcp rules of one
                  table with the destination port exact 22, on a checker and any
                  are searched with l4_valid 1 and 0 and ports inside and
                  outside, and with l4_valid 0 only the rule with both ports any
                  matches. ACL_INSERT of a present rule completes EXISTS and
                  keeps the stored priority and result, ACL_MODIFY changes them,
                  ACL_DELETE removes the rule, and ACL_DELETE and ACL_MODIFY of
                  an absent rule complete NOT_FOUND. Two rules of one priority
                  on one host are searched 20 times, with either result
                  accepted. One rule (udp eq 53) is inserted in every table (48
                  at full size, 4 reduced) with its own result, each table's
                  searches hit its own, and ACL_DELETE in the last table removes
                  only that one. FLUSH_ACL completes BAD_COMMAND and changes
                  nothing. Malformed packets (table id 2^ACL_ID_BITS, either
                  length above the family width, protocol kind 2, port kind 3 on
                  either port, checker number RANGE_CHECKERS, a packet one beat
                  short) complete BAD_COMMAND and store nothing. Last, one rule
                  is searched in every cycle while it is inserted, modified
                  twice and deleted, three times over, and at least 9 writes of
                  its candidate sets must meet a search
top_acl_checker   DR12. Table 0 holds tcp with destination checker n (the last
                  of the pool) at priority 100, udp with source checker n at 90,
                  and tcp any at 5, with checker n of both pools at 1024 to
                  2047. Searches saturate the port, each a tcp or udp packet
                  with ports from 0, 1024, 1500, 2047, 2048, 3000, 5999, 6000,
                  6050 and 6100 and l4_valid 0 on one in 20. Meanwhile 60 writes
                  move the destination checker between 1024 to 2047 and 6000 to
                  6100 and the source checker with it, and two more give the
                  destination checker lo above hi and then the whole range. After
                  30 writes ``m_result_ready`` drops at random. Every
                  result must meet the checker rule of the answers above, so a
                  range made of the lo and hi of two writes fails (a port of
                  3000 hits only under 1024 to 6100). At least 100 searches must
                  meet a write, and the checker reads back its value in the
                  middle and at the end
top_acl_ovf       The ACL overflow store full. ACL_OVF_DEPTH rules that no class
                  takes (IPv6 source hosts at full size, IPv4 rules with
                  protocol any at the reduced size) complete OK, ACL_OVF_COUNT
                  reads ACL_OVF_DEPTH and a search finds each. One more rule
                  with no class completes FULL and is not found. Then rules that
                  share the whole fixed material of one class (table 1 and udp,
                  in ACL class 2 at full size) fill its one candidate set per
                  bank, and the next completes FULL. After ACL_DELETE of a rule
                  in the store, the refused rule completes OK and is found,
                  ACL_OVF_COUNT reads ACL_OVF_DEPTH again, and the deleted rule
                  is not found. ACL_OCC and ACL_OVF_COUNT are checked against
                  the model along the way
top_acl_flip      Memory errors in ACL sets, with the scrubber stopped so that
                  searches report them, beside 20 other rules at full size. A
                  single-bit flip in one way of a resident rule, check bits
                  included: every search of the set must set acl_error and
                  return the rule until the backdoor shows the set repaired,
                  which must happen within 4,096 cycles of the flip, and
                  FAULT_STAT stays at 0. A double-bit flip in one way of another
                  rule: searches ignore the rule, FAULT_HEAD holds one UNCORR
                  entry with its bank, set and way, ACL_DELETE and ACL_MODIFY
                  complete NOT_FOUND, and ACL_INSERT places the rule again in
                  another candidate set of its class. WRITE_SLOT of every way
                  empty then frees the set. COUNTER ACL_HITS and
                  ACL_ERR_RESULTS, ACL_OCC and ACL_OVF_COUNT are checked at the
                  end
top_acl_reset     Reset in mid-traffic. After routes and 125 rules (10 at the
                  reduced size) are loaded, each of two rounds runs 20 ACL
                  operations under saturating searches with ``m_result_ready``,
                  ``m_cpl_tready`` and ``s_cmd`` held back at random, and resets
                  the engine for five cycles in the first round and one in the
                  second. No ready or valid output may be high during reset. An
                  ACL_INSERT offered at once completes DISABLED, and in the
                  first cycles after reset DST_RANGE 0 reads 0x0000FFFF and
                  ACL_CFG 0 and ACL_OVF_COUNT read 0. The first search and the
                  first command must be accepted no earlier than SETS cycles
                  after reset and no later than SETS + 64. The layout is then
                  written again, its density_warn bits checked, and rules loaded
                  and searched
top_acl_path      The search path on rules written by WRITE_SLOT, in
                  ``dv/tests/top_acl_path``. At full size it uses the example
                  layout with 80 IPv4 and 30 IPv6 routes. At the reduced size
                  ACL class 0 (IPv4, destination /4 to /8) owns bank 0 and ACL
                  class 1 (IPv4, exact protocol) owns bank 1. 16 random rules
                  per class (6 at the reduced size) are written way by way into
                  a free candidate set that the model computes, beside range
                  rules on the last checker of each pool, two rules of one table
                  and priority in two classes with a third in the ACL overflow
                  store, and up to 8 rules with no class (3) that ACL_INSERT
                  puts in the store. Then come 4,000 back-to-back searches
                  (3,000), 70% of them aimed at rules, 200 at the tie, half as
                  many again with ``m_result_ready`` at 50%, 300 searches while
                  disabled, which must miss, and 300 after the enable. With the
                  scrubber stopped, two single-bit flips in random ways of
                  written rules must give acl_error with the right rule and be
                  repaired within 4,096 cycles, and a double-bit flip must hide
                  the rule with acl_error until WRITE_SLOT writes the way again.
                  Last, under back-to-back searches of the range rules, the
                  destination checker moves from 1024 to 2047 to 6000 to 6100,
                  back, and to lo above hi, and the source checker to 6000 to
                  6100 and to lo 65535 and hi 0. ACL_OCC and ACL_OVF_COUNT are
                  held to the model's bounds, which are exact here because every
                  class rule was written by WRITE_SLOT, and COUNTER ACL_HITS and
                  ACL_ERR_RESULTS must equal the harness's counts. The run must
                  see at least one tie, two flagged results, five searches in
                  checker writes and two rules in the store
================= ==============================================================

ACL unit tests
~~~~~~~~~~~~~~

The ACL leaf units have testbenches of their own, and the testbenches of the
units that gained ACL logic have ACL cases. Every expected value comes from
the ACL model or from a model in the testbench. The last column gives the
sizes that ``make test`` runs, and ``make regress`` runs the other size too
where the unit has one (``cmp_full``, ``csr_reduced``, ``cmd_reduced``, the
full-size ``acl_ins`` and ``acl_del`` and the reduced runs of the five leaf
tests).

========== ====================================================== ==============
Bench      ACL cases                                              make test
========== ====================================================== ==============
acl_hash   wtn_acl_hash of every bank against the independent     full
           vectors, the specification's worked example,
           single-bit words for the columns and random material
acl_key    wtn_acl_mask, wtn_acl_hash and wtn_acl_range against   full
           the model: the mask for each flag and every minimum,
           the worked example, the sets of rules and searches,
           and checker hits at and around lo and hi, with lo
           above hi and at the reset value
acl_class  wtn_acl_class against the model's class choice: both   full
           ends of every range, each flag, the family, IPv6
           stored shapes, ownership codes, and random class
           tables
acl_rule   wtn_acl_pack, wtn_acl_unpack and wtn_cmp_acl against   full
           the model: every shape packed and unpacked, searches
           inside, near and outside random rules, identity
           against near keys, and the WRITE_SLOT corner cases
acl_ovf    wtn_acl_ovf against the model: write, read, update,    full
           flush of a table, clear, search and identity against a
           scan of the entries, the lowest entry on a tie, an
           operation in the cycle after a search of its entry,
           the live count, and reset
acl_ins    wtn_ins on ACL_INSERT against a responder: one ACL_KEY reduced
           read and one write or NOP for every insert, placement
           in a free candidate set, spill, FULL, EXISTS in a bank
           and in the store, poisoned ways, near identities,
           random rules with backpressure, reset in mid-insert,
           and a route INSERT after ACL commands
acl_del    wtn_del on ACL_DELETE and ACL_MODIFY in banks, the     reduced
           store and both, NOT_FOUND beside near identities,
           corrected and uncorrectable ways, FLUSH_VRF reading
           and writing no ACL bank, READ_SLOT and WRITE_SLOT of
           ACL overflow entries, and random cases
acl_model  the model itself, as above                             both
key        the ACL side of wtn_key: ACL sets in banks of every    both
           owner, ACL_KEY reads, checker hits at and around the
           bounds and with lo above hi, and layouts mixing ACL
           and route banks
cmp        rule compare in ACL banks, ACL_KEY identity, single    reduced
           and double flips, and no route match in an ACL bank
arb        priority arbitration: the highest priority, the lowest both
           bank on a tie, the ACL overflow store only when
           strictly higher, forced misses and acl_error
csr        ACL registers, the ACL conditions of the enable check  full
           (a class on five banks among them), STATUS[19:16], the
           dirty flag after ACL_CFG and ACL_LEN writes and none
           after checker writes, and range_cfg changing whole at
           B
regs       the ACL registers and fields of ``sw/wtn_regs.h`` on   reduced
           the whole design
cmd        parse of every ACL layout, the malformed cases,        full
           normalization, ACL overflow slot beats, FLUSH_ACL
           completing BAD_COMMAND, and reset in an ACL packet
========== ====================================================== ==============

Planned cases not written yet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These directed cases of the plan are not in any test yet. The first group
waits for the move search or FLUSH_ACL. The second needs nothing new in the
RTL.

====================== ======================================== ================
Case                   Stimulus and check                       Waits for
====================== ======================================== ================
move search            an IPv4 ACL class on four banks (two at  move search
                       the reduced size) fixing the table and
                       both whole addresses, with rules solved
                       over GF(2) that are placed at once, need
                       one move and need two moves, one that
                       finds every set within two moves held
                       and spills, and each repeated with a
                       rule of another class in a candidate
                       set. Every rule is found throughout, and
                       ACL_INSERT takes at most 19 maintenance
                       cycles
moved flip             a flip in a rule that an insert then     move search
                       moves
flushes                FLUSH_ACL of one table in both families  FLUSH_ACL
                       under saturating searches, within 4,728
                       (4,099 + n) + 48 cycles, searches seeing
                       the whole table or none of it, and
                       FLUSH_VRF under searches leaving every
                       ACL set and ACL overflow entry as it was
reset in a command     reset during a move search and during a  move search,
                       FLUSH_ACL sweep                          FLUSH_ACL
enable check           each ACL condition of the enable check   nothing
                       alone at the top level, class registers
                       written while enabled or busy (SLVERR),
                       DECERR on unmapped checkers, a class on
                       five banks, and STATUS[19:16] for
                       classes of one to four banks
layout change          a CLASS_CFG, ACL_CFG or BANK_OWNER write nothing
                       with rules in the banks and the ACL
                       overflow store, then the enable, after
                       which every ACL set and entry is empty
                       and ACL_OCC and ACL_OVF_COUNT read 0
                       (R25)
no FULL                no ACL_INSERT of the common shapes       nothing
                       completes FULL in the example layout
                       (DR11)
command bounds         ACL commands sent one at a time, each    nothing
                       within its time bound and at most 19
                       maintenance cycles per ACL_INSERT by
                       COUNTER MAINT_CMD
slot access            READ_SLOT of every way of a rule of each nothing
                       type, WRITE_SLOT of a copy into a set
                       that is not a candidate, and READ_SLOT
                       and WRITE_SLOT of ACL overflow entries
                       with their bad accesses, at the top
                       level
checker rewrite        a checker named by a rule in the ACL     nothing
                       overflow store while it moves, and a
                       checker write while disabled
tie modify             ties in the ACL overflow store, then     nothing
                       ACL_MODIFY raising one of the tied rules
occupancy              ACL_OCC of every class against a         nothing
                       backdoor count of its valid slots, and
                       ACL_OVF_COUNT against a backdoor count
                       of the store's entries
====================== ======================================== ================

Cost in CI
~~~~~~~~~~

In the last ``.ci/run`` the reduced top-level ACL runs took 0 to 2 s each
once the shared reduced build was made, and the ACL unit runs of ``make test``
20 to 65 s each with their builds (``acl_ins_reduced`` the longest). These
are the wall times that the runner prints, from the start of a run's build,
or of its wait for the shared build, to the end of the run. Each run must stay
below the runner's run limit of 900 s (RUN_TIMEOUT in the Makefile), and a run
that comes near it is shortened in its saturated phase first.

Later figures
~~~~~~~~~~~~~

The next part of the feature measures the figures of the requirements on the
ACL side, in tests that follow ``top_churn``, ``top_fill`` and ``top_flood``.
They need the move search and are not built yet.

=============== ==============================================================
Test            Plan
=============== ==============================================================
top_acl_churn   ACL churn. An IPv4 ACL class on four banks fixing the table
                and the destination /24 is filled to 75% of its slots with
                random rules whose fixed material is drawn from 2^32 values,
                then mixed ACL_INSERT, ACL_DELETE and ACL_MODIFY run under
                saturating searches, steered to stay at 75%, then more with
                backpressure and gaps. The other three classes hold a few
                hundred rules. The test measures COUNTER MAINT_CMD per
                operation (at most 20) and cycles per operation (at most 320),
                and checks acceptance, every result and every per-command
                bound. ``make churn`` runs 20,000 operations
                (``top_acl_churn_long``) after ``top_churn_long``,
                ``make regress`` runs 2,000 (``top_acl_churn``), and CI runs
                5,000 at the reduced size (``top_acl_churn_reduced``, about
                1 CPU minute from top_churn_reduced)
top_acl_fill    ACL dense fill. Random rules are inserted until the first FULL
                into an IPv4 ACL class on four banks fixing the table and the
                destination /24 (``v4``), and into an IPv6 ACL class on four
                banks fixing the table and the destination /32 with rules of
                types 2 and 3 (``v6``). After every insert ACL_OCC and
                ACL_OVF_COUNT must move by exactly what the completion implies
                (WAYS slots for a placed rule, one entry for a spill), no FULL
                may come before the ACL overflow store is full, the first must
                come at or above 85% of the class's slots, and a FULL must
                leave every rule where it was. Every FULL is printed with its
                rule and the occupancy. A third fill (``warn``) uses a class
                on two banks, which must show its STATUS[19:16] bit, and its
                first FULL is printed with no figure applied (DR10).
                ``make fill`` runs the three one insert at a time
                (``top_acl_fill_*_exact``), ``make regress`` in batches, and
                CI runs the reduced fill (``top_acl_fill_reduced``, a few
                seconds)
top_acl_flood   ACL repair. Single-bit flips without pause in ACL rows of
                every rule type and in route rows, while ACL and route
                commands run under saturating searches, then with the repair
                queues full. Every flip in an ACL bank must be corrected in
                place within 4,096 cycles of the first search certain to read
                it, with acl_error on every search of the set before that, and
                every command must keep its bound. A stuck bit in a hot ACL
                row must cost one repair and one STUCK entry, as in
                ``top_stuck``. ``make regress`` runs the full size and CI the
                reduced one (about 0.6 CPU minutes from top_flood_reduced)
=============== ==============================================================

ACL figures
~~~~~~~~~~~

==================================== =============== ====================== ==============================================
Figure                               Source          Limit                  Measured by (test, make target)
==================================== =============== ====================== ==============================================
latency of both results              use case 1      12 cycles              every top-level test (``make test``)
accepts per 16 cycles, ACL updates   use case 1      at least 15            top_acl_reduced (``make test``), top_acl
                                                                            (``make regress``); top_acl_churn_long
                                                                            (``make churn``) is not built
ACL results against the model        use case 1      every result           every top-level test
maintenance cycles per ACL_INSERT    Bounds          at most 19             the engine checker in every top-level test,
                                                                            acl_ins_reduced (``make test``), acl_ins
                                                                            (``make regress``)
ACL command time                     Bounds          stated bound           not measured yet
FLUSH_ACL time                       Bounds          4,728 (4,099 + n) + 48 not built
                                                     cycles
FULL in the example layout           DR11            none                   not checked yet
range seen after a checker write     Range checkers  old up to B - 4, new   top_acl_checker_reduced,
                                                     from B                 top_acl_path_reduced (``make test``),
                                                                            top_acl_checker, top_acl_path
                                                                            (``make regress``)
ACL repair time                      use case 4      4,096 cycles           top_acl_flip_reduced, top_acl_path_reduced
                                                                            (``make test``), top_acl_flip,
                                                                            top_acl_path (``make regress``);
                                                                            top_acl_flood is not built
maintenance cycles per ACL op        use case 2      at most 20             top_acl_churn, not built
cycles per ACL op                    use case 2      at most 320            top_acl_churn, not built
first FULL, ACL dense fill           use case 3      at least 85%           top_acl_fill_v4_exact, top_acl_fill_v6_exact,
                                                                            not built
ACL_OCC and ACL_OVF_COUNT            use case 5      equal to the backdoor  within the model's bounds in top_acl,
                                                                            top_acl_directed, top_acl_ovf and top_acl_flip,
                                                                            exact in top_acl_path_reduced (``make test``)
                                                                            and top_acl_path (``make regress``); the
                                                                            backdoor count is not written
==================================== =============== ====================== ==============================================

ACL cover points
~~~~~~~~~~~~~~~~

The ACL points below will join the checkers of
``dv/checkers/wtn_cover_chk.sv``, each written out on its own line as now,
and none of them is written yet. Only the four points of the ACL overflow
checker (Cover points) are in place. The last column names the present test
that should hit each point, or the planned case (above) that will.

====================================== ============= ============================================ ==================================
Point                                  Checker       Counted when                                 Hit by
====================================== ============= ============================================ ==================================
``c_acl_<op>_<status>`` (16)           top           every ACL opcode completes with every status top_acl_directed, top_acl_ovf
                                                     that its table allows                        (FULL), top_acl_reset (DISABLED of
                                                                                                  ACL_INSERT); the rest with the
                                                                                                  enable check and FLUSH_ACL
``c_*_slot_acl_*`` (6)                 top           READ_SLOT and WRITE_SLOT of an ACL bank slot top_acl_path, top_acl_flip
                                                     and of an ACL overflow entry complete OK,    (WRITE_SLOT of a set); the rest
                                                     and of an overflow entry BAD_COMMAND         with slot access
``c_acl_<family>_from_<source>`` (6)   top           a result per family from a bank rule, an ACL top_acl, top_acl_path
                                                     overflow rule or a miss
``c_acl_type_1`` to ``_4`` (4)         top           a hit on a rule of each stored type          top_acl, top_acl_path (types 1 to
                                                                                                  3); type 4 in no test yet
``c_acl_tie_banks``, ``_ovf`` (2)      top           a tie at the top priority within the banks,  top_acl_path (both),
                                                     and between a bank and the ACL overflow      top_acl_directed (banks)
                                                     store
``c_acl_*_over_*`` (2)                 top           a bank rule wins over an ACL overflow rule   top_acl, top_acl_path
                                                     (``c_acl_bank_over_ovf``), and the reverse
                                                     (``c_acl_ovf_over_bank``)
``c_acl_l4_invalid``                   top           a search with l4_valid 0 reads a rule that   top_acl_directed
                                                     matches it on everything but a port spec
``c_acl_sport_range``, ``_dport`` (2)  top           a range spec matches through its checker,    top_acl, top_acl_checker
                                                     per pool
``c_acl_checker_window_*`` (2)         top           a search is accepted in B - 3 to B - 1 of a  top_acl_checker, top_acl_path
                                                     checker write, per pool
``c_acl_search_meets_write``           top           a search reads an ACL set in the cycle it is top_acl_directed
                                                     written
``c_acl_search_in_flush``              del           a search of a table is accepted while        flushes
                                                     FLUSH_ACL of it runs
``c_search_acl_*`` (2)                 top           a search finds a single-bit or a double-bit  top_acl_flip, top_acl_path
                                                     error in an ACL bank
``c_acl_ovf_full``                     top           the ACL overflow store is full               top_acl_ovf
``c_write_*`` of ACL registers (20)    top           a write to ACL_CFG, ACL_LEN and ACL_OCC of   enable check
                                                     every ACL class, the first and last checker
                                                     of each pool, ACL_OVF_COUNT, PARAM2, COUNTER
                                                     16 and 17
``c_check_acl_*`` (8)                  top           each ACL condition of the enable check fails enable check
                                                     it alone
``c_acl_density_warn_0`` to ``_3`` (4) top           an ACL class's density_warn bit is set       every top_acl run (classes 1 and
                                                                                                  3, class 0 at the reduced size);
                                                                                                  the rest with the enable check
``c_acl_moves_0`` to ``_2`` (3)        ins           an ACL_INSERT finds room with no move, one   every ACL test (no move); one and
                                                     move and two moves                           two moves with the move search
``c_acl_search_fails``                 ins           a move search finds no room                  move search
``c_acl_ovf_spill*`` (2)               ins           a rule with no class spills                  top_acl, top_acl_ovf (spill); the
                                                     (``c_acl_ovf_spill``), and a rule after a    spill after a failed search with
                                                     failed move search                           the move search
                                                     (``c_acl_ovf_spill_after_search``)
``c_acl_move_corrected``               ins           an insert moves a rule with a corrected way  moved flip
``c_acl_move_skips_uncorrectable``     ins           a move search passes over a rule with an     move search
                                                     uncorrectable way
``c_acl_move_skips_foreign_rule``      ins           a move search passes over a rule whose own   move search
                                                     fields give another class
``c_acl_flush_multi``                  del           FLUSH_ACL meets a set with two or more ACL   flushes
                                                     banks holding the table
``c_flush_vrf_skips_acl``              del           FLUSH_VRF sweeps while ACL banks hold rules  flushes (acl_del at the unit
                                                                                                  level)
``c_reset_acl_*``                      ins, del, cmd reset in every step that the ACL commands    top_acl_reset; the steps of the
                                                     add to ``wtn_ins``, ``wtn_del`` and          move search and FLUSH_ACL with
                                                     ``wtn_cmd``, named after the RTL's steps     those parts
====================================== ============= ============================================ ==================================

ACL proofs
~~~~~~~~~~

The ACL proofs run at the reduced size of Proofs, with ACL_ID_BITS 2,
RANGE_CHECKERS 2 and ACL_OVF_DEPTH 4, and each property is also written as
concurrent SVA in a bound checker that runs in every test that binds its unit.
None of them is written yet, and their depths go into the table of Proofs
once they have run. slot_occ extends
to ACL_OCC and the valid slots of the ACL banks.

================= ================================== ========================= ========================================
Proof             Property                           Engine, depth             Harness and what it leaves out
================= ================================== ========================= ========================================
acl_arb_priority  acl_priority is the largest        smtbmc k-induction, past  wtn_cmp's rule compare, wtn_acl_ovf and
                  priority among the rules of the    the pipeline's length as  wtn_arb with free rows, free ACL
                  ACL banks and the ACL overflow     arb_longest               overflow entries, free checker hit
                  store that match, acl_result is                              vectors and free search fields. The set
                  one of theirs, acl_hit is set                                choice, the SECDED decoder and the
                  exactly when one matches, and a                              checker compare are taken as given
                  miss is all 0
acl_move_visible  a resident rule R is whole, with   smtbmc bmc, through an    the insert engine against a model of two
                  its priority and result, in one of ACL_INSERT with two moves banks owned by one IPv4 ACL class
                  its candidate sets in every cycle  (eight slots at the       holding a free but consistent table
                  of an ACL_INSERT                   reduced size)             (every rule in one of its own candidate
                                                                               sets by the reduced matrices), with R's
                                                                               set fixed per task
engine_bound_acl  ACL_INSERT makes at most two       abc pdr, unbounded        as engine_bound, grant within W cycles
                  insert-engine transactions of at                             and responses 7 cycles after issue with
                  most 19 maintenance cycles in all,                           free data
                  ACL_DELETE and ACL_MODIFY one
                  delete-engine transaction,
                  FLUSH_ACL 2^SET_BITS + n + 3
slot_leak_acl     a set holding R means R is         abc bmc3 from empty       ``wtn_top`` without the register block,
                  committed or its ACL command is in banks, and smtbmc bmc     ``wtn_ecc`` and the searches, SECDED
                  flight, and a committed R is whole with R resident           passed through. From empty banks any
                  in one of its candidate sets or in (slot_leak_acl_resident,  ACL_INSERT, ACL_DELETE, ACL_MODIFY and
                  the ACL overflow store unless its  long)                     FLUSH_ACL of IPv4 rules. With R
                  own ACL_DELETE, ACL_MODIFY or                                resident, ACL_DELETEs of R, so that one
                  FLUSH_ACL is in flight                                       completes within the depth
cmd_order_acl     each command completes exactly     smtbmc k-induction with   engines free, each done only while it
                  once, in order, with ACL opcodes   invariants, as cmd_order  holds a command, with packets of every
                  and ACL overflow accesses among                              ACL length and completions of one and
                  route commands                                               eight beats
================= ================================== ========================= ========================================

Mutants on the ACL lines
~~~~~~~~~~~~~~~~~~~~~~~~

The ACL rows come from one new draw of 30 lines, half of them control lines,
shared among the units by lines of logic (``--per-unit``) and taken only from
lines that the ACL change added or rewrote. ``scripts/mutants_draw.py`` needs
two changes for this. Its unit map gets the new units (``wtn_acl_ovf``,
``wtn_acl_ovf_entry``, ``wtn_cmp_acl``, ``wtn_acl_unpack``, ``wtn_acl_pack``,
``wtn_acl_class`` and ``wtn_acl_hash``), each with the cheapest test that
drives it (its unit test once that has ACL cases, else ``top_acl_reduced``),
and it gets a way to keep only the lines that ``git blame`` dates after the
version 1.0 commit, so that old lines of the shared units are not drawn again.
The rows are committed before any run, and each is applied to a copy as for
the present table. The table already holds its two waivers (m09 and m18), so
an ACL row that survives needs a new test case or an equivalence proof by eqy.
CI takes the cheapest caught row of every ACL unit of more than 100 lines, and
``make mutants MUTANT_IDS=all`` runs them all. Rows of the present table whose
lines the ACL change moves follow their lines as before. This draw has not been
made yet. The 20 rows of the ACL leaf units (m67 to m86, under Mutants) came
from a draw of their own.
