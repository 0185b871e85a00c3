Witney-LPM interface specification
==================================

Witney-LPM looks up the longest matching IPv4 or IPv6 prefix of an address in
one of 1,024 VRFs. Routes are held in 16 single-port SRAM banks of 4,096 sets by
four 72-bit slots, a 128-entry overflow store and a default table with one /0
route per family and VRF. A search is accepted on ``s_search`` and its result
leaves on ``m_result`` a fixed number of cycles later, in order. Routes are
inserted, deleted and modified through commands on ``s_cmd``, each answered by
one completion on ``m_cpl``. Software sets up route classes, reads counters and
handles memory faults through ``s_axil``.

This page is what a user, a verifier and a driver writer need. It says what is
seen at the ports and registers, not how the block is built inside. Figures
that a test checks are given once, here.

Parameters
----------

Every figure below is written for the full configuration. The reduced
configuration is used by the proofs and by the reduced lint and test builds.

============== ====== ======= ==========================================
Parameter      Full   Reduced Meaning
============== ====== ======= ==========================================
NUM_BANKS      16     2       SRAM banks, each owned by at most one class
SET_BITS       12     3       sets per bank are 2^SET_BITS
WAYS           4      2       72-bit slots per set
V4_BITS        32     8       IPv4 address width
V6_BITS        128    8       IPv6 address width, also ADDR_BITS
VRF_BITS       10     2       VRFs are 2^VRF_BITS
NH_BITS        20     4       next-hop index width
OVF_DEPTH      128    4       overflow store entries
REPAIR_DEPTH   4      2       rows awaiting repair, per bank
============== ====== ======= ==========================================

With WAYS = 2 the four-way IPv6 entry does not exist, and an IPv6 class above
/(V6_BITS/2) fails the enable check. The fixed constants are: result latency 12
cycles, result FIFO 16 entries, fault queue 16 entries, known-poison list 16
slots, maximum expansion 256 copies, 8 classes (classes 0 to 3 are IPv4, 4 to
7 are IPv6).

Ports
-----

There is one clock and one reset. Every output is driven from a register or
from a register through a small mux, and every input is sampled on the rising
edge of ``clk``.

================== ===== ================ =========================================
Signal             Dir   Width            Description
================== ===== ================ =========================================
clk                in    1                core clock, 320 MHz
rst_n              in    1                synchronous reset, active low
s_search_valid     in    1                search offered
s_search_ready     out   1                search accepted when both are high
s_search_vrf       in    VRF_BITS         VRF of the search
s_search_family    in    1                0 for IPv4, 1 for IPv6
s_search_addr      in    V6_BITS          address, left aligned (see below)
s_search_tag       in    16               returned unchanged with the result
m_result_valid     out   1                result offered
m_result_ready     in    1                result taken when both are high
m_result_tag       out   16               tag of the search
m_result_hit       out   1                a route or the VRF default matched
m_result_len       out   8                matched prefix length, 0 for a default
m_result_nh        out   NH_BITS          next-hop index of the matched route
m_result_error     out   1                a memory error was seen by this search
s_cmd_tvalid       in    1                command beat offered
s_cmd_tready       out   1                command beat accepted
s_cmd_tdata        in    64               command beat
s_cmd_tlast        in    1                last beat of a command
m_cpl_tvalid       out   1                completion beat offered
m_cpl_tready       in    1                completion beat taken
m_cpl_tdata        out   64               completion beat
m_cpl_tlast        out   1                last beat of a completion
s_axil_awvalid     in    1                AXI4-Lite write address
s_axil_awready     out   1
s_axil_awaddr      in    12               byte address
s_axil_awprot      in    3                ignored
s_axil_wvalid      in    1                AXI4-Lite write data
s_axil_wready      out   1
s_axil_wdata       in    32
s_axil_wstrb       in    4                a write with any strobe low is refused (SLVERR)
s_axil_bvalid      out   1                AXI4-Lite write response
s_axil_bready      in    1
s_axil_bresp       out   2                OKAY, SLVERR or DECERR
s_axil_arvalid     in    1                AXI4-Lite read address
s_axil_arready     out   1
s_axil_araddr      in    12
s_axil_arprot      in    3                ignored
s_axil_rvalid      out   1                AXI4-Lite read data
s_axil_rready      in    1
s_axil_rdata       out   32
s_axil_rresp       out   2                OKAY or DECERR
irq                out   1                level interrupt, see IRQ_STATUS
================== ===== ================ =========================================

The handshakes follow AXI4-Stream and AXI4-Lite. A valid, once raised, stays
high with its data stable until the matching ready is seen. ``s_search_ready``
and ``s_cmd_tready`` may depend on the matching valid in the same cycle.
s_axil handles one read and one write at a time. The write address and write
data may arrive in either order or together.

Addresses and prefixes
~~~~~~~~~~~~~~~~~~~~~~

Prefix bit 0 is the most significant bit of an address, so an IPv4 /24 is made
of prefix bits 0 to 23. Every address is carried left aligned in a V6_BITS-wide
field. An IPv6 address fills the field. An IPv4 address sits in the top V4_BITS
bits (``s_search_addr[127:96]`` in the full configuration) and the remaining
bits are ignored. Bits of a route's address beyond its length are ignored.

As an example, the IPv4 route 10.1.0.0/16 is given as address 0x0A01_0000 in
bits 127 to 96, and a search for 10.1.2.3 sets ``s_search_addr[127:96]`` to
0x0A01_0203.

Searches
--------

A search is accepted in the cycle in which ``s_search_valid`` and
``s_search_ready`` are both high. Its result is offered on ``m_result``
exactly 12 cycles later when ``m_result_ready`` has been high, in the order
the searches were accepted. With ``m_result_ready`` low the results wait in a
16-entry FIFO, and ``s_search_ready`` stays low while no FIFO entry is left for
a new search, so no result is ever dropped or reordered. Results held in the
FIFO are offered one per cycle while ``m_result_ready`` is high.

========= ======================================================================
Field     Value
========= ======================================================================
tag       the search's tag
hit       1 when a route of the search's family and VRF, or that VRF's /0
          default of the same family, covers the address
len       length of the longest covering route (0 for the default, 0 on a miss)
nh        next hop of that route (0 on a miss)
error     1 when any slot or default entry read by this search held a single-bit
          or double-bit error; corrected data was used and uncorrectable slots
          were ignored
========= ======================================================================

A search reads one set in every bank owned by an enabled class of its family,
the overflow store and its family's default entry for its VRF. When two stored
entries cover the address with the same length they are copies of one route
and carry the same next hop. The tie is then broken by the lowest bank, then
the lowest way, with the overflow store last.

Acceptance. With no maintenance pending ``s_search_ready`` is high in every
cycle after the init sweep, while the FIFO has room. Maintenance (updates,
repair, scrub, default-table accesses) takes whole cycles. While a search is
waiting, at most one cycle in any 16 consecutive cycles is taken for
maintenance, so at least 15 of every 16 cycles accept a search under saturating
offered load. While no search is waiting, maintenance uses every free cycle.

Searches while disabled. A search accepted while STATUS.enabled is 0 returns a
miss (hit 0, error 0) and reads neither a bank nor its default entry, because
resident entries only have a meaning under the class layout that placed them.
The enable is taken once, when the search is accepted, so a search accepted
while disabled misses even if the engine is enabled before its result. A search accepted in the three
cycles before CTRL.enable is cleared may also return a miss.

Consistency. Every search sees the table as it stood between two maintenance
cycles, never half of one. A command whose completion was taken on ``m_cpl``
before a search was accepted is seen complete by that search. The command in
flight when a search is accepted is seen either complete or not started for
each address: a multi-copy insert becomes visible as a whole, and copies of a
route being deleted or modified may change one by one, but one search only ever
reads one of the copies that commands place (copies that WRITE_SLOT adds may
match the same search). Commands accepted after the search are not seen. A
search issued in the cycle in which one of its slots is written sees either
the old or the new row, decided by cycle order inside the block. The testbench
must accept both.

Commands
--------

A command is one packet on ``s_cmd``: a header beat, then the beats its
opcode needs. The engine executes one command at a time in arrival order and
sends exactly one completion packet for each, in the same order. A completion
is sent only after every change the command made can be seen by searches, so a
search accepted after the completion's first beat was taken sees the command
complete.

Header beat
~~~~~~~~~~~

======== ============ ===========================================================
Bits     Field        Meaning
======== ============ ===========================================================
63:60    opcode       see the opcode table
59       family       0 IPv4, 1 IPv6
58:56    reserved     ignored
55:48    length       prefix length
47:32    vrf          VRF; a value of 2^VRF_BITS or more is a BAD_COMMAND
31:16    reserved     ignored
15:0     tag          returned in the completion
======== ============ ===========================================================

Address beats carry the route's address left aligned: the first address beat
holds address bits 127 to 64 and the second bits 63 to 0. An IPv4 command has
one address beat, so its address is in bits 63 to 32 of that beat. A data beat
carries the next hop in bits NH_BITS-1 to 0 (higher bits ignored).

======== ============ =============================== ============ ============
Opcode   Name         Beats after the header          IPv4 length  IPv6 length
======== ============ =============================== ============ ============
1        INSERT       address, data                   3            4
2        DELETE       address                         2            3
3        MODIFY       address, data                   3            4
4        READ_SLOT    location                        2            2
5        WRITE_SLOT   location, data (bank) or
                      A, B, C (overflow entry)        3 or 5       3 or 5
6        FLUSH_VRF    none                            1            1
======== ============ =============================== ============ ============

Location beat (READ_SLOT and WRITE_SLOT):

======== ============ ===========================================================
Bits     Field        Meaning
======== ============ ===========================================================
63       space        0 a bank slot, 1 an overflow store entry
55:48    bank         bank number (space 0)
47:16    index        set (space 0) or overflow entry (space 1)
7:0      way          way (space 0)
======== ============ ===========================================================

Other bits are ignored. A location outside the configuration (bank of
NUM_BANKS or more, set of 2^SET_BITS or more, way of WAYS or more, entry of
OVF_DEPTH or more) is a BAD_COMMAND.

Malformed packets. An unknown opcode, a tlast before the last beat the opcode
and family need, a missing tlast on that beat, a length above V4_BITS (IPv4)
or V6_BITS (IPv6), or a bad VRF or location makes the packet malformed. The
engine takes beats up to and including tlast, changes nothing, and completes
the command with BAD_COMMAND. The tag of a malformed packet is taken from its
header beat.

Completion
~~~~~~~~~~

The first completion beat is the header. Only a successful READ_SLOT has more
beats (one data beat for a bank slot, beats A, B and C for an overflow entry).

