Witney-LPM physical sign-off
============================

The block is taken through the stock OpenROAD flow on ASAP7 from one
configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``). The
variable WTN_SIZE picks the parameters and WTN_UNIT, when set, picks one unit
of ``wtn_top`` to build on its own. Every run uses the same RTL, macros,
corners and constraints. The synthesis, layout and gate-level targets need
FLOW_HOME to name the folder of the OpenROAD flow scripts, and they run
outside CI.

======== ======================================================= ===============================================
Size     Parameters (others at their full defaults)              Used by
======== ======================================================= ===============================================
full     none                                                    ``make synth``, ``make synth-units``
pnr      NUM_BANKS 2, SET_BITS 9, VRF_BITS 9, OVF_DEPTH 16,      ``make pnr`` and ``make synth-units-pnr`` unit
         ACL_OVF_DEPTH 4                                         by unit, ``make synth-pnr``, ``make budgets``,
                                                                 ``make gatesim`` and ``make gate-equiv`` whole
======== ======================================================= ===============================================

The pnr size takes 512 VRFs because the sweep and scrub address the default
table by set number, so a VRF must fit in a set index.

At the pnr size the whole design synthesizes to 166,652 cells (``make
synth-pnr``, see Results), over four times the 40,000 cells past which the
flow may take a block unit by unit. So ``make pnr`` lays out each of the
thirteen units of ``wtn_top`` alone, and the SDC gives every unit port a
budget that stands for its neighbour (see Constraints).

======================== ======== =====================================================================
Target                   Size     What it does
======================== ======== =====================================================================
``make synth``           full     Synthesizes the whole design and times it with OpenSTA at WC before
                                  placement. ``SYNTH_UNITS="wtn_cmp ..."`` times the units named there
                                  alone instead.
``make synth-pnr``       pnr      The same for the whole design at the pnr size. Its netlist is the
                                  one that ``make gatesim`` and ``make gate-equiv`` check.
``make synth-units-pnr`` pnr      Generic Yosys cell and flop count of each unit (``make synth-units``
                                  at full size).
``make budgets``         pnr      Checks the boundary budgets of the SDC against every connection of
                                  ``wtn_top``. It runs in CI.
``make pnr``             pnr      Lays out every unit and prints the sign-off figures of all thirteen.
``make gatesim``         pnr      Runs gate_rtl, gate_smoke and gate_reset.
``make gate-equiv``      pnr      Sequential equivalence of the ``make synth-pnr`` netlist and the RTL.
======================== ======== =====================================================================

Synthesis and timing
--------------------

``make synth`` and ``make synth-pnr`` run the flow's Yosys synthesis and time
the netlist with ``syn/sta.tcl``. The design is kept hierarchical, so every
distinct module (one bank, one compare slice, one overflow entry) is mapped
once. The reset net has no buffer tree before placement, and its fanout of
thousands of flops would swamp the report, so these two runs declare
``rst_n`` a false path, their only timing exception.

Besides the worst paths, ``syn/sta.tcl`` reports the 200 worst paths into
flops, one per endpoint, with the macros left out. The RAM write data of
every bank has many endpoints and fills the plain report, and this list shows
the paths between units and through the glue of ``wtn_top`` past them.
``scripts/synth.sh`` prints cells, area, macros, worst setup slack and TNS,
and fails only when the flow or OpenSTA stops. We take a run as meeting the
clock when no path has negative slack, and a failing path is fixed in the
RTL.

Where the cells go
------------------

A generic Yosys count of each unit at the pnr size (``make synth-units-pnr``)
shows that most of the logic does not shrink with the table. The bank,
compare and key units grow most with NUM_BANKS, and only the two overflow
stores with their depths.

============== =============== =============== ==========================================
Unit           Cells           Flops           Grows with
============== =============== =============== ==========================================
wtn_ins        22,642          4,461           nothing at these sizes (walk stack of rows)
wtn_ovf        22,088          3,464           OVF_DEPTH (about 1,380 cells an entry)
wtn_key        19,321          1,217           NUM_BANKS (ACL material and set matrix per
                                               bank), four class lanes, RANGE_CHECKERS
wtn_cmp        18,124          2,624           NUM_BANKS x WAYS, one ACL rule compare per
                                               bank
wtn_csr        12,880          2,161           NUM_BANKS, classes, counters, range
                                               checkers
wtn_ecc        11,659          1,405           NUM_BANKS x REPAIR_DEPTH, stuck lists per
                                               repair queue
wtn_acl_ovf    11,224          2,701           ACL_OVF_DEPTH (about 2,600 cells and 375
                                               flops an entry)
