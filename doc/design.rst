Witney-LPM microarchitecture
============================

Witney-LPM is built around one slot pipeline. In every cycle wtn_sched issues
one slot, either a search or a maintenance operation of one of four agents,
and wtn_slot_pipe carries the slot's context to every later stage. Every slot
takes the same path through the key, bank and compare stages, and a search
then goes on through length arbitration to its result. What is seen at the
ports is in the interface specification, and every shared width, opcode and
offset is defined once in ``rtl/wtn_defs.vh``.

Every module except wtn_ram_sp takes the parameters NUM_BANKS, SET_BITS, WAYS,
V4_BITS, V6_BITS, VRF_BITS, NH_BITS, OVF_DEPTH and REPAIR_DEPTH (full defaults
16, 12, 4, 32, 128, 10, 20, 128, 4) and includes ``wtn_defs.vh`` after them.
wtn_ram_sp takes only DEPTH and WIDTH. Vectors that carry one item per bank,
way or class are flat, item i at ``[i*W +: W]``.

Units
-----

``rtl/wtn.f`` lists the modules in compile order. The table gives each one's
parent and the parameters it takes beyond the common set.

=============== ================= ================ ==========================================
Module          Parent            Own parameters   Job
=============== ================= ================ ==========================================
wtn_top         -                 -                top level, result credit, occupancy
                                                   counters, maintenance response
wtn_sched       wtn_top           -                slot choice, grant and agent turns in
                                                   cycle 0
wtn_slot_pipe   wtn_top           -                slot context for cycles 1 to 11, write-row
                                                   encoding, flush and pending registers
wtn_key         wtn_top           -                per-bank set and enables, per-class tag
                                                   (cycles 1 and 2)
wtn_skew        wtn_key           BANK             one bank's skew matrix as fixed XOR wiring
wtn_bank        wtn_top           -                one bank (one instance per bank), RAM
                                                   access in cycle 3, read row registered
wtn_ram_sp      wtn_bank, wtn_arb DEPTH, WIDTH     single-port RAM wrapper, flops or fakeram7
                                                   macros
wtn_cmp         wtn_top           -                SECDED decode, slot compare, per-bank best
                                                   and error report (cycles 5 and 6)
wtn_cmp_bank    wtn_cmp           -                entry assembly and longest match of one
                                                   bank (one instance per bank)
wtn_cmp_entry   wtn_cmp_bank      PAYLOAD_BITS,    variable-length compare of one assembled
                                  ENTRY_LEN_BITS,  entry and its exact-match flag
                                  ENTRY_TAG_BITS
wtn_ovf         wtn_top           -                overflow store, compared in cycle 3 and
                                                   reduced in cycles 4 to 6
wtn_ovf_entry   wtn_ovf           -                one overflow entry and its search compare
wtn_ovf_level   wtn_ovf, wtn_arb  INPUTS, OUTPUTS, one level of a longest-length tree, GROUP
                                  GROUP            candidates to one
wtn_len_pick    wtn_cmp_bank,     COUNT,           longest length among COUNT candidates,
                wtn_ovf_level,    PAYLOAD_BITS     lowest index on a tie
                wtn_ovf, wtn_arb
wtn_first_set   wtn_ovf           WIDTH,           lowest set bit and its index
                                  INDEX_BITS
wtn_popcount    wtn_cmp, wtn_ovf  WIDTH,           adder-tree population count
                                  COUNT_BITS
wtn_arb         wtn_top           -                default table, length arbitration and
                                                   result FIFO (cycles 3 to 12)
wtn_fifo        wtn_arb, wtn_cmd  WIDTH, DEPTH     flop FIFO (16 results in wtn_arb, 4
                                                   completion beats in wtn_cmd)
wtn_secded_enc  wtn_slot_pipe,    DATA_BITS,       extended Hamming SECDED encoder
                wtn_arb,          CHECK_BITS
                wtn_secded_dec
wtn_secded_dec  wtn_cmp, wtn_arb  DATA_BITS,       extended Hamming SECDED decoder
                                  CHECK_BITS
wtn_csr         wtn_top           -                s_axil registers, enable sequence,
                                                   counters, interrupts, default-table
                                                   window (agent 1)
wtn_csr_check   wtn_csr           -                enable check and density warnings
wtn_cmd         wtn_top           -                command parser, engine start, completion
                                                   builder
wtn_ins         wtn_top           -                insert engine (agent 2)
wtn_ins_class   wtn_ins, wtn_del  -                class, banks, entry width and copy count
                                                   of a route
wtn_ins_pick    wtn_ins, wtn_del  -                row choice from a maintenance response
wtn_ins_walk    wtn_ins           -                displacement walk, victim choice and path
                                                   buffer
wtn_del         wtn_top           -                delete, modify, slot access and VRF flush
                                                   engine (agent 3)
wtn_eng_seq     wtn_ins, wtn_del  AGENT            operation sequencer and done gap of an
                                                   update engine
wtn_ecc         wtn_top           -                init and clearing sweeps, repair and scrub
                                                   (agent 0)
wtn_ecc_queue   wtn_ecc           KEY_BITS, PUSHES repair queue of one bank or of the default
                                                   table
wtn_ecc_fault   wtn_ecc           FBANK_BITS       fault queue and known-poison list
wtn_ecc_stuck   wtn_ecc           FBANK_BITS       remembered repairs and stuck lists of
                                                   every repair queue
=============== ================= ================ ==========================================

Slot pipeline
-------------

The slot is issued in cycle 0 (the ``s_search`` handshake or the agent's
request handshake), and wtn_slot_pipe registers its context into stage 1.
Stage n's logic runs in cycle n and is registered at its end.

===== ============= ==============================================================
Cycle Unit          Work
===== ============= ==============================================================
0     wtn_sched     slot choice and grant
0     wtn_top       request of the agent named by ``issue_agent`` selected
1     wtn_slot_pipe write row encoded, occupancy change counted
1     wtn_key       per-class index field, compacted tag, number of fixed tag bits
2     wtn_key       fold and per-bank skew, per-bank set and enables, registered at
                    the macros
3     wtn_bank      RAM access (reads and writes happen at the end of cycle 3)
3     wtn_ovf       compare against the stored entries, overflow writes and updates
3     wtn_arb       default-table RAM access
3     wtn_slot_pipe flush, pending and enable checks, flush and pending writes
3     wtn_top       occupancy counters move
4     wtn_bank      RAM data out, macro group mux, registered with the set
4-6   wtn_ovf       longest match four entries at a time, exact and free entry
4-6   wtn_arb       default entries registered, decoded and selected
5     wtn_cmp       SECDED decode and correction, registered
6     wtn_cmp       slot compare, wide-entry assembly, per-bank best, registered
7     wtn_top       maintenance response assembled and broadcast
7     wtn_ecc       error reports of wtn_cmp and wtn_arb taken into the repair queues
7-11  wtn_arb       length arbitration and result register
11    wtn_arb       result written into the FIFO at the end of the cycle
12    wtn_arb       ``m_result_valid`` from the FIFO head
===== ============= ==============================================================

Cycle 3 is the linearization point. Everything a search can see (bank rows,
overflow entries, default table, flush and pending registers, enable) is read
in its cycle 3, and every maintenance write to any of them takes effect at the
end of the writing slot's cycle 3. A slot issued later sees the write, one
issued earlier does not.

Maintenance agents
------------------

Four agents request maintenance slots: wtn_ecc (agent 0: init sweep, clearing
sweep, repair, scrub), wtn_csr (agent 1: default-table window), wtn_ins (agent
2) and wtn_del (agent 3). Each drives one request port:

============== ===== ========= =================================================
Signal         Dir   Width     Meaning
============== ===== ========= =================================================
X_mq_valid     out   1         an operation is offered
X_mq_ready     in    1         the operation was issued in this cycle
X_mq_last      out   1         the operation ends the agent's transaction
X_mq_data      out   MQ_BITS   the operation, fields at ``MQ_*_LSB``
============== ===== ========= =================================================

wtn_top gathers the valid and last bits into the vectors ``mq_valid`` and
``mq_last`` of wtn_sched, bit i for agent i, hands each agent its bit of
``mq_ready``, and passes the request of the agent named by ``issue_agent`` to
wtn_slot_pipe.

wtn_sched grants one agent at a time, and the agent keeps the grant until an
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
12 at the reduced size). With no grant held, wtn_sched gives the grant to the
first agent with ``mq_valid`` high, looking from the agent whose turn it is,
and the turn passes to the agent after the one granted. wtn_ecc keeps the turn
until it has started ECC_TURN transactions, and the look then starts at
wtn_csr. An agent with nothing to do is skipped, so a lone requester gets every
slot, and wtn_ecc is not held back at all while no other agent asks. wtn_ecc
drops ``mq_valid`` for a few cycles between two repairs (one cycle to pick the
next queue, one per uncorrectable way handed to the fault queue), so for 8
cycles after it ends a transaction in its own turn wtn_sched grants no other
agent. Otherwise the gap would pass its turn on after every repair.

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
the bank holding the copy, or a NOP, plus one OVF_UPDATE at copy 0 when the
overflow store holds the route. The scope of the picks is every bank owned by
an enabled class of the route's family, since READ_KEY already reads each of
them at the set of its own class, and each WRITE_ROW rewrites its row at the
entry width of its bank. The copy addresses are those of the route's own
class. The WRITE_ROW rewrites every entry of the row whose exact-match flag is
set, so a copy that WRITE_SLOT has stored twice in one row costs nothing more,
and OVF_UPDATE does the same for every overflow entry of the route. The
transaction is three slots unless WRITE_SLOT has stored the same copy in
several banks, since each further bank takes another READ_KEY and WRITE_ROW.
For example, a /26 of a /25-/32 class whose entry WRITE_SLOT has also stored
in the row its address gives in a bank of the /1-/24 class is found by the
first READ_KEY in both banks and takes two reads and two writes.
The sweeps are single wtn_ecc transactions of 2^SET_BITS + 1 slots and are
left out of every bound here.

An agent's longest wait, from ``mq_valid`` rising to ``mq_ready``, is
16 x S + 15 cycles, where S is the sum of the longest turns of the other three
agents. While an agent waits, the next maintenance slot always comes within 16
cycles of the previous one, because the granted agent offers its next
operation within 16 cycles and the 8-cycle hold after a wtn_ecc transaction is
shorter than that. The first slot after the request comes within 15 cycles, and
at most S slots of other agents come before the waiting agent's own. For
wtn_ecc at full size S is 1 + 19 + 33 = 53 slots, so it waits at most
16 x 53 + 15 = 863 cycles. The interface specification gives every agent's
wait at both sizes. The proof of these bounds takes the transaction lengths
and the 16-cycle step as assumptions, and the engines' own proofs and checkers
cover them.

ECC_TURN is twice the number of rows the repair queues can hold, so that one
turn of wtn_ecc repairs every queued row even with scrub reads taken in
between. At full size a reported row waits for the transaction under way (2
slots), at most 68 repairs including its own (136 slots), the scrub reads
among them (at most 32 in 4,096 cycles at SCRUB_RATE 256 or more, see wtn_ecc
below) and one round of the other agents (53 slots). That is 223 slots or
3,568 cycles under saturating search load, inside the 4,096-cycle repair
bound of the interface specification. A second round of the other agents
could only come after 136 more wtn_ecc transactions.

wtn_sched chooses the slot in cycle 0. A search is waiting when
``s_search_valid`` and ``init_done`` are high, ``sweeping`` is low, and
``credit_ok`` is high. wtn_top keeps that result credit as the number of
searches issued whose results have not been taken, and lowers ``credit_ok``
when it reaches 16, the depth of the result FIFO. A maintenance operation is
pending when the granted agent (or, with no grant, the agent the turn order
picks) has ``mq_valid`` high. The slot goes to maintenance when one is pending
and either no search is waiting or the last maintenance slot was issued at
least 16 cycles earlier (slots t and t + 16, never closer). Otherwise a waiting
search is accepted.

Request fields (``X_mq_data``):

=============== ================== ============================================
Field           Width              Used by
=============== ================== ============================================
op              4                  every operation (``MOP_*``)
family          1                  READ_KEY, READ_MOVE, OVF_WRITE, OVF_UPDATE,
                                   DEF_*, PENDING