======== ============ ===========================================================
Bits     Field        Meaning
======== ============ ===========================================================
63:60    opcode       opcode as received
59:56    status       see the status table
41:40    err          READ_SLOT of a bank slot: 0 clean, 1 corrected, 2 uncorrectable
39:32    check        READ_SLOT of a bank slot: the slot's stored check bits
15:0     tag          tag of the command
======== ============ ===========================================================

Other bits are 0. The data beat of a bank-slot read holds the 64 data bits,
corrected when the error was correctable and as stored otherwise.

====== ============ ==============================================================
Code   Status       Meaning
====== ============ ==============================================================
0      OK           done
1      EXISTS       INSERT of a route (family, VRF, length, prefix) already present;
                    nothing was changed
2      NOT_FOUND    DELETE or MODIFY of a route not present
3      FULL         INSERT found no room in its class and the overflow store is full;
                    no route was added or removed (entries moved by the walks of a
                    multi-copy route's earlier copies may stay in their new rows)
4      BAD_COMMAND  malformed packet, nothing changed
5      DISABLED     well-formed command decided while STATUS.enabled is 0
                    (see Enable and idle)
====== ============ ==============================================================

Command semantics
~~~~~~~~~~~~~~~~~

INSERT adds the route with its next hop. A /0 route is the VRF's default for
its family and goes to the default table. Other routes go to the class that
covers their length, as described under Classes, and to the overflow store
when no enabled class covers the length, when no room is found, or when a
route would need more than 256 copies.

Each copy of a route is placed in one of its candidate rows, the set given by
the skew in each bank of its class. A position holding an uncorrectable slot
is never free and never moved. When every candidate row is full, the
engine moves resident entries of the class to their candidate rows in other
banks to make room, up to 8 moves deep (a displacement walk). Searches see
every moved route throughout. A walk that finds no room changes nothing, and
the route then goes to the overflow store. INSERT completes FULL only when no
room was found and the overflow store is full.

INSERT completes EXISTS, with nothing changed, when any copy of the route is
present, that is, an entry of its VRF, length and copy prefix without an
uncorrectable error in the overflow store or in a bank of any enabled class of
its family, at the set that bank's class gives for the copy. A route of
several copies is checked copy by copy before anything is written, so a
present route stays visible to searches throughout an INSERT that completes
EXISTS.

Bounds. The transaction of one copy of a route uses at most 19 maintenance
cycles (9 reads and 9 writes for a walk of 8 moves, and one cycle for the
pending register of a multi-copy route). Under saturating search load one copy
completes within 304 cycles of its first maintenance cycle. A route of n > 1
copies first reads every copy, up to 8 reads to a transaction, so its check
takes n maintenance cycles in ceil(n/8) transactions. It then uses at most 20n
maintenance cycles in at most 2n transactions, the worst case being a last
copy that finds no room after every earlier copy walked 8 deep, followed by
the removal of the placed copies (a read and a write each). A single-copy
route has no check and uses at most 20 maintenance cycles in at most 2
transactions. DELETE and MODIFY use one transaction per copy: a read and then
a write or an empty cycle, one overflow update when the overflow store holds
the route, and a further read and write for every extra bank, of any class of
the route's family, in which WRITE_SLOT has stored the same copy. Here n is
the number of copies, also for an expanded route that went to the overflow
store because a copy found no room, and 1 for a route that no enabled class
covers, that would need more than 256 copies, or that goes to the default
table.

The maintenance requesters take turns: repair and scrub, the default-table
access of DEF_CMD, the insert engine and the delete engine. Each turn is one
transaction (one copy of a route for the engines), except that repair and
scrub may run up to 136 transactions (12 at the reduced size) in theirs, and a
requester with nothing to do is skipped. The longest wait of each requester
for its turn, from its request to its first maintenance cycle, is reached
under saturating search load and is, in cycles:

====================== ============ ============
Requester              Full         Reduced
====================== ============ ============
repair and scrub       863          415
default-table access   5,199        783
insert engine          4,911        495
delete engine          4,687        719
====================== ============ ============

The clearing sweep is left out of these waits. A command accepted while
``m_cpl_tready`` is high and no earlier command is queued or running offers
its completion on ``m_cpl`` within these numbers of cycles of the beat with
``tlast``, under any search load and any repair, scrub and default-table
traffic:

=============================================== ============================== ============================
Command of n copies                             Full                           Reduced
=============================================== ============================== ============================
INSERT, n = 1                                   10,174                         1,342
INSERT, n > 1                                   10,158n + 4,911 ceil(n/8) + 32 1,326n + 495 ceil(n/8) + 32
DELETE or MODIFY, every copy stored once        4,728n + 48                    760n + 48
DELETE or MODIFY, copies repeated by WRITE_SLOT 5,208n + 48                    792n + 48
=============================================== ============================== ============================

These figures are the engine's wait for each of its transactions plus 16
cycles for each of its maintenance cycles, and for DELETE and MODIFY 9 cycles
per copy more for the response of its first read. The constant term is an
allowance of 32 cycles for the packet's way to the engine and the
completion's way out, and 48 for DELETE and MODIFY, whose one overflow update
takes another 16. A
256-copy INSERT during an unbroken flood of repairs can therefore take about
2.8 million cycles (8.6 ms).

FLUSH_VRF sweeps the sets in order, one delete-engine transaction of two
maintenance cycles at a time. In each set it reads every owned bank, clears
the VRF's entries in one bank with a row write, and reads the set again, both
to check the row it wrote and to find the next bank. A bank is written at
most once per set, whatever the check read returns, so a set in which k banks
hold entries of the VRF takes exactly k + 1 transactions. With n bank rows
holding entries of the VRF when the flush starts (at most the number of bank
copies of its routes), a flush is 2^SET_BITS + n + 5 transactions, the five
being the raising and dropping of the flush register, the overflow flush and
the two default writes. Each transaction is bounded like one copy of a
DELETE, so under the same conditions as above:

=============================================== ====================== ====================
FLUSH_VRF                                       Full                   Reduced
=============================================== ====================== ====================
one set with k banks holding the VRF, from the  4,728 (k + 1)          760 (k + 1)
request of its first read to its last operation
whole command, tlast to completion              4,728 (4,101 + n) + 48 760 (13 + n) + 48
worst case, every row of every bank holding it  329,243,784            22,088
=============================================== ====================== ====================

The worst case is about one second at 320 MHz and needs an unbroken flood of
repairs for the whole flush.

DELETE removes the route (every copy of it), MODIFY replaces its next hop
(every copy). A copy of a route is either of these:

- an entry that matches the route exactly (family, VRF, stored length and
  tag) in the row that one of its copy addresses gives, in any bank owned by
  an enabled class of its family, at that bank's own set and entry width
- an overflow entry with the same family, VRF, length and prefix

The copy addresses are those of the route's own class: the 2^(P - L)
expansions of a route shorter than its class's P, otherwise the prefix
itself. A route that no class covers, or that would need more than 256
copies, has the prefix as its one copy address. DELETE and MODIFY act on every
copy, and on all the overflow ones in one overflow update. Where WRITE_SLOT has
stored a copy more than once in one row, the one write of that row clears or
rewrites every entry of the row that matches. A /0 DELETE or MODIFY acts on the
default entry. A default entry with an uncorrectable error counts as absent.

Note that an entry that WRITE_SLOT stores at a row no copy address gives is
not reached. This can happen only in a bank whose class has a longer P than
both the route's length and its own class's P, because that bank's set index
takes address bits beyond the route's length, which every copy address of the
route leaves at zero. Such an entry is not a copy of the route, and searches
may still match it. DELETE and MODIFY do not look for it, because reading
every such row would cost up to 2^SET_BITS reads per bank.

READ_SLOT returns one bank slot (code word, error class and corrected data) or
one overflow entry. WRITE_SLOT writes the 64 data bits of one bank slot with
fresh check bits, leaving the other slots of its set as they were, or writes
one overflow entry. It removes the slot from the known-poison list and updates
the occupancy counters. It bypasses every placement rule and is meant for
diagnosis and repair only.

FLUSH_VRF removes every route of the header's VRF in both families, including
both defaults. Searches in that VRF return a miss from the first cycle in which
the flush is under way. A bank row that does not read back clean after the
flush has rewritten it is entered in the fault queue (see Hard faults) and the
sweep goes on.

Slot and entry formats
----------------------

A slot is a 72-bit code word: 64 data bits and 8 check bits of an extended
Hamming (72,64) SECDED code. Data bits 0 to 63 sit, in order, at the code
positions from 3 to 71 that are not powers of two. Check bit j (0 to 6) is the
parity of the data bits whose positions have bit j set, and check bit 7 makes
the 72 bits even. Data bit 63 is valid and bits 62 to 60 are the type. An
empty slot holds 64 zero data bits.

===== ==================================================
Type  Meaning
===== ==================================================
0     empty
1     IPv4 entry
2, 3  IPv6 entry up to /(V6_BITS/2), first and second way
4-7   IPv6 entry above /(V6_BITS/2), ways 0 to 3
===== ==================================================

An entry's payload is the concatenation of slot bits 59 to 0 of its ways,
lowest way first (most significant). Its fields, from the most significant
payload bit down, are VRF, length, tag and next hop. The rest of the payload
is 0.

================= ====== ======= ======= ======= ===================
Entry             Ways   VRF     Length  Tag     Next hop
================= ====== ======= ======= ======= ===================
IPv4              1      10      6       20      20
IPv6 to /64       2      10      7       52      20
IPv6 above /64    4      10      8       116     20
================= ====== ======= ======= ======= ===================

The widths are VRF_BITS, the fewest bits that hold 0 to V4_BITS, V6_BITS/2
and V6_BITS (4, 3 and 4 at the reduced size), the tag widths V4_BITS-SET_BITS,
V6_BITS/2-SET_BITS and V6_BITS-SET_BITS, and NH_BITS. A two-way entry sits in
ways 0-1 or 2-3, and a four-way entry fills a set.

The tag is the prefix with the index field (SET_BITS bits ending at the
class's index end P) taken out, left aligned, zero beyond max(L, P). An
expanded copy keeps its expansion bits in its tag and stores the route's
original length.

An overflow entry, as read and written by READ_SLOT and WRITE_SLOT, is three
beats. Beat A holds valid (bit 63), family (bit 62), length (bits 55 to 48),
VRF (bits 47 to 32) and next hop (bits NH_BITS-1 to 0). Beats B and C hold the
prefix, left aligned as in a command.

Classes
-------

Software gives each family up to four classes. A class has a length range
[min_len, max_len] and an index end P. Its index field is the SET_BITS prefix
bits ending at bit P-1, so an IPv4 class with P = 24 indexes on bits 12 to 23.
Its effective minimum length is B = max(min_len, P). Its fixed tag is the part
of the tag made of prefix bits below B, which every route in the class has.

The class of a route is the enabled class of its family whose range holds the
route's length. Only the shortest class of a family (the one with the smallest
min_len) may have min_len below P. A route in it shorter than P is expanded to
2^(P-L) copies of length P, each storing the original length. A route that
would need more than 256 copies, or whose length no enabled class covers, goes
to the overflow store. An IPv6 class wholly at or below /64 holds two-way
entries, and one wholly above /64 holds four-way entries.

Each bank is owned by one class through its BANK_OWNER register. The set of an
entry in bank b is index XOR H_b(VRF, fixed tag), where:

* K is the VRF followed by the fixed tag at its entry's tag width (20, 52 or
  116 bits, masked to zero from tag position B-SET_BITS on);
