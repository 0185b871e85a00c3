#!/usr/bin/env python3
"""ACL set function vectors for the acl_model test, from the specification."""

import random
import sys

M32 = 0xFFFFFFFF


def mix32(x):
    x &= M32
    x ^= x >> 16
    x = (x * 0x85EBCA6B) & M32
    x ^= x >> 13
    x = (x * 0xC2B2AE35) & M32
    x ^= x >> 16
    return x


FULL = dict(SET_BITS=12, V6_BITS=128, V4_BITS=32, ACL_ID_BITS=8)
REDUCED = dict(SET_BITS=3, V6_BITS=8, V4_BITS=8, ACL_ID_BITS=2)


def width(cfg):
    return cfg["ACL_ID_BITS"] + 2 * cfg["V6_BITS"] + 8 + 16 + 16


def acl_row(b, j, cfg, seed):
    r = 0
    for k in range(width(cfg)):
        r |= (mix32(seed + 65536 * b + 1024 * j + k) & 1) << k
    return r


def acl_matrix(b, cfg, seed):
    return [acl_row(b, j, cfg, seed) for j in range(cfg["SET_BITS"])]


def apply(rows, x):
    h = 0
    for j, r in enumerate(rows):
        h |= (bin(r & x).count("1") & 1) << j
    return h


def material(cfg, family, table, dst, src, proto, dport, sport,
             dmin, smin, exact_proto, exact_dport, exact_sport):
    """dst/src are addresses left aligned at V6_BITS (an IPv4 address is
    shifted into the top V4_BITS by the caller).  Returns X."""
    v6 = cfg["V6_BITS"]
    full = (1 << v6) - 1
    dmask = (full << (v6 - dmin)) & full if dmin else 0
    smask = (full << (v6 - smin)) & full if smin else 0
    x = table
    x = (x << v6) | (dst & dmask)
    x = (x << v6) | (src & smask)
    x = (x << 8) | (proto if exact_proto else 0)
    x = (x << 16) | (dport if exact_dport else 0)
    x = (x << 16) | (sport if exact_sport else 0)
    return x




SEEDS = (0x62000000,)
SIZES = (("full", FULL, 20, list(range(4, 8)), 16),
         ("reduced", REDUCED, 10, [0, 1], 2))


def pmask(v6, n):
    full = (1 << v6) - 1
    return (full << (v6 - n)) & full if n else 0


def gen_case(rng, cfg, checkers):
    v6 = cfg["V6_BITS"]; v4b = cfg["V4_BITS"]
    family = rng.choice([4, 4, 6])
    typical = lambda hi: rng.choice([0, 8, 16, 24, 32, 48, 64, rng.randint(0, hi)])
    if family == 4:
        w = v4b
        dmin = min(typical(w), w); dmax = rng.randint(dmin, w)
        smin = min(typical(w), w) if rng.random() < 0.5 else 0; smax = rng.randint(smin, w)
    else:
        w = v6
        shape = rng.choice(["half", "dst", "src"])
        if shape == "half":
            h = v6 // 2
            dmin = min(typical(h), h); dmax = rng.randint(dmin, h)
            smin = min(typical(h), h) if rng.random() < 0.5 else 0; smax = rng.randint(smin, h)
        elif shape == "dst":
            dmin = min(typical(w), w); dmax = rng.randint(dmin, w); smin = smax = 0
        else:
            smin = min(typical(w), w); smax = rng.randint(smin, w); dmin = dmax = 0
    ep, ed, es = (int(rng.random() < 0.4) for _ in range(3))
    table = rng.randrange(1 << cfg["ACL_ID_BITS"])
    dl = rng.randint(dmin, dmax); sl = rng.randint(smin, smax)
    shift = v6 - w
    dst = (rng.getrandbits(w) << shift) & pmask(v6, dl)
    src = (rng.getrandbits(w) << shift) & pmask(v6, sl)
    pk = 1 if ep else rng.choice([0, 1])
    proto = rng.choice([6, 17, 1, 47, 50, rng.randrange(256)]) if pk else 0

    def port(exact_req):
        k = 1 if exact_req else rng.choice([0, 1, 2])
        v = rng.randrange(65536) if k == 1 else (rng.randrange(checkers) if k == 2 else 0)
        return k, v
    sk, sv = port(es); dk, dv = port(ed)
    return dict(family=family, dmin=dmin, dmax=dmax, smin=smin, smax=smax,
                ep=ep, ed=ed, es=es, table=table, dst=dst, dl=dl, src=src,
                sl=sl, pk=pk, proto=proto, sk=sk, sv=sv, dk=dk, dv=dv)