wtn_del        8,711           2,083           nothing at these sizes
wtn_arb        6,589           2,063           NUM_BANKS x WAYS
wtn_slot_pipe  5,943           4,165           NUM_BANKS
wtn_cmd        4,710           1,174           nothing
wtn_bank       1,183           310             one of NUM_BANKS
wtn_sched      133             18              nothing
============== =============== =============== ==========================================

Constraints
-----------

The core clock is 320 MHz (3,125 ps) at both corners. ``syn/constraint.sdc``
gives every port of a unit built alone delays that stand for its neighbours
in ``wtn_top``, and the block's own ports get the same figures.

Each net between two units is split at the driver's output pin into two
budgets. The driver must have the net there by its deadline, and the receiver
takes it as arriving a margin later, which covers the wire between the units
and any glue of ``wtn_top`` on the way (the issue mux in front of
wtn_slot_pipe, say). So a driver's maximum output delay is the period less the
deadline, and a receiver's maximum input delay is the deadline plus the
margin. The two add up to the period plus the margin, and a path that crosses
the boundary fits in one cycle when both units meet timing in their own
layouts. Each port takes its class by name, and the two ends of a connection
share one class, with two exceptions. The occupancy counters of ``wtn_top``
meet the glue deadline and feed data-class inputs of wtn_csr, and the agents'
``*_mq_data`` are data and reach the grant-class ``mq_data`` of wtn_slot_pipe
through the issue mux.
Deadline and margin are fractions of the period. The table also gives them in
ps, as the time by which the driver must have the net (due) and the time from
which the receiver takes it (from).

======== ======== ====== ========= ========= =======================================================
Class    Deadline Margin Due (ps)  From (ps) Ports
======== ======== ====== ========= ========= =======================================================
data     0.35     0.10   1,094     1,406     every port not named below
status   0.12     0.03   375       469       ``init_done`` and ``sweeping`` of wtn_ecc
request  0.25     0.05   781       938       the agents' ``*_mq_valid`` and ``*_mq_last``, and
                                             wtn_sched's ``mq_valid`` and ``mq_last``
grant    0.55     0.10   1,719     2,031     wtn_sched's ``mq_ready`` and ``issue_*``, and their
                                             receivers (the agents' ``*_mq_ready``, wtn_slot_pipe's
                                             ``issue_*`` and ``mq_data``, and wtn_csr's
                                             ``cnt_search`` and ``cnt_maint_cmd``)
glue     0.25     0.05   781       938       ``credit_ok``, from the result credit flops of
                                             ``wtn_top``
reset    0.10     0      313       313       ``rst_n``, which an integrator drives from its reset
                                             synchronizer
external 0.30     0      938       938       ``s_search_valid``, which an integrator drives from its
                                             own flops
ready    0.55     0      1,719     1,719     ``s_search_ready``, ``s_cmd_tready``,
                                             ``m_result_valid``, and the ready and valid outputs
                                             of s_axil
======== ======== ====== ========= ========= =======================================================

Most nets leave one unit's flops and end in the next unit's logic. A data net
must leave its driver by 1,094 ps, and the receiver has the 1,719 ps from
1,406 ps to the edge. The slot handshake is the main path that passes through
a unit in the same cycle. An agent's request leaves its flops by 781 ps,
wtn_sched turns it into a grant and an issue by 1,719 ps, and the agents,
wtn_slot_pipe and the search counters of wtn_csr take it from 2,031 ps. The
status class gives wtn_ecc 375 ps for ``init_done`` because wtn_csr's own
request follows it in the same cycle. Every path from an input to an output
of a unit is listed below with the time that the budgets leave the unit for
it.

========= ============================== =========================== ======= ======== =========
Unit      From                           To                          In (ps) Due (ps) Left (ps)
========= ============================== =========================== ======= ======== =========
wtn_sched agents' requests,              ``mq_ready``, ``issue_*``,  938     1,719    781
          ``s_search_valid``,            ``s_search_ready``
          ``credit_ok``
wtn_sched ``init_done``, ``sweeping``    the same                    469     1,719    1,250
wtn_sched ``rst_n``                      the same                    313     1,719    1,406
wtn_cmd   ``init_done``, ``sweeping``    ``s_cmd_tready``            469     1,719    1,250
wtn_cmd   ``rst_n``                      ``s_cmd_tready``            313     1,719    1,406
wtn_cmd   ``rst_n``                      ``m_cpl_tvalid``            313     1,094    781
wtn_arb   ``rst_n``                      ``m_result_valid``          313     1,719    1,406
wtn_csr   ``rst_n``                      s_axil ready and valid      313     1,719    1,406
wtn_csr   ``init_done``                  ``csr_mq_valid``            469     781      312
wtn_csr   ``rst_n``                      ``csr_mq_valid``            313     781      469
========= ============================== =========================== ======= ======== =========

