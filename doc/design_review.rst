Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. DR1 to DR8 come from that
review and R1 to R6 from a second review of the plan. R7 to R12 come from a
review of the insert engine and its displacement walk, and R13 to R16 are
faults shown by the dense-fill results and the known-issues list. R17 to R20
come from a review of disabled searches and of slots with stuck bits, and DR9
from a review of the stuck-slot rule that fixes R20. R21 is a fault of the
gate-level simulation and R22 one of the layout constraints, shown by make
gatesim and make pnr. R29 is a fault of the stuck-slot rule with a bit that
flips again long after its repair. R30 and R31 are faults of the RTL and R32
one of the layout constraints, from a review of the sign-off. R33 to R35 are
faults of the route commands and R36 one of the command bounds, from a review
of the rule that DELETE and MODIFY reach every copy. DR10 to DR12 and R23 to
R28 belong to ACL classification, below. Each row gives the failing case, its
severity, the fix now in the specification, and the test or run that covers
it.

========= ======================================================= ======== ============================================= ======================
Case      Failing case                                            Severity Fix                                           Covered by
========= ======================================================= ======== ============================================= ======================
DR1       0.0.0.0/0 then ::/0 in VRF 5: a single default per VRF   high     one default entry per family and VRF, each    top_corner (both
          refuses or overwrites one, and an IPv6 search returns             with its own SECDED check bits, decoded in    defaults), top_ecc
          the IPv4 next hop. An unprotected default returns a               the search path                               (default flips)
          wrong next hop after a bit flip.
DR2       Flips in bank 5 sets 100 and 200. With one              high     per-bank repair queues of REPAIR_DEPTH rows   ecc, top_ecc,
          pending-repair entry per bank the second report is               without duplicates, with drops counted. The   top_flood (with
          dropped and waits for the scrubber.                              4,096-cycle bound holds while a queue has     commands)
                                                                           room
DR3       A double-bit error in a hot row is re-reported by every  high    a known-poison list, whose slots' reports are ecc, top_ecc, sched,
          search; repair outranks commands, which then starve.             ignored until a write-slot clears them        top_hard_churn_reduced
                                                                                                                         (command bounds)
DR4       Enable cleared during a long insert, a bank moved to     high    disable takes effect after the running         csr, top_mgmt
          another class, the old entries left in place.                    command, and class writes are taken only
                                                                           while disabled and idle. An enable after a
                                                                           change clears the banks and the overflow
                                                                           store
DR5       A four-way class on two banks, an IPv4 class on one,     high    minimum banks and fixed-tag bits per width,    csr (status
          or an empty fixed tag fills far below 85%.                       and a density warning bit per class            bits), top_fill_v4,
                                                                                                                          top_fill_v6s,
                                                                                                                          top_fill_v6l,
                                                                                                                          top_fill_vrf
DR6       An expansion failing on a late copy after a search      medium   superseded by R4: copies stay hidden behind   engines (rollbacks),
          matched an early one; removing copies before the                 the pending register until all are placed     engines_full (late
          overflow write makes the route vanish.                                                                         copy fails), top_corner
                                                                                                                         (expansion with the
                                                                                                                         overflow store full),
                                                                                                                         top_corner_reduced
                                                                                                                         (searches during a
                                                                                                                         late copy failure; not
                                                                                                                         written at full size)
DR7       Commands keep s_cmd full and the scrubber never gets a  medium   scrub ticks are owed and caught up, and the   ecc (scrub rate),
          slot.                                                            agents take turns with a bounded wait; churn  top_flood_scrub, sched,
                                                                           is measured with the scrubber at its reset    top_hard_churn_reduced
                                                                           rate                                          (scrub pace)
DR8       make pnr at two banks of 512 sets keeps the 128-entry    medium   the pnr size also reduces OVF_DEPTH to 16.    make synth-pnr,
          overflow store, past 40,000 cells.                                At 166,652 cells (make synth-pnr) it is       make synth-units-pnr,
                                                                            still past 40,000, so make pnr lays out each  make pnr (units),
                                                                            unit at the pnr size from the one config and  make gatesim
                                                                            SDC, and the whole netlist is simulated at
                                                                            gate level
