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
model only bounds it:

* FULL is required when the route belongs in the overflow store (no enabled
  class covers its length, or it would need more than 256 copies) and the
  model already holds OVF_DEPTH such routes.
* FULL is allowed besides OK when the class would pass 85% of its slots after
  the insert, counting every copy, for an overflow route while any class is
  past 85%, and for a multi-copy route while the overflow store is full.
* FULL is refused otherwise.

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
the engine is changing its enable the miss is added. The result must be in the
set, with the right tag, and in order.

The error flag must be 0 unless a test has injected a fault. After a
single-bit flip the flag may be set on any result and must be set on every
search whose address lies in the block of the flipped copy, until the
backdoor shows the row repaired. After a double-bit flip a flagged result may
also be the longest match of a subset of the routes, or a miss.

Latency is checked on every result whose ``m_result_ready`` was high from
acceptance on, and must be 12 cycles. Acceptance is counted in every 16-cycle
window in which ``s_search_valid`` was high and the result FIFO had not been
stalled for 32 cycles.

Tests
-----

All top-level tests run the full configuration with the bound checkers of
``dv/checkers``.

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
top_churn    Use case 2. One IPv4 class of two banks filled to about 78% by
             expanded /18 routes and /24 routes, then 2,000 mixed /24
             operations under saturating searches with no backpressure, then
             600 more with backpressure on ``m_result`` and ``m_cpl`` and gaps
             on ``s_cmd``. Measures COUNTER MAINT_CMD and cycles per operation
             and reports the scrub passes.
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
repair time                 use case 4   4,096 cycles     top_ecc
occupancy counters          use case 5   equal            top_mgmt
=========================== ============ ================ ====================

The churn test runs 2,000 measured operations rather than the 20,000 of the
requirement, to keep the run near one minute. The dense-fill figure (use case
3) has no test yet.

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