* F is the XOR of K's SET_BITS-bit chunks taken from its least significant
  end, the last chunk zero-extended;
* H_b is the product M_b F over GF(2), in which bit j of H_b is the XOR of
  the bits k of F for which bit k of row j of the SET_BITS x SET_BITS matrix
  M_b is 1;
* bit k of row j of M_b is bit 0 of mix32(65536 b + 256 j + k), where mix32
  is the finalizer below on a 32-bit unsigned x, with products taken modulo
  2^32.

.. code-block:: text

   x = x ^ (x >> 16);  x = x * 0x85EBCA6B;  x = x ^ (x >> 13);
   x = x * 0xC2B2AE35;  x = x ^ (x >> 16)

The rule does not depend on SET_BITS, so the reduced configuration uses the
first SET_BITS rows and columns of the same matrices. Row 0 of M_0 is 0x33A
(mix32(0) = 0 and mix32(1) = 0x514E28B7, so F[0] is left out and F[1] taken),
which makes bit 0 of H_0 equal to F[1] ^ F[3] ^ F[4] ^ F[5] ^ F[8] ^ F[9].
Rows 0 to 11 of M_0 are 0x33A, 0x4B3, 0x940, 0x019, 0xCB5, 0xAB0, 0xD39,
0xB4F, 0x922, 0x303, 0x9E6 and 0xDA4, and row 0 of M_1 is 0x81C. As a whole
example, the IPv4 route 10.1.2.0/24 in VRF 5 of a class with P = 24 and
min_len at most 24 has index 0x102, K = 0x50A000 and F = 0x50A. Its hash is
0x0DD in bank 0 and 0xF9B in bank 1, so it is placed at set 0x1DF of bank 0
or set 0xE99 of bank 1.

Every bank mixes the bits of F in its own way, and the 16 matrices are
distinct, so no two banks of a class share a function. A class with only a few
fixed-tag bits, or one table loaded into many VRFs, therefore still gets
unrelated candidate rows in its banks. Because the VRF and the fixed tag are
stored, a resident entry's index, and so its set in any other bank of its
class, can be recomputed from the stored entry as set XOR H_b. Some of the
matrices are singular, which is harmless because the index is never recovered
from H_b alone.

A slot of a bank matches a search when it is valid, its type is the class's
entry width, its VRF equals the search VRF, and its tag equals the search tag
on the first max(L, B) - SET_BITS tag bits, where L is the stored length.

Enable check. Setting CTRL.enable checks the class and ownership registers.
The check fails when, for an enabled class, min_len is 0 or above max_len,
max_len is above the family's width, P is below SET_BITS or above the entry
width's address bits (32, 64 or 128), P is above min_len in a class that is
not its family's shortest, an IPv6 class crosses /64, a four-way class exists
with WAYS below 4, two classes of one family overlap, or an enabled class owns
no bank; and when a bank is owned by a disabled class. A failed check leaves
the engine disabled and sets STATUS.config_error, and a passing check clears
it.

Density. With the overflow store full, the first INSERT that completes FULL
comes at or above 85% of the class's slots for a class of random prefixes of
the clustered length mix that has at least two banks (IPv4), three (two-way
IPv6) or four (four-way IPv6), and at least three fixed-tag bits
(B - SET_BITS >= 3) on three or more banks or seven on two. A class below these
minimums is accepted, and its bit in STATUS.density_warn is set.

Changing the layout. Class and ownership registers can be written only while
CTRL.enable is 0 and STATUS.idle is 1; otherwise the write is refused with
SLVERR and has no effect. The first enable after any class or ownership write
clears every bank and the overflow store and zeroes the occupancy counters (the
default table is kept). While it runs STATUS.sweeping is 1, ``s_search_ready``
is low and ``s_cmd_tready`` is low for the first beat of a packet. With B the
first cycle in which the enabling write's response is offered (see Access
timing), this lasts from cycle B + 3 to cycle B + 2^SET_BITS + 7 (B + 4,103 at
full size, B + 15 at the reduced size). STATUS.enabled rises at the end of
cycle B + 2^SET_BITS + 9, so searches accepted in the two cycles before it
miss, and a one-beat command taken in the first of them completes DISABLED.
These cycles hold when no repair, scrub or default-table access is under way
at B + 2. One that is under way delays the sweep until it has ended. The later
beats of a packet whose first beat was taken before the sweep are still
accepted, and that command is decided as below.

Enable and idle. Clearing CTRL.enable makes later searches miss and stops new
commands at once, and STATUS.enabled drops with it. A command already running
completes normally, and commands started after the write complete with
DISABLED. STATUS.idle reads 0 while CTRL.enable is 1. After a disable it reads
1 once no command is being received or running, every completion has been
taken from ``m_cpl``, and every search accepted before the disable has left the
pipeline (results waiting in the result FIFO do not count). A completion held
back by ``m_cpl_tready`` low therefore keeps idle at 0 and class writes
refused.

A command is decided once its tlast beat has been taken and the completion of
the command ahead of it has entered the completion queue. It runs when
STATUS.enabled is 1 in that cycle and completes DISABLED otherwise, so a
disable never stops a command part way.

CTRL.enable may be set again while a command started before the disable is
still running, that is, while the engine is disabled but not idle. The layout
cannot have changed meanwhile, because class and ownership writes need
STATUS.idle. The enable check therefore runs as usual, no clearing sweep is
made, and STATUS.enabled rises as soon as the check has passed (see Access
timing). The running command completes normally, and the commands behind it
are decided after it and run normally too. Writing 1 to CTRL.enable while it
already reads 1 changes nothing.

When CTRL.enable is cleared while an enable waits for its clearing sweep, the
sweep still runs exactly once, and a later enable waits for it to end rather
than requesting another. A class or ownership write taken while that sweep
runs (the engine is idle, so it is allowed) is kept, and the next enable
clears the banks again after the running sweep.

Registers
---------

s_axil is a 32-bit AXI4-Lite slave with 12-bit byte addresses. The two low
address bits are ignored. Reads and writes of unmapped addresses answer
DECERR, and a read of a write-only register (FAULT_POP, DEF_CMD, CNT_CLEAR)
returns 0 with OKAY. A write to a read-only register, with a strobe low, or
refused by a rule below answers SLVERR and has no effect. Reserved bits read 0
and are ignored on write.

=========== ================ ====== ============ ====================================
Offset      Name             Access Reset        Contents
=========== ================ ====== ============ ====================================
0x000       ID               RO     0x57544E01   block identifier
0x004       CTRL             RW     0            [0] enable
0x008       STATUS           RO     see text     [0] init_done, [1] idle,
                                                 [2] config_error, [3] sweeping,
                                                 [4] enabled, [15:8] density_warn
0x00C       PARAM0           RO     config       [7:0] NUM_BANKS, [15:8] SET_BITS,
                                                 [23:16] WAYS, [31:24] VRF_BITS
0x010       PARAM1           RO     config       [15:0] OVF_DEPTH, [23:16] NH_BITS,
                                                 [31:24] result latency (12)
0x014       IRQ_STATUS       mixed  0            [0] fault_pending (RO, fault queue
                                                 not empty), [1] fault_overflow (W1C),
                                                 [2] report_dropped (W1C)
0x018       IRQ_ENABLE       RW     0            [2:0] enables for IRQ_STATUS bits
0x01C       SCRUB_RATE       RW     256          cycles between scrub ticks, 0 off
0x020       FAULT_STAT       RO     0            [4:0] entries, [31:16] faults lost
                                                 while the fault queue or a list
                                                 is full (saturating)
0x024       FAULT_HEAD       RO     0            [31] valid, [30:29] kind,
                                                 [28:24] bank, [23:16] way,
                                                 [15:0] set
0x028       FAULT_POP        WO     -            any write drops the head entry
0x030       DEF_ADDR         RW     0            [15:0] VRF, [16] family
0x034       DEF_DATA         RW     0            [NH_BITS-1:0] next hop, [31] valid
0x038       DEF_CMD          WO     -            1 reads the entry into DEF_DATA,
                                                 2 writes DEF_DATA to the entry
0x03C       DEF_STATUS       RO     0            [0] busy, [2:1] error class of the
                                                 last read (0 clean, 1 corrected,
                                                 2 uncorrectable)
0x040       CNT_CLEAR        WO     -            [0] 1 zeroes every counter
0x044       OVF_COUNT        RO     0            valid overflow entries
0x048       VERSION          RO     0x00010000   [31:16] major (1), [15:0] minor (0)
0x100+16c   CLASS_CFG c      RW     0            [7:0] min_len, [15:8] max_len,
                                                 [23:16] P, [31] enabled
0x104+16c   CLASS_OCC c      RO     0            valid slots of class c
0x200+4b    BANK_OWNER b     RW     0            [2:0] class, [31] owned
0x300+4n    COUNTER n        RO     0            32-bit saturating counters
=========== ================ ====== ============ ====================================

STATUS.init_done is 1 once the init sweep after reset has ended. STATUS.enabled
is the effective enable. It drops as soon as CTRL.enable is cleared, and rises
after CTRL.enable is set once the enable check has passed and any clearing
sweep has ended. Writes to DEF_ADDR, DEF_DATA or DEF_CMD while
DEF_STATUS.busy is 1, and writes to DEF_CMD with a value other than 1 or 2 or
with a VRF out of range, answer SLVERR. A
default-table access waits for the init sweep and then takes one maintenance
cycle; DEF_STATUS.busy is 1 until it has been made. Fault queue entries for
the default table use bank NUM_BANKS for IPv4 and NUM_BANKS+1 for IPv6, with
the VRF as set and way 0. FAULT_HEAD reads 0 while the fault queue is empty.
Its kind field tells why the slot was entered:

