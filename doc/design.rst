Witney-LPM microarchitecture
============================

This page is for the people who build and review the RTL. It fixes the units,
the slot pipeline and the signals between units. What is seen at the ports is
in the interface specification, and every shared width, opcode and offset is
defined once in ``rtl/wtn_defs.vh``.

Every module takes the parameters NUM_BANKS, SET_BITS, WAYS, V4_BITS, V6_BITS,
VRF_BITS, NH_BITS, OVF_DEPTH and REPAIR_DEPTH (full defaults 16, 12, 4, 32,
128, 10, 20, 128, 4) and includes ``wtn_defs.vh`` after them. Vectors that
carry one item per bank, way or class are flat, item i at ``[i*W +: W]``.

Slot pipeline
-------------

Each cycle wtn_top issues one slot: a search or a maintenance operation. The
slot is issued in cycle 0 (the ``s_search`` handshake or the agent's request
handshake) and its context is registered into stage 1. Stage n's logic runs in
cycle n and is registered at its end.

===== ======= ======================================================================
Cycle Unit    Work
===== ======= ======================================================================
0     top     slot choice, context registered; write data encoded in cycle 1
1     key     per class index field, compacted tag, fixed-tag mask
2     key     fold and per-bank skew, per-bank set, enables; registered at the macros
3     bank    RAM access (reads and writes happen at the end of cycle 3);
      ovf     overflow compare against the stored entries, overflow writes;
      arb     default-table RAM access; top: flush, pending and enable checks
4     bank    RAM data out, group mux, registered with the set
5     cmp     SECDED decode and correction, registered
6     cmp     slot compare, wide-entry assembly, per-bank best; registered
7     -       maintenance response and error reports valid (registered S6 output);
              overflow and default results valid
7-11  arb     length arbitration, result register; FIFO write at the end of cycle 11
12    arb     ``m_result_valid`` from the FIFO output register
===== ======= ======================================================================

Cycle 3 is the linearization point. Everything a search can see (bank rows,
overflow entries, default table, flush and pending registers, enable) is read
in its cycle 3, and every maintenance write to any of them takes effect at the
end of the writing slot's cycle 3. A slot issued later sees the write, one
issued earlier does not.

Maintenance agents
------------------

Four agents request maintenance slots: wtn_ecc (agent 0: init sweep, clearing
sweep, repair, scrub), wtn_csr (agent 1: default-table window), wtn_ins (agent
2) and wtn_del (agent 3). Each drives one request port into wtn_top:

============== ===== ========= =================================================
Signal         Dir   Width     Meaning
============== ===== ========= =================================================
X_mq_valid     out   1         an operation is offered
X_mq_ready     in    1         the operation was issued in this cycle
X_mq_last      out   1         the operation ends the agent's transaction
X_mq_data      out   MQ_BITS   the operation, fields at ``MQ_*_LSB``
============== ===== ========= =================================================

wtn_top grants one agent at a time, and the agent keeps the grant until an
operation with ``mq_last`` is issued. Between its operations an agent may wait
for responses, and no other agent is given a slot meanwhile, so the rows an
agent has read cannot change under it except through searches, which never
write. The grant is held across idle cycles, so every agent must keep each
transaction within its longest length in the table below, offer each next
operation of a transaction within 16 cycles of issuing the previous one, and
hold ``mq_valid`` high until ``mq_ready``.

The agents take turns in the order wtn_ecc, wtn_csr, wtn_ins, wtn_del and back
to wtn_ecc. A turn is one transaction, except that wtn_ecc may start up to
ECC_TURN = 2 x (NUM_BANKS + 1) x REPAIR_DEPTH transactions in its turn (136, or
12 at the reduced size). With no grant held, the grant goes to the first agent
with ``mq_valid`` high, looking from the agent whose turn it is, and the turn
passes to the agent after the one granted. wtn_ecc keeps the turn until it has
started ECC_TURN transactions. An agent with nothing to do is skipped, so a
lone requester gets every slot, and wtn_ecc is not held back at all while no
other agent asks. wtn_ecc drops ``mq_valid`` for a few cycles between two
repairs (one cycle to pick the next queue, one per uncorrectable way handed to
the fault queue), so for 8 cycles after it ends a transaction in its own turn
no other agent is granted. Otherwise the gap would pass its turn on after
every repair.