def x_of(cfg, c):
    # an exact flag implies the rule's spec is an exact value (kind 1)
    return material(cfg, c["family"], c["table"], c["dst"], c["src"], c["proto"],
                    c["dv"], c["sv"], c["dmin"], c["smin"], c["ep"], c["ed"], c["es"])


HEADER = """\
# ACL set function vectors, written by dv/tests/cases/acl_hash_vectors.py, an
# implementation of the specification's set function (mix32 of Classes, the
# material word and matrices of ACL classification) apart from the testbench
# model. Regenerate with: python3 dv/tests/cases/acl_hash_vectors.py
#
# Lines starting with '#' are comments. Fields are separated by single spaces,
# and every hex value has a 0x prefix and is padded to its field width.
#
# row <size> <seed> <bank> <j> <A_b row j>
#   size: full (SET_BITS 12, V6_BITS 128, V4_BITS 32, ACL_ID_BITS 8, W 304)
#         or reduced (SET_BITS 3, V6_BITS 8, V4_BITS 8, ACL_ID_BITS 2, W 58)
#   row j of A_b as a W-bit hex number whose bit k is column k (bit 0 is the
#   least significant bit of X)
#
# vec <size> <seed> <family> <dmin> <dmax> <smin> <smax> <exact_proto>
#     <exact_dport> <exact_sport> <table> <dst> <dst_len> <src> <src_len>
#     <proto_kind> <proto> <sport_kind> <sport> <dport_kind> <dport>
#     <X> <first_bank> <set_0> ... <set_n-1>
#   family 4 or 6; dmin to exact_sport is the ACL class (decimal)
#   table: table id, ACL_ID_BITS wide
#   dst, src: V6_BITS wide, left aligned (an IPv4 address is in the top
#     V4_BITS bits), zero past the prefix length
#   proto_kind: 0 any, 1 exact. sport_kind, dport_kind: 0 any, 1 exact,
#     2 range checker (the value is then the checker number). A value is 0
#     when its kind is any.
#   X: the material word, W bits
#   first_bank: bank of set_0; set_i is the set in bank first_bank + i
#     (banks 4 to 7 at the full size, 0 and 1 at the reduced size)
"""


def hexw(v, bits):
    return "0x%0*X" % ((bits + 3) // 4, v)


def main():
    out = [HEADER]
    rng = random.Random(20261220)
    cases = {}
    for name, cfg, n, banks, ck in SIZES:
        cases[name] = [gen_case(rng, cfg, ck) for _ in range(n)]
    for seed in SEEDS:
        for name, cfg, n, banks, ck in SIZES:
            W = width(cfg)
            for b in banks:
                for j, r in enumerate(acl_matrix(b, cfg, seed)):
                    out.append("row %s %#010x %d %d %s" % (name, seed, b, j, hexw(r, W)))
    for seed in SEEDS:
        for name, cfg, n, banks, ck in SIZES:
            W = width(cfg); v6 = cfg["V6_BITS"]; S = cfg["SET_BITS"]
            mats = [acl_matrix(b, cfg, seed) for b in banks]
            for c in cases[name]:
                x = x_of(cfg, c)
                sets = [apply(m, x) for m in mats]
                f = [("vec", name, "%#010x" % seed, c["family"], c["dmin"], c["dmax"],
                      c["smin"], c["smax"], c["ep"], c["ed"], c["es"],
                      hexw(c["table"], cfg["ACL_ID_BITS"]), hexw(c["dst"], v6), c["dl"],
                      hexw(c["src"], v6), c["sl"], c["pk"], hexw(c["proto"], 8),
                      c["sk"], hexw(c["sv"], 16), c["dk"], hexw(c["dv"], 16),
                      hexw(x, W), banks[0])]
                out.append(" ".join(str(v) for v in f[0]) + " " + " ".join(hexw(s, S) for s in sets))
    sys.stdout.write("\n".join(out) + "\n")


main()
