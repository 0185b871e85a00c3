# Failing cases

Cases found by the top-level tests, reduced to stimulus, expected result and
result seen. A case whose test now passes is marked settled or no longer seen
and kept as a record of what was found.

## top_lookup: committed /20 route missed, default returned (no longer seen)

| | |
| --- | --- |
| Layout | IPv4 classes [8,19] P=19 on banks 0-1, [20,23] P=20 on banks 2-3, [24,24] P=24 on banks 4-5, [25,32] P=25 on banks 6-7; IPv6 [24,64] P=32 on banks 8-10, [65,128] P=65 on banks 11-14 |
| Stimulus | Defaults 0.0.0.0/0 in VRFs 0 and 2 (next hop 1000 + VRF), then IPv4 inserts from the length mix under 30% search load. The /20 route covering 23.22.221.238 in VRF 2 had completed OK before the search. |
| Search | VRF 2, IPv4 23.22.221.238, accepted at cycle 8649, no command on this route in flight |
| Expected | hit, len 20, next hop 55475 |
| Seen | hit, len 0, next hop 1002 (the VRF 2 default), error 0 |

This was seen once, on a build taken while wtn_key and wtn_arb were being
edited. The next build of the same test on seed 1 passed with every result
checked, so the case is kept only as a record.

## top_corner: multi-copy insert with the overflow store full completes OK (settled)

With the overflow store full, INSERT 9.9.0.0/20 in VRF 5 (16 copies in a P=24
class on empty banks) completes OK. The first design reserved an overflow entry
and answered FULL here. The specification now hides the copies behind the
pending register instead, so FULL means only that the class had no room and
the overflow store was full, and OK is the right answer.

## top_churn_reduced, top_lookup_reduced: existing multi-copy route hidden during an INSERT that ends EXISTS (no longer seen)

| | |
| --- | --- |
| Layout | Reduced configuration. IPv4 class [2,8] P=5 on banks 0 and 1 |
| Stimulus | VRF 2 0x00/4 (two copies of length 5) inserted with next hop 11, completed OK at cycle 75961. The same INSERT is sent again: first beat at cycle 76136, completion EXISTS at cycle 76185. |
| Search | VRF 2, address 0x03, accepted at cycle 76149 while the second INSERT runs |
| Expected | hit, len 4, next hop 11 (an INSERT that completes EXISTS changes nothing) |
| Seen | miss, error 0. The backdoor shows both copies in bank 0, sets 0 and 1, before and after. |

Every search miss in a 20,000-operation run of top_churn_reduced (11 of them)
has this shape, and top_lookup_reduced shows it for a four-copy IPv6 route
(VRF 0 0xc0/2, INSERT from cycle 63517 completing EXISTS at 63582, search of
0xec at 63572 returned the VRF default instead of the /2). The route is hidden
as if the pending register had been raised before the exact-match check.
Both tests pass on the design with the displacement walk, so the case is kept
only as a record.

## top_churn: FULL at 75% occupancy in a class that meets the density minimums (settled)

| | |
| --- | --- |
| Layout | Full configuration. IPv4 class [16,32] P=20 on banks 0 and 1 (8 fixed-tag bits) |
| Stimulus | Fill with the clustered length mix in VRFs 0 to 3 to CLASS_OCC 24586 of 32768 (75.0%), which already leaves 93 routes in the overflow store, then churn near 75% under saturating searches |
| Expected | OK for every INSERT below 85% occupancy, as the density figure of the interface specification requires |
| Seen | FULL for VRF 1 227.45.248.0/24 at cycle 508133 and for 107 more inserts in the 2,600 operations that follow, once the overflow store is full |

The design had no displacement walk then. With the walk the same fill
reaches 75.1% with the overflow store empty, and the churn sees no FULL.

## top_hard_churn: closing FLUSH_VRF still open after 400,000 cycles (settled)

| | |
| --- | --- |
| Layout | Full configuration. IPv4 [16,24] P=24 on banks 0-1, [25,32] P=25 on banks 2-3 (the hot class), IPv6 [24,64] P=32 on banks 4-6, [65,128] P=65 on banks 7-10 |
| Stimulus | Seed 1, `+top_hard +CASE=churn +OPS=100`. 633 routes loaded, 15 stuck slots (7 in error, 3 uncorrectable), scrub rate 256, then 100 commands one at a time under saturating searches (33,529 cycles), two more stuck slots in VRF 1 and FLUSH_VRF 1 sent at cycle 60,714 under the same searches |
| Expected | completion within 4,728 (4,101 + n) + 48 cycles of the last beat, as the interface specification states |
| Seen | no completion 400,000 cycles after the send, where the harness stops the run ("command tag 2df sent at 60714 never completed"); no assertion had fired, the flush checker's bound per set included |

The harness's limit on an open command is far below the stated flush bound,
so this shows a slow flush, not a broken bound. The run has to be repeated
with that limit following the bound before the flush's own time is known.
The harness's wait now follows the stated bounds of the open commands. With
that wait, the same stimulus passes: the flush completes OK in 1,137,058
cycles, within its bound of 20,188,608. Most of the maintenance cycles go to
repair, which a stuck default entry in error keeps busy. The test now runs
100 operations with a run limit of its own, so the case is settled as a slow
flush within its bound.

## top_hard_churn_seed2: closing FLUSH_VRF under an unbroken repair flood (settled)

| | |
| --- | --- |
| Layout | As in the case above |
| Stimulus | Seed 2, `+top_hard +CASE=churn +OPS=100`. 633 routes loaded, 15 stuck slots (7 in error, 3 uncorrectable), among them default entries of VRFs 0 and 1, scrub rate 256, then 100 commands one at a time under saturating searches and FLUSH_VRF 1 under the same searches |
| Expected | completion within 20,127,144 cycles of the last beat (4,728 (4,101 + n) + 48 with 156 rows holding VRF 1) |
| Seen | the 100 commands take 290,629 cycles (33,529 on seed 1), each within its bound; the flush was still open after 4,900,000 cycles when the run reached its 3,600 s limit, with no assertion fired and no check failed |

A stuck default entry in error is read by nearly every search of its VRF, so
it is reported again as soon as repair has rewritten it, and repair has work
in every one of its turns. The flush then gets about one transaction in each
of repair's full turns, which is the worst case its bound was built from.
A diagnostic run with counters added to copies of the checkers saw repair and
scrub take about 99% of the maintenance cycles and the sweep advance about 29
sets per 100,000 cycles, so the flush would end near 15 million cycles, some
hours of simulation. This is within the specification, but the run cannot
end within a wall-clock limit that `make regress` can afford.

The stuck-slot rule of the interface specification came after this run. A
stuck slot or default entry now costs one repair and is then listed as stuck,
so its reports no longer keep repair busy. In the `make regress` run on the
RTL of commit c03afdc the same case passed, its flush completing in 146,350
cycles.
