Witney-LPM physical sign-off
============================

The block is taken through the stock OpenROAD flow on ASAP7 from one
configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``). The
variable WTN_SIZE picks the parameters and WTN_UNIT, when set, picks one unit
of ``wtn_top`` to build on its own. Every run uses the same RTL, macros,
corners and constraints. The synthesis and layout targets call the OpenROAD
flow scripts, whose folder FLOW_HOME must name.

======== ======================================================= ===============================================
Size     Parameters (others at their full defaults)              Used by
======== ======================================================= ===============================================
full     none                                                    ``make synth``, whole
pnr      NUM_BANKS 2, SET_BITS 9, VRF_BITS 9, OVF_DEPTH 16       ``make pnr``, unit by unit; ``make synth-pnr``
                                                                 and ``make gatesim``, whole
======== ======================================================= ===============================================

At full size the whole design is synthesized and timed before placement by
``make synth``. On the present RTL, with the stuck window, it maps to 469,998
cells and 860,650.5 um2, most of it in the 544 fakeram7 macros. The run took
58 minutes at a peak of 5.0 GB beside simulations and proofs at a load of 4
to 13. Its worst setup slack at WC is +917.1 ps and no path fails, so no RTL
change was needed for timing. The release RTL before the stuck window mapped
to 469,853 cells with the same worst slack, and the run before the last three
changes of the release RTL to 443,966 cells. The stuck-slot rule had added
its lists to every repair queue of ``wtn_ecc`` and the syndrome registers to
``wtn_cmp``.

==================================================================== ==========
Worst paths                                                          Slack (ps)
==================================================================== ==========
``wtn_slot_pipe`` write row to the RAM write data of every bank      +917.1
``wtn_slot_pipe`` search VRF to ``wtn_arb``, flop to flop            +1,151.6
``s_search_valid`` to the search counters of ``wtn_csr``             +1,239.7
``wtn_ecc`` poison list to its lost-fault count                      +1,324.5
``wtn_cmp`` error report to the walk's row register in ``wtn_ins``   +1,396.9
==================================================================== ==========

The first path fans out to the RAMs of all 16 banks, which gives its flop a
2.2 ns clock-to-output delay before buffering, and its endpoints fill the plain
report. So ``syn/sta.tcl`` also reports the 200 worst paths into flops. The
other four groups hold all of them (147 of them the last group), the last at
+1,396.9 ps, so every other path, the glue of ``wtn_top`` among them, has more
slack. The input path takes the maximum input delay of the SDC, 625 ps.

The pnr size synthesizes whole to 120,946 cells (``make synth-pnr``), well
past the 40,000 cells at which the flow takes a block at reduced sizes or unit
by unit, and a layout of that size needs more memory and time than a flow run
of a few hours on one 8-core machine allows. So ``make pnr`` lays out each of
the twelve units at the pnr size. The glue logic of ``wtn_top`` itself (the
maintenance request mux, the slot pipeline wiring and the ports) is only timed
in the whole-design run of ``make synth-pnr``, before placement.

Where the cells go
------------------

A generic Yosys count of each unit at the pnr size (``make synth-units-pnr``)
shows that most of the logic does not shrink with the table. The bank, compare
and key units grow most with NUM_BANKS, and only the two overflow stores with
their depths. The counts are of the RTL with the ACL search path. The ACL
parameters keep their full defaults there, apart from ACL_OVF_DEPTH, which is
4 at the pnr size.

============== ======= ====== ==========================================
Unit           Cells   Flops  Grows with
============== ======= ====== ==========================================
wtn_ins        22,822  4,461  nothing at these sizes (walk stack of rows)
wtn_ovf        22,088  3,464  OVF_DEPTH (about 1,380 cells an entry)
wtn_key        19,321  1,217  NUM_BANKS (ACL material and set matrix per
                              bank), four class lanes, RANGE_CHECKERS
wtn_cmp        18,077  2,624  NUM_BANKS x WAYS, one ACL rule compare per
                              bank
wtn_csr        12,880  2,161  NUM_BANKS, classes, counters, range
                              checkers