DR9       A flip in a hot row is repaired in cycle t. Searches    high     a report counts only if its read came after   ecc_stuck (in-flight
          that read the row in t-2 and t-1 report after the                the repair write: slots are armed four        probes, second flip,
          repair, so a naive "reported again after repair" rule            cycles after the write passes cycle 3; a      full list), top_stuck
          lists a clean slot as stuck. A second flip in another            repeat must name the repaired bit by its
          bit of a recently repaired slot is taken for stuck and           syndrome, so another bit is repaired as a
          never repaired. Stuck slots fill the known-poison list.          fresh flip; stuck slots have lists of their
                                                                           own and never enter the known-poison list
R1        VRF 7's default row shares check bits between families.  high     separate check bits and RAMs per family, so   top_ecc (default
          An IPv6 flip is never repaired, a second flip makes the           a write of one family never touches the       flips, an IPv4 write
          row uncorrectable, and rewriting the IPv4 half hides              other; default entries are repaired,          beside a bad IPv6
          the IPv6 corruption under fresh check bits.                       scrubbed and reported like bank rows          entry)
R2        After disable and a class change, searches accepted      high    searches accepted while disabled return a     top_mgmt, csr (idle
          while disabled hit old entries under the new layout.             miss and read no bank, and STATUS.idle waits  with searches in the
                                                                           for the searches in the pipeline              pipeline)
R3        A full known-poison list lets one hot uncorrectable row  high    a list of 16 slots. While it or the fault      ecc
          take every forced slot and block write-slot too.                 queue is full, reports with only
                                                                           uncorrectable errors are ignored
R4        A /14 needing two copies is refused FULL at 0% class     high    the pending register hides the copies until   engines, top_corner
          occupancy because the overflow store is full and the             all are placed, and a failed insert removes   (expansion with the
          plan reserved an overflow entry first.                           them unseen. No overflow entry is reserved    overflow store full)
R5        Twelve rotations for sixteen banks: banks 0 and 12      high     superseded by R13: every bank has its own     key (distinct
          share a hash, and a class on them fills near 50%.                GF(2) matrix of the fold, 16 distinct         functions)
                                                                           functions
R6        A double-bit error found while the fault queue is full   medium   a slot enters the poison list only once the   ecc
          goes on the poison list unreported and is never                   fault queue has taken it; while the queue is
          reported again.                                                   full such reports are ignored and counted
R7        A /22 with four copies is committed; inserting it again  high     superseded by R35: every copy is read before  top_walk_exists,
          raises the pending register before the EXISTS check,              the pending register is raised                engines
          so searches of the committed route miss it until the
          register drops.
R8        Copy 0 of a resident /22 is lost to a double-bit error.  medium   every copy is read before anything is         engines (late_exists,
          Inserting the /22 again finds no match at copy 0 and              written, and a find ends the insert EXISTS    lost_copies),
          places copies 1 to 3 a second time; a later rollback              (see R35)                                     top_copies_exists_poison
          can remove the old copies too.
R9        A 256-copy route whose last copy fails after every       medium   the bound is stated as 20n per route, plus    engines (slots per
          earlier copy walked 8 deep needs 20n - 7 slots, above             n reads for the check of a multi-copy route.  copy), top_walk_exists
          the stated 19n + 1, and a rollback in one transaction             Rollback, delete and modify run one copy per
          would hold the grant past the repair bound.                       transaction, so no transaction passes 19
                                                                            slots
R10       An uncorrectable way with its valid bit clear could be   low      a position with an uncorrectable way is       engines (error_rows),
          taken as free, so an insert would re-encode a poisoned            neither free nor a victim                     top_walk_ecc
          slot.
R11       The enable of a search was read at issue and again in   low      in the specification the enable is taken when top_mgmt, csr
          cycle 3, and the disable rules of the two documents              the search is accepted (the RTL already
          disagreed.                                                       forced the miss on either). STATUS.enabled
                                                                           drops at once, and the running command
                                                                           completes
R12       "At least 15 cycles since the last maintenance slot"    low      wording: slots t and t + 16, never closer     top_lookup, top_churn,
          read literally allows slots at t and t + 15.                      (the scheduler already did this)              top_walk_depth3
R13       Three fixed-tag bits on three banks, or one IPv4 table  high     the fold is mixed by a per-bank GF(2) matrix  top_fill_v6s,
          in VRFs 0 to 63: rotations of one fold give the banks            instead of rotated, and still XORed with the  top_fill_vrf, key
          closely related candidate rows, and the dense fills              index, so an entry's index is recovered as
          reach their first FULL at 83% and 59% to 70%.                    set XOR H_b. The requirements name rotated
                                                                           tag bits, and a rotation is one such matrix