==== =========== ===================================================
kind Name        Entered because
==== =========== ===================================================
0    UNCORR      repair read an uncorrectable error
1    STUCK       a correctable error came back in the same bit after
                 its repair (see Stuck slots)
2    FLUSH       a flush's check read found the slot bad
3    -           not used
==== =========== ===================================================

=== ============== ==================================================
n   Counter        Counts
=== ============== ==================================================
0   SEARCHES       searches accepted
1   HITS           results with hit set
2   ERR_RESULTS    results with error set
3-8 CMD_*          completions with status 0 to 5
9   MAINT_CMD      maintenance cycles used by commands
10  CORRECTED      single-bit errors seen by bank slot reads
11  UNCORRECTABLE  double-bit errors seen by bank slot reads
12  DROPPED        error reports dropped on a full repair queue
13  SCRUB_PASSES   scrub passes completed
14  REPAIRS        rows rewritten by repair
15  STUCK          slots entered in a stuck list
=== ============== ==================================================

Errors in default entries are repaired and enter the fault queue like those
of bank slots, but CORRECTED and UNCORRECTABLE do not count them.

Access timing
~~~~~~~~~~~~~

The read and write channels run side by side, so a read can be accepted in the
same cycle as a write to the same or a related register. Every register
follows one rule. A write takes effect at the end of the cycle before its
response is first offered, and a read returns the registers as they stand in
the cycle after its address handshake. Three effects come one cycle later than
the rest: the removal of the fault queue head by FAULT_POP, the rise of
STATUS.enabled after CTRL.enable is set with no clearing sweep needed, and the
change of STATUS.density_warn after a class or ownership write.

Let B be the first cycle in which a write's response is offered. B is two
cycles after the later of the write's address and data handshakes, and three
for a write of 1 to CTRL.enable while it reads 0. A read whose address is
accepted in cycle X returns:

============== ==================================================
Read accepted  Returns
============== ==================================================
X <= B - 2     the state before the write
X = B - 1      the state after the write, except the three later
               effects, which are still as before
X >= B         the state after the write
============== ==================================================

A read accepted in the same cycle as the write's last handshake therefore
returns the state before the write, and a read issued after the write
response has been received always sees the write.

Fault queue. FAULT_POP removes the head at the end of cycle B. A read of
FAULT_HEAD or FAULT_STAT accepted before B returns the queue before the pop,
and one accepted in B or later returns it after. A driver that reads
FAULT_HEAD, writes FAULT_POP and waits for the response before its next read
thus never pops an entry it has not read and never reads one entry twice. A
pop of an empty queue does nothing. The queue holds a slot at most once, so a
fault of a slot that is already waiting is neither entered again nor counted
as lost. A pop and a fault entering the queue in the same cycle both take
effect:

====================== ===================================================
Queue before the cycle Outcome of a pop and a new fault
====================== ===================================================
not empty, not full    the head leaves, the fault joins the tail, and the
                       entry count is unchanged
full                   as above, and the fault is not counted as lost
empty                  the pop does nothing and the fault becomes the head
head is the same slot  the head leaves and the slot joins the tail again
====================== ===================================================

Counters. A count made in a cycle is included in a read accepted in that
cycle or later. SEARCHES counts in the cycle in which the search is accepted
on ``s_search``, and the other counters in the cycle in which the block sees
the event, which is not tied to a port cycle. CNT_CLEAR zeroes every counter at
the end of cycle B - 1. A count made in that cycle is cleared with the rest,
and counts from cycle B on are kept. The clear wins over an increment and over
saturation in the same cycle. Every event is thus either in the values cleared
or in the counts after the clear, never in both and never in neither. For
example, with a search accepted in every cycle, SEARCHES read with its address
accepted in cycle X after the clear returns X - B + 1.

Interrupts. ``irq`` is registered. It is high in every cycle that follows a
cycle in which a bit is set in both IRQ_STATUS and IRQ_ENABLE, and low
otherwise. fault_pending follows the fault queue and ignores writes. A
write-1-to-clear of fault_overflow or report_dropped clears the bit at the end
of cycle B - 1. An event of the same bit in that cycle or later leaves the bit
set, and ``irq`` then stays high without a gap when the bit is enabled. An
event in an earlier cycle is cleared with the bit, but it is still counted in
FAULT_STAT (fault_overflow) or COUNTER DROPPED (report_dropped), so a driver
that reads those before clearing loses no count. IRQ_ENABLE only gates
``irq``. A status bit is set whatever the enable, so an IRQ_ENABLE write beside
an event neither loses nor delays it, and ``irq`` rises in the cycle after the
bit and its enable are both set.

Default-table window. DEF_CMD starts one access, which is issued as one
maintenance transaction while DEF_STATUS.busy is 1. DEF_ADDR and DEF_DATA are
held while busy is 1, because writes to them are refused with SLVERR, so the
access uses the VRF that DEF_CMD checked and the data as it stood when DEF_CMD
was written. A read loads its result into DEF_DATA in the cycle in which busy
drops. The access meets searches, repair and commands like any maintenance
transaction (see Where requests meet).

Reset and initialization
------------------------

``rst_n`` is sampled on the rising edge of ``clk``. While it is low every
ready and valid output is low, every control register and queue returns to its
reset value, and the overflow store is emptied. RAM contents are kept, and no
result or completion of work in progress at reset is delivered. The block has
one clock domain, so this reset is the only one.

After reset the init sweep writes an empty, correctly encoded row to every set
of every bank and an empty entry to every default-table row, one set per
cycle. Counting the first cycle with ``rst_n`` high as cycle 0,
``s_search_ready`` and ``s_cmd_tready`` are low up to cycle max(2^SET_BITS,
2^VRF_BITS) + 4 and rise in the next cycle (4,101 at full size, 13 at the
reduced size), in which STATUS.init_done is set. STATUS.sweeping is 1 from
cycle 0 while the init sweep runs and falls in that same cycle. s_axil is
served from the first cycle after reset, so a transfer offered in cycle 0 is
accepted in cycle 0. The engine then stays disabled until software has
written its classes and set CTRL.enable.

Memory errors
-------------

Every search decodes each slot it reads and its default entry. A single-bit
error is corrected in the search path, so the result is exact. A double-bit
error makes the slot (or default entry) unmatchable. Either sets the result's
error flag, so a wrong next hop is never returned without the flag.

Each row in which a read found an error is reported for repair. Every bank has
a repair queue of REPAIR_DEPTH rows that holds a row once, and the default
table has one more such queue, in which the IPv4 and IPv6 entries of a VRF are
separate rows. A read that finds errors in both default entries of one VRF (a
scrub read, for example) reports both in one cycle, and both are queued, IPv4
first, as far as there is room. A report that finds its queue full is dropped
and counted (COUNTER DROPPED, IRQ_STATUS.report_dropped), and a later read
finds the row again. Repair re-reads the row and writes it back with the
single-bit errors corrected, keeping every uncorrectable slot as its raw code
word. A row is corrected in place within 4,096 cycles of the first read that
reported it, at any search load and under any command or default-table
traffic, provided its queue had room, no clearing sweep started meanwhile and
SCRUB_RATE is 0 or at least 256.

An uncorrectable slot is entered in the 16-entry fault queue with its bank,
set and way, and, only once the fault queue has taken it, in the 16-slot
known-poison list. A report whose errors are all on known-poison slots is
ignored. While the fault queue or the known-poison list is full, a report
whose errors are all uncorrectable is ignored too, and FAULT_STAT counts the
loss, so that a later search or scrub reports the slot again once there is
room. A slot found bad by a flush's check read (see Hard faults) is entered in
the fault queue and the list in the same way, even when it is correctable. A
write that gives a listed slot fresh check bits removes it from the list, and
so does any write of a listed default entry. WRITE_SLOT always does so, and
an update does so when it rewrites a correctable listed slot. Repair never
gives a listed slot fresh check bits. It writes such a slot back as its raw
code word and makes no write at all when the row's only errors are on listed
slots. An update never places an entry in an uncorrectable slot.

The scrubber reads one set of every bank, and both default entries of the VRF
with the same number as the set, once per tick. Ticks come every SCRUB_RATE
cycles, and the sets are read in order, wrapping after the last. A tick that
cannot be served at once is owed, and owed reads are issued as soon as wtn_ecc
has maintenance slots, one read per transaction. Up to 15 ticks can be owed,
and a tick that arrives while 15 are owed is lost. An owed read goes ahead of
repair, but while rows wait for repair, scrub reads and repairs take turns, so
scrub never adds more than one read per repaired row to the repair time.

A pass over every set therefore takes exactly 2^SET_BITS ticks, which is
SCRUB_RATE x 2^SET_BITS cycles (1,048,576 cycles or 3.3 ms at the reset rate
of 256 and 4,096 sets), and each read is issued at most 15 x SCRUB_RATE
cycles after its tick. COUNTER SCRUB_PASSES counts the read of the last set,
so successive counts are SCRUB_RATE x 2^SET_BITS cycles apart, give or take
15 x SCRUB_RATE cycles, and exactly that far apart on average. This holds at
any search and maintenance load for SCRUB_RATE of 256 or more. At lower rates
it holds while the maintenance load leaves the scrubber one slot per
SCRUB_RATE cycles on average, and ticks beyond 15 owed are lost otherwise.
A clearing or init sweep rewrites every row, so it clears the owed count and
no tick is owed while it runs. Writing SCRUB_RATE to 0 stops the ticks and
clears the owed count, and a new nonzero rate gives its first tick at once.

Hard faults
~~~~~~~~~~~

A slot with a stuck bit reads wrong after every write: one stuck bit reads as
a single-bit error and two as a double-bit error. A stuck bit that agrees with
the written data reads clean until data that disagrees is written. Every read
of a stuck slot is treated like a read that found a fresh error, so the rules
above still hold. A search gets corrected data or ignores the slot, and sets
the error flag either way. No request waits on a stuck slot, and every command
keeps its stated bound.

=============== ===========================================================
Requester       What it does with a stuck slot
=============== ===========================================================
search, scrub   reports the row like any error; one stuck bit is reported
                again at every read after its repair
repair          one stuck bit: rewrites the row once, then lists the slot
                as stuck (see Stuck slots); two: enters the slot in the
                fault queue and the known-poison list, after which its
                reports are ignored
INSERT, walk    a slot with one stuck bit that decodes as empty is free and
                takes an entry, which then reads back corrected; a victim
                with one stuck bit moves with its corrected data; a slot that
                reads uncorrectable is never free and never moved
DELETE, MODIFY  find and rewrite an entry with one stuck bit as usual; an
                entry on an uncorrectable slot does not match and counts as
                absent; each bank is written at most once per copy