As an example, take a steady flood of correctable errors while wtn_ins and
wtn_del both run commands. wtn_ecc runs 136 transactions, wtn_csr is skipped,
wtn_ins places one copy, wtn_del handles one copy, and wtn_ecc starts its next
turn. A default-table access that arrives meanwhile is served at its place in
that order, after at most one turn of each other agent.

Figures in parentheses are for the full and the reduced size.

============ ================================= ===========================
Agent        Longest transaction (slots)       Longest turn (slots)
============ ================================= ===========================
wtn_ecc      2 (repair), 1 (scrub read)        2 x ECC_TURN (272; 24)
wtn_csr      1                                 1
wtn_ins      19 (one copy)                     19
wtn_del      2 x NUM_BANKS + 1 (33; 5)         2 x NUM_BANKS + 1 (33; 5)
============ ================================= ===========================

A wtn_del transaction is one copy of a route: READ_KEY, then a WRITE_ROW for
the bank holding the copy, or a NOP, plus the overflow write at copy 0. It is
three slots unless WRITE_SLOT has stored the same copy in several banks, since
each further bank takes another READ_KEY and WRITE_ROW. The sweeps are single
wtn_ecc transactions of 2^SET_BITS + 1 slots and are left out of every bound
here.

An agent's longest wait, from ``mq_valid`` rising to ``mq_ready``, is
16 x S + 15 cycles, where S is the sum of the longest turns of the other three
agents. While an agent waits, the next maintenance slot always comes within 16
cycles of the previous one, because the granted agent offers its next
operation within 16 cycles and the 8-cycle hold after a wtn_ecc transaction is
shorter than that. The first slot after the request comes within 15 cycles, and
at most S slots of other agents come before the waiting agent's own. The waits
at full size and (reduced size) are: wtn_ecc 863 (415), wtn_csr 5,199 (783),
wtn_ins 4,911 (495) and wtn_del 4,687 (719) cycles. The proof of these bounds
takes the transaction lengths and the 16-cycle step as assumptions, and the
engines' own proofs and checkers cover them.

ECC_TURN is twice the number of rows the repair queues can hold, so that one
turn of wtn_ecc repairs every queued row even with scrub reads taken in
between. At full size a reported row waits for the transaction under way (2
slots), at most 68 repairs including its own (136 slots), the scrub reads
among them (at most 32 in 4,096 cycles at SCRUB_RATE 256 or more, see wtn_ecc
below) and one round of the other agents (53 slots). That is 223 slots or
3,568 cycles under saturating search load, inside the 4,096-cycle repair
bound of the interface specification. A second round of the other agents
could only come after 136 more wtn_ecc transactions.

The slot choice in cycle 0 is: a search is waiting when ``s_search_valid`` is
high, the sweep is not running, and the result credit allows one more search.
A maintenance operation is pending when the granted agent (or, with no grant,
the agent the turn order picks) has ``mq_valid`` high. The slot goes to
maintenance when one is pending and either no search is waiting or the last
maintenance slot was issued at least 16 cycles earlier (slots t and t + 16,
never closer). Otherwise a waiting search is accepted.

Request fields (``X_mq_data``):

=============== ================ ============================================
Field           Width            Used by
=============== ================ ============================================
op              4                every operation (``MOP_*``)
family          1                READ_KEY, OVF_WRITE, DEF_*, PENDING
vrf             VRF_BITS         READ_KEY, OVF_WRITE, OVF_FLUSH, DEF_*,
                                 FLUSH, PENDING