R14       A steady stream of new correctable errors keeps the     high     agents take turns; wtn_ecc's turn is up to    sched, sched_wait
          grant with wtn_ecc, which outranks every agent, and              2 x (NUM_BANKS + 1) x REPAIR_DEPTH            (proof), top_flood
          commands wait without bound.                                     transactions, the others' one each; every
                                                                           wait and command bound is stated
R15       One scrub read finds errors in both default entries of  medium   the default queue takes both reports in one   ecc, top_flood_defaults
          a VRF; the IPv6 report waits a whole scrub pass.                 cycle, IPv4 first
R16       Under heavy repair load scrub ticks are dropped, so a   medium   up to 15 ticks are owed and caught up;        ecc, top_flood_scrub
          pass takes longer than SCRUB_RATE x 2^SET_BITS.                  scrub and repair alternate
R17       A search accepted while disabled reads its family's     medium   the default table is read only by searches    top_hard_disabled_reduced
          default entry, so a flip there sets the error flag               accepted while enabled
          where the specification says error 0.
R18       FLUSH_VRF over a slot that does not take its write      high     each bank is written once per set behind the  engines (stuck-slot
          (three stuck bits, say) while another bank of the set            skip mask, the next read checks the row, bad  flush),
          also holds the VRF: the reread picks the same bank               ways go to the fault queue; k + 1             top_hard_flush_reduced,
          again and the command never completes. No bound was              transactions per set and the whole-flush      wtn_flush_chk
          stated.                                                          bound in the specification
R19       A correctable slot listed after a flush check is        low      repair writes listed ways raw and makes no    ecc (check fault)
          re-encoded by the next repair of its row, which drops            write when only listed ways are correctable
          it from the list, and its reports start again.
R20       A stuck bit in a row that searches hit is reported by   medium   each repair queue remembers its last two      ecc_stuck, top_stuck,
          every read after each repair, so repair rewrites it              corrected slots with their syndromes; a       ecc (check fault),
          once per report and commands fall back to their flood            report of the same bit read after the         top_hard_churn on
          figures. A verify read per repair would break the                repair write enters the fault queue (kind     three seeds and
          4,096-cycle bound.                                               STUCK) and a stuck list, and later reports    top_hard_churn_reduced
                                                                           of that bit are ignored until an update;
                                                                           no verify read
R21       tb_top_smoke on the pnr-size netlist in Verilator with  medium   none in the RTL: gate_smoke runs the netlist  make gatesim
          the platform's cell models returns tag 0003 where 0000           with Liberty-function cells, gate_rtl runs    (gate-rtl,
          is expected, at the right latency, while the RTL                 the RTL as synthesis reads it, and            gate-smoke,
          passes. Verilator runs the UDP flops as blocking                 gate_reset stays on the platform's models in  gate-reset)
          updates, so a flop fed straight from another flop takes          Icarus
          the new value on the same edge.
R22       make pnr on wtn_bank with every port timed from the     medium   each port's delays are taken from the clock   make pnr (wtn_bank,
          ideal clock edge. Once the clock tree is built the               pin of the first flop or macro behind it      wtn_cmd)
          macros' clock pins see up to 266 ps (BC) and 383 ps              (-reference_pin), so they follow the tree
          (WC) of latency, 629 macro inputs miss hold by up to             latency at both corners, as a neighbour on
          226 ps, and hold repair stops at its buffer limit                the same tree does; a virtual clock's latency
          (RSZ-0060), as it does in wtn_cmd.                               is one figure for both corners
R29       Flip bit b of slot (bank 3, set s, way 1) under         high     a remembered slot expires: it ages on a       ecc_stuck (window
          saturating searches; it is repaired. 100,000 cycles              shared tick every STUCK_WINDOW / 8 cycles and cases), top_ecc
          later, with no other error in bank 3, flip bit b                 is forgotten on the eighth, so a read more    (re-flip after the
          again. The remembered repair never expired, so the               than STUCK_WINDOW (4,096) cycles after the    window), top_flood and
          second flip was taken for a stuck bit: a STUCK entry,            write is a fresh flip and one within 3,584    top_flood_scrub on
          no repair, and the error flag on every later search              cycles a repeat; the stuck list itself does   three seeds, make
          of the row, against the 4,096-cycle figure.                      not expire                                    flood, top_stuck