vrf             VRF_BITS           READ_KEY, READ_MOVE, OVF_WRITE, OVF_UPDATE,
                                   OVF_FLUSH, DEF_*, FLUSH, PENDING
len             8                  READ_KEY, READ_MOVE, OVF_WRITE, OVF_UPDATE,
                                   PENDING
addr            ADDR_BITS          READ_KEY, OVF_WRITE, OVF_UPDATE and PENDING (left
                                   aligned, zero beyond the length), READ_MOVE
                                   (stored tag)
mask            NUM_BANKS          READ_SETS, READ_MOVE and WRITE_ROW (one bank
                                   for the last two)
sets            NUM_BANKS*SET_BITS READ_SETS, READ_MOVE and WRITE_ROW use the
                                   entry of each named bank, and INIT_ROW uses
                                   bank 0's entry for every bank
row             WAYS*72            WRITE_ROW, way w at ``[w*72 +: 72]`` as
                                   {check[7:0], data[63:0]}
raw             WAYS               WRITE_ROW: 1 keeps the 72-bit word as given,
                                   0 re-encodes data[63:0]
old_valid       WAYS               WRITE_ROW: valid bits of the row as last read,
                                   for occupancy
nh              NH_BITS            OVF_WRITE, OVF_UPDATE, DEF_WRITE
evalid          1                  OVF_WRITE, OVF_UPDATE and DEF_WRITE (entry
                                   valid), FLUSH
                                   and PENDING (register active)
ovf_idx         OVF_IDX_BITS       OVF_WRITE, OVF_READ
initdef         1                  INIT_ROW: also write both default entries of
                                   VRF = set
=============== ================== ============================================

============ ===========================================================================
Operation    Effect at cycle 3
============ ===========================================================================
READ_KEY     reads every bank owned by an enabled class of the family at the set the
             key gives. The response carries exact-match flags and the overflow
             store's exact match and first free entry.
READ_SETS    reads the masked banks at their sets and both default entries of VRF
             = bank 0's set (scrub and repair). Searches never use it.
READ_MOVE    reads a resident entry's rows in every bank of its class. mask names
             the entry's bank (one bit), sets gives its set (the bank's own entry),
             family, vrf and len are the entry's, and addr holds its stored tag
             left aligned (tag bit 0 at addr[ADDR_BITS-1]). The response carries
             exact-match flags against that tag and length.
WRITE_ROW    writes one row of one bank. wtn_top moves the occupancy of the owning
             class by popcount(new valid bits) minus popcount(old_valid).
INIT_ROW     writes an empty encoded row at the set in every bank, and with initdef
             also empty default entries. At set 0 wtn_top zeroes the occupancy
             counters.
OVF_WRITE    writes overflow entry ovf_idx
OVF_UPDATE   writes {evalid, nh} to every valid overflow entry equal to the key in
             family, vrf, len and addr, so evalid 1 replaces the next hop and evalid 0
             empties the entry. The live count drops by the entries emptied.
OVF_READ     reads overflow entry ovf_idx into the response
OVF_CLEAR    empties the overflow store
OVF_FLUSH    empties every overflow entry of vrf
DEF_READ     reads the default entry (family, vrf)
DEF_WRITE    writes the default entry (family, vrf) with {evalid, nh}
FLUSH        loads the flush register with {evalid, vrf}
PENDING      loads the pending register with {evalid, family, vrf, len, addr}
NOP          nothing (a transaction may end with it)
============ ===========================================================================

The response is broadcast 7 cycles after the operation's issue. wtn_top
assembles it from the cycle-7 outputs of wtn_cmp, wtn_ovf and wtn_arb, and
every agent takes it on the same four inputs:

============== ===== ============ ===============================================
Signal         Dir   Width        Meaning
============== ===== ============ ===============================================
mrsp_valid     in    1            a maintenance operation is in cycle 7
mrsp_agent     in    AGENT_BITS   agent that issued it
mrsp_op        in    MOP_BITS     its operation
mrsp_data      in    MR_BITS      response fields at ``MR_*``
============== ===== ============ ===============================================

Only reads carry meaningful data. Per bank and way the response gives the data
(corrected where correctable, as stored otherwise), the stored check bits, the
error class and the exact-match flag, and per bank the set that was read
(``MR_SETS_LSB``), so an agent can write back a row found by READ_KEY without
recomputing the skew. The flag is set on the first way of an entry that is
valid, of the bank's class width, free of uncorrectable ways, and equal to the
request in family, VRF, stored length and the whole tag.

wtn_eng_seq holds an engine's done pulse until at least four cycles after its
last operation was issued, so every write of the command has passed cycle 3
when wtn_cmd builds the completion. wtn_csr keeps DEF_STATUS.busy high for at
least four cycles after its DEF_WRITE issues, for the same reason.

Pending and flush registers
---------------------------

Both registers sit in wtn_slot_pipe, which loads them with the FLUSH and
PENDING operations and checks every search against them in cycle 3. The
verdicts ride along with the search, as ``s7_force_miss`` to wtn_arb and as
``s5_hide_valid`` and ``s5_hide_len`` to wtn_cmp.

The flush register (active, VRF) makes every search of that VRF a miss in
both families. The pending register (active, family, VRF, length, prefix)
hides the copies of a multi-copy insert until all are placed. A search of that
family and VRF whose address lies in the pending prefix ignores every slot
match of exactly the pending length. Two routes of one length that cover one address are the same
route, so only the pending route's copies are hidden. The insert sets the
register, writes its copies, and clears it, so the route appears at once. If a
copy fails, the copies already written are removed while still hidden and the
route goes to the overflow store unexpanded, or the insert completes FULL.
No overflow entry is reserved up front, because a reservation would refuse
expanded routes with FULL whenever the overflow store was full.

The flush sweep in wtn_del runs one transaction at a time: READ_SETS of every
bank at the sweep set, then a WRITE_ROW of one bank that holds entries of the
VRF (the one with the lowest number, chosen by wtn_ins_pick), or a NOP when
none is left. The write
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
``del_fault_bank``, ``del_fault_set``, ``del_fault_ways``, wired to the
``check_fault_*`` inputs of wtn_ecc) in the cycle after the response. wtn_ecc
holds them in one register until its fault-queue feed is
free and no repair read is waiting for its response, then feeds them one way
per cycle like the uncorrectable ways of a repair, so they enter the fault
queue and the known-poison list. Two flush checks are at least ten cycles
apart (read, response, write, read, response), and the register empties within
a cycle of the check because wtn_ecc cannot be inside a repair read while
wtn_del holds the grant, so a check is never lost. wtn_ecc_chk asserts this.

Insert and the displacement walk
--------------------------------

An insert is run copy by copy in wtn_ins. wtn_ins_class gives the route's
class, its banks, its entry width and the number of copies, and wtn_eng_seq
offers the engine's operations one at a time. Each copy is one maintenance
transaction, and wtn_sched holds the grant for the whole of it, so no other
agent writes a row between the copy's reads and its writes.