wtn_csr's request and wtn_cmd's completion valid are gated by ``rst_n`` in
the same cycle, and the reset class is what leaves them time. An integrator
meets it with the reset synchronizer's flop and a buffer tree to every unit's
pin, inside the 313 ps.

``make budgets`` checks that the budgets add up in ``wtn_top``. Yosys reads
``wtn_top`` at the pnr size with its units as cells, and
``scripts/budget_check.py`` follows every unit output, every flop of
``wtn_top`` and every block input through the glue to each unit input and
block output it reaches. The flops of ``wtn_top`` (the result credit and the
occupancy counters) are taken to meet the glue deadline, and the paths that
end at those flops are not budgeted. The check fails when a receiver's input
delay starts before its driver's deadline, when any bit of a connection passes
through glue with no margin left, when a unit input or block output bit is
reached from no driver, and when a name of the port classes matches no port.
Pins tied to a constant are listed and not timed (there are none now). The
block's ports meet the units' pins with no margin, so the integrator's figure
for a port includes the route between it and its unit. The check covers
connections between units, not paths through a unit, which the layouts time
with the delays above. It does not measure the glue or the wire (see the known
issues).

For hold, every output must keep its old value until 25 ps after the edge (a
minimum output delay of -25 ps), and every input is taken to hold that long (a
minimum input delay of 25 ps). A flop of this library needs at least 32 ps
from clock to output at the fast corner. Each port's delays are taken from the
clock pin of the first flop or macro behind it (``-reference_pin``), which
``get_fanout`` finds for an input and ``get_fanin`` for an output, not from
the ideal edge. Where a port feeds several flops or macros, the others differ
by the skew and latency of the unit's own tree, and a port with no flop or
macro behind it keeps the ideal edge. A virtual clock's latency cannot stand
in for the reference pins, because it is one figure for both corners, while
the macros of wtn_bank see a tree latency of a few hundred ps that differs
from corner to corner. The budgets leave nothing for skew between the units'
trees (see the known issues).

The flow reads the clock period for its gate mapping from the text of the SDC,
so ``create_clock`` is given the period as a literal. The reset is synchronous,
so ``rst_n`` is timed like any other data input, and the flow builds its buffer
tree in placement. There is no timing exception in the layout. The glue of
``wtn_top`` itself is not laid out (see the known issues).

Layout
------

``make pnr`` lays out each unit at the pnr size. For each unit it runs the
flow's synthesis, waits until PNR_MEMORY_FREE bytes of memory are available,
and runs the flow to the final report with every process capped at
PNR_MEMORY_CAP (both 12 GB by default). PNR_UNITS picks the units to lay out,
and PNR_JOBS units run side by side, each on PNR_CORES cores (``make pnr
PNR_JOBS=3 PNR_CORES=3 PNR_MEMORY_FREE=3221225472 PNR_MEMORY_CAP=6442450944``,
say, for the small units). ``make pnr-unit-<unit>`` lays out one unit.

The flow runs with CORNERS WC BC. WC uses the slow (SS) libraries and BC the
fast (FF) ones, each with the fakeram7 libraries, and the flow repairs setup
and hold at both. The core is sized for 40% utilization, with a placement
density of 0.60, and macros get a halo of 2 um. wtn_slot_pipe, wtn_csr and
wtn_del get 24% because they carry the ACL key and register fields beside
the route fields, and at 40% their pins do not fit on the core's edge.

wtn_bank's four macros are placed by ``syn/macros_wtn_bank.tcl``. Every pin
of a fakeram7 macro is on one edge, and the flow's macro placer sets the two
pairs of macros with their pin edges facing across a channel of two halos (4
um for about 1,050 pins), too narrow for the detailed router. The script
puts the wide macros at the left and right of the core and the narrow ones at
the top between them, every pin edge facing the middle.

A hook at the end of the final report (``syn/pnr_signoff.tcl``) writes the
figures of the routed unit. ``scripts/pnr_report.py`` then prints one line for
each of the thirteen units, and it fails when a unit has no layout, when a
report or a line it needs is missing or cannot be parsed, or when a criterion
below fails. Area, utilization and the cell, macro and net counts are printed
with them, and so are the summed wall time of the flow's steps and the
largest memory of any step, which are not judged.