R30       Hold rst_n low for one clock edge after power-up, then  medium   the stage-7 error counts of wtn_cmp are reset top_reset_edge_reduced
          poll STATUS until init_done. COUNTER CORRECTED and               with the report valid, and wtn_arb reports a  and top_reset_edge
          UNCORRECTABLE read 9 and 19, although no slot was                default-table error only for a table read in  (one-edge resets at
          read: the counts of wtn_cmp stage 7 had no reset and             stage 6; every other amount and event that    power-up and in
          held stage-6 flags from before the edge, which wtn_csr           reaches a counter, IRQ_STATUS, the fault      mid-traffic),
          added in the first cycle after it.                               queue or a repair queue has a reset valid     the power-up case on
                                                                                                                         seeds 2 to 16
                                                                                                                         (top_reset_edge_power_seed<n>
                                                                                                                         and its reduced runs),
                                                                                                                         cmp_reduced, cmp_full,
                                                                                                                         arb_reduced and
                                                                                                                         arb_full
R31       INSERT a /26, then WRITE_SLOT a                         high     the picker hands the delete engine            top_copies_reduced,
          second copy of its entry into a free                             the mask of every way whose exact             top_copies,
          way of the same row. MODIFY left the                             flag is set, and
          second copy's next hop as it was, and DELETE left it             the one row write clears or rewrites every    engines and
          valid, so a later search hit the deleted route.                  flagged entry                                 engines_full
R32       make pnr timed every unit port with a maximum delay of  medium   boundary budgets: a driver's maximum output   make budgets, make pnr
          a fifth of the period on each side. A path between two           delay and the receiver's maximum input delay
          units could use 2,500 ps in each layout, 5,000 ps in             add up to the period plus a margin for the
          all, and no output hold check could fail.                        wire and glue, by port class; outputs hold
                                                                           25 ps past the edge and inputs are taken to
                                                                           hold that long
R33       A route in VRF 1 is inserted and lands in the overflow  medium   OVF_UPDATE rewrites or empties every valid    top_copies_ovf_twice_*,
          store; WRITE_SLOT copies it into a second overflow               overflow entry that matches the route         top_copies_ovf_and_bank,
          entry. MODIFY rewrote only the lowest matching entry,            exactly, in one operation, and the count      ovf_reduced,
          and after DELETE the other stayed valid, OVF_COUNT               drops by the number emptied                   ovf_full, engines
          read 1 and searches hit the deleted route.
R34       Two IPv4 classes on different banks. WRITE_SLOT stores  medium   a copy is an exact match at a copy address's  top_copies_other_class_*,
          the entry that the other class would hold for a /24              row in any bank of an enabled class of the    engines
          in that class's bank, where searches hit it. MODIFY              family, so DELETE and MODIFY read and write
          and DELETE read only the banks of the route's own                every such bank, and INSERT counts it as
          class and left it.                                               present
R35       A two-copy route whose copy 0 WRITE_SLOT has            high     every copy is read, eight to a transaction,   top_copies_exists_lost,
          emptied, or a double-bit error has made unmatchable,             before the pending register is raised, and    top_copies_exists_poison,
          is inserted again. The pending register rose after               a find ends the insert EXISTS with nothing    top_copies_exists_group,
          copy 0's check, so the resident copy 1 was hidden                written                                       engines
          from about 90 searches while the insert rolled back
          and ended EXISTS.
R36       An expanded route that a copy's failure sent to the     low      the bound counts such a route as its number   top_flood (bound per
          overflow store is modified. DELETE and MODIFY still              of copies; n = 1 only for a route no class    command)
          read every copy's rows, 4,364 cycles at the reduced              covers, that needs more than 256 copies, or
          size against the 808 stated with n = 1.                          that goes to the default table
========= ======================================================= ======== ============================================= ======================

ACL classification
------------------

The plan of ACL classification for version 1.1 was reviewed before its RTL,
with DR10 to DR12 from the review of the plan and R23 to R27 from a review of
the specification that followed it. R28 comes from a model of the dense fill
run while the specification was written. The ACL lookup, the ACL registers,
ACL_INSERT without the move search, ACL_DELETE and ACL_MODIFY are built, and
the last column names the tests that check each fix on them. The move search,
FLUSH_ACL and the ACL figures are not built yet. Where a fix rests on one of
them, the row says that its test comes with that part, and the test plan
(section ACL classification) keeps the cases still to be written.

