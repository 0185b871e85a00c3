Known issues
============

This is the one list of what the block does not yet do or show: tests that
fail, targets missed, parts of sign-off not passed, and weaknesses found by
review or by reasoning. Each entry gives its reason and, where there is one,
the make target that shows it.

Failing tests
-------------

No run of ``make test`` or ``make regress`` and no proof of ``make formal``
fails on this tree. A failing test
or proof is listed here in a simple table with a header row, whose first
column names it. The tallies of ``make test`` (and so of ``make regress`` and
``make coverage``), ``make formal`` and ``make formal-long`` count a listed
name apart, so it does not fail CI, and they say so when it passes again. A
listed name that is no test or proof fails ``make test``, ``make formal`` and
``make formal-long``.

Features not yet built
----------------------

- ACL classification (interface specification, ACL classification) is built
  in part. Every search makes the ACL lookup beside the route lookup, and the
  ACL registers, range checkers, ACL_INSERT, ACL_DELETE and ACL_MODIFY work.
  Two parts of the specification are not built yet:

  - ACL_INSERT has no move search. An insert that finds no free set in its
    class goes straight to the ACL overflow store, or completes FULL when the
    store is full, so an ACL class fills below the density figure of the
    specification. The ACL dense fill, ACL churn and ACL repair figures have
    not been measured.
  - FLUSH_ACL is parsed and checked, and completes BAD_COMMAND (also while
    the engine is disabled, where the specification would give DISABLED).

  Until both are in, VERSION reads 1.0 (0x00010000), where the specification
  gives 0x00010001 for version 1.1. PARAM2 and the ACL registers are mapped.

  Of the proofs, cmd_order and engine_bound_del cover ACL commands, and no proof
  covers ACL priority arbitration, ACL insert bounds or ACL occupancy.

Sign-off
--------

- The glue of ``wtn_top`` (the issue mux, the result credit, the class
  occupancy counters and the response fields) is not laid out, because
  ``make pnr`` lays out the thirteen units alone. Its setup is timed only by
  ``make synth`` and ``make synth-pnr``, before placement and from flop to
  flop over the whole period, and its hold is timed nowhere. The boundary
  budgets leave the glue and the wire between units margins of 0.03 to 0.10
  of the period, which ``make budgets`` checks are there but which no
  estimate of wire or glue delay backs. The widest case is the issue mux in
  front of wtn_slot_pipe, whose select fans out to every bit of a slot.
- The boundary budgets leave nothing for clock skew between the units' trees.
  They take every unit's reference pins to see the edge at the same time, and
  the hold budget at a boundary is exactly zero, so any skew between two
  units at a boundary comes off hold or setup there. Only the assembled
  block, timed with its real clock tree, can show that the units meet
  together. That has not been done.
- top_copies_other_class_v6 has no reduced case, because the reduced size has
  two ways and the case needs four-way entries, so only ``make regress`` runs
  it.
- Mutant row m03 last ran on the RTL of release 1.0. Every other row ran on
  this tree (verification plan, Mutants).

Departures from the requirements
--------------------------------

- The skewed index XORs the set index with the folded VRF and fixed tag mixed
  by a per-bank matrix over GF(2), of which the requirements' rotation is one
  case, because rotations of one fold leave the two-way IPv6 fill and one
  table in 64 VRFs well below 85% (design review, R13).
- A single-bit flip is corrected within 4,096 cycles of the read that reports
  it only while its bank's repair queue has room. A report dropped on a full
  queue waits for the next read of the row, and top_flood measures the figure
  again from that read.
- A second single-bit flip of the bit that repair has just corrected, read
  within the stuck window of the repair's write (STUCK_WINDOW, 4,096 cycles
  at full size, of which the first 3,584 are certain to count), is taken for
  a stuck bit and is not corrected in place, against the 4,096-cycle figure of
  use case 4. The slot reads corrected with the error flag and stays in the
  fault queue until software or an update rewrites it. A second flip of that
  bit read after the window is repaired in place like any flip
  (top_ecc_window, ecc_stuck, and 6,363 such re-flips in ``make flood`` on seed 1). The
  flood injectors still leave a just-corrected bit alone inside the window, so
  no random test measures the case within it.
- A flip that lands in a row between a flush's write and its check read is
  reported as a stuck slot and put on the known-poison list until a
  WRITE_SLOT clears it, so it is not corrected in place, against the
  4,096-cycle figure of use case 4.
- A slot stuck in three or more bits is beyond what a SECDED code can detect,
  and the fault model of the requirements (single-bit flips and double-bit
  errors) does not include it. Such a slot can keep an entry that a flush or
  delete cleared, and searches then hit it without the error flag. The flush
  reports such a slot, but the testbench does not compare results read
  through it.
- The last ``.ci/run`` took 40.5 minutes of wall time on two cores beside
  other runs, past the half hour that CI aims at. Its 75.4 CPU minutes are
  within our limit of 100 (verification plan, Continuous integration).

Proof limits
------------

- ``make formal-long`` has not been run on this RTL. Its last run was on the
  RTL of release 1.0 (verification plan, Proofs).
- The walk proof (proof 1) runs the insert engine against a model of two
  banks to depth 38, which covers walks of up to four moves. Its depth-62
  task, which covers all eight, and its tasks for an IPv4 class with expanded
  copies, for two-way IPv6 entries and for another place of the route (depth
  20 each) are not run by any make target.