FLUSH_VRF       writes each bank at most once per set and checks the row with
                its next read of the set; a way that it wrote with fresh
                check bits and that reads back with an error, or still as a
                valid entry, goes to the fault queue and the known-poison list
=============== ===========================================================

A flip that lands in a rewritten row between a flush's write and its check
read (the flush's next transaction, up to 4,728 cycles later, 760 at the
reduced size) is taken for a stuck bit.

Three or more stuck bits in one slot are beyond what the code can detect, and
a slot that takes no write at all reads back clean with what it held. The
flush check still finds such a slot when it reads back valid after being
cleared, and enters it in the fault queue, and every command keeps its bound.
Searches, however, can still match the entry it holds, without the error
flag.

An entry written over a stuck slot that then reads uncorrectable (a walk
moving a victim onto two stuck bits that agreed with the empty slot, for
example) is lost as after any double-bit error. Searches that read it set the
error flag, and repair enters the slot in the fault queue.

Stuck slots
~~~~~~~~~~~

A single stuck bit reads as a correctable error after every write, so
without a rule of its own it would be rewritten after every report and keep
repair busy for as long as searches read its row. Repair therefore remembers
the slots it has corrected. Each repair queue (every bank, and the default
table) keeps its last RECENT_DEPTH = 2 corrected slots, each with its
syndrome, which names the bit that was wrong. The oldest is replaced first.

A report of a remembered slot is a repeat when all of these hold:

- its read was made after the repair's write (a read in the cycle after the
  write counts, and a search that read the row before the write but reports
  after it does not);
- it names the same bit as the repair did;
- no update was written to the slot in between.

An update is any write that gives the slot fresh check bits other than
repair's own: a command's write of the row, WRITE_SLOT, a walk's move, a
flush, a clearing or init sweep, and for a default entry a DEF_CMD write, a /0
command or a flush. A correctable report that is not a repeat (another bit,
say) is a fresh flip and is repaired as usual.

A repeat makes the slot stuck. The slot is entered in the fault queue with
kind STUCK and, once the fault queue has taken it, in the stuck list of its
repair queue, which holds STUCK_DEPTH = 2 slots (34 at full size, 6 at the
reduced size) apart from the known-poison list. A slot that is still waiting
in the fault queue from an earlier entry counts as taken, so it is listed
without a second entry. COUNTER STUCK counts the slots listed, so it can
exceed the STUCK entries that software pops. From then on a report of a listed slot that names its listed
bit is ignored, in the same way as a report of a known-poison slot. Repair
still rewrites the slot with the rest of its row when it repairs another
error there, and it leaves the slot listed. Any other error in a listed slot
(another bit, or an uncorrectable word) is handled as usual, so a second
fault there is still repaired within 4,096 cycles or reported. Searches still
get corrected data and the error flag from a listed slot. An update removes
the slot from the stuck list and from the remembered slots.

Repair remembers a slot for the stuck window, STUCK_WINDOW cycles from the
repair's write (4,096 at the full and pnr sizes, 512 at the reduced size).
Every remembered slot ages on one tick shared by all repair queues, which
comes every STUCK_WINDOW / 8 cycles. A slot starts to age once the reports
of reads made up to the write have arrived, and it is forgotten on the eighth
tick after that. So a report of a read made at most 7/8 of the window after
the write (3,584 cycles, 448 at the reduced size) is judged by the rule
above, and a report of a read made more than STUCK_WINDOW cycles after it is
a fresh flip and is repaired as usual. Between the two, either outcome is
allowed, because it depends on where the tick falls. A slot that is waiting
for the fault queue does not age, and the stuck list does not expire: a
listed slot leaves the list only on an update.

A stuck bit in a row that is read at least once every 3,584 cycles (any hot
row) therefore costs exactly one repair and one fault-queue entry of kind
STUCK, provided its repair queue corrects fewer than two other slots between
that repair and the next read of the slot. Otherwise its memory of the
repair is gone and the next report costs one more repair. A stuck bit that
is read less often costs one repair per read, and at most one repair every
3,584 cycles (448 at the reduced size), since a read within that time would
list it. A repair takes two maintenance cycles, so such a slot takes at most
0.06% of the cycles (0.45% at the reduced size). When the fault queue is
full or the stuck list of the slot's queue already holds two slots, a repeat
is repaired like a fresh flip, once per report as for any error, and
FAULT_STAT counts the loss. A stuck row then holds one place in its repair
queue and the queues are served in turn, so every other row keeps its
4,096-cycle bound, and commands keep the flood figures of Commands.

Repair cannot tell a stuck bit from a fresh flip of the same bit. A second
flip of the bit it has just corrected, read within 3,584 cycles of the
repair's write, is taken for a stuck bit. The slot then keeps the flipped
bit, reads corrected with the error flag, and is in the fault queue until
software rewrites it (WRITE_SLOT) or an update does. A second flip of that
bit read more than STUCK_WINDOW cycles after the write is repaired in place
like any other flip.

Where requests meet
-------------------

Requests that meet on one register, one row or one queue have these outcomes.
Register accesses that meet each other or an event of the block are given
under Registers (Access timing), and enable and disable under Classes (Enable
and idle).

================================== =================================================
Requests                           Outcome
================================== =================================================
search and a write of its row or   decided by cycle order; the search sees the
default entry                      row or entry before or after the write, never
                                   a mix
DEF_CMD write and a /0 command or  both use maintenance cycles; for each default
FLUSH_VRF of the same VRF          entry the order is free and each write is
                                   applied whole
two s_axil default accesses        the second is refused (SLVERR) while the first
                                   is busy
DEF_ADDR or DEF_DATA write while   refused (SLVERR), the access keeps the values
DEF_STATUS.busy is 1               DEF_CMD started it with
class write while enabled or busy  refused with SLVERR
repair and a command on one row    never interleaved; each finishes its
                                   read-modify-write before the other starts
repair and DEF_CMD on one entry    never interleaved; repair reads and writes back
                                   in one transaction, so it never writes back an
                                   entry that DEF_CMD replaced in between
================================== =================================================

ACL classification
------------------

This section specifies ACL classification for version 1.1. The present RTL
has all of it except two parts, and VERSION reads 0x00010000 until both are
in. ACL_INSERT has no displacement walk yet, so a rule that finds no free set
in its class goes to the ACL overflow store at once, and every well-formed
FLUSH_ACL completes BAD_COMMAND, also while the engine is disabled. Both are
listed in the known issues.

An ACL rule matches packets on family, ACL table, destination prefix, source
prefix, protocol and the two L4 ports, and carries a priority and a result.
Rules are held in banks owned by ACL classes, beside the route classes of
Classes, and in a small ACL overflow store. Every search makes both lookups in
its one slot. Banks of route classes are read with the route key and banks of
ACL classes with the ACL key, so a packet costs one search, the latency stays
12 cycles and the acceptance figures of Searches hold unchanged. Each ACL
class gathers rule shapes that fix the same bits. A rule's set in a bank is a
hash of those bits, and the bits that a rule leaves open are compared through
its stored lengths and specs, as a route's tag is.

Version 1.1 changes these statements of the sections above: ``error`` of a
result covers route banks, the overflow store and the default table only; the
opcode table gains opcodes 7 to 10 below, and the location beat's bit 62
selects the ACL overflow store when bit 63 is set; FLUSH_VRF reads and clears
only the banks of route classes; BANK_OWNER.class is four bits wide; VERSION
reads 0x00010001; WRITE_SLOT of an ACL overflow entry takes 9 beats and
READ_SLOT of one completes with 8; STATUS gains acl_density_warn and COUNTER
gains rows 16 and 17; and the first enable after a write of any class
register also empties the ACL overflow store. Where this section and an earlier one
differ, this section holds for version 1.1.

ACL parameters
~~~~~~~~~~~~~~

=============== ====== ======= ===== ==========================================
Parameter       Full   Reduced pnr   Meaning
=============== ====== ======= ===== ==========================================
ACL_ID_BITS     8      2       8     table id width, at most 8
RANGE_CHECKERS  16     2       16    range checkers in each of the two pools,
                                     at most 32
ACL_OVF_DEPTH   32     4       4     ACL overflow store entries
=============== ====== ======= ===== ==========================================

The other parameters are those of the Sizes table. At every size a priority
has 16 bits, a result has NH_BITS bits (ACL_RESULT_BITS), a protocol 8 bits
and a port 16 bits. There are four ACL classes.

Search and result
~~~~~~~~~~~~~~~~~

``s_search`` and ``m_result`` gain these signals, sampled and driven with the
handshakes of Ports.

===================== ===== ============ ========================================
Signal                Dir   Width        Description
===================== ===== ============ ========================================
s_search_src_addr     in    V6_BITS      source address, left aligned like
                                         ``s_search_addr``
s_search_proto        in    8            IP protocol
s_search_sport        in    16           L4 source port
s_search_dport        in    16           L4 destination port
s_search_l4_valid     in    1            the ports are present (0 for a packet
                                         without them, such as a non-first
                                         fragment)
s_search_acl_id       in    ACL_ID_BITS  ACL table
m_result_acl_hit      out   1            a rule matched
m_result_acl_result   out   NH_BITS      result of the chosen rule
m_result_acl_priority out   16           priority of the chosen rule
m_result_acl_error    out   1            a memory error was seen in an ACL bank
===================== ===== ============ ========================================

============ ==================================================================
Field        Value
============ ==================================================================
acl_hit      1 when a rule of the search's family and table matches (see Rules)
acl_priority the largest priority among the matching rules (0 on a miss)
acl_result   the result of a matching rule with that priority (0 on a miss)
acl_error    1 when any slot of an ACL bank read by this search held a
             single-bit or double-bit error; corrected data was used and rules
             with an uncorrectable way were ignored
============ ==================================================================

The ACL lookup reads one set in every bank owned by an enabled ACL class of
the search's family, and every ACL overflow entry. The route lookup reads no
ACL bank, so hit, len, nh and error keep their meaning and error never reports
an ACL bank. The ACL overflow store is flops without check bits.

When several matching rules share the largest priority, acl_result may come
from any of them, and the testbench must accept each. Software should give
overlapping rules distinct priorities. On a miss the packet pipeline applies
its own default action for the table, so the closing deny ip any any of a list
is that default, not a rule.

The rules of Searches while disabled and of Consistency cover the ACL lookup
as well. A search accepted while STATUS.enabled is 0 returns acl_hit 0 and
acl_error 0 with zero result and priority. A search sees every ACL command
completed before it was accepted, and the one in flight either complete or not
started. An ACL command writes a rule with one row write or one ACL overflow
write, so a search never sees half of it (WRITE_SLOT is the exception, see
ACL slot access).