len             8                READ_KEY, OVF_WRITE, PENDING
addr            ADDR_BITS        READ_KEY, OVF_WRITE, PENDING (left aligned,
                                 zero beyond the length)
mask            NUM_BANKS        READ_SETS, WRITE_ROW (one bank)
sets            NUM_BANKS*SET    READ_SETS per bank; WRITE_ROW and INIT_ROW use
                                 the written bank's entry (INIT_ROW: bank 0's)
row             WAYS*72          WRITE_ROW, way w at ``[w*72 +: 72]`` as
                                 {check[7:0], data[63:0]}
raw             WAYS             WRITE_ROW: 1 keeps the 72-bit word as given,
                                 0 re-encodes data[63:0]
old_valid       WAYS             WRITE_ROW: valid bits of the row as last read,
                                 for occupancy
nh              NH_BITS          OVF_WRITE, DEF_WRITE
evalid          1                OVF_WRITE, DEF_WRITE (entry valid); FLUSH and
                                 PENDING (register active)
ovf_idx         OVF_IDX_BITS     OVF_WRITE, OVF_READ
initdef         1                INIT_ROW: also write both default entries of
                                 VRF = set
=============== ================ ============================================

============ ===========================================================================
Operation    Effect at cycle 3
============ ===========================================================================
READ_KEY     reads every bank owned by an enabled class of the family at the set the
             key gives; the response carries exact-match flags and the overflow
             store's exact match and free entry
READ_SETS    reads the masked banks at their sets and both default entries of VRF
             = bank 0's set (scrub); searches never use it
READ_MOVE    reads a resident entry's rows in every bank of its class: mask names
             the entry's bank (one bit), sets its set (the bank's own entry),
             family, vrf and len are the entry's, and addr holds its stored tag
             left aligned (tag bit 0 at addr[ADDR_BITS-1]); the response carries
             exact-match flags against that tag and length
WRITE_ROW    writes one row of one bank; occupancy moves by popcount(new valid bits)
             minus popcount(old_valid) for the owning class
INIT_ROW     writes an empty encoded row at the set in every bank; with initdef also
             empty default entries; set 0 zeroes the occupancy counters and
             clears the known-poison list
OVF_WRITE    writes overflow entry ovf_idx
OVF_READ     reads overflow entry ovf_idx into the response
OVF_CLEAR    empties the overflow store
OVF_FLUSH    empties every overflow entry of vrf
DEF_READ     reads the default entry (family, vrf)
DEF_WRITE    writes the default entry (family, vrf) with {evalid, nh}
FLUSH        flush register := {evalid, vrf}
PENDING      pending register := {evalid, family, vrf, len, addr}
NOP          nothing (a transaction may end with it)
============ ===========================================================================

The response is broadcast in cycle 7 after the operation's issue:
``mrsp_valid``, ``mrsp_agent`` (AGENT_BITS), ``mrsp_op`` and ``mrsp_data``
(MR_BITS, fields at ``MR_*``). Only reads carry meaningful data. Per bank and
way it gives the data (corrected where correctable, as stored otherwise), the
stored check bits, the error class and the exact-match flag, and per bank the
set that was read (``MR_SETS_LSB``), so an agent can write back a row found by
READ_KEY without recomputing the skew. The flag is set on
the first way of an entry that is valid, of the bank's class width, and equal
to the request in family, VRF, stored length and the whole tag.

An agent tells wtn_cmd a command is done no earlier than four cycles after its
last operation was issued, so every write has passed cycle 3.

Pending and flush registers
---------------------------