A route of several copies starts with a check phase. It reads copies 0 to
n - 1 with READ_KEY, CHECK_GROUP (8) reads to a transaction, the last read of
a group or of the route ending the transaction. The first read that finds the
route ends the insert with EXISTS and nothing written, with a NOP to close
the transaction when that read did not. A copy is found by an exact match in
any route bank of an enabled class of its family (a copy that WRITE_SLOT put
in another class's bank counts) or in the overflow store. The same test
decides EXISTS at copy 0 and for a route that goes to the overflow store.
Placement and roll-back only look at the class's own banks.

Only when no copy is found does copy 0's transaction begin: READ_KEY, then
PENDING to raise the pending register, then the placement. The register is
raised only after every copy was read, because it hides the route's own
copies from searches, and a route found present must stay visible while the
insert decides. A single-copy route has no check phase, since its own
READ_KEY is the check, and no pending register. Later copies start with
READ_KEY too. A later copy that finds an exact match there was written after
the check phase (by WRITE_SLOT, say) and must not be placed twice: the insert
takes out the copies it has placed, as after a failed walk, and completes
EXISTS.

A position is free when every way of it decoded as empty. A way with an
uncorrectable error is never free and never moved, so an update never places
an entry over an uncorrectable slot. A correctable slot listed by a flush check
can take an entry, and the write takes it off the known-poison list.

When a candidate row has a free position of the entry width, the copy is
written there with one WRITE_ROW. wtn_ins_pick chooses the row with the most
free slots, the lowest bank on a tie. Otherwise the copy walks:

1. A victim is picked in the rows just read. In the first step these are the
   copy's candidate rows in every bank of the class. In later steps they are
   the previous victim's rows in the class's other banks (never the bank the
   previous victim sits in). The bank is chosen at random (a rotating
   priority from a random start, taken from a 16-bit LFSR in wtn_ins_walk),
   then the position in the row the same way.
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
at copy 0 or inside a check transaction.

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
walks 8 deep, 19 slots. A check transaction is at most 8 slots (8 reads, or
fewer reads and the closing NOP). wtn_del's longest is 2 x NUM_BANKS + 1
slots, for a copy that WRITE_SLOT has stored in every bank. The grant waits of
the maintenance agents section are built on these two lengths. A route of
n > 1 copies needs at most 21n slots in 2n + ceil(n / 8) transactions: n for
the check, then 18n + 2 for its placements with the pending set and clear.
When the last copy fails, the check is followed by 18(n - 1) slots for the
earlier copies, the pending set, 9 walk reads and the closing NOP of the
failed copy, a read and a write to remove each placed copy, the overflow write
and the slot that clears the pending register, so the route needs 21n - 7. A
single-copy route needs at most 20.

Unit ports
----------

Every clocked unit also has ``clk`` and ``rst_n``, which the tables leave out.
Directions are seen from the unit.

wtn_top instantiates and wires the units. Beyond the wiring it keeps the result
credit that guards the result FIFO, moves the per-class occupancy counters with
the WRITE_ROW and INIT_ROW operations in their cycle 3, raises
``cnt_maint_cmd`` for every maintenance slot issued to wtn_ins or wtn_del, and
assembles the maintenance response. It also prepares the default-table access
of wtn_arb: a search taken while disabled does not reach the table, and INIT_ROW
and READ_SETS address it by bank 0's set instead of the VRF.

wtn_sched
~~~~~~~~~

================ ===== ============ ===============================================
Signal           Dir   Width        Meaning
================ ===== ============ ===============================================
init_done        in    1            the init sweep has ended (wtn_ecc)
sweeping         in    1            a sweep is running (wtn_ecc)
credit_ok        in    1            the result credit allows a search (wtn_top)
s_search_valid   in    1            top-level port
s_search_ready   out   1            top-level port
mq_valid         in    4            ``X_mq_valid`` of every agent, bit i for agent i
mq_last          in    4            ``X_mq_last`` of every agent
mq_ready         out   4            ``X_mq_ready`` of every agent
issue_search     out   1            a search is issued in this cycle
issue_maint      out   1            a maintenance operation is issued
issue_agent      out   AGENT_BITS   agent whose request is selected
================ ===== ============ ===============================================

wtn_slot_pipe
~~~~~~~~~~~~~

================================ ===== ================ =================================
Signal                           Dir   Width            Meaning
================================ ===== ================ =================================
enabled                          in    1                effective enable (wtn_csr)
issue_search, issue_maint        in    1                from wtn_sched
issue_agent                      in    AGENT_BITS       from wtn_sched
search_vrf                       in    VRF_BITS         ``s_search_vrf``
search_family                    in    1                ``s_search_family``
search_addr                      in    ADDR_BITS        ``s_search_addr``
search_tag                       in    16               ``s_search_tag``
mq_data                          in    MQ_BITS          request selected by wtn_top
s1_valid to s1_enabled           out   see wtn_key      stage-1 context
s3_valid to s3_vrf               out   see wtn_ovf      cycle-3 context, also to wtn_arb
                                                        and wtn_ecc
s3_len, s3_addr, s3_nh           out   see wtn_ovf      as above
s3_evalid, s3_ovf_idx            out   see wtn_ovf      as above (s3_ovf_idx to s3_idx)
s3_mask                          out   NUM_BANKS        request mask (write snoop)
s3_first_set                     out   SET_BITS         bank 0's entry of the request sets
s3_row                           out   ROW_BITS         encoded write row to every bank
s3_raw                           out   WAYS             ways written as given
s3_initdef                       out   1                request field
s3_occ_delta                     out   DELTA_BITS       signed change of valid slots
s3_written_bank                  out   BANK_BITS        bank of a WRITE_ROW
s3_written_set                   out   SET_BITS         its set
s3_enabled                       out   1                enable when the slot was issued
s3_class_tag                     in    see wtn_key      carried on to stage 5
s5_valid to s5_hide_len          out   see wtn_cmp      stage-5 context
s7_valid, s7_search              out   1                stage-7 context
s7_op                            out   MOP_BITS         operation, for the response
s7_agent                         out   AGENT_BITS       agent, for the response
s7_family, s7_tag, s7_force_miss out   see wtn_arb      search context
pipe_empty                       out   1                no search issued while enabled
                                                        is in cycles 1 to 11
================================ ===== ================ =================================

DELTA_BITS is $clog2(WAYS + 1) + 1. The write row is encoded in cycle 1 with
one wtn_secded_enc per way, and INIT_ROW forces an all-zero row with no raw
ways, so it writes empty slots with correct check bits.

wtn_key
~~~~~~~

============== ===== ======================== =========================================
Signal         Dir   Width                    Meaning
============== ===== ======================== =========================================
s1_valid       in    1                        a slot is in stage 1
s1_search      in    1                        the slot is a search
s1_op          in    MOP_BITS                 operation (MOP_NOP for a search)
s1_family      in    1                        family
s1_vrf         in    VRF_BITS                 VRF
s1_addr        in    ADDR_BITS                address, or a READ_MOVE victim's tag
s1_mask        in    NUM_BANKS                request mask
s1_sets        in    NUM_BANKS*SET_BITS       request sets
s1_enabled     in    1                        enable when the slot was issued
class_cfg      in    NUM_CLASSES*CC_BITS      from wtn_csr
bank_owner     in    NUM_BANKS*BO_BITS        from wtn_csr
s3_en          out   NUM_BANKS                bank enables, valid in cycle 3
s3_we          out   NUM_BANKS                bank write enables
s3_set         out   NUM_BANKS*SET_BITS       set of every bank
s3_class_tag   out   FAMILY_CLASSES*TAG_BITS  compacted tag of each class of the
                                              slot's family, left aligned
============== ===== ======================== =========================================

A search or READ_KEY enables every bank owned by an enabled class of its
family at its skewed set. A search while disabled enables no bank. READ_SETS
and WRITE_ROW use the masked banks at their given sets, and INIT_ROW writes
every bank at bank 0's set. READ_MOVE enables every bank of the victim bank's
class, recovers the index from the victim bank's hash and set, and skews it
for every bank.

wtn_skew
~~~~~~~~

======== ===== ========= ====================================================
Signal   Dir   Width     Meaning
======== ===== ========= ====================================================
fold     in    SET_BITS  fold of the lane that owns the bank
hash     out   SET_BITS  the bank's skew matrix times the fold
======== ===== ========= ====================================================

wtn_skew is combinational. wtn_key has one instance per bank, with parameter
BANK, and the matrix rows are worked out at elaboration, so every hash bit is
a fixed XOR of fold bits.

wtn_bank
~~~~~~~~

========== ===== =========== ==================================================
Signal     Dir   Width       Meaning
========== ===== =========== ==================================================
en         in    1           access in cycle 3 (``s3_en``)
we         in    1           write (``s3_we``)
set        in    SET_BITS    set (``s3_set``)
wdata      in    ROW_BITS    encoded row (``s3_row``)
rd_valid   out   1           a read of this bank, valid in cycle 5
rd_set     out   SET_BITS    set that was read
rd_row     out   ROW_BITS    row read, way w at ``[w*72 +: 72]``
========== ===== =========== ==================================================

The RAM is ``u_ram`` of type wtn_ram_sp.

wtn_ram_sp
~~~~~~~~~~

======== ===== ============== =================================================
Signal   Dir   Width          Meaning
======== ===== ============== =================================================
en       in    1              access
we       in    1              write
addr     in    $clog2(DEPTH)  word address
wdata    in    WIDTH          write data
rdata    out   WIDTH          read data, in the cycle after a read
======== ===== ============== =================================================

Without ``WTN_ASAP7_MACROS`` the RAM is a behavioural array ``mem`` that
starts from random contents in simulation. With the define, a RAM above 4,096
bits is tiled from fakeram7 macros as the interface specification describes
under SRAM macros.

wtn_cmp
~~~~~~~

============== ===== ======================== =========================================
Signal         Dir   Width                    Meaning
============== ===== ======================== =========================================
class_cfg      in    NUM_CLASSES*CC_BITS      from wtn_csr, registered inside
bank_owner     in    NUM_BANKS*BO_BITS        from wtn_csr, registered inside
s5_valid       in    1                        a slot is in cycle 5
s5_search      in    1                        the slot is a search
s5_op          in    MOP_BITS                 operation
s5_family      in    1                        family
s5_vrf         in    VRF_BITS                 VRF
s5_len         in    LEN_BITS                 length for the exact-match flag
s5_class_tag   in    FAMILY_CLASSES*TAG_BITS  tags from wtn_key
s5_hide_valid  in    1                        the pending register hides matches
s5_hide_len    in    LEN_BITS                 the pending length
s5_rows        in    NUM_BANKS*ROW_BITS       ``rd_row`` of every bank
s5_read        in    NUM_BANKS                ``rd_valid`` of every bank
s5_sets        in    NUM_BANKS*SET_BITS       ``rd_set`` of every bank
s7_bank_hit    out   NUM_BANKS                the bank has a match
s7_bank_len    out   NUM_BANKS*LEN_BITS       best length per bank
s7_bank_nh     out   NUM_BANKS*NH_BITS        its next hop (lowest way on a tie)
s7_error       out   1                        a slot read had an error
s7_rpt_valid   out   NUM_BANKS                the bank's row had an error
s7_rpt_corr    out   NUM_BANKS*WAYS           correctable ways
s7_rpt_unc     out   NUM_BANKS*WAYS           uncorrectable ways
s7_rpt_sets    out   NUM_BANKS*SET_BITS       sets read
s7_rpt_syn     out   NUM_BANKS*WAYS*SYN_BITS  Hamming syndrome of each way, meaningful
                                              where ``s7_rpt_corr`` is set
s7_corr_count  out   8                        correctable slots in this read
s7_unc_count   out   8                        uncorrectable slots in this read
s7_mrsp_rows   out   MR_ROWS_BITS             response rows (maintenance reads only)
s7_mrsp_read   out   NUM_BANKS                banks read
============== ===== ======================== =========================================

Each bank's compare is a wtn_cmp_bank, which assembles the entries of its
class's width, compares each with a wtn_cmp_entry and picks the longest with
wtn_len_pick. A slot with an uncorrectable error matches nothing.

The error report leaves in cycle 7 with each way's Hamming syndrome
(``s7_rpt_syn``), which cycle 5 registers beside the decoded data.
wtn_secded_dec forms it as the Hamming bits recomputed from the received data
XOR the received ones, so for a correctable word it is the code position of
the bit in error, and 0 for the overall parity bit. wtn_ecc compares it with
the syndrome of its last repair of the slot to find a stuck bit. The syndrome
is not masked and means nothing where ``s7_rpt_corr`` is clear.

wtn_ovf
~~~~~~~

============== ===== ============== =================================================
Signal         Dir   Width          Meaning
============== ===== ============== =================================================
s3_valid       in    1              a slot is in cycle 3
s3_search      in    1              the slot is a search
s3_op          in    MOP_BITS       operation
s3_family      in    1              family
s3_vrf         in    VRF_BITS       VRF
s3_len         in    LEN_BITS       length (READ_KEY, OVF_WRITE, OVF_UPDATE)
s3_addr        in    ADDR_BITS      address or prefix
s3_nh          in    NH_BITS        next hop (OVF_WRITE, OVF_UPDATE)
s3_evalid      in    1              entry valid (OVF_WRITE, OVF_UPDATE)
s3_idx         in    OVF_IDX_BITS   entry (OVF_WRITE, OVF_READ)
s7_hit         out   1              a search matched an entry
s7_len         out   LEN_BITS       longest matching length
s7_nh          out   NH_BITS        its next hop (lowest entry on a tie)
s7_exact_hit   out   1              READ_KEY found the route
s7_free_hit    out   1              an entry is free
s7_free_idx    out   OVF_IDX_BITS   the lowest free entry
s7_count       out   OVF_CNT_BITS   valid entries
s7_rd_valid    out   1              OVF_READ entry: valid
s7_rd_family   out   1              family
s7_rd_vrf      out   VRF_BITS       VRF
s7_rd_len      out   LEN_BITS       length
s7_rd_addr     out   ADDR_BITS      prefix
s7_rd_nh       out   NH_BITS        next hop
count          out   OVF_CNT_BITS   live count for OVF_COUNT
============== ===== ============== =================================================

The entries are wtn_ovf_entry flops. Cycles 4 and 5 each reduce the matches
four to one with wtn_ovf_level, cycle 6 picks the last with wtn_len_pick, and
in cycle 4 an OR of the exact flags gives ``s7_exact_hit`` and wtn_first_set
finds the free entry. No entry index of the exact match leaves the store,
because OVF_UPDATE finds every such entry again from its own compare in
cycle 3. An OVF_UPDATE or OVF_FLUSH lowers the live count one cycle late by
the popcount of the entries it emptied, which is still before the next slot
samples the count in cycle 4.

wtn_arb
~~~~~~~

=============== ===== ================== =========================================
Signal          Dir   Width              Meaning
=============== ===== ================== =========================================
s3_valid        in    1                  slot in cycle 3 that may use the table
s3_search       in    1                  the slot is a search
s3_op           in    MOP_BITS           operation
s3_family       in    1                  family
s3_vrf          in    VRF_BITS           table address
s3_nh           in    NH_BITS            next hop (DEF_WRITE)
s3_evalid       in    1                  entry valid (DEF_WRITE)
s3_initdef      in    1                  INIT_ROW also writes the entries
s7_valid        in    1                  a slot is in cycle 7
s7_search       in    1                  the slot is a search
s7_tag          in    16                 search tag
s7_force_miss   in    1                  flush or enable forces a miss
s7_family       in    1                  family
s7_bank_hit     in    NUM_BANKS          from wtn_cmp
s7_bank_len     in    NUM_BANKS*LEN_BITS from wtn_cmp
s7_bank_nh      in    NUM_BANKS*NH_BITS  from wtn_cmp
s7_error        in    1                  from wtn_cmp
s7_ovf_hit      in    1                  from wtn_ovf
s7_ovf_len      in    LEN_BITS           from wtn_ovf
s7_ovf_nh       in    NH_BITS            from wtn_ovf
def_rsp_valid   out   1                  valid bit of the entry of the slot's
                                         family, for the response
def_rsp_nh      out   NH_BITS            its next hop
def_rsp_err     out   2                  its error class
def_rpt_valid   out   2                  per family, the entry read had an error
def_rpt_vrf     out   VRF_BITS           VRF of both entries
def_rpt_err     out   4                  error class per family
def_rpt_syn     out   2*DEF_SYN_BITS     Hamming syndrome per family
m_result_*      -     see interface      top-level ports
res_push        out   1                  a result enters the FIFO
res_hit         out   1                  it is a hit
res_err         out   1                  it has the error flag
=============== ===== ================== =========================================

The default table is one wtn_ram_sp per family, 2^VRF_BITS entries of
{valid, next hop} under six check bits, read in cycle 3 and decoded by cycle 7.
The default report carries the five-bit syndrome of each family's entry
(``def_rpt_syn``) in the same way as the bank report.
From cycle 7 the per-bank bests are reduced four banks at a time
(wtn_ovf_level), then against the overflow result with the overflow store last
on a tie (wtn_len_pick), and a miss falls back to the family's default. The
result FIFO is a 16-entry wtn_fifo.

Signals between the control units
---------------------------------

The names below are the port names on both sides, except that wtn_ecc calls the
flush-check inputs ``check_fault_*``. wtn_top wires them.

wtn_cmd
~~~~~~~

================= ===== ============== ==============================================
Signal            Dir   Width          Meaning
================= ===== ============== ==============================================
init_done         in    1              from wtn_ecc
sweeping          in    1              from wtn_ecc
enabled           in    1              effective enable (wtn_csr)
s_cmd_*, m_cpl_*  -     see interface  top-level ports
ins_start_valid   out   1              start wtn_ins (INSERT)
ins_start_ready   in    1              wtn_ins is idle
del_start_valid   out   1              start wtn_del (DELETE, MODIFY, READ_SLOT,
                                       WRITE_SLOT, FLUSH_VRF)
del_start_ready   in    1              wtn_del is idle
ins_done_valid    in    1              one-cycle done pulse of wtn_ins
ins_done_status   in    4              its status (``ST_*``)
del_done_valid    in    1              one-cycle done pulse of wtn_del
del_done_status   in    4              its status
del_rd_data       in    64             READ_SLOT: slot data or beat A
del_rd_check      in    8              READ_SLOT of a bank slot: stored check bits
del_rd_err        in    2              READ_SLOT of a bank slot: error class
del_rd_prefix     in    ADDR_BITS      READ_SLOT of an overflow entry: beats B and C
cmd_busy          out   1              a command is being received, executed or
                                       completed (to wtn_csr)
cpl_count_valid   out   1              a completion was built (to wtn_csr)
cpl_count_status  out   4              its status
================= ===== ============== ==============================================

The command fields go from wtn_cmd to both engines and are held while an
engine runs. wtn_ins takes only the route fields (family to next hop).

================= ===== ================ ==================================================
Signal            Dir   Width            Meaning
================= ===== ================ ==================================================
cmd_op            out   4                opcode
cmd_family        out   1                family of the route
cmd_vrf           out   VRF_BITS         VRF (FLUSH_VRF too)
cmd_len           out   8                length
cmd_addr          out   ADDR_BITS        route address, zero beyond cmd_len, or the
                                         prefix of an overflow WRITE_SLOT as given
                                         (beats B and C)
cmd_nh            out   NH_BITS          next hop (INSERT, MODIFY)
cmd_loc_space     out   2                READ_SLOT, WRITE_SLOT: {ACL, overflow}, 00
                                         bank, 01 overflow, 11 ACL overflow
cmd_loc_bank      out   BANK_BITS        bank
cmd_loc_index     out   LOC_INDEX_BITS   set or overflow entry
cmd_loc_way       out   WAY_BITS         way
cmd_wdata         out   64               WRITE_SLOT: slot data, or beat A of an overflow
                                         entry
================= ===== ================ ==================================================

wtn_cmd takes header beats only while ``init_done`` is high and ``sweeping``
is low. Once a packet's last beat is in and the completion builder is free, it
completes BAD_COMMAND itself for a malformed packet and DISABLED for any other
while ``enabled`` is low, and starts no engine for either. Otherwise it starts
one engine and waits for its done pulse. The completion beats go through a
four-beat wtn_fifo in front of ``m_cpl``, so the next packet can be received
while a completion waits.

wtn_ins and wtn_del also take ``class_cfg`` and ``bank_owner`` from wtn_csr,
drive their request ports (``ins_mq_*``, ``del_mq_*``) and take the
maintenance response. Both use wtn_ins_class to find the class, banks, entry
width and copy count of a route, wtn_ins_pick to choose a row from a response,
and wtn_eng_seq to offer one operation at a time and time the done pulse.

wtn_del to wtn_ecc
~~~~~~~~~~~~~~~~~~

================= ===== ============ ================================================
Signal            Dir   Width        Meaning
================= ===== ============ ================================================
del_fault_valid   out   1            a flush check found bad ways (one cycle)
del_fault_bank    out   BANK_BITS    bank of the checked row
del_fault_set     out   SET_BITS     set of the checked row
del_fault_ways    out   WAYS         ways found bad
================= ===== ============ ================================================

wtn_csr
~~~~~~~

================= ===== ===================== ==========================================
Signal            Dir   Width                 Meaning
================= ===== ===================== ==========================================
s_axil_*, irq     -     see interface         top-level ports
class_cfg         out   NUM_CLASSES*CC_BITS   class registers
bank_owner        out   NUM_BANKS*BO_BITS     ownership registers
enabled           out   1                     effective enable for searches and new
                                              commands
clear_req         out   1                     one-cycle request for a clearing sweep
scrub_rate        out   32                    SCRUB_RATE
fault_pop         out   1                     one-cycle pop of the fault queue head
csr_mq_*          out   as X_mq_*             agent 1 request port
mrsp_*            in    as mrsp_*             maintenance response
init_done         in    1                     from wtn_ecc
sweeping          in    1                     from wtn_ecc
cmd_busy          in    1                     from wtn_cmd
pipe_empty        in    1                     from wtn_slot_pipe
class_occ         in    NUM_CLASSES*OCC_BITS  occupancy counters (wtn_top)
ovf_count         in    OVF_CNT_BITS          live overflow count (wtn_ovf)
fault_valid       in    1                     fault queue head valid (wtn_ecc)
fault_bank        in    5                     head bank
fault_way         in    8                     head way
fault_set         in    16                    head set
fault_kind        in    FAULT_KIND_BITS       head kind
fault_count       in    5                     fault queue entries
fault_lost        in    16                    faults lost while full (saturating)
fault_overflow    in    1                     a fault was lost (event)
report_dropped    in    1                     a report was dropped (event)
cnt_search        in    1                     a search was issued (wtn_top)
cnt_res_push      in    1                     ``res_push`` of wtn_arb
cnt_res_hit       in    1                     ``res_hit`` of wtn_arb
cnt_res_err       in    1                     ``res_err`` of wtn_arb
cpl_count_valid   in    1                     from wtn_cmd
cpl_count_status  in    4                     from wtn_cmd
cnt_maint_cmd     in    1                     a slot went to wtn_ins or wtn_del
cnt_corr          in    8                     ``s7_corr_count`` of wtn_cmp
cnt_unc           in    8                     ``s7_unc_count`` of wtn_cmp
cnt_dropped       in    1                     from wtn_ecc
cnt_scrub_pass    in    1                     from wtn_ecc
cnt_repair        in    1                     from wtn_ecc
cnt_stuck         in    1                     from wtn_ecc
================= ===== ===================== ==========================================

Enable sequence. Writing CTRL.enable = 1 runs the enable check in
wtn_csr_check. A failure sets config_error and leaves CTRL.enable at 0. A pass
after any class or ownership write raises ``clear_req``, and ``enabled`` rises
once ``sweeping`` has risen and fallen again. Writing 0 drops ``enabled`` at
once. A command already started runs to its end, because the engines never
look at ``enabled``.

wtn_ecc
~~~~~~~

=================== ===== ====================== =========================================
Signal              Dir   Width                  Meaning
=================== ===== ====================== =========================================
ecc_mq_*            out   as X_mq_*              agent 0 request port
mrsp_*              in    as mrsp_*              maintenance response
s7_rpt_valid        in    NUM_BANKS              error report of wtn_cmp
s7_rpt_corr         in    NUM_BANKS*WAYS         correctable ways
s7_rpt_unc          in    NUM_BANKS*WAYS         uncorrectable ways
s7_rpt_sets         in    NUM_BANKS*SET_BITS     sets read
s7_rpt_syn          in    as wtn_cmp             syndrome of each way
def_rpt_valid       in    2                      default report of wtn_arb, both
                                                 families in one cycle
def_rpt_vrf         in    VRF_BITS               its VRF
def_rpt_err         in    4                      error class per family
def_rpt_syn         in    2*DEF_SYN_BITS         syndrome per family
check_fault_valid   in    1                      ``del_fault_valid`` of wtn_del
check_fault_bank    in    BANK_BITS              ``del_fault_bank``
check_fault_set     in    SET_BITS               ``del_fault_set``
check_fault_ways    in    WAYS                   ``del_fault_ways``
s3_valid            in    1                      write snoop in cycle 3
s3_search           in    1                      the slot is a search
s3_op               in    MOP_BITS               operation
s3_mask             in    NUM_BANKS              request mask
s3_set              in    SET_BITS               ``s3_written_set``
s3_raw              in    WAYS                   ways written as given
s3_family           in    1                      family (DEF_WRITE)
s3_vrf              in    VRF_BITS               VRF (DEF_WRITE)
clear_req           in    1                      from wtn_csr
scrub_rate          in    32                     from wtn_csr
fault_pop           in    1                      from wtn_csr
init_done           out   1                      the init sweep has ended
sweeping            out   1                      a sweep is running
fault_valid         out   1                      fault queue head valid
fault_bank          out   5                      head bank (NUM_BANKS and NUM_BANKS + 1
                                                 for the default table)
fault_way           out   8                      head way
fault_set           out   16                     head set, or VRF for the default table
fault_kind          out   FAULT_KIND_BITS        head kind (``FAULT_*``)
fault_count         out   5                      fault queue entries
fault_lost          out   16                     faults lost while full (saturating)
fault_overflow      out   1                      a fault was lost (event)
report_dropped      out   1                      a report was dropped (event)
cnt_dropped         out   1                      counter event
cnt_scrub_pass      out   1                      counter event
cnt_repair          out   1                      counter event
cnt_stuck           out   1                      counter event, a slot was listed stuck
=================== ===== ====================== =========================================

The write snoop drops known-poison entries that a write re-encodes. wtn_ecc
starts the init sweep by itself after reset (INIT_ROW with initdef, then
OVF_CLEAR). When it starts a clearing sweep it empties its repair queues and
the known-poison list. The repair queues are wtn_ecc_queue instances, one per
bank and one for the default table, the fault queue and known-poison list
are in wtn_ecc_fault, and the stuck-slot rule is in wtn_ecc_stuck.

Repair takes the known-poison hits of its own read, which arrive with the
response in cycle 7, and writes those ways back raw. A row whose only
correctable ways are listed gets a NOP instead of a write. Without this a
correctable slot listed by a flush check would lose its entry at the next
repair of its row and start reporting again.

Stuck slots. wtn_ecc_stuck keeps, for each of the 17 repair queues (3 at the
reduced size), RECENT_DEPTH = 2 remembered slots and a stuck list of
STUCK_DEPTH = 2 slots. An entry holds the set, the way and the 7-bit syndrome
of the slot. The default queue uses the same tables with the family in place
of the way and the VRF in place of the set, and its 5-bit syndromes are
zero-extended. A remembered slot is in one of four states: waiting for its
repair write, armed, waiting for the fault queue, or offered to it.

The syndrome is compared where the reports come in, in cycle 7. Each bank's
report is looked up only in its own queue's two remembered and two listed
slots, beside the known-poison lookup, so a report is still decided in the
cycle it arrives and no report bus is muxed across banks. A correctable way
that matches a listed slot, or a remembered slot waiting for or offered to
the fault queue, with the same syndrome is ignored like a known-poison hit. A
match on an armed slot is a repeat. The slot then waits for the fault queue,
and its way is ignored as well. The repair read reports in the same cycle as
its response, so repair sees the same hits for its own row: a row whose only
correctable ways are ignored gets a NOP, and a rewrite for another error
writes an ignored way corrected and leaves it listed.

When the repair response decides on a WRITE_ROW or DEF_WRITE, its corrected
ways that were not ignored are recorded in the queue's table, one per cycle
and lowest way first, with the syndromes of the repair read. A record takes
the slot's own entry if it has one, else a free entry, else the oldest entry
not waiting for the fault queue, and becomes the newest. A repair that
corrects three ways of a row thus remembers the two highest.

A new record waits for its write. We delay our own request handshake by
three cycles to tell our cycle-3 slots from those of the other agents. Say
our write passes cycle 3 in cycle w. A report leaves cycle 7 four cycles
after its read, so reports that arrive up to w + 4 were read up to w, and
those reads saw the old row. We therefore wait four cycles and arm the
remembered slots at the end of w + 4. The first report that can be a repeat
arrives in w + 5, from a read in w + 1. With the write issued in cycle 100,
for example, searches issued up to cycle 100 report in cycles 104 to 107 and
never count, and a search issued in cycle 101 reports in 108 and can. The
next repair response comes at least nine cycles after our write is issued,
so a single arm pulse serves the one batch that can be waiting.

An armed slot ages. One free-running counter of STUCK_TICK_BITS bits (9 at
full size, 6 reduced) gives a tick every STUCK_WINDOW / 8 cycles, and each
remembered slot has a 3-bit age that counts ticks while it is armed. On the
tick that finds its age at 7 the slot is freed, unless a repeat hits it in
that cycle, in which case the repeat wins. The first tick comes 1 to
STUCK_WINDOW / 8 cycles after the arm, so the slot is freed between 7/8 of
the window and the whole window after the arm, which is where the
specification's two figures come from in read cycles. A record starts at age
0, and slots waiting for or offered to the fault queue do not age. The cost is
102 age flops and one 9-bit counter at full size, with no per-slot counter
of window width.

Updates are snooped in cycle 3. A WRITE_ROW of another agent drops the
remembered and listed slots of its bank and set in the ways it does not write
raw, and a DEF_WRITE of another agent drops the entry of its family and VRF.
A fault-queue add of kind UNCORR or FLUSH drops its slot too, so a slot is
never both in a stuck list and in the known-poison list. A sweep clears
everything, from its start until ``sweeping`` falls.

A slot waiting for the fault queue is offered through the fault queue feed
of wtn_ecc (the add registers, with kind STUCK), one slot at a time and
lowest queue first. Uncorrectable ways and flush-check faults go first, and
no offer is made while a repair read is out. The answer comes in the next
cycle. When the fault queue takes the slot, either as a new entry or because
the slot is already queued, the slot moves into its stuck list (into its own
entry if it is listed with another syndrome, else into a free one) and
``cnt_stuck`` pulses. A slot whose stuck list is full is not offered. In
both full cases FAULT_STAT counts the loss (a full fault queue also raises
``fault_overflow``), the slot leaves the table, and its row is pushed to its
repair queue on a push port of its own, so it is repaired like a fresh flip
and remembered again. An offer does not hold back the next repair, which
waits only for uncorrectable and flush-check adds.

A bank queue thus has a second push port for these rows behind the report,
and the default queue takes three pushes per cycle: a returned row first,
then both families of the report. A scrub read that finds both default
entries of a VRF bad queues both (IPv4 first). Each entry is checked against
the known-poison list, the stuck list and the row under repair for its own
family, and with one free place the IPv6 report is the one dropped.

wtn_ecc transactions are short: a repair is a read, a wait of seven cycles for
the response and one last operation (WRITE_ROW, DEF_WRITE or NOP), and a scrub
read is one READ_SETS marked last. Only the sweeps are long. The scrub timer
ticks every ``scrub_rate`` cycles into an owed count that saturates at 15. In
idle, wtn_ecc starts a repair when a queue has a row and either no scrub read
is owed or the last transaction it started was a scrub read. Otherwise it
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

ACL classification
------------------

This section describes ACL classification of version 1.1. The RTL has the
ACL lookup of every search, the ACL registers and the ACL_INSERT, ACL_DELETE
and ACL_MODIFY commands. Two parts of the plan are not built yet: the move
search of ACL_INSERT (step 10 of Build and test order), so an insert that
finds no free set spills to the ACL overflow store at once, and FLUSH_ACL,
which wtn_cmd completes BAD_COMMAND.

Every search makes both lookups in its one slot. Banks owned by an ACL class
are read at the set that the ACL set function gives for the search and are
compared as rules, the ACL overflow store is compared in cycle 3 beside the
route overflow store, and wtn_arb picks the highest priority beside the
longest length. The result keeps its latency of 12 cycles. What software and
the testbench see (rule layout, set function, commands, registers) is in the
interface specification under ACL classification, and the shared widths,
offsets and codes it names are in ``rtl/wtn_defs.vh``.

The plan adds these modules:

================= =================== ================ ==========================================
Module            Parent              Own parameters   Job
================= =================== ================ ==========================================
wtn_acl_hash      wtn_key             BANK             one bank's ACL matrix as fixed XOR wiring
wtn_cmp_acl       wtn_cmp             -                rule compare and identity flag of one bank
                                                       (one instance per bank)
wtn_acl_unpack    wtn_cmp_acl,        -                rule fields of a row, and whether the row
                  wtn_ins_walk                         holds a rule
wtn_acl_pack      wtn_ins             -                row data of a rule
wtn_acl_class     wtn_ins, wtn_del    -                ACL class and banks of a rule
wtn_acl_ovf       wtn_top             -                ACL overflow store, compared in cycle 3
                                                       and reduced in cycles 4 to 6
wtn_acl_ovf_entry wtn_acl_ovf         -                one ACL overflow entry and its compares
wtn_acl_match     wtn_cmp_acl,        -                one normalized rule against a search
                  wtn_acl_ovf_entry
wtn_acl_mask      wtn_key             -                one bank's material masked by its owner's
                                                       ACL class
wtn_acl_range     wtn_key             -                one port against every checker of a pool
wtn_prefix_care   wtn_acl_ovf_entry   -                care mask of a prefix from its length
wtn_prio_pick     wtn_prio_level,     COUNT,           highest priority among COUNT candidates,
                  wtn_acl_ovf         PRIO_BITS,       lowest index on a tie
                                      PAYLOAD_BITS
wtn_prio_level    wtn_acl_ovf         INPUTS, OUTPUTS, one level of priority picks, GROUP
                                      GROUP, PRIO_BITS inputs to each output
                                      PAYLOAD_BITS
================= =================== ================ ==========================================

The leaf modules are listed in ``rtl/wtn.f`` with the rest of the design,
and their own unit tests (acl_hash, acl_class, acl_rule, acl_ovf and acl_key
under ``dv/unit``) still run beside those of their parents. Every module
takes the ACL parameters, and the widths that depend on them are in
``wtn_defs.vh``.

The common parameter set grows by ACL_ID_BITS, RANGE_CHECKERS and
ACL_OVF_DEPTH (full defaults 8, 16 and 32), which every module takes after
REPAIR_DEPTH. The reduced size adds ACL_ID_BITS=2 RANGE_CHECKERS=2
ACL_OVF_DEPTH=4 and the pnr size ACL_OVF_DEPTH=4. None of them can be derived
from the others, because the pnr size keeps the full address widths but not
the full store.

``wtn_defs.vh`` already holds the rule layout, the material word offsets, the
command beats and the register map. The RTL adds the widths below, and two
changes that every unit sees. BO_BITS becomes 5 ({owned, class[3:0]}), and
MOP_BITS becomes 5, so that the new operations take codes 16 and up and no
unit of version 1.0 decodes one of them by accident.

================= ============================================== ==============
Name              Value                                          Full, reduced
================= ============================================== ==============
ACL_MAT_BITS      ACL_ID_BITS + 2 V6_BITS + 40, the width W of   304, 58
                  the material word
ACL_KEY_BITS      ACL_ID_BITS + V6_BITS + 55, see the ACL key    191, 65
ACC_BITS          one ACL class on the configuration bus:        37, 37
                  {enabled, family, exact_proto, exact_dport,
                  exact_sport, src_max, src_min, dst_max,
                  dst_min}
CHECKER_BITS      $clog2(RANGE_CHECKERS)                         4, 1
ACL_OVF_IDX_BITS  index of an ACL overflow entry                 5, 2
ACL_OVF_CNT_BITS  $clog2(ACL_OVF_DEPTH + 1)                      6, 3
KIND_ACL          2'd3, a whole-set rule for wtn_ins_pick and    -
                  wtn_ins_walk
================= ============================================== ==============

Every decode of BANK_OWNER takes bit 3 of the class as the ACL flag. Route
decodes keep their three-bit class index and are qualified with the flag
cleared, so a bank of an ACL class is never an enabled route bank. This
touches wtn_key, wtn_cmp, wtn_top (occupancy), wtn_ins_class, wtn_del and
wtn_csr_check.

The ACL key
~~~~~~~~~~~

A slot carries one bundle of ACL fields, the ACL key, beside the route fields
it already has. A search fills it from its ports, and a maintenance operation
from its request. The destination rides in the existing address field, its
length in the length field, the result in the next-hop field and the family
in the family field, so the key holds only the rest. Commands hand over rules
normalized as ACL_INSERT stores them (prefix bits beyond a length and the
value of a spec of kind any set to 0), so two equal identities have equal
bits.

============ ============== ================================ ===============================
Field        Width          Search                           Rule (maintenance)
============ ============== ================================ ===============================
table        ACL_ID_BITS    ``s_search_acl_id``              table id
src          V6_BITS        ``s_search_src_addr``            source prefix
src_len      8              0                                source length
protocol     8              ``s_search_proto``               protocol value
proto_kind   2              0                                protocol spec kind
dport_kind   2              0                                destination port spec kind
sport_kind   2              0                                source port spec kind
dport        16             ``s_search_dport``               port or checker number
sport        16             ``s_search_sport``               port or checker number
l4_valid     1              ``s_search_l4_valid``            0
============ ============== ================================ ===============================

Slot pipeline with the ACL side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table adds the ACL work to the cycles of Slot pipeline. Everything not
named here is as before.

===== ============== ==========================================================
Cycle Unit           Work
===== ============== ==========================================================
0     wtn_top        ACL key of the search, or of the granted agent's request,
                     selected with the rest of the slot
1     wtn_slot_pipe  ACL key registered into stage 1
1     wtn_key        per-bank material masked by the owner's ACL class and
                     multiplied by A_b, both ports against every range checker,
                     both registered
2     wtn_key        ACL banks take the ACL set and route banks the skewed set,
                     enables, registered at the macros
3     wtn_acl_ovf    every entry compared against the key and the range hits,
                     ACL overflow writes, updates, flushes and clear
3     wtn_slot_pipe  ACL flush check, ACL flush register write
4     wtn_acl_ovf    priorities reduced 32 to 8, identity and free entry, entry
                     read
5     wtn_acl_ovf    8 to 2
5     wtn_cmp        SECDED decode of every slot (unchanged)
6     wtn_acl_ovf    2 to 1
6     wtn_cmp        rule unpack and compare in every ACL bank, identity flag,
                     acl_error
7     wtn_top        maintenance response with the ACL overflow fields
7     wtn_arb        16 bank results reduced to 4 by priority
8     wtn_arb        4 groups and the ACL overflow result reduced to 1
9     wtn_arb        forced ACL miss
10    wtn_arb        padding, as now
11    wtn_arb        result with its ACL fields written into the FIFO
12    wtn_arb        ``m_result_valid`` from the FIFO head
===== ============== ==========================================================

Both results therefore come out at the present constant latency of 12 cycles,
and RESULT_LATENCY, the result FIFO depth and the credit rule stay as they
are. The work fits without a new stage because every ACL step runs beside a
route step of similar depth, and the only long one, the set function, fits in
cycle 1 (see the figures below). Cycle 10 is still spare.

Set function (cycle 1). wtn_key keeps for every bank a registered copy of its
owner's ACL fields: whether the owner is an enabled ACL class, its family,
dst_min, src_min and the three flags. ACL classes change only while the engine
is disabled and idle, so the extra register is never seen by a slot, as with
the copies in wtn_cmp. The enable check keeps both minimums of an IPv4 class
at or below V4_BITS, so the ignored low address bits of an IPv4 search never
reach the material. In cycle 1 the stage-1 fields form one material word
in the order of the specification (table, destination, source, protocol,
dport, sport), and each bank ANDs it with its own mask: thermometers of dst_min
and src_min over the two address fields, and the flags over the three header
fields. A wtn_acl_hash per bank then multiplies the masked word by A_b, and
the SET_BITS result is registered per bank. We mask per bank rather than per
class because 304 AND gates and two thermometer decoders per bank cost less
than a 4:1 mux of four masked words into every bank.

The rows of the 16 full-size matrices hold 128 to 178 ones (151.9 on average),
so a set bit is an XOR of at most 178 material bits, eight levels of
two-input XOR. Bank 0 alone would need 1,820 two-input XORs. In a sketch of
that bank (material register, per-bank mask decode, set register), Yosys
shared terms between the rows down to about 1,180 XOR and XNOR gates, and the
bank took 2,290 generic cells besides its flops. Mapped to the ASAP7 RVT cells
and timed with OpenSTA at the slow corner with an ideal clock and no wires,
its worst path was 804 ps, from the dst_min copy through the thermometer, the
AND and seven XOR levels. Each material bit fans out to about 100 gates in 16
banks, which the flow buffers in two or three levels, so the cycle holds with
more than 2 ns to spare and the set function needs no stage of its own. A
maintenance ACL_KEY uses the same path, with the key taken from its request.

Range checkers (cycle 1). wtn_key compares the stage-1 source port with every
source checker and the destination port with every destination checker, lo <=
port and port <= hi, straight from the registers of wtn_csr. That is 2 x 16 x
2 comparators of 16 bits at full size. The two hit vectors (RANGE_CHECKERS
bits each) are registered at the end of cycle 1 and again into cycle 3, where
wtn_acl_ovf uses them, and wtn_slot_pipe carries them on to cycle 6 for
wtn_cmp. A checker write takes effect at the end of cycle B - 1, so a search
accepted in cycle B - 1 or later sees the new range and one accepted in B - 2
or earlier the old one, inside what the specification allows (new from B, old
up to B - 4). lo and hi come from one register in one cycle, so no search
mixes two writes.

Bank address mux (cycle 2). Per bank, the registered ACL flag of the owner
picks the set. An ACL bank takes its registered ACL set when the slot is a
search accepted while enabled and the owner is an enabled ACL class of the
search's family, or when the slot is an ACL_KEY that names the bank in its
mask. A route bank takes the skewed set as before, and READ_KEY and READ_MOVE
never enable an ACL bank. READ_SETS, WRITE_ROW and INIT_ROW use the given sets
whatever the owner.

ACL overflow store (cycles 3 to 6). wtn_acl_ovf follows wtn_ovf. The entries
are flops holding the normalized rule (valid, family, table, both prefixes and
lengths, specs, priority and result, 364 bits at full size), and reset empties
them. An IPv4 entry compares its prefixes on at most V4_BITS bits. In cycle 3
every entry compares itself against the slot's key and the range hits for a
search, and checks its identity against the key for ACL_KEY and
ACL_OVF_UPDATE.
Writes, updates and flushes land at the end of cycle 3. Cycles 4 and 5 reduce
the match vector four to one with wtn_prio_level, cycle 6 picks the last with
wtn_prio_pick, and wtn_first_set finds the first free entry in cycle 4. Cycle
4 takes the priorities and results straight from the entries, which still
hold the slot's cycle-3 state, as in wtn_ovf. At the reduced and pnr sizes (4
entries) cycle 4 already gives one candidate and the later levels pass it on.
Entry compares are about 570 ps in a mapped sketch of four entries before the
key's fanout to 32 entries is buffered.