Rules
~~~~~

A rule is identified by its family, table, destination prefix and length,
source prefix and length, protocol spec, source port spec and destination port
spec. Its priority (16 bits) and result (NH_BITS bits) are data, rewritten by
ACL_MODIFY. Prefix bits beyond a length are ignored, and so is the value of a
spec of kind any. A spec has one of these kinds:

=============== ==== ==========================================================
Spec            Kind Matches
=============== ==== ==========================================================
protocol any    0    every search
protocol exact  1    a search whose protocol equals the value
port any        0    every search, whatever ``s_search_l4_valid``
port exact      1    a search with l4_valid 1 whose port equals the value
port range      2    a search with l4_valid 1 whose port lies in range checker
                     n of the spec's pool, n being the value
=============== ==== ==========================================================

A rule matches a search when all of these hold:

- the family and the table equal the search's family and ``s_search_acl_id``;
- the search's destination address equals the destination prefix on its first
  destination-length bits, and the source address the source prefix on its
  first source-length bits;
- the protocol spec matches ``s_search_proto``;
- the source port spec matches ``s_search_sport`` using the source pool, and
  the destination port spec matches ``s_search_dport`` using the destination
  pool.

A rule with a port spec other than any therefore never matches a search with
l4_valid 0. The engine does not look at the protocol to decide whether ports
exist, which is what l4_valid is for.

Range checkers
~~~~~~~~~~~~~~

There are two pools of RANGE_CHECKERS checkers, SRC_RANGE n for source ports
and DST_RANGE n for destination ports. Each checker is one 32-bit register
holding lo in bits 15 to 0 and hi in bits 31 to 16. A port p lies in the range
when lo <= p <= hi, so a checker with lo above hi matches no port, and neither
does the reset value 0x0000FFFF. A rule stores the checker number, not the
bounds, so one write moves the range of every rule that names the checker.

A checker can be written at any time, enabled or not, and one write changes
lo and hi together. With B the first cycle in which the write's response is
offered (see Access timing), a search accepted in cycle B or later sees the
new range and one accepted in cycle B - 4 or earlier the old range. A search
accepted in cycles B - 3 to B - 1 sees either the old or the new range. Every
search sees one whole range, lo and hi from the same write, so a search
accepted after the write response was received always sees the new range.

ACL classes
~~~~~~~~~~~

There are four ACL classes, 0 to 3, named 8 to 11 in BANK_OWNER. An ACL class
has a family, a destination length range [dst_min, dst_max], a source length
range [src_min, src_max] and three flags: exact_proto, exact_dport and
exact_sport. A rule meets exact_proto when its protocol spec is exact, and
exact_dport or exact_sport when that port spec is exact.

A rule is stored in a bank set in one of four shapes, given by its family and
lengths. An IPv6 rule that fits more than one shape takes the first.

======= ================== ============================== =====================
Type    Shape              Lengths                        Prefix bits stored
======= ================== ============================== =====================
1       IPv4               any                            V4_BITS of each
2       IPv6 short         both at most V6_BITS/2         V6_BITS/2 of each
3       IPv6 destination   source 0                       V6_BITS of the
                                                          destination
4       IPv6 source        destination 0                  V6_BITS of the source
======= ================== ============================== =====================

The class of a rule is the lowest-numbered enabled ACL class of its family
whose ranges hold both of its lengths and whose flags it meets. A rule with no
stored shape (an IPv6 rule with both lengths above 0 and one above
V6_BITS/2), or with no such class, has no class and is kept in the ACL
overflow store. ACL classes may overlap, because the lowest number decides.

The fixed material of a class is the table id, the first dst_min bits of the
destination prefix, the first src_min bits of the source prefix, the protocol
when exact_proto is set, the destination port when exact_dport is set and the
source port when exact_sport is set. Every rule of the class has all of it,
and so has every search that the rule matches. A rule fills a whole set, and
its candidate set in each bank of its class is H_b of its fixed material. So
rules that share all of their class's fixed material have the same candidates,
and at most as many of them as the class has banks are held in the banks. A
further one goes to the ACL overflow store. A class with only the table fixed
(both minimums 0, no flags) therefore holds at most four rules per table on
four banks.

Set function
~~~~~~~~~~~~

A class forms the material word X of a rule or a search, W = ACL_ID_BITS +
2 V6_BITS + 40 bits wide (304 at full size, 58 at the reduced size). Bit k of
X is counted from its least significant end. From the most significant end, X
holds:

=============== =========== ===================================================
Field           Width       Contents
=============== =========== ===================================================
table           ACL_ID_BITS table id
destination     V6_BITS     destination address or prefix, left aligned, bits
                            from position dst_min on set to 0
source          V6_BITS     source address or prefix, likewise from src_min on
protocol        8           protocol when exact_proto is set, else 0
dport           16          destination port when exact_dport is set, else 0
sport           16          source port when exact_sport is set, else 0
=============== =========== ===================================================

A search forms X from its own fields for each ACL class of its family, using
its ports as given whatever l4_valid. The set of X in bank b is H_b(X) = A_b X
over GF(2), with no index field added:

* bit j of the set is the XOR of the bits k of X for which bit k of row j of
  the SET_BITS x W matrix A_b is 1;
* bit k of row j of A_b is bit 0 of mix32(0x62000000 + 65536 b + 1024 j + k),
  with mix32 the finalizer of Classes.

The reduced size uses the first SET_BITS rows of the same matrices, and its
own W. Because every bit of a rule is stored, its set in any other bank of its
class is computed again from the stored rule, and no inverse is needed.

As an example, take table 3 and an IPv4 class with dst_min = 24, src_min = 0 and
every flag clear. The rule with destination 198.51.100.0/24, any source,
protocol 6 and destination port 22 (priority 100, result 7) has
X = 3 * 2^296 + 0xC63364 * 2^272, which is 0x03C63364 followed by 68 zero hex
digits. Its protocol and port are left out of X because the class does not
require them. Row 0 of A_0 is the 304-bit value below, and bit 0 of it is 1
because mix32(0x62000000) = 0x1F9ECD4D is odd, while bit 1 is 0 because
mix32(0x62000001) = 0x1F1FC94E is even.

.. code-block:: text

   A_0 row 0  0x12F24E8EAB5071EB724DAB0F2668E816212BAFC8E0E31C0471F54AFCC14615414656FCC825D9
   A_1 row 0  0xE752CDEF978BA1392DFF2B2F26AFD5021C4E536AD658E49CE837E80D81731C94699843C945C6

X has 13 bits set, bits 274, 277, 278, 280, 281, 284, 285, 289, 290, 294 and
295 from the destination and bits 296 and 297 from the table id. Row 0 of A_0
is 1 at six of them (274, 281, 289, 294, 295 and 297), so bit 0 of the set in
bank 0 is 0. The rule is placed at set 0xD6C of bank 0 or set 0x9E0 of bank 1
when those banks belong to the class. A rule of table 3 in a class that fixes
only the table id has X = 3 * 2^296 and is placed at set 0x9CB in bank 0.

Rule layout
~~~~~~~~~~~

Slot types are read in the context of the bank's owner class. In a bank owned
by an ACL class a rule fills a set, and every one of its ways holds valid 1
and the type of the rule's shape (1 to 4 above). Its payload is the
concatenation of slot bits 59 to 0 of its ways, way 0 first (most
significant), so it has WAYS x 60 bits: 240 at full size and 120 at the
reduced size. Every bit of the rule is stored. The fields, from the most
significant payload bit down, are:

============== ========= =========== ==========================================
Field          Offset    Width       Contents
============== ========= =========== ==========================================
table          0         8           table id, upper bits 0
dst_len        8         8           destination length
src_len        16        8           source length
protocol       24        8           value, 0 for kind any
proto_kind     32        2           0 any, 1 exact
dport_kind     34        2           0 any, 1 exact, 2 range
sport_kind     36        2           0 any, 1 exact, 2 range
dport          38        16          port or checker number, 0 for kind any
sport          54        16          port or checker number, 0 for kind any
priority       70        16
result         86        NH_BITS
prefixes       86 +      see below   by shape, bits beyond each length 0
               NH_BITS
============== ========= =========== ==========================================

The offset of a field is the position of its first bit counted from the most
significant payload bit. The prefix field holds, for type 1, the destination
and then the source prefix (V4_BITS each), for type 2 the first V6_BITS/2 bits
of the destination and then of the source prefix, for type 3 the destination
prefix and for type 4 the source prefix. The rest of the payload is 0. Each
shape fits the payload at both sizes:

=================================== ============= ==============
Bits used                           Full          Reduced
=================================== ============= ==============
fields above the prefixes           106           90
type 1, IPv4                        170 of 240    106 of 120
type 2, IPv6 short                  234 of 240    98 of 120
type 3 or 4, IPv6 with one side any 234 of 240    98 of 120
=================================== ============= ==============

A set of an ACL bank is free when every way has valid 0 and none holds an
uncorrectable error. It holds a rule when every way is valid and all ways
carry the same type from 1 to 4, the family being IPv4 for type 1 and IPv6
otherwise. Any other contents, which only WRITE_SLOT or a memory error can
make, are neither a rule nor free, and the insert never places a rule there or
moves it. Nor does it move a rule whose own fields give it a class other than
the bank's owner, or a rule held in a set that is not one of its own candidate
sets (again only WRITE_SLOT can store one).

Searches compare a stored rule as it stands, so a rule written by WRITE_SLOT
is matched as follows. The family that its type gives must equal the
search's family, the 8-bit table field is compared with the search's table
id, and each prefix on its first min(length, stored width) bits, the
side that type 3 or 4 leaves out matching every address. A kind code not
listed for its spec, or a range spec whose checker number is RANGE_CHECKERS or
more, matches nothing. The class's ranges and flags are not checked. ACL
commands find a stored rule only when its type, its fields from table to sport
and its prefix field equal what ACL_INSERT would store for the command's
rule.

ACL commands
~~~~~~~~~~~~

An ACL command is a packet on ``s_cmd`` like a route command, executed in the
same order and one at a time with the route commands, and answered with the
same completion header. Its header beat is that of Header beat, with the table
id in bits 47 to 32 in place of the VRF and bits 55 to 48 ignored. A table id
of 2^ACL_ID_BITS or more is a BAD_COMMAND. The header is followed by the
destination address beats and the source address beats, laid out as the
address beats of a route command (one each for IPv4, two each for IPv6), then
the rule beat and the data beat.

======== ============ ============================== ============ ============
Opcode   Name         Beats after the header         IPv4 length  IPv6 length
======== ============ ============================== ============ ============
7        ACL_INSERT   destination, source, rule,     5            7
                      data