wtn_ecc        11,659  1,405  NUM_BANKS x REPAIR_DEPTH, stuck lists per
                              repair queue
wtn_acl_ovf    11,175  2,701  ACL_OVF_DEPTH (about 2,600 cells and 375
                              flops an entry)
wtn_del        10,704  2,085  nothing at these sizes
wtn_arb         6,570  2,063  NUM_BANKS x WAYS
wtn_slot_pipe   5,943  4,165  NUM_BANKS
wtn_cmd         4,710  1,174  nothing
wtn_bank        1,183    310  one of NUM_BANKS
wtn_sched         133     18  nothing
============== ======= ====== ==========================================

The four units without ACL logic (wtn_sched, wtn_bank, wtn_ovf and wtn_ecc)
have the flop counts of the RTL before the ACL search path, and wtn_sched and
wtn_bank its cell counts too. wtn_ovf lost 15 cells and wtn_ecc gained 76
because the maintenance operation code grew from 4 to 5 bits for the ACL
operations. Each of their operation decodes compares one more bit, which keeps
an ACL operation such as ACL_OVF_FLUSH (20) from being taken for the route
operation with the same low four bits (OVF_WRITE, 4). The ACL fields that
wtn_ecc drives on the maintenance request bus are constant and cost nothing.

Constraints
-----------

The core clock is 320 MHz (3,125 ps) at both corners. Every input except
``clk`` has a maximum input delay of 625 ps and a minimum of 50 ps, and every
output a maximum output delay of 625 ps and a minimum of 50 ps. For a unit
built alone these delays stand in for its neighbours, which get a fifth of the
period on each side of the boundary.

The delays of a port are taken from the clock pin of the first flop or macro
behind it (``-reference_pin``), which ``get_fanout`` finds for an input and
``get_fanin`` for an output. A port with no flop or macro behind it is timed
from the ideal clock edge. In the chip a neighbour's flops hang on the same
balanced clock tree as ours, so they see about the same latency, and the 50 ps
minimum then stands for the neighbour's clock-to-output delay less the skew.
Where a port feeds several flops or macros the first one found is taken, and
the others differ from it by the skew of the tree.

We used to time every port from the ideal edge. Once the clock tree was built,
the macros' clock pins in wtn_bank saw 166 to 266 ps of latency at BC and 260
to 383 ps at WC, so 629 endpoints at their address and write-data pins missed
hold by up to 226 ps. Hold repair in the clock-tree step then stopped at its
buffer limit (RSZ-0060) in wtn_bank and wtn_cmd, padding inputs with buffers
that the chip would not have. The latency of a virtual clock cannot replace the
reference pins, because it is one figure for both corners (design review R22).

The flow reads the clock period for its gate mapping from the text of the SDC,
so ``create_clock`` is given the period as a literal. The reset is synchronous,
so ``rst_n`` is timed like any other data input, and the flow builds its buffer
tree in placement. There is no timing exception in the layout. Only
``make synth`` leaves the reset input out, because it times the netlist before
placement.

The flow runs with CORNERS WC BC. WC uses the slow (SS) libraries and BC the
fast (FF) ones, each with the fakeram7 libraries, and the flow repairs setup
and hold over both. Macros get a halo of 2 um.

Pass criteria
-------------

For each unit ``make pnr`` runs the flow's synthesis, waits until 12 GB of
memory is available, and runs the flow to the final report under a 12 GB cap.
PNR_JOBS units run side by side, each on PNR_CORES cores, and PNR_MEMORY_FREE
and PNR_MEMORY_CAP set the wait and the cap (``make pnr PNR_JOBS=3
PNR_CORES=3 PNR_MEMORY_FREE=3221225472 PNR_MEMORY_CAP=6442450944``, say, for
the small units). PNR_UNITS picks the units to lay out. A hook at the end of
the final report writes the figures of the routed unit.
``scripts/pnr_report.py`` then prints one line for each of the twelve units,
and it fails when a unit has no layout, when a report or a line it needs is
missing or cannot be parsed, or when a criterion below fails. It also prints
the wall time of the flow's steps and their peak memory, which are not
judged.

