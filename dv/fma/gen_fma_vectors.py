#!/usr/bin/env python3
"""Generate bv_fma testbench vectors from a softfloat model of RVV 1.0 with Zvfh.

Each group holds the whole register file before and after a run of FP micro-ops,
the micro-ops with their read and write slice sets, and the fflags each one must
report. Usage: gen_fma_vectors.py OUT [SEED] [--no-fp64] [--no-fp16]. The trimmed
builds leave out every micro-op that touches a 64-bit or a 16-bit element.
"""

import random
import sys

import softfloatpy as sf

# Operation codes (rtl/include/bv_uop.vh)
OPS = {n: i for i, n in enumerate([
    "ADD", "SUB", "RSUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC", "MADD", "NMADD", "MSUB",
    "NMSUB", "MIN", "MAX", "SGNJ", "SGNJN", "SGNJX", "CLASS", "MERGE", "FEQ", "FNE", "FLT",
    "FLE", "FGT", "FGE", "CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F", "CVT_F_XU",
    "CVT_F_X", "CVT_F_F", "CVT_ROD_F_F"])}

CLS = {1: sf.Float16, 2: sf.Float32, 3: sf.Float64}
BITS = {0: 8, 1: 16, 2: 32, 3: 64}
EXP_W = {1: 5, 2: 8, 3: 11}
FRAC_W = {1: 10, 2: 23, 3: 52}
CANON = {1: 0x7E00, 2: 0x7FC00000, 3: 0x7FF8000000000000}
RMODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
          sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1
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


def is_snan(f, b):
    return is_nan(f, b) and not (b >> (FRAC_W[f] - 1)) & 1


def canon(f, b):
    return CANON[f] if is_nan(f, b) else b


def neg(f, b):
    return b ^ (1 << (BITS[f] - 1))


def run(rm, fn):
    sf.set_rounding_mode(RMODES[rm])
    sf.set_exception_flags(0)
    r = fn()
    return r, sf.get_exception_flags()


def widen(f_from, f_to, b):
    """Exact widening of an operand, keeping sNaN so that NV is raised later."""
    if f_from == f_to:
        return b, 0
    r, fl = run(0, lambda: getattr(fpv(f_from, b), "to_f%d" % BITS[f_to])())
    return fbits(r), fl


def arith(op, f, a, b, c, rm):
    """a, b, c already in format f. Returns (bits, flags)."""
    x, y, z = fpv(f, a), fpv(f, b), fpv(f, c)
    cls = CLS[f]
    if op == "ADD":
        r, fl = run(rm, lambda: cls.add(x, y))
    elif op == "SUB":
        r, fl = run(rm, lambda: cls.sub(x, y))
    elif op == "MUL":
        r, fl = run(rm, lambda: cls.mul(x, y))
    else:
        r, fl = run(rm, lambda: cls.mul_add(x, y, z))
    return canon(f, fbits(r)), fl


def fcmp_lt(f, a, b):
    sa, sb = a >> (BITS[f] - 1), b >> (BITS[f] - 1)
    ma, mb = a & mask(BITS[f] - 1), b & mask(BITS[f] - 1)
    if sa != sb:
        return sa == 1
    return ma > mb if sa else ma < mb


def fclass(f, b):
    s = b >> (BITS[f] - 1)
    e = (b >> FRAC_W[f]) & mask(EXP_W[f])
    m = b & mask(FRAC_W[f])
    if e == mask(EXP_W[f]):
        if m == 0:
            return 1 << (0 if s else 7)
        return 1 << (8 if is_snan(f, b) else 9)
    if e == 0:
        if m == 0:
            return 1 << (3 if s else 4)
        return 1 << (2 if s else 5)
    return 1 << (1 if s else 6)


def f2i(fs, b, iw, signed, rm):
    if is_nan(fs, b):
        return (mask(iw - 1) if signed else mask(iw)), NV
    x = fpv(fs, b)
    if signed:
        r, fl = run(rm, lambda: getattr(x, "to_i64")(RMODES[rm], True))
    else:
        r, fl = run(rm, lambda: getattr(x, "to_ui64")(RMODES[rm], True))
    v = r.to_int()
    neg_in = b >> (BITS[fs] - 1)
    lo = -(1 << (iw - 1)) if signed else 0
    hi = mask(iw - 1) if signed else mask(iw)
    if fl & NV or v < lo or v > hi:
        return ((lo if neg_in else hi) & mask(iw)), NV
    return v & mask(iw), fl