Rule compare (cycles 5 and 6). Cycle 5 decodes every slot as now. In cycle 6
each bank's wtn_cmp_acl, working only when its owner is an enabled ACL class,
does the following on the decoded ways:

1. The set holds a rule when every way is valid, free of uncorrectable
   errors, and of one type from 1 to 4. The type gives the family and the
   shape.
2. wtn_acl_unpack cuts the fields at the fixed offsets and places the prefix
   field of the shape into left-aligned destination and source words.
3. Each prefix is compared on its care bits, the thermometer of its stored
   length ANDed with the width the shape stores (V4_BITS, V6_BITS/2, V6_BITS,
   or none for the side that type 3 or 4 leaves out). This gives the
   min(length, stored width) rule of the specification.
4. The 8-bit table field is compared with the zero-extended table id, the
   protocol and both ports with their specs. A port range spec selects its
   checker's hit bit, a checker number of RANGE_CHECKERS or more or an
   unlisted kind code matches nothing, and a port spec other than any needs
   l4_valid.
5. The rule hits when the set holds a rule of the search's family and every
   compare passes. For ACL_KEY the identity flag is set instead when the type
   is the one ACL_INSERT would choose for the key (worked out once in wtn_cmp,
   not per bank) and the fields from table to sport and the prefix field equal
   the key's.

