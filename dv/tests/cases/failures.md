# Failing cases

Cases found by the top-level tests, reduced to stimulus, expected result and
result seen. A case stays here until the test that found it passes.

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
class on empty banks) completes OK. The plan first reserved an overflow entry
and answered FULL here. The specification now hides the copies behind the
pending register instead, so FULL means only that the class had no room and
the overflow store was full, and OK is the right answer.