def i2f(iw, v, signed, fd, rm):
    if signed and v >> (iw - 1):
        v -= 1 << iw
    src = sf.Int64.from_int(v) if signed else sf.UInt64.from_int(v)
    r, fl = run(rm, lambda: getattr(src, "to_f%d" % BITS[fd])())
    return fbits(r), fl


def f2f(fs, fd, b, rm, rod):
    if rod:
        r, fl = run(1, lambda: getattr(fpv(fs, b), "to_f%d" % BITS[fd])())
        rb = fbits(r)
        if fl & NX and not is_nan(fd, rb):
            rb |= 1
        return canon(fd, rb), fl
    r, fl = run(rm, lambda: getattr(fpv(fs, b), "to_f%d" % BITS[fd])())
    return canon(fd, fbits(r)), fl


class Vrf:
    def __init__(self):
        self.b = bytearray(32 * VLEN_BYTES)

    def get(self, reg, i, w):
        o = reg * VLEN_BYTES + i * w
        return int.from_bytes(self.b[o:o + w], "little")

    def put(self, reg, i, w, v):
        o = reg * VLEN_BYTES + i * w
        self.b[o:o + w] = (v & mask(8 * w)).to_bytes(w, "little")

    def mbit(self, reg, i):
        return (self.b[reg * VLEN_BYTES + i // 8] >> (i % 8)) & 1

    def set_mbit(self, reg, i, v):
        o = reg * VLEN_BYTES + i // 8
        self.b[o] = (self.b[o] & ~(1 << (i % 8))) | (v << (i % 8))

    def slice_hex(self, s):
        return "%064x" % int.from_bytes(self.b[s * 32:s * 32 + 32], "little")


def unbox(sew, x):
    if sew < 3 and (x >> BITS[sew]) != mask(64 - BITS[sew]):
        return CANON[sew]
    return x & mask(BITS[sew])


def execute(v, u):
    """Apply one micro-op to the register file model; return fflags."""
    op, sew = u["op"], u["sew"]
    vdw, vs2w = u["vdw"], u["vs2w"]
    fd = sew + 1 if vdw else sew
    f2 = sew + 1 if vs2w else sew
    flags = 0
    rm = u["frm"]
    for i in range(u["vstart"], u["vl"]):
        mb = 1 if u["vm"] else v.mbit(0, i)
        if op == "MERGE":
            src = unbox(sew, u["scalar"]) if mb else v.get(u["vs2"], i, BITS[sew] // 8)
            v.put(u["vd"], i, BITS[sew] // 8, src)
            continue
        if not mb:
            continue
        s1 = unbox(sew, u["scalar"]) if u["scen"] else (
            v.get(u["vs1"], i, BITS[sew] // 8) if u["vs1en"] else 0)
        s2 = v.get(u["vs2"], i, BITS[f2] // 8) if u["vs2en"] else 0
        d = v.get(u["vd"], i, BITS[fd] // 8) if (u["vdrd"] and not op.startswith("F")) else 0
        fl = 0
        if op in ("ADD", "SUB", "RSUB", "MUL"):
            a, fa = widen(f2, fd, s2)
            b, fb = widen(sew, fd, s1)
            fl |= fa | fb
            if op == "RSUB":
                r, f = arith("SUB", fd, b, a, 0, rm)
            else:
                r, f = arith(op, fd, a, b, 0, rm)
            fl |= f
        elif op in ("MACC", "NMACC", "MSAC", "NMSAC"):
            a, fa = widen(sew, fd, s1)
            b, fb = widen(sew, fd, s2)
            fl |= fa | fb
            if op in ("NMACC", "NMSAC"):
                a = neg(fd, a)
            if op in ("NMACC", "MSAC"):
                d = neg(fd, d)
            r, f = arith("FMA", fd, a, b, d, rm)
            fl |= f
        elif op in ("MADD", "NMADD", "MSUB", "NMSUB"):
            a, c = s1, s2
            if op in ("NMADD", "NMSUB"):
                a = neg(fd, a)
            if op in ("NMADD", "MSUB"):
                c = neg(fd, c)
            r, fl = arith("FMA", fd, a, d, c, rm)
        elif op in ("MIN", "MAX"):
            if is_snan(sew, s2) or is_snan(sew, s1):
                fl = NV
            if is_nan(sew, s2) and is_nan(sew, s1):
                r = CANON[sew]
            elif is_nan(sew, s2):
                r = s1
            elif is_nan(sew, s1):
                r = s2
            else:
                lt = fcmp_lt(sew, s2, s1)
                r = (s2 if lt else s1) if op == "MIN" else (s1 if lt else s2)
        elif op.startswith("SGNJ"):
            sb = BITS[sew] - 1
            s = (s1 >> sb) & 1
            if op == "SGNJN":
                s ^= 1
            elif op == "SGNJX":
                s ^= (s2 >> sb) & 1
            r = (s2 & mask(sb)) | (s << sb)
        elif op == "CLASS":
            r = fclass(sew, s2)
        elif op.startswith("F") and op in ("FEQ", "FNE", "FLT", "FLE", "FGT", "FGE"):
            x, y = fpv(sew, s2), fpv(sew, s1)
            cls = CLS[sew]
            if op in ("FEQ", "FNE"):
                c, fl = run(0, lambda: cls.eq(x, y))
                if op == "FNE":
                    c = not c
            elif op == "FLT":
                c, fl = run(0, lambda: cls.lt(x, y))
            elif op == "FLE":
                c, fl = run(0, lambda: cls.le(x, y))
            elif op == "FGT":
                c, fl = run(0, lambda: cls.lt(y, x))
            else:
                c, fl = run(0, lambda: cls.le(y, x))
            v.set_mbit(u["vd"], i, int(bool(c)))
            flags |= fl
            continue
        elif op in ("CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F"):
            r, fl = f2i(f2, s2, BITS[fd], op in ("CVT_X_F", "CVT_RTZ_X_F"),
                        1 if "RTZ" in op else rm)
        elif op in ("CVT_F_XU", "CVT_F_X"):
            r, fl = i2f(BITS[f2], s2, op == "CVT_F_X", fd, rm)
        else:
            r, fl = f2f(f2, fd, s2, rm, op == "CVT_ROD_F_F")
        v.put(u["vd"], i, BITS[fd] // 8, r)
        flags |= fl
    return flags


def slices_of(reg, eew, lo, hi):
    s = 0
    first = (reg * VLEN_BYTES + lo * eew) // 32
    last = (reg * VLEN_BYTES + (hi - 1) * eew) // 32
    for a in range(first, last + 1):
        s |= 1 << a
    return s


def sets(u):
    sew = u["sew"]
    fd = sew + 1 if u["vdw"] else sew
    f2 = sew + 1 if u["vs2w"] else sew
    lo, hi = u["vstart"], u["vl"]
    rd = 0
    if u["vs1en"]:
        rd |= slices_of(u["vs1"], BITS[sew] // 8, lo, hi)
    if u["vs2en"]:
        rd |= slices_of(u["vs2"], BITS[f2] // 8, lo, hi)
    is_cmp = u["op"] in ("FEQ", "FNE", "FLT", "FLE", "FGT", "FGE")
    if is_cmp:
        wr = 1 << (2 * u["vd"] + lo // 256)
        for a in range(2 * u["vd"] + lo // 256, 2 * u["vd"] + (hi - 1) // 256 + 1):
            wr |= 1 << a
    else:
        wr = slices_of(u["vd"], BITS[fd] // 8, lo, hi)
    if u["vdrd"]:
        rd |= wr
    if not u["vm"]:
        for a in range(lo // 256, (hi - 1) // 256 + 1):
            rd |= 1 << a
    return rd, wr


# Operand value generators

def rand_fp(rng, f):
    ew, mw = EXP_W[f], FRAC_W[f]
    emax = mask(ew)
    s = rng.getrandbits(1) << (ew + mw)
    r = rng.random()
    if r < 0.10:
        return s | rng.choice([0, emax << mw, (emax << mw) | 1 << (mw - 1),
                               (emax << mw) | rng.randint(1, mask(mw - 1)),
                               ((emax - 1) << mw) | mask(mw), 1 << mw, 1,
                               (mask(ew - 1)) << mw])
    if r < 0.22:
        return s | rng.randint(1, mask(mw))
    if r < 0.34:
        e = rng.choice([rng.randint(1, mw + 2), rng.randint(emax - mw - 2, emax - 1)])
        return s | (e << mw) | rng.getrandbits(mw)
    bias = mask(ew - 1)
    e = rng.randint(bias - min(bias - 1, 12), bias + min(bias - 1, 12))
    return s | (e << mw) | rng.getrandbits(mw)


def make_fp(f, sign, e, frac):
    """Bits of (-1)^sign * 1.frac * 2^e, truncated to a subnormal (never zero) below the
    normal range and clamped at the largest exponent."""
    ew, mw = EXP_W[f], FRAC_W[f]
    bias = mask(ew - 1)
    emin = 1 - bias
    s = sign << (ew + mw)
    e = min(e, bias)
    if e >= emin:
        return s | ((e + bias) << mw) | frac
    sig = ((1 << mw) | frac) >> min(emin - e, mw + 1)
    return s | max(sig, 1)


FUSED = ["MACC", "NMACC", "MSAC", "NMSAC", "MADD", "NMADD", "MSUB", "NMSUB"]


def far_addend_element(rng, op, f):
    """Operands whose addend lies 1 to 200 exponents below the product, often subnormal."""
    ew, mw = EXP_W[f], FRAC_W[f]
    bias = mask(ew - 1)
    emin, emax, prec = 1 - bias, bias, mw + 1
    if rng.random() < 0.7:
        ep = rng.randint(emin - 2, emin + 200 + prec)
    else:
        ep = rng.randint(emin + 1, emax - 1)
    d = rng.choice([rng.randint(1, 200), rng.randint(prec - 3, 2 * prec + 6), rng.randint(1, 8)])
    lo = max(emin - prec + 2, ep - emax)
    hi = min(emax, ep - (emin - prec + 2))
    ea = rng.randint(lo, hi) if lo <= hi else emin
    eb = ep - ea

    def part(e, bits=mw):
        return make_fp(f, rng.getrandbits(1), e, rng.getrandbits(mw) & ~mask(mw - bits))

    # Mostly short product significands, so the product is exact and the addend's
    # sticky decides the rounding
    short = rng.random() < 0.7
    a = part(ea, rng.randint(0, prec // 2) if short else mw)
    b = part(eb, rng.randint(0, 4) if short else mw)
    c = part(ep - d)
    if op in ("ADD", "SUB"):
        big, small = part(ep), c
        return (big, small, 0) if rng.random() < 0.5 else (small, big, 0)
    if op in ("MADD", "NMADD", "MSUB", "NMSUB"):
        return a, c, b
    return a, b, c


def rand_int(rng, w):
    r = rng.random()
    if r < 0.15:
        return rng.choice([0, 1, mask(w), 1 << (w - 1), mask(w - 1), mask(w) - 1])
    n = rng.randint(1, w)
    return rng.getrandbits(n) if rng.random() < 0.5 else (-rng.getrandbits(n)) & mask(w)


def rand_int_fp(rng, f, iw):
    """Float values spread around the integer range of width iw."""
    if rng.random() < 0.3:
        return rand_fp(rng, f)
    ew, mw = EXP_W[f], FRAC_W[f]
    bias = mask(ew - 1)
    e = bias + rng.randint(-3, min(iw + 1, bias))
    return (rng.getrandbits(1) << (ew + mw)) | (e << mw) | rng.getrandbits(mw)


ARITH = ["ADD", "SUB", "RSUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC", "MADD", "NMADD", "MSUB",
         "NMSUB"]
SIMPLE = ["MIN", "MAX", "SGNJ", "SGNJN", "SGNJX", "CLASS", "MERGE"]
CMPS = ["FEQ", "FNE", "FLT", "FLE", "FGT", "FGE"]
CVTS = ["CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F", "CVT_F_XU", "CVT_F_X", "CVT_F_F",
        "CVT_ROD_F_F"]


def make_uop(rng, op, sew, lmul, form, regs, vm, vstart_frac, frm, dest_of=None):
    """form: 'vv', 'vf', 'wv', 'wf', 'w' (widening vv/vf), 'n' (narrowing), 'x' (plain)."""
    u = dict(op=op, sew=sew, vm=vm, vdw=0, vs2w=0, vs1en=0, vs2en=1, vdrd=0, scen=0, frm=frm,
             scalar=0, vs1=0, vs2=0, vd=0)
    wide = form in ("w", "wv", "wf")
    if wide:
        u["vdw"] = 1
    if form in ("wv", "wf", "n"):
        u["vs2w"] = 1
    scalar_form = not op.startswith("CVT") and (
        form in ("vf", "wf") or (form == "w" and rng.random() < 0.4))
    if op in ARITH or op in ("MIN", "MAX", "SGNJ", "SGNJN", "SGNJX") or op in CMPS:
        if scalar_form:
            u["scen"] = 1
        else:
            u["vs1en"] = 1
    if op == "RSUB" or op in ("FGT", "FGE"):
        u["scen"], u["vs1en"] = 1, 0
    if op == "MERGE":
        u["scen"] = 1
        if vm:
            u["vs2en"] = 0
    if op in ("MACC", "NMACC", "MSAC", "NMSAC", "MADD", "NMADD", "MSUB", "NMSUB") or op in CMPS:
        u["vdrd"] = 1
    vlmax = lmul * VLEN_BYTES // (BITS[sew] // 8)
    if op in CVTS and sew == 0:
        vlmax = lmul * VLEN_BYTES
    vl = rng.randint(1, vlmax) if rng.random() < 0.5 else vlmax
    vstart = 0 if rng.random() > vstart_frac else rng.randint(0, vl - 1)
    u["vl"], u["vstart"] = vl, vstart
    grp = lmul
    wgrp = 2 * lmul
    big = max(wgrp if (wide or u["vs2w"]) else grp, 1)
    u["vs1"], u["vs2"], u["vd"] = regs(big), regs(big), regs(big)
    if op in CMPS:
        u["vd"] = regs(1)
    if dest_of is not None:
        u["vd"] = dest_of
    if scalar_form or u["scen"]:
        fmtv = rand_fp(rng, sew)
        if rng.random() < 0.08:
            u["scalar"] = fmtv  # not NaN-boxed
        else:
            u["scalar"] = fmtv | (mask(64 - BITS[sew]) << BITS[sew]) if sew < 3 else fmtv
    u["lmul"] = lmul
    return u


def fill_sources(rng, v, u):
    sew = u["sew"]
    op = u["op"]
    fd = sew + 1 if u["vdw"] else sew
    f2 = sew + 1 if u["vs2w"] else sew
    for i in range(u["vl"]):
        if u["vs1en"]:
            v.put(u["vs1"], i, BITS[sew] // 8, rand_fp(rng, sew))
        if u["vs2en"]:
            if op in ("CVT_F_XU", "CVT_F_X"):
                val = rand_int(rng, BITS[f2])
            elif op in ("CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F"):
                val = rand_int_fp(rng, f2, BITS[fd])
            else:
                val = rand_fp(rng, f2)
            v.put(u["vs2"], i, BITS[f2] // 8, val)
        if u["vdrd"] and op not in CMPS:
            val = rand_fp(rng, fd)
            # Near-cancelling addends
            if op in ("MACC", "NMSAC", "MSAC", "NMACC") and u["vs1en"] and rng.random() < 0.2:
                a, _ = widen(sew, fd, v.get(u["vs1"], i, BITS[sew] // 8))
                b, _ = widen(sew, fd, v.get(u["vs2"], i, BITS[sew] // 8))
                p, _ = arith("MUL", fd, a, b, 0, 0)
                if not is_nan(fd, p):
                    val = p ^ rng.choice([0, 1, 2]) ^ (0 if op in ("MSAC", "NMACC") else
                                                       1 << (BITS[fd] - 1))
            v.put(u["vd"], i, BITS[fd] // 8, val)


def emit_group(out, name, perf, v0, uops, rng_state_v):
    v = rng_state_v
    out.append("G %s %d" % (name, perf))
    for s in range(64):
        out.append("R %d %s" % (s, v.slice_hex(s)))
    for u in uops:
        rd, wr = sets(u)
        fl = execute(v, u)
        out.append("U %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %016x %016x %016x %d" % (
            OPS[u["op"]], u["sew"], u["vd"], u["vs1"], u["vs2"], u["vm"], u["vdw"], u["vs2w"],
            u["vs1en"], u["vs2en"], u["vdrd"], u["scen"], u["vl"], u["vstart"], u["frm"],
            u["scalar"], rd, wr, fl))
    for s in range(64):
        out.append("E %d %s" % (s, v.slice_hex(s)))
    out.append("X")


def reg_alloc(rng):
    used = set([0])

    def take(n):
        for _ in range(200):
            r = rng.randrange(0, 32, n)
            span = set(range(r, r + n))
            if not span & used:
                used.update(span)
                return r
        raise RuntimeError("register allocation")
    return take


def random_group(rng, name, ops_pool, sews, forms, n_uops, lmuls, vstart_frac, mask_frac,
                 out):
    v = Vrf()
    for i in range(VLEN_BYTES):
        v.b[i] = rng.getrandbits(8)
    for r in range(1, 32):
        for i in range(VLEN_BYTES):
            v.b[r * VLEN_BYTES + i] = rng.getrandbits(8)
    uops = []
    take = reg_alloc(rng)
    tries = 0
    while len(uops) < n_uops and tries < 400:
        tries += 1
        op = rng.choice(ops_pool)
        sew = rng.choice(sews)
        form = rng.choice(forms(op, sew))
        if form is None:
            continue
        lmul = rng.choice([l for l in lmuls if not (form in ("w", "wv", "wf", "n") and l > 4)])
        vm = 0 if rng.random() < mask_frac else 1
        frm = rng.randrange(5)
        try:
            u = make_uop(rng, op, sew, lmul, form, take, vm, vstart_frac, frm)
        except RuntimeError:
            break
        widths = [sew, sew + u["vdw"], sew + u["vs2w"]]
        if (NO_FP64 and 3 in widths) or (NO_FP16 and min(widths) < 2):
            continue
        fill_sources(rng, v, u)
        uops.append(u)
    emit_group(out, name, 0, None, uops, v)


def forms_for(op, sew):
    if sew == 0 and not op.startswith("CVT"):
        return [None]
    if op in ARITH:
        f = ["vv", "vf"]
        if op in ("ADD", "SUB") and sew < 3:
            f += ["w", "wv", "wf"]
        if op in ("MUL", "MACC", "NMACC", "MSAC", "NMSAC") and sew < 3:
            f += ["w"]
        if op == "RSUB":
            f = ["vf"]
        return f
    if op in ("CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F"):
        f = ["x"] if sew >= 1 else []
        if sew in (1, 2):
            f.append("w")
        if sew in (0, 1, 2):
            f.append("n")
        return f if f else [None]
    if op in ("CVT_F_XU", "CVT_F_X"):
        f = ["x"] if sew >= 1 else []
        if sew in (0, 1, 2):
            f.append("w")
        if sew in (1, 2):
            f.append("n")
        return f if f else [None]
    if op in ("CVT_F_F", "CVT_ROD_F_F"):
        f = []
        if op == "CVT_F_F" and sew in (1, 2):
            f.append("w")
        if sew in (1, 2):
            f.append("n")
        return f if f else [None]
    if sew == 0:
        return [None]
    return ["x"]


NO_FP64 = False
NO_FP16 = False
SCALE = 3


def main():
    global NO_FP64, NO_FP16
    args = [a for a in sys.argv[1:] if not a.startswith("--")]
    NO_FP64 = "--no-fp64" in sys.argv
    NO_FP16 = "--no-fp16" in sys.argv
    out_path = args[0]
    seed = int(args[1]) if len(args) > 1 else 1
    rng = random.Random(seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = ["# generated by dv/fma/gen_fma_vectors.py (seed %d); do not edit" % seed]
    fp = [1, 2, 3]

    # Priority order: FMA/add/mul unmasked, then everything
    for g in range(6 * SCALE):
        random_group(rng, "arith_vv_%d" % g, ARITH, [2, 3], lambda op, s: ["vv", "vf"]
                     if op != "RSUB" else ["vf"], 6, [1, 2], 0.0, 0.0, out)
    for g in range(6 * SCALE):
        random_group(rng, "arith_all_%d" % g, ARITH, fp, lambda op, s: ["vv", "vf"]
                     if op != "RSUB" else ["vf"], 6, [1, 2, 4], 0.3, 0.3, out)
    for g in range(6 * SCALE):
        random_group(rng, "simple_%d" % g, SIMPLE + CMPS, fp, forms_for, 6, [1, 2], 0.3, 0.4,
                     out)
    for g in range(8 * SCALE):
        random_group(rng, "cvt_%d" % g, CVTS, [0, 1, 2, 3], forms_for, 6, [1, 2], 0.3, 0.3,
                     out)
    for g in range(8 * SCALE):
        random_group(rng, "wide_%d" % g, ["ADD", "SUB", "MUL", "MACC", "NMACC", "MSAC", "NMSAC"],
                     [1, 2], lambda op, s: ["w", "wv", "wf"] if op in ("ADD", "SUB") else ["w"],
                     5, [1, 2, 4], 0.3, 0.3, out)
    for g in range(6 * SCALE):
        random_group(rng, "mixed_%d" % g, ARITH + SIMPLE + CMPS + CVTS, [0, 1, 2, 3], forms_for,
                     8, [1, 2, 4, 8], 0.2, 0.3, out)

    # Dependent vfmacc.vv chain at LMUL 8, SEW 32, for the rate measurement
    v = Vrf()
    uops = []
    for k in range(24):
        u = dict(op="MACC", sew=2, vm=1, vdw=0, vs2w=0, vs1en=1, vs2en=1, vdrd=1, scen=0, frm=0,
                 scalar=0, vs1=16, vs2=24, vd=8, vl=128, vstart=0, lmul=8)
        uops.append(u)
    for i in range(128):
        v.put(16, i, 4, rand_fp(rng, 2) & 0x3fffffff)
        v.put(24, i, 4, rand_fp(rng, 2) & 0x3fffffff)
        v.put(8, i, 4, rand_fp(rng, 2))
    emit_group(out, "macc_chain_m8", 1, None, uops, v)

    # vs1 from a nonzero vstart, with the register below vs1 read by vs2 or vd of the
    # same micro-op, so a wrong vs1 start slice would hold back that slice's release
    near = random.Random(seed + 7)
    v = Vrf()
    for i in range(len(v.b)):
        v.b[i] = near.getrandbits(8)
    cases = [("ADD", 2, 8, 5, 4, 16, 9), ("MACC", 2, 10, 11, 14, 16, 12)]
    if not NO_FP64:
        cases.append(("MUL", 3, 20, 17, 16, 8, 5))
    uops = []
    for op, sew, vd, vs1, vs2, vl, vstart in cases:
        u = dict(op=op, sew=sew, vm=1, vdw=0, vs2w=0, vs1en=1, vs2en=1,
                 vdrd=int(op == "MACC"), scen=0, frm=0, scalar=0, vs1=vs1, vs2=vs2, vd=vd,
                 vl=vl, vstart=vstart, lmul=1)
        fill_sources(near, v, u)
        uops.append(u)
    emit_group(out, "vs1_vstart_neighbours", 0, None, uops, v)

    # Addend far below the product, every fused form, rounding mode and format. The
    # first group is a vfmsac.vv element under RDN whose subnormal addend only reaches
    # the result through the sticky bit.
    far = random.Random(seed + 11)
    if not NO_FP64:
        v = Vrf()
        u = dict(op="MSAC", sew=3, vm=1, vdw=0, vs2w=0, vs1en=1, vs2en=1, vdrd=1, scen=0,
                 frm=2, scalar=0, vs1=8, vs2=16, vd=24, vl=1, vstart=0, lmul=1)
        v.put(8, 0, 8, 0x4a5d3ba5d54db862)
        v.put(16, 0, 8, 0x8000000040000000)
        v.put(24, 0, 8, 0x0000001500000014)
        check = Vrf()
        check.b[:] = v.b
        execute(check, u)
        assert check.get(24, 0, 8) == 0x891d3ba5d54db863
        emit_group(out, "far_addend_msac_rdn", 0, None, [u], v)
    # vfnmsub.vv at SEW 16 under RMM in every slot of a lane. A subnormal multiplicand
    # puts the product's top bit nine places down, below which the guard bit must fit
    if not NO_FP16:
        v = Vrf()
        u = dict(op="NMSUB", sew=1, vm=1, vdw=0, vs2w=0, vs1en=1, vs2en=1, vdrd=1, scen=0,
                 frm=4, scalar=0, vs1=8, vs2=16, vd=24, vl=4, vstart=0, lmul=1)
        for i in range(4):
            v.put(8, i, 2, 0x8002)
            v.put(16, i, 2, 0x01b4)
            v.put(24, i, 2, 0xf800)
        check = Vrf()
        check.b[:] = v.b
        execute(check, u)
        assert all(check.get(24, i, 2) == 0x9bf2 for i in range(4))
        emit_group(out, "far_addend_nmsub_rmm_e16", 0, None, [u], v)
    # vfwadd.wv and vfwsub.wv under RUP with a subnormal narrow vs1 whose exponent lies
    # just above the wide vs2. The narrow operand's leading one is far below its exponent,
    # so vs2 still reaches the result. The first group's element comes from a random top
    # level program, where the lost vs2 left 0x35700000.
    wide_sub = [(1, 0xaac9e69b, 0x000f, 0x356ffffa)] if not NO_FP16 else []
    if not NO_FP64:
        wide_sub.append((2, 0xb6dc9e69b5d00000, 0x0000000f, None))
    for sew, wide_val, narrow_val, expected in wide_sub:
        v = Vrf()
        uops = []
        for k, op in enumerate(("ADD", "SUB")):
            vl = VLEN_BYTES // (BITS[sew] // 8)
            u = dict(op=op, sew=sew, vm=1, vdw=1, vs2w=1, vs1en=1, vs2en=1, vdrd=0, scen=0,
                     frm=3, scalar=0, vs1=2 + 6 * k, vs2=4 + 6 * k, vd=6 + 6 * k, vl=vl,
                     vstart=0, lmul=1)
            for i in range(vl):
                sign = (i & 1) << (2 * BITS[sew] - 1)
                v.put(u["vs2"], i, 2 * BITS[sew] // 8, wide_val ^ sign)
                v.put(u["vs1"], i, BITS[sew] // 8, narrow_val + (i >> 1))
            uops.append(u)
        if expected is not None:
            check = Vrf()
            check.b[:] = v.b
            execute(check, uops[0])
            assert check.get(6, 0, 4) == expected
        emit_group(out, "wide_wv_subnormal_e%d" % BITS[sew], 0, None, uops, v)
    far_sews = [s for s in (1, 2, 3) if not (NO_FP64 and s == 3) and not (NO_FP16 and s == 1)]
    for op in FUSED + ["ADD", "SUB"]:
        for sew in far_sews:
            v = Vrf()
            uops = []
            for frm in range(5):
                vl = 2 * VLEN_BYTES // (BITS[sew] // 8)
                u = dict(op=op, sew=sew, vm=1, vdw=0, vs2w=0, vs1en=1, vs2en=1,
                         vdrd=int(op in FUSED), scen=0, frm=frm, scalar=0, vs1=2 + 6 * frm,
                         vs2=4 + 6 * frm, vd=6 + 6 * frm, vl=vl, vstart=0, lmul=2)
                for i in range(vl):
                    x1, x2, xd = far_addend_element(far, op, sew)
                    v.put(u["vs1"], i, BITS[sew] // 8, x1)
                    v.put(u["vs2"], i, BITS[sew] // 8, x2)
                    v.put(u["vd"], i, BITS[sew] // 8, xd)
                uops.append(u)
            emit_group(out, "far_addend_%s_e%d" % (op.lower(), BITS[sew]), 0, None, uops, v)

    with open(out_path, "w") as fh:
        fh.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