The flush register (active, VRF) makes every search of that VRF a miss. The
pending register (active, family, VRF, length, prefix) hides the copies of a
multi-copy insert until all are placed: a search of that family and VRF whose
address lies in the pending prefix ignores every slot match of exactly the
pending length. Two routes of one length that cover one address are the same
route, so only the pending route's copies are hidden. The insert sets the
register, writes its copies, and clears it, so the route appears at once. If a
copy fails, the copies already written are removed while still hidden and the
route goes to the overflow store unexpanded, or the insert completes FULL.
This replaces the overflow reservation of the first plan, which refused
expanded routes with FULL whenever the overflow store was full.

The flush sweep in wtn_del runs one transaction at a time: READ_SETS of every
bank at the sweep set, then a WRITE_ROW of one bank that holds entries of the
VRF (the one with the lowest number), or a NOP when none is left. The write
clears every way whose head way holds the VRF, re-encodes the other readable
ways and keeps uncorrectable ones raw. After a write the next transaction reads
the same set again. That read does two jobs: it checks the row just written,
and it picks the next bank. A bank written in this set is taken out of the
pick's scope (the same skip mask that DELETE uses), so a row that does not
take its write can never bring the sweep back to it. The sweep moves on when a
read finds no bank left, so a set with k banks to clear costs k + 1
transactions and never more than NUM_BANKS + 1.

The check marks a way bad when it was written with fresh check bits and reads
back with any error, or when it was cleared and still reads valid. wtn_del
sends the bad ways with their bank and set to wtn_ecc (``del_fault_valid``,
``del_fault_bank``, ``del_fault_set``, ``del_fault_ways``) in the cycle after
the response. wtn_ecc holds them in one register until its fault-queue feed is
free and no repair read is waiting for its response, then feeds them one way
per cycle like the uncorrectable ways of a repair, so they enter the fault
queue and the known-poison list. Two flush checks are at least ten cycles
apart (read, response, write, read, response), and the register empties within
a cycle of the check because wtn_ecc cannot be inside a repair read while
wtn_del holds the grant, so a check is never lost. wtn_ecc_chk asserts this.

Insert and the displacement walk
--------------------------------

An insert is run copy by copy. Each copy is one maintenance transaction, and
wtn_top holds the grant for the whole of it, so no other agent writes a row
between the copy's reads and its writes.

Copy 0 starts with READ_KEY. An exact match in a bank or in the overflow store
ends the insert with EXISTS and nothing written. Only then, for a route of
several copies, is the pending register raised with PENDING, inside the same
transaction. Raising it first would hide the existing route's own copies from
searches until the insert ended. Later copies start with READ_KEY too. A later
copy that finds an exact match (copy 0 of a resident route was lost to an
uncorrectable error, say) must not be placed twice: the insert takes out the
copies it has placed, as after a failed walk, and completes EXISTS.

A position is free when every way of it decoded as empty. A way with an
uncorrectable error is never free and never moved, so an update never places
an entry over an uncorrectable slot. A correctable slot listed by a flush check
can take an entry, and the write takes it off the known-poison list.

When a candidate row has a free position of the entry width, the copy is
written there with one WRITE_ROW (the row with the most free slots, lowest bank
on a tie). Otherwise the copy walks:

1. A victim is picked in the rows just read. In the first step these are the
   copy's candidate rows in every bank of the class. In later steps they are
   the previous victim's rows in the class's other banks (never the bank the
   previous victim sits in). The bank is chosen at random (a 16-bit LFSR with
   a rotating priority from a random start), then the position in the row the
   same way.
2. A position can be a victim only if it holds a well-formed entry of the
   class's width (every way valid, of the width's types, and no uncorrectable
   way), and the walk has not already picked that position of that row
   (bank, set) in an earlier step. This also keeps the entry the walk placed
   in the previous step from being picked again.
3. READ_MOVE of the victim (its bank, set, VRF, stored length and tag) returns
   its rows in every bank of the class. wtn_key recovers its index from the
   victim's bank and set and skews it for every other bank.
4. If one of those rows, in a bank other than the victim's, has a free
   position of the width, the walk has found room. Otherwise it repeats from
   step 1, up to WALK_DEPTH (8) victims.