Per bank the hit, priority and result are registered into cycle 7, and the
identity flag goes into the response as the exact flag of way 0. One rule
fills the set, so there is no pick among ways. The route compare of an ACL
bank is disabled, and the error OR is split, so ``s7_error`` covers route
banks and ``s7_acl_error`` ACL banks. A sketch of one bank's rule compare
(three shapes, both prefixes, the specs and the identity) took 2,420 generic
cells and 1,270 ps at the slow corner after mapping, beside the route compare
of the same cycle.

Priority arbitration (cycles 7 to 11). wtn_arb reduces the 16 bank results
to 4 in cycle 7 with wtn_prio_level, and in cycle 8 picks among the four
groups and the ACL overflow result with wtn_prio_pick, the ACL overflow store
last on a tie. These are the priority versions of wtn_ovf_level and
wtn_len_pick that the ACL overflow store already uses, so the route
instances do not change. In
sketches a 4:1 pick of 16-bit keys with a 20-bit payload took 730 generic
cells and 753 ps, and a 5:1 pick 1,140 cells and 777 ps. A 17:1 pick in one
cycle would also fit (1,102 ps) but took 12,420 cells, so we keep the two
levels. Cycle 9 forces the ACL miss (acl_hit, priority and result 0) when
the search was accepted while disabled or hit the ACL flush register, and
acl_error stays as read. The FIFO entry grows by 38 bits.