========= ======================================================= ======== ============================================= ==========================
Case      Failing case                                            Severity Fix                                           Covered by
========= ======================================================= ======== ============================================= ==========================
DR10      An ACL class on two banks filled with random rules. A   medium   four banks are the stated minimum for the     csr (one to three banks
          rule fills a set, so it has one candidate per bank,              density figure; a smaller class sets its bit  set the bit, four clear
          which stops near 50% at any walk depth.                          in STATUS[19:16]                              it), every top_acl run
                                                                                                                         (ACL classes 1 and 3 of
                                                                                                                         the example layout). The
                                                                                                                         dense fill on four banks
                                                                                                                         comes with the move search
                                                                                                                         and is not built yet
DR11      Common lines (deny ip 10.0.0.0/8 any, permit icmp any   medium   a rule stores every bit, and its set is a     top_acl and
          any, port ranges, IPv6 host rules) have no index                 per-bank matrix over the class's whole fixed  top_acl_reduced (the
          window, so they all share the ACL overflow store and a           material; the example layout gives each       common shapes in 48 and 4
          typical edge ACL completes FULL with the banks empty.            common shape a class                          tables, every status
                                                                                                                         within the model's
                                                                                                                         bounds), acl_hash (sets
                                                                                                                         against the independent
                                                                                                                         vectors), acl_key,
                                                                                                                         acl_class. No test checks
                                                                                                                         yet that the example
                                                                                                                         layout gives no FULL
DR12      Range checker 3 is moved from 1024-2047 to 6000-6100 in medium   two pools of checkers, each one 32-bit        top_acl_checker and
          two writes; between them it reads 1024-6100 and a                register written at once; searches accepted   top_acl_checker_reduced
          packet to port 3000 is matched by neither list.                  after the write response see the new range    (old or new range on every
                                                                                                                         result, never a mix),
                                                                                                                         top_acl_path and
                                                                                                                         top_acl_path_reduced, csr
                                                                                                                         (range_cfg changes whole
                                                                                                                         at B)
R23       A fill whose ACL overflow store is already full of      medium   the density figure is stated for a fill that  the ACL dense fill, which
          other rules reaches its first FULL near 80%, while one           starts with the store empty, with the full    comes with the move search
          that starts empty reaches 90%; the figure could be read          store's case stated beside it                 and is not built yet
          either way.
R24       An ACL class of eight banks: the first read returns     medium   the enable check limits an ACL class to four  csr (a class on five banks
          eight candidate rows and a resident rule's read seven,           banks, the number the insert's registers hold fails the enable check).
          more than the insert keeps.                                                                                    No top-level case yet
R25       A CLASS_CFG write alone, then an enable: the banks are  medium   the first enable after a write of any class   csr (a clear after a
          cleared but the ACL overflow store was not, so half of           register empties the ACL overflow store and   CLASS_CFG, ACL_CFG or
          a table survived.                                                zeroes ACL_OCC and ACL_OVF_COUNT              ACL_LEN write alone, none
                                                                                                                         after a checker write),
                                                                                                                         acl_ovf (OVF_CLEAR empties
                                                                                                                         the store). No top-level
                                                                                                                         case yet
R26       Five server lines in one /24 in each of many tables:    medium   the example layout states what it fits and    top_acl_ovf and
          the fifth of each table spills, and the 33rd table               which class to add for such lists             top_acl_ovf_reduced (one
          completes FULL with the banks nearly empty.                                                                    rule past the sharing
                                                                                                                         limit is FULL with the
                                                                                                                         store full and is then
                                                                                                                         placed in the store),
                                                                                                                         acl_ins
R27       The specification allowed two insert transactions for   low      one transaction of at most 19 maintenance     acl_ins (one transaction
          ACL_INSERT while the plan uses one, doubling its stated          cycles, and the bound that follows from it    of two operations), the
          bound, and described the move search breadth first.              (5,247 cycles at full size); the search is    engine checker in every
                                                                           described depth first                         top-level test (at most 19
                                                                                                                         operations a transaction).
                                                                                                                         The move search is not
                                                                                                                         built yet
R28       The walk of the route classes, run to depth 8 over a    medium   a search of every way to make room with at    not built yet: the move
          four-bank ACL class, reached the first FULL at 85.5% on          most two moves, reading the sets of at most   search, its cases and the
          average and 84.2% at worst, below 85% on 5 of 24 fills.          15 rules (90.7% on average, 89.6% at worst    dense fill
                                                                           over 96 fills in a model of the class)
========= ======================================================= ======== ============================================= ==========================
