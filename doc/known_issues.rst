Known issues
============

This is the one list of what the block does not yet do or show: tests that
fail, targets missed, parts of sign-off not passed, and weaknesses found by
review or by reasoning. Each entry gives its reason and, where there is one,
the make target that shows it.

Failing tests
-------------

A test or proof named in the first column still runs in its make target. The
tallies of ``make test``, ``make regress``, ``make formal`` and
``make coverage`` count it apart, so it does not fail CI, and they say so
when it passes again.

No test or proof is listed at present.

Sign-off
--------

- ``make pnr`` has not passed, so the release is not signed off. Ten of the
  twelve units are routed with every criterion met. wtn_ovf (20,463 cells)
  and wtn_ins (30,015 cells) stopped in detailed routing in both of their
  attempts, on a shared machine that ran out of memory with several layouts
  at once. Their best figures, after global routing, are +1,479.7 ps setup
  and +20.8 ps hold (wtn_ovf) and +1,226.8 ps and +38.6 ps (wtn_ins)
  (``doc/signoff.rst``).
- The pnr-size netlist is not proved equal to the RTL in full (``make
  gate-equiv``). 21,447 of the miter's 21,797 outputs are proved, and the 350
  left, SECDED-corrected data and error flags of wtn_cmp stage 6, ran out
  their time limits with no difference found. The proof was taken on the
  netlist before the last wtn_csr change and was run step by step, not as one
  run of the target. The netlist of this release passes top_smoke and the
  reset check (``make gatesim``), which are simulations, not a proof.
- The full-size synthesis of ``make synth`` (443,966 cells, +917.1 ps at WC)
  was run before the last two RTL changes, the reset of ``cur_def_reg`` in
  wtn_ecc and the refusal of DEF_ADDR and DEF_DATA writes while a default
  access is busy in wtn_csr. It was not run again, because it takes 85
  minutes and most of the machine's memory. ``make synth-pnr``, the unit
  layouts and the gate-level checks were run on this RTL.

Departures from the requirements
--------------------------------

- The skewed index XORs the set index with the folded VRF and fixed tag mixed
  by a per-bank matrix over GF(2), of which the requirements' rotation is one
  case, because rotations of one fold left the two-way IPv6 fill at 83% and
  one table in 64 VRFs at 59% to 70% (design review R13).
- An insert of n copies costs at least 2n + 2 maintenance cycles and at most
  20n, against a target of two per copy, because the pending register is set
  and cleared and a copy may walk. Under an unbroken flood of repairs a
  256-copy INSERT may take up to 2.6 million cycles (8 ms) by its stated
  bound.

Proof limits
------------

- The walk proof (proof 1) runs the insert engine against a model of two
  banks to depth 38, which covers walks of up to four moves. Its depth-62
  task, which covers all eight, was run once outside CI.
- The command bound (proof 3) is composed from proved parts. The delete
  engine's limit of 2 x banks + 1 operations per transaction is proved at two
  banks in CI and at four banks by ``make formal-long``, not at 16. The
  FLUSH_VRF bound is checked by SVA and by the hard-fault tests, not proved.
- The no-leak proof (proof 4) runs on ``wtn_top`` with the register block,
  ``wtn_ecc`` and the searches cut and the SECDED code passed through. From
  empty banks (depth 28) one INSERT completes and the next command starts.
  From a table holding a one-copy route, its DELETE completes and leaves no
  copy within depth 26 (slot_leak_resident, ``make formal-long`` only). A
  route of two copies is not complete within that depth, and an INSERT then a
  DELETE in one trace was undecided at step 31. That
  every copy of a committed route is present is proved within slot_leak's
  depth and asserted by the leak checker in every top-level test.

Weaknesses
----------

- A stuck bit in a row that searches read often is rewritten by repair after
  every report, so commands fall to their repair-flood figures, and repair
  never enters a correctable stuck slot in the fault queue. Only a FLUSH_VRF
  check read does (design review R20). A stuck default entry is reported by
  nearly every search of its VRF. In the full-size hard-fault churn repair
  then takes 88% (seed 1) to 99% (seed 2) of the maintenance cycles during the
  closing FLUSH_VRF, which took 1,137,058 cycles on seed 1 against a bound of
  20,188,608, and on seed 2 the sweep advanced about 29 sets per 100,000
  cycles, on course for about 15 million cycles (47 ms). Every command stays
  within its stated bound, but no rate limit holds back a row that is
  reported again right after its own repair.
- A flip that lands in a row between a flush's write and its check read is
  reported as a stuck slot and put on the known-poison list until a
  WRITE_SLOT clears it.
- A slot stuck in three or more bits is beyond SECDED. It can keep an entry
  that a flush or delete cleared, and searches then hit it without the error
  flag. The flush reports such a slot, but the testbench does not compare
  results read through it.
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
- The engines testbench and the walk cases are compiled at -O0, because
  Verilator turns their directed cases into one coroutine that gcc takes most
  of half an hour to compile with optimization.