============================================ ============== =================
Sketch (one instance)                        Generic cells  Slow-corner path
============================================ ============== =================
set function of one bank with its mask       2,290          804 ps
rule compare of one bank                     2,420          1,270 ps
ACL overflow entry (sketch of 4 and 8)       2,810 each     570 ps
priority pick 4:1 / 5:1 / 17:1               730 / 1,140 /  753 / 777 /
                                             12,420         1,102 ps
============================================ ============== =================

The cells exclude the sketches' own input and output flops, except for the
overflow entry, which holds its flops. The paths are register to register
with no wires and no fanout buffering.

Maintenance
~~~~~~~~~~~

ACL commands use the maintenance transactions of Maintenance agents unchanged:
one request per slot, a response broadcast in cycle 7, and one agent holding
the grant for a whole transaction. A rule fills a set, so every bank write of
a rule is a whole-row WRITE_ROW. The row field already carries WAYS x 72 bits,
and wtn_acl_pack fills the data of every way (valid, the shape's type, and 60
payload bits) with fresh check bits made in cycle 1 as for any row. The
destination, source and specs do not fit in the route fields, so the request
gains three fields and six operations.

=============== ================== ============================================
Field           Width              Used by
=============== ================== ============================================
acl_key         ACL_KEY_BITS       ACL_KEY, ACL_OVF_WRITE, ACL_OVF_UPDATE,
                                   ACL_OVF_FLUSH and ACL_FLUSH (table only)
prio            16                 ACL_OVF_WRITE, ACL_OVF_UPDATE
acl_idx         ACL_OVF_IDX_BITS   ACL_OVF_WRITE, ACL_OVF_READ
=============== ================== ============================================

ACL operations also use family, len (destination length), addr (destination
prefix), nh (result), mask and evalid.

=============== ==== ===========================================================
Operation       Code Effect at cycle 3
=============== ==== ===========================================================
ACL_KEY         16   reads the masked banks at the sets that the set function
                     gives for the key under each bank's owner. The response
                     carries the identity flag of each bank, the ACL overflow
                     store's identity hit and its first free entry.
ACL_OVF_WRITE   17   writes ACL overflow entry acl_idx with {evalid, family,
                     len, addr, acl_key, prio, nh}
ACL_OVF_READ    18   reads entry acl_idx into the response
ACL_OVF_UPDATE  19   every entry whose identity equals the key is emptied
                     (evalid 0) or takes prio and nh (evalid 1)
ACL_OVF_FLUSH   20   empties every entry of the key's table, both families
ACL_FLUSH       21   loads the ACL flush register with {evalid, table}
OVF_CLEAR       6    now empties the ACL overflow store as well
=============== ==== ===========================================================

ACL_OVF_UPDATE acts on every entry with the identity in one slot, because
WRITE_SLOT can store one rule in several entries and the specification asks
ACL_DELETE and ACL_MODIFY to reach them all. The response adds the ACL
overflow identity hit, the first free entry with its found bit, the live
count and the entry read by ACL_OVF_READ (valid, family, len, addr, the key
without l4_valid, priority and result).

The ACL flush register sits in wtn_slot_pipe beside the flush register. A
search of its table in either family gets ``s7_acl_force_miss``, and so does a
search accepted while disabled. FLUSH_VRF does not set it, and ACL_FLUSH does
not set the route force-miss.

Transactions. ACL_INSERT, ACL_DELETE and ACL_MODIFY are one transaction each,
and FLUSH_ACL is a run of short ones, as FLUSH_VRF is.

================================== ===================================================
Command                            Operations (slots)
================================== ===================================================
ACL_INSERT placed at once          ACL_KEY, WRITE_ROW (2)
ACL_INSERT, m moves                ACL_KEY, at most 15 victim ACL_KEYs, m + 1
                                   WRITE_ROWs (at most 19, m at most 2)
ACL_INSERT spilled or FULL         the reads so far, then ACL_OVF_WRITE or NOP (at
                                   most 17)
ACL_INSERT EXISTS                  ACL_KEY, NOP (2)
ACL_DELETE, ACL_MODIFY             ACL_KEY, WRITE_ROW or NOP, ACL_OVF_UPDATE when
                                   the store holds the rule (at most 3), and an
                                   ACL_KEY and WRITE_ROW for every further bank
                                   holding it (at most 2 NUM_BANKS + 1)
FLUSH_ACL                          ACL_FLUSH; per set READ_SETS then WRITE_ROW or
                                   NOP, k + 1 times; ACL_OVF_FLUSH; ACL_FLUSH
================================== ===================================================

The longest ACL transactions (19 for wtn_ins, 2 NUM_BANKS + 1 for wtn_del)
are within the route ones (19 and 33), so the grant waits of Maintenance
agents hold. A read step takes the same 11 cycles from request to next request
as a route walk step: the response in cycle 7 and four cycles in wtn_ins_walk
and the request register. Under saturating search load a forced slot comes
every 16 cycles, so the longest insert takes 19 x 16 = 304 cycles plus the
completion gap.

ACL_INSERT (wtn_ins). The command fields arrive normalized from wtn_cmd.

1. wtn_acl_class finds the lowest-numbered enabled ACL class of the rule's
   family whose ranges hold both lengths and whose flags the specs meet,
   provided the rule has a stored shape, and gives that class's bank mask. A
   rule with no class gets an empty mask.
2. ACL_KEY with that mask reads one candidate set in every bank of the class
   and checks the ACL overflow store. A bank identity flag or the store's
   identity hit ends the insert with EXISTS and a NOP.
3. wtn_ins_pick in KIND_ACL takes the lowest bank whose set is free (every way
   invalid, none uncorrectable), and one WRITE_ROW of the packed rule places it
   (old_valid all 0).
4. With no free set the move search runs (below). When it finds room, the
   writes go deepest first. A rule with no class, or a search that finds no
   room, takes
   the first free ACL overflow entry of the step 2 response with
   ACL_OVF_WRITE, or completes FULL with a NOP.

The free entry of step 2 is still free at step 4, because only the engines
write the ACL overflow store, and wtn_del cannot run while wtn_ins holds a
command. The first version of wtn_ins can stop at step 3 and spill whenever
no set is free, which is a correct insert with a lower density, and the move
search joins it as a second step.

The move search replaces the route walk for rules. A rule fills a set, so a
class of four banks is cuckoo hashing with four choices and one entry per
bucket, and the random walk of the route classes, run to depth 8 over such a
class, reached the first FULL at 85.5% of the slots on average and at 84.2%
at worst, below the figure on 5 of 24 random fills. Examining every path of
at most two moves, with the same budget of reads, reached 90.7% on average and
89.6% at worst over 96 fills, and it writes at most three rows. These figures
come from a model of the class in software (random rules of a class fixing
the table and destination /24, four banks of 4,096 sets, the matrices of the
specification), not from the RTL.