The walk keeps a path buffer of the rows it has picked: bank, set, the 72-bit
words as read with their error classes, the corrected data, and the victim's
position. Nothing is written until room has been found. The writes then go
deepest first: the last victim is written into the free position, then each
row of the path is rewritten with its victim's position holding the entry of
the step before, and finally the first row takes the new copy. Every moved
entry is thus written at its new place before the row that held it is
rewritten, and every route of the walk is present in every cycle (a moved
entry is briefly in two places, which is harmless because both copies are the
same route with the same next hop).

A row can be met twice in one walk (the walk goes back to a bank it left two
steps before and lands on the same set), and a row can hold an earlier copy of
the route being inserted. Every write is therefore built from the path
buffer, never from the response, and after each write every path buffer entry
with the same bank and set takes the written row. A later write of that row
starts from the walk's own latest contents.

Slots that are not moved keep what they held. A slot that decoded clean or
corrected is re-encoded from its corrected data, so a victim with a single-bit
error moves with its corrected data. An uncorrectable slot is written back as
its raw 72-bit code word and is never picked. Two-way entries move as an
aligned pair (ways 0-1 or 2-3) and four-way entries as a whole row. An
expanded copy moves like any entry and keeps its stored length, since its tag
already holds its expansion bits.

When a step finds room in more than one row, the lowest bank is taken, and
the lowest free position in its row.

In wtn_ins_walk each response of a walk goes through three registered stages:
the 16 rows are reduced to one (the row with room, or the randomly chosen
victim row, after the positions already picked are masked out), the position
is chosen and the row is pushed on the path buffer, and the victim's VRF,
length and tag are cut out for its READ_MOVE. With the request register of
wtn_ins that is four cycles from response to the next request, so a read step
takes 11 cycles when slots are free. The path buffer is a stack of WALK_DEPTH
+ 1 rows. Each write is built from its two top entries (the top row takes the
entry at the victim position of the row below), and when the write issues the
stack pops and every remaining copy of the written row takes its new data.

A walk that finds no room after 8 victims, or finds no eligible victim, writes
nothing. A single-copy route then goes to the overflow store, or completes
FULL when that is full. For a route of several copies the copies already
placed are taken out behind the pending register, and the route goes to the
overflow store unexpanded or completes FULL, as before. A failed later copy
ends its transaction with a NOP, and so does an insert that completes EXISTS
at copy 0.

============================== ========= ======================================
Copy                           Reads     Writes
============================== ========= ======================================
free position found            1         1
walk of depth d                1 + d     d + 1
worst case (d = 8)             9         9
============================== ========= ======================================

Copy 0 of a multi-copy route adds the PENDING slot, and the last copy of it
the PENDING slot that clears the register. One copy therefore takes at most 19
maintenance slots. Under saturating search load a maintenance slot comes at
most every 16 cycles, and a read's response returns 7 cycles after its issue,
so the engine is always ready for the next forced slot and one copy takes at
most 19 x 16 = 304 cycles, plus the four-cycle completion gap.

The removal of placed copies after a failed walk or a late EXISTS runs one
copy per transaction (READ_KEY, then WRITE_ROW of the row holding it). The
longest insert transaction is therefore copy 0 of a multi-copy route that
walks 8 deep, 19 slots. wtn_del's longest is 2 x NUM_BANKS + 1 slots, for a
copy that WRITE_SLOT has stored in every bank. The grant waits of the
maintenance agents section are built on these two lengths. A route of n
copies needs at most 20n slots: 18n + 2 for its placements
with the pending set and clear, or, when the last copy fails, 9 for its walk
reads, a read and a write per placed copy and the overflow write.

Unit ports
----------

