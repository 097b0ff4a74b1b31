#!/usr/bin/env python3
"""Generate bv_fdiv testbench vectors with softfloat (RISC-V specialization).

Each group holds the register file before and after a run of divide and
square-root micro-ops, with their slice sets and the fflags each must report.
Usage: gen_fdiv_vectors.py OUT [SEED] [--no-fp64] [--no-fp16].

Lines: "G name", "R slice hex" (initial), "U op sew vd vs1 vs2 vm vs1en scen vl
vstart frm scalar rdset wrset flags", "E slice hex" (expected), "X" (end).
"""

import os
import random
import sys

import softfloatpy as sf

DIV, RDIV, SQRT = 0, 1, 2
CLS = {1: sf.Float16, 2: sf.Float32, 3: sf.Float64}
PREFIX = {1: "f16", 2: "f32", 3: "f64"}
BITS = {1: 16, 2: 32, 3: 64}
EXP_W = {1: 5, 2: 8, 3: 11}
FRAC_W = {1: 10, 2: 23, 3: 52}
CANON = {1: 0x7E00, 2: 0x7FC00000, 3: 0x7FF8000000000000}
RMODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
          sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
VLEN_BYTES = 64


def mask(n):
    return (1 << n) - 1


def fpv(f, b):
    return CLS[f].from_bytes(b.to_bytes(BITS[f] // 8, "big"))


def fbits(x):
    return int.from_bytes(x.to_bytes(), "big")


def is_nan(f, b):
    e = (b >> FRAC_W[f]) & mask(EXP_W[f])
    return e == mask(EXP_W[f]) and (b & mask(FRAC_W[f])) != 0


def compute(op, f, a, b, rm):
    sf.set_rounding_mode(RMODES[rm])
    sf.set_exception_flags(sf.ExceptionFlag(0))
    if op == SQRT:
        r = getattr(sf, PREFIX[f] + "_sqrt")(fpv(f, a))
    else:
        r = getattr(sf, PREFIX[f] + "_div")(fpv(f, a), fpv(f, b))
    bits = fbits(r)
    if is_nan(f, bits):
        bits = CANON[f]
    return bits, int(sf.get_exception_flags())


def specials(f):
    ew, mw = EXP_W[f], FRAC_W[f]
    emax, bias = mask(ew), mask(ew - 1)
    sgn = 1 << (ew + mw)
    base = [0, emax << mw, CANON[f], (emax << mw) | 1, (emax << mw) | (1 << (mw - 2)) | 3, 1,
            mask(mw), 1 << (mw - 1), 1 << mw, (1 << mw) | 1, ((emax - 1) << mw) | mask(mw),
            (emax - 1) << mw, bias << mw, (bias << mw) | 1, ((bias - 1) << mw) | mask(mw),
            (bias + 1) << mw, ((bias + 1) << mw) | mask(mw)]
    return base + [v | sgn for v in base]


def rand_fp(rng, f):
    ew, mw = EXP_W[f], FRAC_W[f]
    emax, bias = mask(ew), mask(ew - 1)
    s = rng.getrandbits(1) << (ew + mw)
    r = rng.random()
    if r < 0.08:
        return rng.choice(specials(f))
    if r < 0.20:
        return s | rng.randint(1, mask(mw))
    if r < 0.40:
        e = rng.choice([rng.randint(1, mw + 2), rng.randint(emax - mw - 2, emax - 1)])
        return s | (e << mw) | rng.getrandbits(mw)
    if r < 0.50:
        # Quotients of nearby significands, for round-bit and sticky boundaries
        return s | ((bias + rng.randint(-2, 2)) << mw) | rng.choice(
            [0, mask(mw), 1, mask(mw) - 1, rng.getrandbits(mw)])
    e = rng.randint(max(1, bias - 20), min(emax - 1, bias + 20))
    return s | (e << mw) | rng.getrandbits(mw)


class Vrf:
    def __init__(self, rng):
        self.b = bytearray(rng.getrandbits(8) for _ in range(32 * VLEN_BYTES))

    def get(self, reg, i, w):
        off = reg * VLEN_BYTES + i * w
        return int.from_bytes(self.b[off:off + w], "little")

    def put(self, reg, i, w, v):
        off = reg * VLEN_BYTES + i * w
        self.b[off:off + w] = v.to_bytes(w, "little")

    def mbit(self, i):
        return (self.b[i // 8] >> (i % 8)) & 1

    def slice_hex(self, s):
        return self.b[s * 32:s * 32 + 32][::-1].hex()


def unbox(f, x):
    if f == 3:
        return x
    return x & mask(BITS[f]) if (x >> BITS[f]) == mask(64 - BITS[f]) else CANON[f]


def slices_of(reg, w, lo, hi):
    s = 0
    for a in range(2 * reg + lo * w // 32, 2 * reg + ((hi - 1) * w) // 32 + 1):
        s |= 1 << a
    return s


def execute(v, u):
    f, w = u["sew"], BITS[u["sew"]] // 8
    flags = 0
    scalar = unbox(f, u["scalar"])
    results = []
    for i in range(u["vstart"], u["vl"]):
        if not u["vm"] and not v.mbit(i):
            continue
        x2 = v.get(u["vs2"], i, w)
        x1 = scalar if u["scen"] else v.get(u["vs1"], i, w)
        if u["op"] == DIV:
            r, fl = compute(DIV, f, x2, x1, u["rm"])
        elif u["op"] == RDIV:
            r, fl = compute(DIV, f, scalar, x2, u["rm"])
        else:
            r, fl = compute(SQRT, f, x2, 0, u["rm"])
        results.append((i, r))
        flags |= fl
    for i, r in results:
        v.put(u["vd"], i, w, r)
    return flags


def sets(u):
    w = BITS[u["sew"]] // 8
    lo, hi = u["vstart"], u["vl"]
    rd = slices_of(u["vs2"], w, lo, hi)
    if u["vs1en"]:
        rd |= slices_of(u["vs1"], w, lo, hi)
    if not u["vm"]:
        for a in range(lo // 256, (hi - 1) // 256 + 1):
            rd |= 1 << a
    return rd, slices_of(u["vd"], w, lo, hi)


def make_uop(rng, op, f, lmul, regs, vm, frm, form, vl=None, vstart=None, scalar=None):
    vlmax = lmul * VLEN_BYTES // (BITS[f] // 8)
    if vl is None:
        vl = vlmax if rng.random() < 0.4 else rng.randint(1, vlmax)
    if vstart is None:
        vstart = 0 if rng.random() < 0.6 else rng.randint(0, vl - 1)
    scen = 1 if form == "vf" else 0
    vs1en = 1 if (op == DIV and form == "vv") else 0
    if scalar is None:
        scalar = (mask(64 - BITS[f]) << BITS[f] | rand_fp(rng, f)) if f != 3 else rand_fp(rng, f)
    vd, vs1, vs2 = regs
    return {"op": op, "sew": f, "vd": vd, "vs1": vs1, "vs2": vs2, "vm": vm, "vs1en": vs1en,
            "scen": scen, "vl": vl, "vstart": vstart, "rm": frm, "scalar": scalar}


def fill(rng, v, regs, lmul, f, values=None):
    w = BITS[f] // 8
    n = lmul * VLEN_BYTES // w
    for k, reg in enumerate(regs):
        for i in range(n):
            if values is not None:
                val = values[k][i % len(values[k])]
            else:
                val = rand_fp(rng, f)
            v.put(reg, i, w, val)


def emit(out, name, v, uops):
    out.write("G %s\n" % name)
    for s in range(64):
        out.write("R %d %s\n" % (s, v.slice_hex(s)))
    for u in uops:
        flags = execute(v, u)
        rd, wr = sets(u)
        out.write("U %d %d %d %d %d %d %d %d %d %d %d %x %x %x %d\n" % (
            u["op"], u["sew"], u["vd"], u["vs1"], u["vs2"], u["vm"], u["vs1en"], u["scen"],
            u["vl"], u["vstart"], u["rm"], u["scalar"], rd, wr, flags))
    for s in range(64):
        out.write("E %d %s\n" % (s, v.slice_hex(s)))
    out.write("X\n")


def group_regs(rng, lmul, count):
    slots = list(range(1, 32 // lmul)) if lmul < 8 else [1, 2, 3]
    rng.shuffle(slots)
    return [s * lmul for s in slots[:count]]


def main():
    out_path = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 and sys.argv[2].isdigit() else 1
    fmts = [f for f in (1, 2, 3) if not (f == 3 and "--no-fp64" in sys.argv)
            and not (f == 1 and "--no-fp16" in sys.argv)]
    rng = random.Random(seed)
    out = open(out_path, "w")
    out.write("# Generated by dv/fdiv/gen_fdiv_vectors.py. Do not edit.\n")

    for f in fmts:
        fname = {1: "h", 2: "s", 3: "d"}[f]
        sp = specials(f)
        w = BITS[f] // 8
        n1 = VLEN_BYTES // w

        # Every pair of special values in every rounding mode, then sqrt of each
        for rm in range(5):
            v = Vrf(rng)
            pairs = [(a, b) for a in sp for b in sp]
            lmul = 8 if len(pairs) > 4 * n1 else 4
            vlmax = lmul * n1
            uops = []
            for start in range(0, len(pairs), vlmax):
                chunk = pairs[start:start + vlmax]
                regs = group_regs(rng, lmul, 3)
                fill(rng, v, regs[1:], lmul, f, [[b for _, b in chunk], [a for a, _ in chunk]])
                uops.append(make_uop(rng, DIV, f, lmul, regs, 1, rm, "vv", vl=len(chunk),
                                     vstart=0))
                emit(out, "special_div_%s_rm%d_%d" % (fname, rm, start // vlmax), v, uops)
                uops = []
                v = Vrf(rng)
            regs = group_regs(rng, 8, 2)
            fill(rng, v, regs[1:], 8, f, [sp])
            uops = [make_uop(rng, SQRT, f, 8, [regs[0], 0, regs[1]], 1, rm, "v",
                             vl=min(8 * n1, len(sp) * 2), vstart=0)]
            emit(out, "special_sqrt_%s_rm%d" % (fname, rm), v, uops)

        # Quotients next to the normal range boundary, for tininess after rounding
        ew, mw = EXP_W[f], FRAC_W[f]
        bias = mask(ew - 1)
        tops = [(1 << mw) | k for k in range(4)] + [mask(mw) - k for k in range(3)]
        bottoms = [(bias << mw) | k for k in range(4)] + [((bias - 1) << mw) | (mask(mw) - k)
                                                         for k in range(4)]
        pairs = [(a, b) for a in tops for b in bottoms]
        for rm in range(5):
            v = Vrf(rng)
            lmul = 8
            regs = group_regs(rng, lmul, 3)
            fill(rng, v, regs[1:], lmul, f, [[b for _, b in pairs], [a for a, _ in pairs]])
            uops = [make_uop(rng, DIV, f, lmul, regs, 1, rm, "vv", vl=len(pairs), vstart=0)]
            emit(out, "tininess_%s_rm%d" % (fname, rm), v, uops)

        # Random operands in every mode and form, with masks, vstart and tails
        for rm in range(5):
            for rep in range(3):
                v = Vrf(rng)
                uops = []
                for _ in range(4):
                    lmul = rng.choice([1, 1, 2, 4])
                    regs = group_regs(rng, lmul, 3)
                    fill(rng, v, regs[1:], lmul, f)
                    op = rng.choice([DIV, DIV, RDIV, SQRT])
                    form = "v" if op == SQRT else ("vf" if op == RDIV else rng.choice(["vv", "vf"]))
                    if op == SQRT:
                        regs = [regs[0], 0, regs[1]]
                    if rng.random() < 0.3:
                        regs[0] = regs[2]
                    vm = 0 if rng.random() < 0.5 else 1
                    uops.append(make_uop(rng, op, f, lmul, regs, vm, rm, form))
                emit(out, "random_%s_rm%d_%d" % (fname, rm, rep), v, uops)

        # Scalar operands that are not NaN-boxed read as the canonical NaN
        if f != 3:
            v = Vrf(rng)
            regs = group_regs(rng, 1, 3)
            fill(rng, v, regs[1:], 1, f)
            uops = [make_uop(rng, DIV, f, 1, regs, 1, 0, "vf", vl=n1, vstart=0,
                             scalar=0x1234_5678_0000_3c00 | rand_fp(rng, f)),
                    make_uop(rng, RDIV, f, 1, [regs[1], 0, regs[2]], 1, 0, "vf", vl=n1,
                             vstart=0, scalar=(mask(64 - BITS[f]) - 1) << BITS[f])]
            emit(out, "unboxed_scalar_%s" % fname, v, uops)

        # vl and vstart edges
        v = Vrf(rng)
        uops = []
        for vl, vstart, lmul in ((1, 0, 1), (n1, n1 - 1, 1), (n1 + 1, n1, 2), (8 * n1, 8 * n1 - 1, 8),
                                 (8 * n1, 0, 8)):
            regs = group_regs(rng, lmul, 3)
            fill(rng, v, regs[1:], lmul, f)
            uops.append(make_uop(rng, DIV, f, lmul, regs, 1, rng.randrange(5), "vv", vl=vl,
                                 vstart=vstart))
        emit(out, "vl_edges_%s" % fname, v, uops)

        # Reset in mid-traffic: the testbench resets the unit, then runs the group again
        v = Vrf(rng)
        regs = group_regs(rng, 4, 3)
        fill(rng, v, regs[1:], 4, f)
        uops = [make_uop(rng, DIV, f, 4, regs, 0, 0, "vv", vl=4 * n1, vstart=0),
                make_uop(rng, SQRT, f, 4, [regs[1], 0, regs[0]], 1, 2, "v", vl=4 * n1, vstart=0)]
        emit(out, "reset_mid_%s" % fname, v, uops)

        # A mask written by an older micro-op, so v0 must wait for its writer
        v = Vrf(rng)
        regs = group_regs(rng, 1, 4)
        fill(rng, v, regs, 1, f)
        uops = [make_uop(rng, DIV, f, 1, [0, regs[0], regs[1]], 1, 0, "vv", vl=n1, vstart=0),
                make_uop(rng, DIV, f, 1, [regs[2], regs[3], regs[1]], 0, 0, "vv", vl=n1,
                         vstart=0),
                make_uop(rng, SQRT, f, 1, [regs[3], 0, regs[0]], 0, 1, "v", vl=n1, vstart=1)]
        emit(out, "mask_after_v0_write_%s" % fname, v, uops)

        # LMUL 8 stream of dependent micro-ops: divide, root of the quotient, divide again
        v = Vrf(rng)
        a, b, c = 8, 16, 24
        fill(rng, v, [a, b, c], 8, f)
        uops = [make_uop(rng, DIV, f, 8, [c, a, b], 1, 0, "vv", vl=8 * n1, vstart=0),
                make_uop(rng, SQRT, f, 8, [a, 0, c], 0, 1, "v", vl=8 * n1, vstart=0),
                make_uop(rng, DIV, f, 8, [b, a, c], 1, 3, "vv", vl=8 * n1, vstart=0),
                make_uop(rng, RDIV, f, 8, [c, 0, b], 0, 4, "vf", vl=8 * n1 - 3, vstart=2)]
        emit(out, "lmul8_stream_%s" % fname, v, uops)
        table_groups(out, rng, f, fname)
    out.close()


def table_groups(out, rng, f, fname):
    """One micro-op per line of the shared FP tables, so each flag set is checked alone."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "fp",
                        "arith_%s.txt" % fname)
    lines = []
    with open(path) as table:
        for line in table:
            fields = line.split()
            if len(fields) == 9 and fields[0] in ("div", "sqrt") and int(fields[1], 16) == f:
                lines.append(fields)
    for start in range(0, len(lines), 16):
        v = Vrf(rng)
        regs = group_regs(rng, 2, 3)
        uops = []
        for i, (name, _, _, rm, a, b, _, result, flags) in enumerate(lines[start:start + 16]):
            op = SQRT if name == "sqrt" else DIV
            a, b, result, flags, rm = (int(x, 16) for x in (a, b, result, flags, rm))
            if compute(op, f, a, b, rm) != (result, flags):
                raise SystemExit("table line disagrees with softfloat: %s" % " ".join(
                    lines[start + i]))
            v.put(regs[2], i, BITS[f] // 8, a)
            v.put(regs[1], i, BITS[f] // 8, b)
            uop_regs = [regs[0], 0, regs[2]] if op == SQRT else regs
            uops.append(make_uop(rng, op, f, 2, uop_regs, 1, rm, "v" if op == SQRT else "vv",
                                 vl=i + 1, vstart=i))
        emit(out, "table_%s_%d" % (fname, start // 16), v, uops)


if __name__ == "__main__":
    main()