The search goes depth first in fixed bank order. For each candidate set in
turn, lowest bank first, it issues an ACL_KEY for the rule held there, built
from the row already read, and if one of that rule's other candidate sets is
free it makes one move. If none is, it keeps the three rows returned and
issues an ACL_KEY for each of their rules, and a free set there gives two
moves. It stops after 15 ACL_KEYs of resident rules. The registers are the new
rule, the four candidate rows of the first read, the three rows of the rule
being examined, the free set's bank and set, and a 2-bit candidate index, a
2-bit child index and a 4-bit read count. These sizes are why the enable
check limits an ACL class to four banks. The responses of the deepest reads
are only tested for a free set and are not kept. A row holding an
uncorrectable way, or a rule whose own fields give it another class, is
neither free nor examined. The writes go deepest first: the second rule into
the free set, the first rule into the second rule's old set, and the new rule
into the first rule's old set. Each row written is a whole rule re-encoded
from its corrected data, so a moved rule with a single-bit error moves
corrected, and old_valid gives the occupancy change (0 for a moved rule, one
rule's slots for the free set). The three rows written are always distinct.
wtn_ins_walk gains this mode beside its random walk, using wtn_acl_unpack in
its third stage in place of cutting a VRF and tag.

ACL_DELETE and ACL_MODIFY (wtn_del). An ACL_KEY with the class's mask (from
its own wtn_acl_class) finds the rule's bank by the identity flag. ACL_DELETE
writes that set empty, and ACL_MODIFY writes it back with the priority and
result fields rewritten. Both fields sit at fixed payload offsets, so the
patch needs no unpack. When the response shows the identity in the ACL
overflow store, one ACL_OVF_UPDATE follows. A rule that WRITE_SLOT stored in
several banks is handled with the skip mask of DELETE, one ACL_KEY and
WRITE_ROW per bank. NOT_FOUND is decided from the first response.

FLUSH_ACL (wtn_del). This is the FLUSH_VRF machine with another scope and
match. ACL_FLUSH with evalid 1 comes first, so searches of the table miss from
their next cycle 3. Each set is swept with READ_SETS of the banks owned by
ACL classes, wtn_ins_pick in a new PICK_TABLE mode picks the lowest bank whose
set holds a rule (the test of step 1 of Rule compare) with the table in its
table field, and one WRITE_ROW writes that set empty. A set with an
uncorrectable way holds no rule, so it is left as it is. The next READ_SETS
checks that row and picks the next bank, with the skip mask and the fault
reports of FLUSH_VRF. After the last set come ACL_OVF_FLUSH and ACL_FLUSH
with evalid 0, three transactions more than the sets, as the specification
counts. FLUSH_VRF's READ_SETS mask and pick scope
become the banks of route classes only.

ACL slot access (wtn_del). READ_SLOT and WRITE_SLOT of an ACL bank are
unchanged. For the ACL overflow space wtn_cmd assembles beats A to G into the
command fields, and WRITE_SLOT becomes one ACL_OVF_WRITE. READ_SLOT is one
ACL_OVF_READ whose response fields wtn_del holds for wtn_cmd's completion
beats.

Parsing (wtn_cmd). Opcodes 7 to 10 add three body layouts: destination beats,
source beats and the rule beat, then the data beat for ACL_INSERT and
ACL_MODIFY, and no body for FLUSH_ACL. A second address register holds the
source. The checks of Malformed ACL packets are made on the beats as they
arrive, like the route checks, so the packet is decided at tlast as now.
Before an engine starts, wtn_cmd zeroes prefix bits beyond each length and the
value of every spec of kind any, so every engine sees normalized rules. The
beat counter and the completion builder grow to the 9-beat WRITE_SLOT and the
8-beat READ_SLOT of an ACL overflow entry.

Registers (wtn_csr)
~~~~~~~~~~~~~~~~~~~

ACL_CFG a and ACL_LEN a are class registers. They share the write rule and the
dirty flag of CLASS_CFG and BANK_OWNER (refused unless disabled and idle, and
the next enable runs the clearing sweep), and reach the units as the
``acl_class_cfg`` bus. Because the clearing sweep ends with OVF_CLEAR, it
empties the ACL overflow store too, and its INIT_ROW of set 0 zeroes the ACL
occupancy counters with the rest. wtn_csr_check adds the ACL class checks and
the acl_density_warn bits (fewer than four banks), with the timing of the
route density_warn bits, and fails on a bank owned by class 12 to 15 or by a
disabled ACL class.

The 2 x RANGE_CHECKERS checkers are plain 32-bit registers with the reset
value 0x0000FFFF, writable at any time, and reach wtn_key as the
``range_cfg`` bus (the source pool first). A write takes effect at the end of
cycle B - 1 like every register, and wtn_key reads the bus in cycle 1 of each
search without a copy, which gives the visibility stated above. A future
register copy in front of wtn_key (for fanout, say) would still meet the
specification, since it allows the compare up to cycle 3.

ACL_OCC a is kept in wtn_top with the route occupancy counters, which become
12. A WRITE_ROW moves the counter of the written bank's owner by the popcount
difference of valid bits, whatever the class, so an ACL class counts slots as
the specification asks (WAYS per rule). ACL_OVF_COUNT is the live count of
wtn_acl_ovf. Like the route count it drops one cycle late after an
ACL_OVF_UPDATE or ACL_OVF_FLUSH, which is still before the next slot samples
it in cycle 4. ACL_HITS and ACL_ERR_RESULTS count two new strobes of wtn_arb.

Unit ports
~~~~~~~~~~

The tables list what each unit gains. Widths of existing ports follow BO_BITS
and MOP_BITS.

wtn_top gains the ports of the specification (Search and result):
``s_search_src_addr``, ``s_search_proto``, ``s_search_sport``,
``s_search_dport``, ``s_search_l4_valid``, ``s_search_acl_id``,
``m_result_acl_hit``, ``m_result_acl_result``, ``m_result_acl_priority`` and
``m_result_acl_error``. Inside it the request mux widens to the new MQ_BITS,
the response gains the ACL overflow fields, and the occupancy counters
become 12.

wtn_slot_pipe:

====================== ===== ================== =====================================
Signal                 Dir   Width              Meaning
====================== ===== ================== =====================================
search_src_addr        in    V6_BITS            ``s_search_src_addr``
search_proto           in    8                  ``s_search_proto``
search_sport           in    16                 ``s_search_sport``
search_dport           in    16                 ``s_search_dport``
search_l4_valid        in    1                  ``s_search_l4_valid``
search_acl_id          in    ACL_ID_BITS        ``s_search_acl_id``
s1_acl_key             out   ACL_KEY_BITS       stage-1 ACL key, to wtn_key
s3_acl_key             out   ACL_KEY_BITS       cycle-3 ACL key, to wtn_acl_ovf
s3_prio                out   16                 request field
s3_acl_idx             out   ACL_OVF_IDX_BITS   request field
s3_sport_hit           in    RANGE_CHECKERS     from wtn_key, carried to stage 5
s3_dport_hit           in    RANGE_CHECKERS     from wtn_key, carried to stage 5
s5_addr                out   ADDR_BITS          destination, for the rule compare
s5_acl_key             out   ACL_KEY_BITS       stage-5 ACL key
s5_sport_hit           out   RANGE_CHECKERS     source checker hits
s5_dport_hit           out   RANGE_CHECKERS     destination checker hits
s7_acl_force_miss      out   1                  disabled or ACL flush hit
====================== ===== ================== =====================================

wtn_key:

=============== ===== ========================== ======================================
Signal          Dir   Width                      Meaning
=============== ===== ========================== ======================================
s1_acl_key      in    ACL_KEY_BITS               ACL key (the destination is s1_addr)
acl_class_cfg   in    4*ACC_BITS                 from wtn_csr
range_cfg       in    2*RANGE_CHECKERS*32        checkers, source pool first
s3_sport_hit    out   RANGE_CHECKERS             source port in checker n
s3_dport_hit    out   RANGE_CHECKERS             destination port in checker n
=============== ===== ========================== ======================================

wtn_acl_hash is combinational, one instance per bank with parameter BANK:

========== ===== ============= ===============================================
Signal     Dir   Width         Meaning
========== ===== ============= ===============================================
material   in    ACL_MAT_BITS  the bank's masked material word
hash       out   SET_BITS      A_b times the word
========== ===== ============= ===============================================

wtn_cmp:

=================== ===== ======================== ====================================
Signal              Dir   Width                    Meaning
=================== ===== ======================== ====================================
acl_class_cfg       in    4*ACC_BITS               from wtn_csr, registered inside
s5_addr             in    ADDR_BITS                destination
s5_acl_key          in    ACL_KEY_BITS             ACL key
s5_sport_hit        in    RANGE_CHECKERS           checker hits
s5_dport_hit        in    RANGE_CHECKERS           checker hits
s7_acl_bank_hit     out   NUM_BANKS                the bank's rule matched
s7_acl_bank_prio    out   NUM_BANKS*16             its priority
s7_acl_bank_result  out   NUM_BANKS*NH_BITS        its result
s7_acl_error        out   1                        a slot of an ACL bank had an error
=================== ===== ======================== ====================================

``s7_error`` now covers route banks only, and ``s7_mrsp_rows`` carries the
identity flag of an ACL bank on way 0.

wtn_cmp_acl (combinational):

=============== ===== ================== ==========================================
Signal          Dir   Width              Meaning
=============== ===== ================== ==========================================
bank_read       in    1                  the bank was read in this slot
bank_acl        in    1                  the owner is an enabled ACL class
family          in    1                  slot family
addr            in    ADDR_BITS          destination
len             in    LEN_BITS           destination length (identity)
acl_key         in    ACL_KEY_BITS       ACL key
sport_hit       in    RANGE_CHECKERS     checker hits
dport_hit       in    RANGE_CHECKERS     checker hits
exact_enable    in    1                  the slot is an ACL_KEY
exact_type      in    3                  type ACL_INSERT would choose, 0 for none
data            in    WAYS*64            decoded ways
err             in    WAYS*2             error class per way
hit             out   1                  the rule matches the search
prio            out   16                 its priority
result          out   NH_BITS            its result
exact           out   1                  the rule has the key's identity
=============== ===== ================== ==========================================

wtn_acl_unpack and wtn_acl_pack are combinational. wtn_acl_unpack takes a
row's data and error classes and gives whether it holds a rule, its type,
family, destination and source (left aligned, with the care masks of their
shape), lengths, the ACL key fields, priority and result. wtn_acl_pack takes
the family, destination, length, ACL key, priority and result of a
normalized rule and gives WAYS x 64 data bits with valid and the type on
every way.

wtn_acl_ovf:

=============== ===== ================== ==========================================
Signal          Dir   Width              Meaning
=============== ===== ================== ==========================================
s3_valid        in    1                  a slot is in cycle 3
s3_search       in    1                  the slot is a search
s3_op           in    MOP_BITS           operation
s3_family       in    1                  family
s3_len          in    LEN_BITS           destination length
s3_addr         in    ADDR_BITS          destination
s3_nh           in    NH_BITS            result
s3_evalid       in    1                  entry valid
s3_acl_key      in    ACL_KEY_BITS       ACL key
s3_prio         in    16                 priority
s3_acl_idx      in    ACL_OVF_IDX_BITS   entry (ACL_OVF_WRITE, ACL_OVF_READ)
s3_sport_hit    in    RANGE_CHECKERS     checker hits
s3_dport_hit    in    RANGE_CHECKERS     checker hits
s7_hit          out   1                  a search matched an entry
s7_prio         out   16                 highest matching priority
s7_result       out   NH_BITS            its result (lowest entry on a tie)
s7_exact_hit    out   1                  ACL_KEY found the identity
s7_free_hit     out   1                  an entry is free
s7_free_idx     out   ACL_OVF_IDX_BITS   the lowest free entry
s7_count        out   ACL_OVF_CNT_BITS   valid entries
s7_rd_valid     out   1                  ACL_OVF_READ entry: valid
s7_rd_family    out   1                  family
s7_rd_len       out   LEN_BITS           destination length
s7_rd_addr      out   ADDR_BITS          destination prefix
s7_rd_key       out   ACL_KEY_BITS       the rest of the rule, l4_valid read as 0
s7_rd_prio      out   16                 priority
s7_rd_result    out   NH_BITS            result
count           out   ACL_OVF_CNT_BITS   live count for ACL_OVF_COUNT
=============== ===== ================== ==========================================