============================== ==========================================
Figure                         Passes when
============================== ==========================================
setup slack at WC and at BC    no endpoint is negative
hold slack at WC and at BC     no endpoint is negative
unrouted nets                  0 (a signal net of two or more pins without
                               a wire)
router DRC violations          0 (the detailed router's last count)
============================== ==========================================

No ECO or metal-change script exists for these layouts. Every unit is laid
out from its RTL and the SDC by the targets above.

Gate-level check
----------------

``make gatesim`` runs tb_top_smoke at the pnr size on the RTL as synthesis
reads it and on the netlist of ``make synth-pnr``, then starts the netlist
from X. Our fakeram7 models in ``dv/fakeram`` stand in for the macros. Three
runs must pass.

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

The platform's cell models keep each flop in a UDP behind the delayed nets of
a ``$setuphold`` check. Verilator runs those UDP flops as blocking updates on
the clock edge, in an order of its own choosing, so a flop fed straight from
another flop can take that flop's new value on the same edge. The search tag
passes from flop to flop like this between ``s1_tag`` in wtn_slot_pipe and
``s11_result_reg`` in wtn_arb, and would run ahead of its result. So
gate_smoke runs a model written by ``scripts/gate_model.sh``. Yosys reads the
WC Liberty files with the cells' functions, then the netlist, flattens it and
writes it out, so every cell becomes plain gates and every flop an ``always
@(posedge clk)`` block with a nonblocking assignment, as in the RTL. The
testbench drives on the falling edge and samples on the rising edge, so it
cannot race the flops of this model. Icarus schedules the UDPs as an event
simulator should, and they carry X where the Liberty functions cannot, so
gate_reset keeps the platform's models.

Equivalence
~~~~~~~~~~~

``make gate-equiv`` (``scripts/gate_equiv.sh``, outside ``make gatesim``)
checks the netlist of ``make synth-pnr`` against the RTL as synthesis reads
it. Yosys flattens both sides to plain gates and flops, every flop starting at
zero, and each fakeram7 instance becomes ports named after it, so the macro
pins are cut points that both sides share. Synthesis recodes state machines
(``en_state_reg`` of wtn_csr becomes four one-hot bits), so the two sides
agree only from a reset on. Both sides are therefore put inside a wrapper that
holds rst_n low in the first cycle, and the proof starts from the state after
that cycle, which Yosys simulates on each side.

Proving the two flat designs as they are does not finish, so the script pairs
their flops by name. Synthesis names every flop after the register it holds
(``u_csr.irq_reg$_SDFF_PN0_``, say), and a register pairs only where both
sides hold the same bits of it. Each pair becomes a cut point, whose output is
one input shared by both sides and whose input is an output to compare. The
flops left over stay sequential. They are the recoded state machines,
registers that synthesis merged or renamed, and the wrapper's own flop. If
every compared output agrees in every cycle, each pair holds the same value
on both sides in the next cycle too, so a wrong pairing can make the proof
fail but never pass.

``yosys-abc`` builds one miter of the two sides, pairing inputs and outputs by
name, and ``dprove`` proves it in slices of EQUIV_SLICE outputs (200 by
default), each with its own sequential cone, two slices at a time. What
dprove leaves undecided goes to ``iprove``, which treats the flops still left
as free inputs, so a pass there holds in every state. A slice passes only
when one of the two proves it. A slice that is undecided, not equivalent or
past its time limit fails the run.

Results
-------

==================================== ============================================ ====================
Run                                  Measured                                     Make target
==================================== ============================================ ====================
full size, whole, before placement   659,280 cells, 885,167.9 um2, 544 macros,    ``make synth``
                                     worst setup slack +587.3 ps at WC, TNS 0,
                                     52 minutes at a peak of 7.4 GB on two cores
pnr size, whole, before placement    166,652 cells, 37,593.1 um2, 24 macros,      ``make synth-pnr``
                                     worst setup slack +488.2 ps at WC
                                     (``s_search_valid`` to
                                     ``s_search_ready``), TNS 0, 8 minutes at
                                     a peak of 1.5 GB
gate_rtl                             passes, 3,135 searches, 2,321 hits, 799      ``make gatesim``
                                     misses, 0 errors
gate_smoke on the pnr-size netlist   passes, 3,135 searches, 2,321 hits, 799      ``make gatesim``
                                     misses, 0 errors, 357 s to build the model
                                     and run
gate_reset on the pnr-size netlist   passes, every control output known 4 cycles  ``make gatesim``
                                     after reset from unknown state,
                                     ``s_search_ready`` rises 516 cycles after
                                     reset (init sweep of 512 sets)
pnr-size netlist against the RTL     equivalent, 28,211 flop pairs and 30,238     ``make gate-equiv``
                                     miter outputs in 152 slices, every slice
                                     proved, the longest in 769 s, 33 minutes
                                     in all on two cores
==================================== ============================================ ====================

The worst paths of ``make synth`` at full size are below. The first two
cross the block's own ports, and the output delays there are those of the
ready and data classes. The write row of wtn_slot_pipe fans out to the RAMs
of all 16 banks, which gives its flop a long delay before buffering, and its
endpoints fill the plain report, so the other rows come from the report of
paths into flops.

=============================================================== ==========
Worst paths, full size, before placement                        Slack (ps)
=============================================================== ==========
``s_search_valid`` to ``s_search_ready`` through wtn_sched      +587.3
``wtn_arb`` result FIFO read pointer to ``m_result_tag``        +647.8
``wtn_slot_pipe`` write row to the RAM write data of every bank +917.1
``wtn_slot_pipe`` search VRF to ``wtn_arb``, flop to flop       +1,137.6
``s_search_valid`` to the counters of ``wtn_csr``               +1,168.6
=============================================================== ==========

Every unit was laid out by ``make pnr-unit-<unit>`` on three cores, and
``scripts/pnr_report.py``, which is what ``make pnr`` runs, read the figures
below. Every unit meets every criterion. wtn_ins, wtn_ovf, wtn_del, wtn_csr,
wtn_ecc, wtn_cmp and wtn_key were laid out on the RTL of commit 90ba611, whose
``rtl/`` differs from this tree's in comments and white space only, two or
three at a time beside other runs, so their minutes are longer than a layout
alone would take. wtn_sched, wtn_bank, wtn_cmd, wtn_arb, wtn_slot_pipe and
wtn_acl_ovf were laid out on the RTL of commit 0de83ef. Their sources have not
changed since apart from ``wtn_defs.vh``, whose new operation code, new
constant and shorter response layout they do not use. Slack is in ps, area is
that of the cells and macros, the minutes are the summed wall time of the
flow's steps and the peak is the largest memory of any step. The hold repair
of wtn_arb and wtn_bank aims 20 ps past zero (``syn/config.mk``), because at
the flow's default margin their BC hold after routing ends a few ps below
zero, on inputs timed from a flop's clock pin that the tree reaches before
their macros.

============= =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== ===========
Unit          Area um2    Util %      Cells       Macros      Setup WC    Hold WC     Setup BC    Hold BC     Nets        Unrouted    DRC         Minutes     Peak MB
============= =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== ===========
wtn_sched     21.4        43.1        186         0           +403.2      +66.6       +612.8      +33.5       199         0           0           1.6         1,090
wtn_bank      6,606.4     40.8        2,507       4           +944.7      +38.8       +1,025.0    +4.9        3,371       0           0           11.7        4,685
wtn_cmd       958.5       44.2        6,899       0           +590.6      +42.3       +732.4      +32.0       7,490       0           0           12.8        3,067
wtn_arb       2,902.2     41.3        9,725       16          +393.0      +17.9       +745.4      +7.0        10,315      0           0           23.1        4,668
wtn_slot_pipe 2,173.3     29.2        10,497      0           +587.3      +6.7        +842.7      +13.7       11,849      0           0           17.6        6,292
wtn_ecc       1,770.3     41.6        13,440      0           +187.7      +56.0       +286.7      +33.4       14,186      0           0           59.1        4,952
wtn_csr       2,283.7     25.4        18,410      0           +164.2      +55.3       +239.9      +35.1       18,889      0           0           82.9        7,340
wtn_del       1,783.3     28.2        12,608      0           +610.4      +37.6       +707.5      +29.0       14,487      0           0           85.0        5,985
wtn_key       2,332.7     42.3        19,237      0           +385.4      +12.2       +1,015.8    +18.6       20,804      0           0           95.9        6,780
wtn_cmp       2,788.5     43.3        19,595      0           +498.1      +10.0       +1,016.6    +16.1       21,141      0           0           104.6       7,288
wtn_ins       4,253.8     41.3        30,683      0           +282.1      +34.6       +650.3      +24.9       31,849      0           0           81.0        10,728
wtn_ovf       3,131.1     41.0        20,203      0           +664.9      +47.5       +1,024.7    +25.7       20,204      0           0           132.1       8,494
wtn_acl_ovf   2,172.2     41.7        14,162      0           +861.5      +30.8       +1,024.9    +21.9       14,439      0           0           24.9        5,742
============= =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== =========== ===========