wtn_key (cycles 1 and 2). Inputs in cycle 1 from the context: ``s1_valid``,
``s1_search``, ``s1_op``, ``s1_family``, ``s1_vrf``, ``s1_addr``, ``s1_mask``,
``s1_sets``, ``s1_enabled``; ``class_cfg`` (NUM_CLASSES*CC_BITS) and
``bank_owner`` (NUM_BANKS*BO_BITS) from wtn_csr. Outputs valid in cycle 3:
``s3_en`` and ``s3_we`` (NUM_BANKS), ``s3_set`` (NUM_BANKS*SET_BITS) and
``s3_class_tag`` (FAMILY_CLASSES*TAG_BITS, the compacted tag for each class of
the slot's family, left aligned). A search while disabled enables no bank.

wtn_skew. Combinational, one instance per bank with parameter ``BANK``:
``fold`` (SET_BITS) to ``hash`` (SET_BITS), the bank's skew matrix as fixed
XOR wiring worked out at elaboration. wtn_key forms the fold of every lane and
does the inverse for READ_MOVE from the per-bank hashes.

wtn_bank (cycles 3 and 4), one per bank: ``en``, ``we``, ``set``, ``wdata``
(ROW_BITS) in cycle 3; ``rd_valid``, ``rd_set`` and ``rd_row`` registered, valid
in cycle 5. The RAM is ``u_ram`` of type wtn_ram_sp.

wtn_ram_sp: ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``; read data
in the cycle after the access. Parameters DEPTH and WIDTH. With
``WTN_ASAP7_MACROS`` defined it tiles fakeram7 macros, otherwise it declares a
behavioural array ``mem`` that starts from random contents in simulation.

wtn_cmp (cycles 5 and 6). Inputs in cycle 5: ``s5_valid``, ``s5_search``,
``s5_op``, ``s5_family``, ``s5_vrf``, ``s5_len``, ``s5_class_tag``,
``s5_hide_valid``, ``s5_hide_len``, ``s5_rows`` (NUM_BANKS*ROW_BITS),
``s5_read`` (NUM_BANKS), ``s5_sets``, and the configuration buses. Outputs
valid in cycle 7: ``s7_bank_hit``, ``s7_bank_len``, ``s7_bank_nh`` (best per
bank, lowest way on a tie), ``s7_error``, the error report (``s7_rpt_valid``,
``s7_rpt_corr`` and ``s7_rpt_unc`` per bank and way, ``s7_rpt_sets``),
``s7_corr_count`` and ``s7_unc_count``, and the response rows
(``s7_mrsp_rows``, ``s7_mrsp_read``).

wtn_ovf. Inputs in cycle 3: ``s3_valid``, ``s3_search``, ``s3_op``,
``s3_family``, ``s3_vrf``, ``s3_len``, ``s3_addr``, ``s3_nh``, ``s3_evalid``,
``s3_idx``. Outputs valid in cycle 7: ``s7_hit``, ``s7_len``, ``s7_nh``
(longest match, lowest entry on a tie), ``s7_exact_hit``, ``s7_exact_idx``,
``s7_free_hit``, ``s7_free_idx``, ``s7_count`` and the read entry
(``s7_rd_*``). ``count`` is also given live for OVF_COUNT.

wtn_arb. The default table (one wtn_ram_sp per family, 2^VRF_BITS entries of
{valid, next hop} and six check bits) is accessed in cycle 3 from ``s3_*``
context. Inputs in cycle 7: the per-bank bests, ``s7_error``, the overflow
result and the context (``s7_valid``, ``s7_search``, ``s7_tag``,
``s7_force_miss``, ``s7_family``). It gives the default-table response fields
and default error reports in cycle 7, and drives ``m_result_*`` with the
16-entry FIFO. ``res_push``, ``res_hit`` and ``res_err`` pulse for the counters.

wtn_ecc. Error reports from wtn_cmp and wtn_arb in cycle 7; the maintenance
response; ``clear_req``, ``scrub_rate`` and ``fault_pop`` from wtn_csr; the
cycle-3 write snoop, which removes known-poison entries. It is agent 0 and gives ``init_done``, ``sweeping``, the fault queue
head and counts, and counter strobes.

wtn_cmd. ``s_cmd`` and ``m_cpl``; one command at a time to wtn_ins (INSERT)
or wtn_del (the rest) through ``ins_*`` or ``del_*`` start and done
handshakes; ``enabled`` from wtn_csr sampled at each command's start;
``busy`` to wtn_csr; a completion strobe with its status for the counters.

wtn_csr. ``s_axil``; class, ownership and control outputs; the enable check,
the clearing request, the default window as agent 1; status, counters, fault
queue access and ``irq``.

Signals between the control units
---------------------------------

The names below are the port names on both sides. wtn_top wires them.

wtn_cmd to the engines. One command is started at a time, on ``ins_start_valid``
(INSERT) or ``del_start_valid`` (DELETE, MODIFY, READ_SLOT, WRITE_SLOT,
FLUSH_VRF), each with its ``_ready``. The command fields are shared:

================= ================ ==================================================
Signal            Width            Meaning
================= ================ ==================================================
cmd_op            4                opcode
cmd_family        1                family of the route
cmd_vrf           VRF_BITS         VRF (FLUSH_VRF too)
cmd_len           8                length
cmd_addr          ADDR_BITS        route address, zero beyond cmd_len; for an
                                   overflow WRITE_SLOT the entry's prefix (beats B, C)
cmd_nh            NH_BITS          next hop (INSERT, MODIFY)
cmd_loc_space     1                READ_SLOT, WRITE_SLOT: 0 bank, 1 overflow
cmd_loc_bank      BANK_BITS        bank
cmd_loc_index     LOC_INDEX_BITS   set or overflow entry
cmd_loc_way       WAY_BITS         way
cmd_wdata         64               WRITE_SLOT: slot data, or beat A of an overflow entry
================= ================ ==================================================

The engine answers with a one-cycle ``ins_done_valid`` with ``ins_done_status``,
or ``del_done_valid`` with ``del_done_status``, ``del_rd_data`` (64, slot data
or beat A), ``del_rd_check`` (8), ``del_rd_err`` (2) and ``del_rd_prefix``
(ADDR_BITS, beats B and C). wtn_cmd completes BAD_COMMAND and DISABLED itself
and never starts an engine for them. It gives ``cmd_busy`` (a command is being
received, executed or completed) and, per completion, ``cpl_count_valid`` with
``cpl_count_status``.

wtn_csr outputs: ``class_cfg`` (NUM_CLASSES*CC_BITS), ``bank_owner``
(NUM_BANKS*BO_BITS), ``enabled`` (effective enable for searches and new
commands), ``clear_req`` (one-cycle request for a clearing sweep),
``scrub_rate`` (32), ``fault_pop`` (one cycle). Inputs: ``init_done``,
``sweeping``, ``cmd_busy``, ``pipe_empty`` (no search in cycles 1 to 11),
``class_occ`` (NUM_CLASSES*OCC_BITS), ``ovf_count``, ``fault_valid``,
``fault_bank`` (5), ``fault_way`` (8), ``fault_set`` (16), ``fault_count`` (5),
``fault_lost`` (16), ``fault_overflow`` and ``report_dropped`` (one-cycle
events), and the counter events ``cnt_search``, ``cnt_res_push``,
``cnt_res_hit``, ``cnt_res_err``, ``cpl_count_valid``, ``cpl_count_status``,
``cnt_maint_cmd``, ``cnt_corr`` (8, errors in one read), ``cnt_unc`` (8),
``cnt_dropped``, ``cnt_scrub_pass``, ``cnt_repair``. wtn_csr is agent 1 for the
default window (``csr_mq_*`` and the response).

Enable sequence. Writing CTRL.enable = 1 runs the enable check. A failure sets
config_error and leaves CTRL.enable at 0. A pass after any class or ownership
write raises ``clear_req``; ``enabled`` rises once ``sweeping`` has risen and
fallen again. Writing 0 drops ``enabled`` at once; a command already started
runs to its end because the engines never look at ``enabled``.

wtn_ecc inputs: the cmp report (``s7_rpt_*``), the default report from wtn_arb
(``def_rpt_valid`` and ``def_rpt_err`` per family, ``def_rpt_vrf``, both
families in one cycle), the maintenance response, the cycle-3 write snoop
(``s3_valid``, ``s3_search``, ``s3_op``, ``s3_mask``, ``s3_set`` of the
written bank, ``s3_raw``, ``s3_family``, ``s3_vrf``) used to drop known-poison
entries that a write re-encodes, ``clear_req``, ``scrub_rate`` and
``fault_pop``. It starts the init sweep by itself after reset (INIT_ROW with
initdef, then OVF_CLEAR).

Repair takes the known-poison hits of its own read, which arrive with the
response in cycle 7, and writes those ways back raw. A row whose only
correctable ways are listed gets a NOP instead of a write. Without this a
correctable slot listed by a flush check would lose its entry at the next
repair of its row and start reporting again.

A stuck bit that repair cannot see as stuck costs one repair per report. The
row holds one place in its queue and the queues are served in turn, so the
4,096-cycle bound of other rows holds, and the grant waits above already
allow for a repair flood. We considered verifying each repair with a second
read, but a third slot per repair breaks the 4,096-cycle bound (68 repairs of
three slots, the scrub reads and one round of the others come to 291 slots, or
4,656 cycles), and telling a stuck bit from a fresh flip by history would
list slots that a flood of injected flips hits twice.

The default repair queue takes two pushes per cycle, so a scrub read that
finds both default entries of a VRF bad queues both (IPv4 first). Each entry
is checked against the known-poison list and the row under repair for its own
family, and with one free place the IPv6 report is the one dropped.

wtn_ecc transactions are short: a repair is a read, a wait of seven cycles for
the response and one last operation (WRITE_ROW, DEF_WRITE or NOP), and a scrub
read is one READ_SETS marked last. Only the sweeps are long. The scrub timer
ticks every ``scrub_rate`` cycles into an owed count that saturates at 15. In
idle, wtn_ecc starts a repair when a queue has a row and either no scrub read
is owed or the last transaction it started was a scrub read; otherwise it
starts a scrub read when one is owed. So while both wait they take turns, and
a catch-up after a long wait for the grant adds at most 15 scrub
transactions, one operation each, beyond one per tick. In any window of W
cycles wtn_ecc starts at most W / SCRUB_RATE + 16 scrub transactions, and it
never starts one right after another while a repair queue holds a row. The
owed count is held at 0 while ``sweeping`` is high or ``scrub_rate`` is 0.

Under saturating search load a repair takes two maintenance slots and a scrub
read one, so while every queue is busy wtn_ecc serves one owed tick per 48
cycles of its own turn (Maintenance agents). The owed count grows only while
wtn_ecc waits for the grant, by at most its longest wait divided by
SCRUB_RATE, plus two for the transaction under way. One turn of ECC_TURN
transactions then serves up to ECC_TURN / 2 owed reads. At the reset rate of
256 that is at most 6 owed (4 at the reduced size) against up to 68 reads per
turn (6), so no tick is lost at SCRUB_RATE of 256 or more. For example, at
full size with a steady repair flood and both engines busy, a round of 136
wtn_ecc transactions and 53 slots of the others takes about 4,900 cycles, in
which 19 ticks come, and wtn_ecc's turn serves all of them.

wtn_top gives per-class occupancy from the WRITE_ROW and INIT_ROW operations it
issues, counts maintenance slots granted to wtn_ins and wtn_del
(``cnt_maint_cmd``), and holds the flush and pending registers.