- The command bound (proof 3) is composed from proved parts. The delete
  engine's limit of 2 x banks + 1 operations per transaction is proved at two
  banks in CI and at four banks by ``make formal-long``, not at 16. The
  FLUSH_VRF bound is checked by SVA and by the hard-fault tests, not proved.
- The no-leak proof (proof 4) runs on ``wtn_top`` with the register block,
  ``wtn_ecc`` and the searches cut and the SECDED code passed through. From
  empty banks (depth 28) one INSERT completes and the next command starts.
  From a table holding a one-copy route, its DELETE completes and leaves no
  copy within depth 26 (slot_leak_resident, ``make formal-long`` only). A
  route of two copies is not complete within that depth. An INSERT then a
  DELETE of one route in one trace needs about 48 cycles, which no make
  target reaches.
  That every copy of a committed route is present is proved within
  slot_leak's depth and asserted by the leak checker in every top-level test.

Weaknesses
----------

- While a route's copy is poisoned (uncorrectable) in top_ecc, the model takes
  the whole row as stuck until the WRITE_SLOT repair, so an insert of that
  route may place it again or complete FULL. This also loosens the checks of
  the other routes of that row for that time.
- wtn_key enables the masked banks of an ACL_KEY slot without checking that
  their owner is an enabled ACL class. The engines only send masks of their
  class, so no test reaches it.
- The FLUSH_ACL arms of wtn_slot_pipe's ACL flush register are not reached by
  any test, because no agent issues the flush yet.
- An insert of n > 1 copies costs at least 3n + 2 maintenance cycles and at
  most 21n, because every copy is read before the pending register is set,
  the register is set and cleared, and a copy may walk. Under an unbroken
  flood of repairs a 256-copy INSERT may take up to 2.8 million cycles
  (8.6 ms) by its stated bound.
- A stuck bit costs one repair only while its repair queue corrects fewer
  than two other slots before the next read of it, the next read comes within
  the stuck window (3,584 cycles are certain), and each repair queue lists at
  most two stuck slots. A bank with a third stuck slot, or a stuck slot read
  less often than the window, such as one read only by the scrubber, is
  repaired once per report, at most once per 3,584 cycles per slot, and
  commands then fall towards their flood figures while searches keep reading
  it.
- COUNTER STUCK counts a slot each time it is listed, and a slot listed again
  after an update while its first entry still waits in the fault queue gets
  no second entry, so the counter can exceed the STUCK entries popped, as it
  does in top_hard_churn_reduced.
- The cover points of two-way walks of depth 7 and 8 and of four-way walks
  are reached only at full size (top_walk_chain, top_walk_chain_two_way in
  ``make test``).
- The Icarus Verilog-2005 parse runs at the reduced size only, because
  elaborating the full size takes nearly two minutes. Neither it nor
  Verilator's 1364-2005 mode rejects every SystemVerilog construct (packed
  multi-dimensional arrays, ``for (genvar ...)``), and ``rtl/`` was searched
  for these by hand once.
- The ``regs`` test runs at the reduced size, so the bank-owner registers
  above bank 1 are checked in the header but not read from the hardware.
- top_checkers_acl_walk_reduced covers the false failure of the walk
  checker after a route walk, but its route walk fails and spills to the
  overflow store, so it checks no moved entry. The walk checker has no
  check of ACL moves, which are not built.
- The harness expects four beats from every READ_SLOT of space 1, so no
  top-level test reads an ACL overflow entry (eight beats) back. The ACL
  tests check ACL_OVF_COUNT instead.
- The engines testbench and the walk cases are compiled at -O0, because
  Verilator turns their directed cases into one coroutine that gcc is slow to
  compile with optimization.
- Route commands compare the whole stored tag, but searches compare only
  the first max(L, B) - SET_BITS bits of it. An entry that WRITE_SLOT stores
  with nonzero tag bits beyond its length is hit by searches and reached by
  no DELETE, MODIFY or exists check. The interface specification has no
  route counterpart of the ACL rule that commands find a stored rule only
  when it equals what ACL_INSERT would store.
- The late-exists roll-back of the insert engine, kept for a copy that turns
  up after the check of every copy, leaves the entries that earlier copies'
  walks moved in their new rows and then completes EXISTS, while the
  specification says for EXISTS that nothing was changed. No other agent
  writes a route entry while an insert runs, so no top-level test reaches
  it. The engine bench reaches the roll-back by changing a row between the
  check and the placement.
- The rows and the overflow store of the top_copies cases hold only the
  route under test, so a row write or overflow update that also changed an
  unrelated entry would pass there. The overflow checker's update_untouched
  assertion covers the overflow store. For bank rows, the random tests
  compare every search with the model, but they store no second copy of a
  route in one row.
- The one-edge resets of top_reset_edge come with route searches, one
  DELETE or MODIFY and error reports in flight. No ACL search, DEF_CMD,
  FAULT_POP or CNT_CLEAR is in flight at them, nor a stuck-slot report or a
  lost fault-queue entry, so the counters and IRQ_STATUS bits of those
  events are checked after a reset only as the random power-up state leaves
  them. The power-up case offers no access in the first cycle after reset.
  SCRUB_PASSES is read late enough to see an early pass only at the reduced
  size.
- For an overflow entry that an update matches, the overflow checker checks
  the new next hop or the emptying, not that its other fields are kept.
- DELETE and MODIFY do not reach an entry that WRITE_SLOT stores at a row
  that no copy address of the route gives, in a bank whose class has a
  longer P than the route's length and its own class's P (interface
  specification, Command semantics). Searches may still match it.