wtn_arb:

===================== ===== ================== ====================================
Signal                Dir   Width              Meaning
===================== ===== ================== ====================================
s7_acl_force_miss     in    1                  from wtn_slot_pipe
s7_acl_bank_hit       in    NUM_BANKS          from wtn_cmp
s7_acl_bank_prio      in    NUM_BANKS*16       from wtn_cmp
s7_acl_bank_result    in    NUM_BANKS*NH_BITS  from wtn_cmp
s7_acl_error          in    1                  from wtn_cmp
s7_acl_ovf_hit        in    1                  from wtn_acl_ovf
s7_acl_ovf_prio       in    16                 from wtn_acl_ovf
s7_acl_ovf_result     in    NH_BITS            from wtn_acl_ovf
m_result_acl_*        -     see interface      top-level ports
res_acl_hit           out   1                  the result entering the FIFO has
                                               acl_hit
res_acl_err           out   1                  it has acl_error
===================== ===== ================== ====================================

wtn_cmd gains the outputs below and the input ``del_rd_aoe`` (the ACL overflow
entry read by wtn_del). ``cmd_loc_space`` widens to 2 bits (bank, overflow,
ACL overflow), and ACL_INSERT starts wtn_ins while the other ACL opcodes
start wtn_del. For ACL commands ``cmd_addr``, ``cmd_len`` and ``cmd_nh`` carry
the destination, its length and the result.

=============== ===== ================== ==========================================
Signal          Dir   Width              Meaning
=============== ===== ================== ==========================================
cmd_acl_key     out   ACL_KEY_BITS       normalized rule fields
cmd_prio        out   16                 priority (ACL_INSERT, ACL_MODIFY,
                                         overflow WRITE_SLOT)
cmd_evalid      out   1                  beat A valid of an overflow WRITE_SLOT
=============== ===== ================== ==========================================

wtn_ins and wtn_del take ``acl_class_cfg``, ``cmd_acl_key`` and ``cmd_prio``,
wtn_ins also ``cmd_op`` (to tell ACL_INSERT from INSERT), and wtn_del also
``cmd_evalid`` and drives ``del_rd_aoe``, the response fields from
MR_AOE_VALID up that it holds after an ACL_OVF_READ. Their request ports
carry the new MQ fields. wtn_ins_pick gains KIND_ACL, and with FLUSH_ACL it
will gain PICK_TABLE with a table input. wtn_ins_walk will accept KIND_ACL on
its kind input and give the victim's unpacked fields on its move outputs.

wtn_acl_class (combinational):

=============== ===== ================== ==========================================
Signal          Dir   Width              Meaning
=============== ===== ================== ==========================================
acl_class_cfg   in    4*ACC_BITS         from wtn_csr
bank_owner      in    NUM_BANKS*BO_BITS  from wtn_csr
family          in    1                  rule family
dst_len         in    LEN_BITS           destination length
src_len         in    LEN_BITS           source length
proto_kind      in    2                  protocol spec kind
dport_kind      in    2                  destination port spec kind
sport_kind      in    2                  source port spec kind
found           out   1                  the rule has a class
acl_class       out   2                  its ACL class
bank_mask       out   NUM_BANKS          banks owned by that class
=============== ===== ================== ==========================================

wtn_csr:

================= ===== ========================== ====================================
Signal            Dir   Width                      Meaning
================= ===== ========================== ====================================
acl_class_cfg     out   4*ACC_BITS                 ACL_CFG and ACL_LEN of every class
range_cfg         out   2*RANGE_CHECKERS*32        SRC_RANGE, then DST_RANGE
acl_class_occ     in    4*OCC_BITS                 ACL occupancy (wtn_top)
acl_ovf_count     in    ACL_OVF_CNT_BITS           live count (wtn_acl_ovf)
cnt_res_acl_hit   in    1                          ``res_acl_hit`` of wtn_arb
cnt_res_acl_err   in    1                          ``res_acl_err`` of wtn_arb
================= ===== ========================== ====================================

Cost
~~~~

The figures are generic Yosys cells and flops, comparable with the table of
Where the cells go in the physical sign-off. The new logic was sized from the
sketches above, scaled by instance count, and the carried fields and
registers by their widths. They are estimates to plan the layout runs with,
not measurements of the RTL. Mapped to ASAP7 the sketches took 0.67 to 0.88 of
their generic count.

=============== ============ ========== ============ ========== ============================
Unit            Full cells   Full flops pnr cells    pnr flops  Basis
=============== ============ ========== ============ ========== ============================
wtn_acl_ovf     98,000       13,000     13,000       2,700      2,810 cells an entry,
                                                                reduction from the picks
wtn_cmp         +40,000      +1,000     +5,500       +450       2,420 per bank, key copy
wtn_key         +40,000      +600       +6,300       +150       2,290 per bank (scaled by
                                                                SET_BITS), 64 comparators
wtn_arb         +4,500       +1,000     +1,500       +900       picks, 38-bit FIFO entry
wtn_csr         +4,500       +1,200     +4,500       +1,200     32 checkers, 4 classes
wtn_ins         +2,500       +400       +2,500       +400       class, pack, unpack, victim
wtn_cmd         +2,000       +800       +2,000       +800       source beats, overflow beats
wtn_slot_pipe   +1,600       +1,400     +1,600       +1,400     ACL key in cycles 1 to 5
wtn_del         +1,500       +400       +1,300       +400       class, patch, table pick
wtn_top         +1,200       +130       +1,000       +130       request mux, 4 counters
total           about        about      about        about
                196,000      20,000     39,000       8,500
=============== ============ ========== ============ ========== ============================

At full size this is about 150,000 mapped cells on top of the 444,000 of
make synth, and half of it is the ACL overflow store. In area it is far less,
because the SRAM macros dominate. The mapped sketches put the new logic at
about 20,000 um2 against the 857,000 um2 of make synth, 12,000 of them in the
ACL overflow store. At the pnr size every unit stays below the 40,000 cells at
which make pnr would need another split (wtn_cmp about 18,000, wtn_key about
16,500, wtn_acl_ovf about 13,000), and the whole-design synth-pnr grows from
about 121,000 to about 160,000 cells.

Risks
~~~~~

======================================= ==============================================
Risk                                    What we do about it
======================================= ==============================================
Area of the ACL overflow store at full  Its depth is fixed by the specification. If
size (half of the added cells, 364      make synth shows it too large, the read
flops an entry)                         registers of ACL_OVF_READ can be cut from
                                        three stages to one, reading the entry in
                                        cycle 6. Its command waits for the response
                                        and no other agent writes the store, so no
                                        write can come in between.
Cycle 6 of wtn_cmp: the rule compare    The sketch leaves about 1.8 ns. If the
and the key's fanout to 16 banks        layout of wtn_cmp fails, the search match
beside the route compare                takes cycles 6 and 7 and the ACL arbitration
                                        moves one cycle later into the spare cycle
                                        10, while the identity flag, an equality
                                        without care masks, stays in cycle 6 for the
                                        response. The latency stays 12.
Cycle 3 of wtn_acl_ovf: the key fans    The update write enable comes from the
out to every entry, and                 identity compare in the same cycle. If it is
ACL_OVF_UPDATE writes from its compare  tight, wtn_slot_pipe gives wtn_acl_ovf copies
                                        of the cycle-3 key, one per group of entries.
Cycle 1 of wtn_key: each material bit   Buffered by the flow. Measured in the first
drives about 100 XOR inputs             layout of wtn_key at the pnr size.
Wider request and response buses        MQ_BITS grows by about 210 bits and MR_BITS
(every agent sees the response)         by about 380. Agents that ignore ACL fields
                                        tie them to 0 and Yosys trims the rest.
Set function disagrees with the         The wtn_key unit test checks every bank
specification in one bit                against the independent vectors of the model
                                        test before any top-level run.
Stored-rule corner cases (WRITE_SLOT    Unit tests of wtn_cmp_acl take them from the
types, lengths past the stored width,   Rule layout rules, one case each.
unlisted kinds, checker numbers)
A resident rule whose stored lengths    Moving such a rule can lose it for searches.
or flags do not fit its class (only     The specification has the insert leave it in
WRITE_SLOT makes one)                   place, at the cost of one class check in
                                        wtn_ins_walk.
The reduced size has two banks, so an   ACL tests at the reduced size give both banks
ACL class and a route class cannot      to one ACL class; the route tests keep theirs.
both have two
Dense-fill figure depends on the        The figure is measured by the dense-fill test
quality of the matrices                 on four banks; a seed change only touches the
                                        constants of wtn_acl_hash.
======================================= ==============================================

Build and test order
~~~~~~~~~~~~~~~~~~~~

Each step lands with its tests passing and every earlier test still passing.

==== ================================== ===================================================
Step Units                              Tests
==== ================================== ===================================================
1    wtn_defs.vh, every module          The three parameters, BO_BITS 5 and MOP_BITS 5
                                        threaded through with no change of function. Every
                                        existing test, lint and elab at all three sizes.
2    wtn_csr, wtn_csr_check             Register map against ``sw/wtn_regs.h``; class
                                        register refusal while enabled; enable check cases
                                        (ranges, no bank, class 12 to 15, no stored shape);
                                        acl_density_warn; checker reset value and the
                                        write-to-visibility cycle.
3    wtn_acl_hash, wtn_key              Every bank against the model test's set function
                                        vectors at full and reduced size; masks for each
                                        flag and minimum; checker hits at lo, hi, lo - 1,
                                        hi + 1 and lo above hi; route sets unchanged.
4    wtn_acl_pack, wtn_acl_unpack,      Pack then unpack gives the fields back for every
     wtn_cmp_acl, wtn_cmp               shape; random rules and searches against the
                                        model's match function; identity against equal
                                        and nearly equal rules; the WRITE_SLOT corner
                                        cases; single and double flips in each way
                                        (acl_error, rule ignored); route compare of an
                                        ACL bank stays off.
5    wtn_acl_ovf                        Write, read, update of duplicates, flush by
                                        table, clear; search and identity against a scan
                                        of the model; a write in the cycle after a search
                                        (cycle-4 read); the live count.
6    wtn_arb, wtn_slot_pipe, wtn_top    Top-level searches with rules loaded by WRITE_SLOT
                                        at the sets the model computes (no ACL command
                                        yet): latency 12 for both results, ties, forced
                                        miss while disabled, acl_error split from error,
                                        backpressure, a checker rewritten under
                                        saturating searches with every result
                                        checked against the old or the new range.
7    wtn_cmd                            Parse of every ACL layout, each malformed case,
                                        the normalization, overflow-space beats.
8    wtn_acl_class, wtn_del             Class choice against the model for random
                                        classes; ACL_DELETE and ACL_MODIFY in a bank, in
                                        the overflow store and in both; FLUSH_ACL of one
                                        table in both families with searches throughout;
                                        FLUSH_VRF leaves ACL banks alone; ACL overflow
                                        slot access.
9    wtn_ins without moves              EXISTS, placement, spill, FULL, a rule with no
                                        class; ACL churn test for correctness.
10   wtn_ins_walk with KIND_ACL         Searches of every moved rule throughout a move
                                        search; dense fill of a four-bank class (85%);
                                        two banks showing the warn bit; the edge-ACL
                                        shapes of the example layout in many tables;
                                        ACL churn at 75% (at most 20 maintenance
                                        cycles an operation); a flip in a victim;
                                        repair of an ACL slot within 4,096 cycles.
11   all                                Formal properties at the reduced size (a rule is
                                        found throughout its displacement, the highest
                                        priority wins, ACL commands finish within their
                                        bound, no slot leaks); coverage; the ACL units'
                                        share of the mutants; make synth and the changed
                                        units' layouts.
==== ================================== ===================================================

Steps 2 to 5 need no other ACL unit and can go ahead side by side. Step 6 is
the first point where the top level sees ACL results, and steps 7 to 10 only
add ways of writing rules that step 6 already searches.