8        ACL_DELETE   destination, source, rule      4            6
9        ACL_MODIFY   destination, source, rule,     5            7
                      data
10       FLUSH_ACL    none (family ignored)          1            1
======== ============ ============================== ============ ============

Rule beat:

======== ============ ===========================================================
Bits     Field        Meaning
======== ============ ===========================================================
63:56    dst_len      destination length
55:48    src_len      source length
47:40    protocol     protocol value
37:36    proto_kind   0 any, 1 exact
35:34    dport_kind   0 any, 1 exact, 2 range
33:32    sport_kind   0 any, 1 exact, 2 range
31:16    dport        destination port, or checker number for kind range
15:0     sport        source port, or checker number for kind range
======== ============ ===========================================================

Bits 39 and 38 are ignored. The data beat holds the priority in bits 63 to 48
and the result in bits NH_BITS-1 to 0, and its other bits are ignored.

Malformed ACL packets. Besides the cases of Malformed packets (an unknown
opcode, a tlast before the last beat or missing on it), an ACL packet is
malformed when a length is above V4_BITS (IPv4) or V6_BITS (IPv6), the table
id is 2^ACL_ID_BITS or more, proto_kind is 2 or 3, a port kind is 3, or a range
spec's checker number is RANGE_CHECKERS or more. The value of a spec of kind
any is not checked. A malformed packet changes nothing and completes
BAD_COMMAND.

============ ==================================================================
Status       Meaning for an ACL command
============ ==================================================================
OK           done
EXISTS       ACL_INSERT of a rule whose identity is present; nothing changed,
             and the stored priority and result are kept
NOT_FOUND    ACL_DELETE or ACL_MODIFY of a rule not present
FULL         ACL_INSERT found no room in its class, or the rule has no class,
             and the ACL overflow store is full; nothing was added, removed or
             moved
BAD_COMMAND  malformed packet, nothing changed
DISABLED     well-formed command decided while STATUS.enabled is 0
============ ==================================================================

ACL_INSERT adds the rule with its priority and result. It reads the rule's
candidate sets and the ACL overflow store, and completes EXISTS when either
holds the identity. A rule with a class is placed in a free candidate set.
When none is free, the engine looks for room by moving at most two rules of
the class: a rule in a candidate set to a free candidate set of its own in
another bank, or that rule to the set of a second rule that moves on to a free
set of its own. It takes the candidate sets one bank at a time, and for each
examines the rule held there and then, if that rule has no free set, the rules
in that rule's other candidate sets, before going on to the next bank. It
reads the candidate sets of at most 15 rules, and never moves a rule with an
uncorrectable way. Each
moved rule is written to its new set before its old set is rewritten, the
deepest first, so searches find it throughout. A search that finds no room
changes nothing, and the rule then goes to the ACL overflow store, as a rule
with no class does at once. ACL_INSERT completes FULL only when the rule needs
the ACL overflow store and that is full. Which free candidate set a rule is
placed in, and which rules an insert moves, are not specified, so the
testbench must not depend on either.

ACL_DELETE removes the rule from every candidate set and ACL overflow entry
that holds its identity, and ACL_MODIFY rewrites the priority and result
there. Both complete NOT_FOUND when there is none. A rule with an
uncorrectable way counts as absent.

FLUSH_ACL removes every rule of the header's table, in both families, from the
ACL banks and the ACL overflow store. It compares the whole 8-bit table field
of a stored rule, whose bits above ACL_ID_BITS an ACL command always stores
as 0. Searches of that table return an ACL
miss (acl_hit 0, zero result and priority) from the first cycle in which the
flush is under way, and acl_error still reports the slots they read. The sweep
is that of FLUSH_VRF, made over the banks of ACL classes. In each set it reads
every ACL bank, empties one bank's set holding a rule of the table with a row
write, and reads the set again to check it and to find the next bank. Its
check reads enter bad ways in the fault queue as those of FLUSH_VRF do (see
Hard faults). A rule with an uncorrectable way is not recognized and is left
in place.

FLUSH_VRF skips the banks of ACL classes, and route commands never touch the
ACL overflow store. ACL commands never touch route banks, the overflow store
or the default table.

Bounds. A rule is a single copy that is never expanded, so ACL_INSERT makes
one insert-engine transaction of at most 19 maintenance cycles (16 reads and 3
writes for two moves, or 16 reads and the ACL overflow write), and ACL_DELETE
and ACL_MODIFY make one delete-engine transaction, as route commands of one
copy do. No ACL transaction is longer than the route transactions of the same
engine, so the requester waits of Command semantics hold with ACL commands in
the mix. The bounds are therefore the engine's wait plus 16 cycles for each
maintenance cycle, as there, so ACL_DELETE and ACL_MODIFY have those of route
commands with n = 1 and ACL_INSERT that of its one transaction. FLUSH_ACL is 2^SET_BITS + n + 3 transactions, n being the ACL bank
rows holding rules of the table when it starts and the three being the raising
and dropping of the flush register and the ACL overflow flush. Under the
conditions of Command semantics (accepted while ``m_cpl_tready`` is high and no
earlier command is queued or running), the completion is offered within these
numbers of cycles of the beat with tlast:

=============================================== ====================== ====================
ACL command                                     Full                   Reduced
=============================================== ====================== ====================
ACL_INSERT                                      5,247                  831
ACL_DELETE or ACL_MODIFY, rule stored once      4,776                  808
ACL_DELETE or ACL_MODIFY, rule repeated by      5,256                  840
WRITE_SLOT
FLUSH_ACL, one set with k banks holding the     4,728 (k + 1)          760 (k + 1)
table, from the request of its first read to
its last operation
FLUSH_ACL, whole command                        4,728 (4,099 + n) + 48 760 (11 + n) + 48
FLUSH_ACL, every row of 16 ACL banks (2 at the  329,234,328            20,568
reduced size) holding the table
=============================================== ====================== ====================

ACL slot access
~~~~~~~~~~~~~~~

READ_SLOT and WRITE_SLOT reach a slot of an ACL bank as any bank slot (space
0), one 64-bit way at a time. A rule written by WRITE_SLOT therefore takes
WAYS commands, and searches in between see the set as its ways then stand. The
ACL class's occupancy follows every write.

The ACL overflow store is a location space of its own. Its location beat has
bits 63 and 62 set and the entry in bits 47 to 16, and an entry of
ACL_OVF_DEPTH or more is a BAD_COMMAND. Bit 62 is ignored when bit 63 is 0.
An ACL overflow entry is seven beats:

====== =====================================================================
Beat   Contents
====== =====================================================================
A      [63] valid, [62] family, [47:32] table id; other bits read 0 and
       are ignored on write
B, C   destination prefix, V6_BITS left aligned as in a command's IPv6
       address beats (an IPv4 prefix in bits 63 to 32 of B)
D, E   source prefix, likewise
F      rule beat
G      data beat
====== =====================================================================

A successful READ_SLOT of an ACL overflow entry completes with the header and
beats A to G (8 beats), and WRITE_SLOT of one takes the header, the location
and beats A to G (9 beats). WRITE_SLOT checks beats A and F as ACL_INSERT
checks its header and rule beat, completing BAD_COMMAND otherwise, and stores
the entry as ACL_INSERT would store the rule, with prefix bits beyond each
length and the values of specs of kind any set to 0. Bits of beats F and G
that no field uses read back 0. A written entry with valid 0 is empty, and
beats B to G are then not checked. The beats after A of an empty entry read
back undefined. A search accepted in the cycle in which WRITE_SLOT writes an
entry sees either the old or the new entry.
WRITE_SLOT does not look for the identity elsewhere, so it can store a second
copy of a rule. ACL_INSERT then completes EXISTS, and ACL_DELETE and
ACL_MODIFY act on every copy. ACL_OVF_COUNT follows every write. Reset empties
the ACL overflow store, and
the init sweep leaves every set of every bank free.

ACL registers
~~~~~~~~~~~~~

The ACL registers sit in offsets that version 1.0 leaves unmapped. STATUS
gains a field, COUNTER gains two rows and VERSION reads 1.1 once the feature
is complete.

=========== ================ ====== ============ ====================================
Offset      Name             Access Reset        Contents
=========== ================ ====== ============ ====================================
0x008       STATUS           RO     see text     [19:16] acl_density_warn, one bit
                                                 per ACL class
0x048       VERSION          RO     0x00010001   version 1.1
0x04C       ACL_OVF_COUNT    RO     0            valid ACL overflow entries
0x050       PARAM2           RO     config       [7:0] ACL_ID_BITS, [15:8]
                                                 RANGE_CHECKERS, [31:16] ACL_OVF_DEPTH
0x180+16a   ACL_CFG a        RW     0            [0] family, [1] exact_proto,
                                                 [2] exact_dport, [3] exact_sport,
                                                 [31] enabled
0x184+16a   ACL_OCC a        RO     0            valid slots in the banks of ACL
                                                 class a
0x188+16a   ACL_LEN a        RW     0            [7:0] dst_min, [15:8] dst_max,
                                                 [23:16] src_min, [31:24] src_max
0x200+4b    BANK_OWNER b     RW     0            [3:0] class, 8 to 11 being ACL
                                                 classes 0 to 3, [31] owned
0x340       COUNTER 16       RO     0            ACL_HITS
0x344       COUNTER 17       RO     0            ACL_ERR_RESULTS
0x400+4n    SRC_RANGE n      RW     0x0000FFFF   [15:0] lo, [31:16] hi
0x480+4n    DST_RANGE n      RW     0x0000FFFF   [15:0] lo, [31:16] hi
=========== ================ ====== ============ ====================================

Here a runs from 0 to 3, so ACL class a is at the offset that class 8 + a
would have in the CLASS_CFG rows, and n runs from 0 to RANGE_CHECKERS - 1.
The offsets of checkers n = RANGE_CHECKERS and above are unmapped. ACL_CFG,
ACL_LEN and BANK_OWNER are class registers under Changing the layout, beside
CLASS_CFG. A write to one is refused unless CTRL.enable is 0 and STATUS.idle is
1. The first enable after a write of any class register, route or ACL, clears
every bank, the overflow store and the ACL overflow store and zeroes every
occupancy counter, ACL_OCC and ACL_OVF_COUNT. The range checkers are not class registers. The counters
follow the rules of Counters.

=== ================ ====================================================
n   Counter          Counts
=== ================ ====================================================
16  ACL_HITS         results with acl_hit set
17  ACL_ERR_RESULTS  results with acl_error set
=== ================ ====================================================