============================== ==========================================
Figure                         Passes when
============================== ==========================================
setup slack at WC and at BC    no endpoint is negative
hold slack at WC and at BC     no endpoint is negative
unrouted nets                  0 (a signal net of two or more pins without
                               a wire)
router DRC violations          0 (the detailed router's last count)
============================== ==========================================

Area, utilization and the cell and macro counts are printed with them.

Gate-level check
----------------

``make gatesim`` runs tb_top_smoke at the pnr size on the RTL as synthesis
reads it and on the netlist of ``make synth-pnr`` (the whole design at the pnr
size), then starts the netlist from X. Our fakeram7 models in ``dv/fakeram``
stand in for the macros. Three runs must pass.

=========== ========== =========================================================
Run         Simulator  What it checks
=========== ========== =========================================================
gate_rtl    Verilator  tb_top_smoke against its reference model, on the RTL as
                       the Yosys frontend reads it for synthesis (the define
                       and top parameters of ``syn/config.mk``, then ``proc``
                       and ``flatten``, written back as Verilog).
gate_smoke  Verilator  tb_top_smoke against its reference model, on the netlist
                       with every cell replaced by its Liberty function. The
                       backdoor row writes go into the macro models.
gate_reset  Icarus     On the platform's ASAP7 cell models, every flop starts
                       unknown and every payload input is unknown. From the
                       second cycle of reset every ready and valid is low and
                       known. For 1,200 cycles after reset every ready, valid,
                       AXI4-Lite response and ``irq`` is known, s_search_ready
                       must rise once the init sweep ends, and ID and STATUS
                       must read back correctly.
=========== ========== =========================================================

gate_rtl guards against a construct that the Yosys frontend and Verilator
read differently, since synthesis reads the RTL with the one and every test
runs on the other.

The cell models of the platform keep each flop in a UDP whose clock and data
pass through the delayed nets of a ``$setuphold`` check. Verilator drives
those nets straight from the pins and runs every UDP flop as a blocking update
on the clock edge, in an order of its own choosing. Where one flop's D pin is
driven by another flop with no gate in between, the second flop takes the
first one's new value whenever its update is placed after the first one's.
The search tag passes from flop to flop like this, in ten hops from
``s1_tag`` in wtn_slot_pipe to ``s11_result_reg`` in wtn_arb. The C++ that
Verilator generated for the old gate_smoke build updates three of those hops
in the wrong order (into ``s8_tag_reg``, ``s10_result_reg`` and
``s11_result_reg``), so the tag ran three searches ahead of its result, and
the first result carried tag 0003 where 0000 was expected, at the right
latency. The valid bits pass through reset gates between their flops and were
not affected.

So gate_smoke runs a model written by ``scripts/gate_model.sh``. Yosys reads
the WC Liberty files of the cells with their functions, then the netlist,
flattens it and writes it out. Every cell becomes plain gates and every flop
an ``always @(posedge clk)`` block with a nonblocking assignment, as in the
RTL. The testbench drives on the falling edge and samples on the rising edge,
so it cannot race the flops of this model. Icarus schedules the UDPs as an
event simulator should, and they carry X where the Liberty functions cannot,
so gate_reset keeps the platform's models.

The reset check found that ``s_axil_rresp`` was unknown until the first
register read, because its register had no reset. It is now reset to OKAY.
Later it found ``s_search_ready`` unknown from cycle 778 after reset, at the
first scrub request. Every maintenance request of wtn_ecc carries the key of
its default-table repair (``cur_def_reg``) as its VRF field, and that
register had no reset. The netlist's set mux in wtn_key combines a hash of the
field with its complement, so the unknown passed a select that was known to
be zero. The field cannot change the set in silicon, but ``cur_def_reg`` is
now reset with ``cur_is_def_reg``.

Equivalence
~~~~~~~~~~~

``make gate-equiv`` (``scripts/gate_equiv.sh``, outside ``make gatesim``)
checks the netlist of ``make synth-pnr`` against the RTL as synthesis reads
it. Yosys flattens both sides to plain gates and flops, and each fakeram7
instance becomes ports named after it, so the macro pins are cut points that
both sides share. Synthesis recodes state machines (``en_state_reg`` of
wtn_csr becomes four one-hot bits), so the two sides differ from the all-zero
state. Both sides are therefore put inside a wrapper that holds rst_n low in
the first cycle, and the proof starts from the state after that cycle, which
Yosys simulates on each side. Registers without a reset start at zero.

Proving the two flat designs as they are does not finish, because dsec must
first find out by itself which of the 19,964 flops of the netlist stands for
which register of the RTL. Synthesis names every flop after the register it
holds (``u_csr.irq_reg$_SDFF_PN0_``, say), so the script pairs the flops by
name instead. A register pairs only where both sides hold the same bits of
it, because a recoded state register keeps its name. Each pair becomes a cut
point, whose output is one input shared by both sides and whose input is an
output to compare. The flops left over stay sequential. They are the recoded
state machines, registers that synthesis merged or renamed, and the
wrapper's own flop. If every compared output agrees in every cycle, each pair
holds the same value on both sides in the next cycle too, so a wrong pairing
can make the proof fail but never pass.

``yosys-abc`` builds one miter of the two sides, pairing inputs and outputs
by name, and ``dprove`` proves it in slices of 200 outputs, each with its
own sequential cone, two slices at a time. What dprove leaves undecided goes
to ``iprove``, which treats the flops still left as free inputs, so a pass
there holds in every state. A slice passes only when one of the two reports
it proved. A slice that is undecided, not equivalent or past its time limit
fails the run.

Two things went wrong before this form. The netlist carries
``keep_hierarchy`` on wtn_top, so ``flatten`` left it as a cell of the
wrapper and Yosys stopped before writing the AIG. Once the attribute was
cleared, dsec on the two whole designs, with reset held in the first cycle,
ran out its 30 minutes in fraiging (11 CPU minutes, 345 MB), as the earlier
run without the wrapper had done after 40 minutes. With the flops paired,
dsec on the whole miter was stopped after 17 minutes, still fraiging, and the
first slices then showed what the wrapper alone had missed. A register without a
reset (``addr_reg`` of wtn_del, say) loads in the reset cycle when its
sequencer reads idle. The RTL's state register is zero there, which is its
idle code, while the one-hot register of the netlist is zero, which is no
state at all, so the two sides loaded different values. Starting from the
simulated state after the reset cycle removes that difference. It is an
artefact of the zero start and not a difference in the design.

The netlist comes out of the flow as one flat module. ``syn/config.mk`` asks
for hierarchical synthesis, but no unit is kept, so the proof is sliced by
output rather than split by module.

The equivalence has not been proved in full. On the netlist of this release,
19,808 of its 19,964 flops paired with the RTL, and the miter has 21,797
outputs and 286 flops. In slices of 1,000 outputs every slice was proved
except the two of outputs 5,000 to 6,999, each in 1 to 146 seconds at up to
209 MB, and those two ran out their limit of 1,500 seconds at 120 MB. They
hold the stage 6 and 7 registers of wtn_cmp (the slot compare, the SECDED
check and corrected data, and the longest match of each bank). Smaller
slices do far better there, because each SAT call sees a smaller cone. In
slices of 200 outputs, 5,000 to 5,599 and 6,200 to 6,999 were proved in 1 to
4 seconds each. In slices of 50, 5,600 to 5,649, 5,700 to 5,749 and 5,850 to
5,999 were proved in 2 to 100 seconds. The 350 outputs left (5,650 to 5,699,
5,750 to 5,849 and 6,000 to 6,199) are corrected data and error flags in
``s6_data_reg`` and ``s6_err_reg``. Each of their slices ran out its limit of
150 or 200 seconds with no difference found. The
script now takes slices of 200 outputs by default (EQUIV_SLICE).

These figures come from the steps of ``make gate-equiv`` run one at a time
on the same netlist (the first 2,000 outputs went in one slice). The whole
target has not been run from start to end, because its first step was
crawling on the loaded machine. Flattening took about 6 minutes and 1.3 GB
for the RTL and 7 minutes and 2.3 GB for the netlist, and cutting the pairs
under a minute and 1.3 GB for each side.

Results
-------

================================================ ============================================ ==========================
Figure                                           Measured                                     Make target
================================================ ============================================ ==========================
pnr size, whole, before placement                120,946 cells, 31,062.5 um2, 24 macros,      ``make synth-pnr``
                                                 worst setup slack +1,528.8 ps at WC, TNS 0,
                                                 10 minutes at a peak of 1.3 GB
gate_rtl                                         passes, 3,135 searches, 2,321 hits,          ``make gatesim``
                                                 799 misses, 0 errors
gate_smoke on the netlist above                  passes, 3,135 searches, 2,321 hits,          ``make gatesim``
                                                 799 misses, 0 errors, 316 s to build the
                                                 model and run
gate_reset on that netlist                       passes, s_search_ready rises 516 cycles      ``make gatesim``
                                                 after reset (init sweep of 512 sets)
netlist against RTL                              not proved in full, 21,447 of 21,797 miter   ``make gate-equiv``
                                                 outputs proved, 350 outputs of wtn_cmp
                                                 stage 6 undecided
================================================ ============================================ ==========================

The netlist of the first four rows is that of the present RTL, with the stuck
window of the stuck-slot rule. The window's ages and tick added 237 cells to
the 120,709 of the netlist before it, which had given the same three passes
(gate_smoke then took 174 s). The ACL units in ``rtl/wtn_acl.f`` are not part
of ``wtn_top`` yet, so no netlist holds them. The equivalence figures were taken on an older netlist, of
the RTL before the refusal of DEF_ADDR and DEF_DATA writes while a default
access is busy and before the stuck-slot rule (118,064 cells). Its wtn_cmp
lacks the syndrome registers of the present one, so those figures say nothing
of the present netlist. gate_rtl, gate_smoke and gate_reset passed on the two
netlists between them too, with the same counts.

Unit layouts
------------

All twelve units were laid out on the RTL of release 1.0 into one work
folder by the per-unit target of ``make pnr`` (``make pnr-unit-<unit>
PNR_CORES=3``), two at a time from a queue, largest first, beside at most two
simulations or the full-size synthesis, at a load of 4 to 12 on the 8-core
machine. ``scripts/pnr_report.py`` then printed all twelve from that folder,
as ``make pnr`` does at its end, and every unit passed every criterion. The
stuck window then changed wtn_ecc (its wtn_ecc_stuck), and wtn_ecc was laid
out again on the present RTL by the same target, beside two simulations and
the proofs at a load of 5 to 9, and passed every criterion at the first try;
its row below is that layout (13,178 cells, +1,066.7 ps and +79.3 ps at WC
before). The other eleven units have not changed since their layouts, apart
from constants in ``rtl/wtn_defs.vh`` that only wtn_ecc_stuck and the ACL
units use. The
minutes are wall time of the flow's steps and the peak is the largest memory
of any step.

============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======
Unit           Area um2 Util % Cells  Macros Setup WC Hold WC Setup BC Hold BC Nets   Unrouted DRC   Minutes Peak MB
============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======
wtn_sched      21.4     43.1   186    0      +1,498.1 +91.6   +1,706.9 +52.6   199    0        0     1.4     1,060
wtn_bank       6,559.4  40.5   1,853  4      +2,269.0 +34.8   +2,371.3 +13.3   2,716  0        0     9.7     4,346
wtn_cmd        578.8    43.4   4,099  0      +1,603.7 +66.3   +1,752.4 +47.1   4,352  0        0     6.2     3,771
wtn_arb        2,322.8  41.1   5,842  16     +1,418.2 +37.0   +1,794.0 +8.7    6,362  0        0     10.7    3,324
wtn_slot_pipe  1,511.6  48.2   7,426  0      +2,002.8 +35.0   +2,236.0 +24.2   8,430  0        0     10.8    3,563
wtn_ecc        1,804.9  41.8   13,559 0      +991.1   +68.8   +1,816.8 +46.7   14,307 0        0     44.5    5,069
wtn_csr        1,066.1  41.3   8,487  0      +1,624.1 +76.3   +1,767.5 +43.5   8,884  0        0     11.1    3,592
wtn_del        1,405.3  44.9   10,225 0      +1,300.4 +76.0   +1,933.3 +35.5   11,410 0        0     15.9    4,047
wtn_key        1,492.8  41.0   11,841 0      +1,002.6 +37.3   +1,794.7 +27.3   12,138 0        0     20.6    4,806
wtn_cmp        2,205.3  43.7   15,244 0      +1,394.2 +35.1   +2,001.6 +31.0   16,422 0        0     22.0    5,793
wtn_ins        4,010.5  41.0   29,142 0      +1,222.4 +64.3   +1,852.3 +37.8   29,957 0        0     58.5    10,241
wtn_ovf        3,099.4  40.9   19,935 0      +1,478.0 +56.3   +1,995.4 +23.3   19,947 0        0     42.7    8,269
============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======

The ACL search path then changed nine units. Each was laid out again on that
RTL by the same per-unit target, two at a time, and every one passed every
criterion. wtn_slot_pipe, wtn_csr and wtn_del carry the ACL fields on their
ports, and at 40% utilization their pins did not fit the core's edge, so
``syn/config.mk`` gives them 24%.

============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======
Unit           Area um2 Util % Cells  Macros Setup WC Hold WC Setup BC Hold BC Nets   Unrouted DRC   Minutes Peak MB
============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======
wtn_cmd        957.7    44.2   6,894  0      +1,670.4 +68.2   +1,792.5 +50.7   7,486  0        0     11.2    3,114
wtn_arb        2,892.7  41.2   9,593  16     +1,442.9 +34.8   +1,810.7 +13.0   10,189 0        0     17.3    4,537
wtn_slot_pipe  2,178.9  29.3   10,496 0      +1,985.8 +31.3   +2,245.8 +0.2    11,847 0        0     17.0    5,995
wtn_csr        2,283.8  25.4   18,408 0      +1,486.9 +73.4   +1,724.2 +34.3   18,881 0        0     29.8    7,716
wtn_del        1,876.4  28.0   13,681 0      +1,366.2 +65.1   +1,944.7 +37.2   15,562 0        0     23.1    6,148
wtn_key        2,330.7  42.2   19,219 0      +1,219.8 +38.3   +1,883.1 +26.3   20,790 0        0     33.0    7,287
wtn_cmp        2,809.4  43.3   19,712 0      +1,290.9 +34.9   +1,968.9 +30.9   21,219 0        0     36.6    7,384
wtn_ins        4,234.5  41.3   30,502 0      +1,226.8 +63.3   +1,905.0 +31.1   31,667 0        0     64.5    10,598
wtn_acl_ovf    2,172.6  41.7   14,164 0      +1,635.1 +53.8   +2,078.6 +25.1   14,441 0        0     22.8    5,721
============== ======== ====== ====== ====== ======== ======= ======== ======= ====== ======== ===== ======= =======

``make synth-pnr`` on the same RTL gives 167,373 cells, 37,640.2 um2 and 24
macros with a worst setup slack of +1,547.5 ps, and ``make gatesim`` passes
on that netlist.

Slack is in ps. Hold repair in the clock-tree step inserted one buffer, in
wtn_arb, and found no hold violation in the other units.
wtn_ovf and wtn_ins had stopped in detailed routing when several layouts
shared the machine and its memory ran out. Two at a time on three cores each
they route at the first try, wtn_ins at a peak of 10.2 GB.

wtn_bank's four macros are placed by ``syn/macros_wtn_bank.tcl``. Every pin
of a fakeram7 macro is on one edge, and the flow's macro placer had set the
two pairs of macros with their pin edges facing across a channel of two halos
(4 um for about 1,050 pins). In an earlier run of wtn_bank with the same SDC
the detailed router had covered 30% of its first pass after 15 minutes, its
memory near 4 GB, and the run was stopped after 27 minutes. The wide macros
now stand at the left and right of the core and the narrow ones at the top
between them, every pin edge facing the middle. The first pass then finished
in 35 minutes with 994 violations, the third left 225, and the route
ended with none.