ERR_RESULTS counts results with error set, which covers route banks, the
overflow store and the default table, never ACL banks. The
other counters count ACL traffic as route traffic: CMD_* the completions
of ACL commands by status, MAINT_CMD their maintenance cycles, and CORRECTED,
UNCORRECTABLE, DROPPED, REPAIRS and STUCK the slots of ACL banks.

Enable check. Besides the checks of Classes, the enable check fails when, for
an enabled ACL class, dst_min is above dst_max or src_min above src_max,
dst_max or src_max is above the family's width (V4_BITS or V6_BITS), the class
owns no bank or more than four, or the class is IPv6 and its ranges admit no
stored shape (dst_min and src_min both above 0 and one of them above
V6_BITS/2). It also fails when an owned bank names class 12 to 15 or a
disabled ACL class. The limit of four banks comes from the insert, which keeps
the rows of one rule's candidate sets and of one resident rule's sets while it
looks for room. A failed check leaves
the engine disabled and sets STATUS.config_error.

Density. In a fill of one ACL class of four banks that starts with the ACL
overflow store empty, so that the store holds only this class's spills when it
is full, the first ACL_INSERT that completes FULL comes at or above 85% of the
class's slots, for rules whose fixed material is drawn uniformly from at least
2^(SET_BITS + 8) values. A store already full of other rules leaves the class
no spills, and the first FULL can then come near 80%. An enabled ACL class owning fewer than four
banks is accepted and sets its bit in STATUS[19:16], with the timing of the
route classes' density_warn bits.

Example layout
~~~~~~~~~~~~~~

An edge router with many ACL tables and a modest route table could split its
16 banks as below. Rules are written source first, as in common router ACL
syntax, and the class order matters because a rule goes to the lowest class
that takes it.

====== ====================== ======================================== =========================
Banks  Class                  Setup                                    Fixed material
====== ====================== ======================================== =========================
0-1    route class 0          IPv4 /16 to /32, P = 24
2-3    route class 4          IPv6 /24 to /64, P = 32
4-7    ACL class 0 (8)        IPv4, destination /24 to /32, source     table, destination bits
                              /0 to /32                                0 to 23
8-9    ACL class 1 (9)        IPv4, destination /0 to /23, source /8   table, source bits
                              to /32                                   0 to 7
10-13  ACL class 2 (10)       IPv4, destination /0 to /32, source /0   table, protocol
                              to /32, exact_proto
14-15  ACL class 3 (11)       IPv6, destination /32 to /128, source    table, destination bits
                              /0 to /128                               0 to 31
====== ====================== ======================================== =========================

=================================================== ============================================
Rule                                                Held by
=================================================== ============================================
permit tcp any host A eq 22                         ACL class 0 (destination /32)
permit tcp any 192.0.2.0/24 range 6000 6010         ACL class 0, the range being a checker of
                                                    the destination pool
deny ip 10.0.0.0/8 any                              ACL class 1 (source /8, destination /0)
permit udp any any eq 53                            ACL class 2
permit icmp any any                                 ACL class 2
permit tcp any any range 6000 6010                  ACL class 2
IPv6 rule with both prefixes at /64 or shorter and  ACL class 3, type 2
the destination at /32 or longer
permit tcp any host 2001:db8::1 eq 22               ACL class 3, type 3
IPv6 rule with a source host and destination any    ACL overflow store (destination below /32)
deny ip any any at the end of a list                the table's default action, no rule
=================================================== ============================================

The sharing limit applies per class: class 0 holds at most four rules per
table and destination /24 in its banks, class 1 two per table and source /8,
class 2 four per table and protocol, and class 3 two per table and
destination /32. A table with permit udp any any lines for ports 53, 123, 161,
500 and 514, say, puts the fifth in the ACL overflow store. Where a list has
many such lines, a class with exact_proto and exact_dport numbered below class
2 spreads them by port. The 32 entries of the ACL overflow store are shared
by every table, so this layout fits lists in which few tables go past these
limits, and a list with five server lines in one /24 in each of many tables
needs a class that fixes the destination port too. Classes 1 and 3 own two
banks each and set their acl_density_warn bits. They suit lists with a few
source-prefix lines per table and at most two IPv6 rules per table in one
destination /32, well below the figure of a four-bank class. The IPv6 route class is below its three-bank minimum and sets its
density_warn bit, as Classes describes.

ACL memory errors
~~~~~~~~~~~~~~~~~

Each way of a rule is a slot with its own check bits, so Memory errors, Hard
faults and Stuck slots hold for ACL banks as written. Searches correct a
single-bit error and set acl_error on every search that reads the set before
repair, and repair corrects the slot in place within 4,096 cycles under the
same conditions. Scrub reads ACL banks like any bank, and the fault queue,
the known-poison list and the stuck lists take ACL slots like any slot. A rule
with an uncorrectable way is ignored by searches, which set acl_error, counts
as absent for ACL commands and FLUSH_ACL, and is never moved by an insert. Its
set is not free until WRITE_SLOT has written every way empty.

ACL requests that meet
~~~~~~~~~~~~~~~~~~~~~~

================================== =================================================
Requests                           Outcome
================================== =================================================
range checker write and a search   a search accepted in cycle B or later sees the
                                   new range, in B - 4 or earlier the old one, and
                                   in between either, never lo and hi of two writes
search and an ACL command on the   the search sees the rule before or after the
same rule                          command, never half of it; a rule moved by an
                                   insert is found throughout
two matching rules of equal        acl_priority is that priority and acl_result
priority                           the result of either rule
ACL command and route command      executed one at a time in arrival order, each
                                   completed before the next starts
FLUSH_ACL and a search of its      the search returns an ACL miss from the first
table                              cycle the flush is under way
FLUSH_VRF and rules                no effect on ACL banks or the ACL overflow store
================================== =================================================

Integration
-----------

The block is ``wtn_top``, written in Verilog-2005. ``rtl/wtn.f`` lists its
files in compile order and adds ``rtl`` as the include directory for
``wtn_defs.vh``. Every port belongs to the one clock, ``clk``, which runs at
320 MHz. ``rst_n`` is synchronous and active low, so it must be asserted and
released in step with ``clk``. The block has no reset synchronizer of its own.

Port timing
~~~~~~~~~~~

The block is constrained by ``syn/constraint.sdc`` with the port budgets
below, in ps after the rising edge of ``clk`` at the clock pins of the flops
behind each port. An input must be stable from its arrival time until 25 ps
after the next edge, and an output is valid from its ready time until 25 ps
after the next edge. The integrator's figures include the route between the
block's pins and the units inside it, and they leave nothing for skew between
the integrator's clock and the block's, which the integrator must take from
its own budget.

============================================= ============ ============
Ports                                         Input by     Output ready
============================================= ============ ============
``rst_n``                                     313
``s_search_valid``                            938
every other input                             1,406
``s_search_ready``, ``s_cmd_tready``,                      1,719
``m_result_valid``, and the ready and valid
outputs of s_axil
every other output                                         1,094
============================================= ============ ============

``rst_n`` reaches flops in every unit, so it is meant to come straight from
the integrator's reset synchronizer through a buffer tree.

SRAM macros
~~~~~~~~~~~

Every RAM of the block is an instance of ``wtn_ram_sp``. A RAM of at most
4,096 bits is always built from flip-flops. With ``WTN_ASAP7_MACROS`` defined,
each larger RAM is tiled from the ASAP7 fakeram7 macros that ``syn/config.mk``
names in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. Without the define every
RAM is a behavioural array, which is how the tests build the block.

================ ================= ========================================== =========
RAM              Depth x width     Macros                                     Instances
================ ================= ========================================== =========
bank row         2^SET_BITS x 288  fakeram7_256x256 and fakeram7_256x32 for   NUM_BANKS
                                   every 256 sets
default table    2^VRF_BITS x 27   fakeram7_64x28 for every 64 VRFs, with     2
                                   the top bit written 0 and never read
================ ================= ========================================== =========

The high address bits pick one group of macros, and only that group's chip
enable is raised. A registered one-hot select takes the group's read data in
the following cycle. The full configuration needs 544 macros (32 per bank and 16
per default table) and the pnr size 24. The tiling only knows these two
shapes, so a macro build needs WAYS = 4 and NH_BITS = 20. Any other RAM above
4,096 bits stops elaboration with the module name
``wtn_ram_sp_no_fakeram7_tiling``.

The platform has no simulation models for these macros, so ``dv/fakeram``
holds our behavioural models with the same ports. Each is one port with no
write mask. A read with ``ce_in`` high and ``we_in`` low updates ``rd_out`` at
the clock edge, ``rd_out`` holds otherwise, and the contents are random at time
zero. A simulation of the macro build compiles these files with the RTL, as
the ram_tiled test and the macro build of make lint do.

Sizes
~~~~~

The block is tested at the full and reduced configurations of the parameter
table above, and synthesized whole at a third size, the pnr size, for the
layout. Other parameter sets have not been tested. VRF_BITS must not exceed
SET_BITS, because the init sweep and the scrubber reach the default entries of
a VRF through the set of the same number, and elaboration stops otherwise.

======= =============================================== ===========================
Size    Parameters                                      Run by
======= =============================================== ===========================
full    the defaults                                    make lint, make elab,
                                                        make test, make synth
reduced NUM_BANKS=2 SET_BITS=3 WAYS=2 V4_BITS=8         make lint, make elab,
        V6_BITS=8 VRF_BITS=2 NH_BITS=4 OVF_DEPTH=4      make test, make formal
        REPAIR_DEPTH=2 ACL_ID_BITS=2 RANGE_CHECKERS=2
        ACL_OVF_DEPTH=4
pnr     NUM_BANKS=2 SET_BITS=9 VRF_BITS=9 OVF_DEPTH=16  make synth-pnr,
        ACL_OVF_DEPTH=4, the rest at full size          make pnr (unit by unit),
                                                        make gatesim
======= =============================================== ===========================

First runs
~~~~~~~~~~

An integrator should start with ``make lint``, ``make elab`` and ``make test``,
which CI runs on every change. make lint parses the design as Verilog-2005 with
Verilator and Icarus and checks it with Verilator ``-Wall`` and slang at the
full and reduced sizes and for the macro build. make elab reads the whole
design into Yosys and fails on a latch, a combinational loop, an undriven or
multiply driven net, or an initial value. ``make test TESTS_ONLY="regs"`` runs
one test, and the regs test is a quick check that ``sw/wtn_regs.h`` matches the
register map. The sign-off targets run outside CI and need ``FLOW_HOME`` set to
the OpenROAD flow scripts. make synth synthesizes and times the whole design at
full size and make synth-pnr the whole design at the pnr size. make pnr lays
out each unit alone at the pnr size, and make gatesim simulates the netlist of
make synth-pnr.
