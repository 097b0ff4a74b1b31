#!/usr/bin/env python3
"""Write the random vector test programs dv/tests/cases/rand_<kind>_<seed>.S."""

import argparse
import os
import random
import struct

KINDS = ("int", "fp", "mem", "mix", "perm", "arith", "nofp64", "nofp16", "chain", "stress")
SEEDS = {"nofp64": (1,), "nofp16": (1,), "mem": (1, 2, 3, 4, 5, 6), "mix": (1, 2, 3, 4, 5),
         "perm": (1, 2, 3, 4, 5, 6), "chain": (1, 2, 3, 4, 5, 6),
         "stress": (1, 2, 3, 4, 5, 6)}
# From this seed on the mem and mix programs draw every memory form, not only
# unit-stride and whole-register accesses
FORMS_SEED = 4
INDEX_TABLE_BYTES = 576
# FP widths of the arithmetic programs for the builds without FP64 or FP16
FP_WIDTHS = {"nofp64": (16, 32), "nofp16": (32, 64)}
VLENB = 64
OUT_BYTES = 4096
BUF_BYTES = 8192
MASK_BYTES = 256
COMMAND = "python3 scripts/gen_random_programs.py"

# Scalar registers: s2-s11 hold operands, f8-f15 FP scalars
XPOOL = [f"s{n}" for n in range(2, 12)]
FPOOL = [f"f{n}" for n in range(8, 16)]

# Integer single-width operations and their operand forms
INT_BINARY = [
    ("vadd", "vv vx vi"), ("vsub", "vv vx"), ("vrsub", "vx vi"),
    ("vminu", "vv vx"), ("vmin", "vv vx"), ("vmaxu", "vv vx"), ("vmax", "vv vx"),
    ("vand", "vv vx vi"), ("vor", "vv vx vi"), ("vxor", "vv vx vi"),
    ("vsll", "vv vx vu"), ("vsrl", "vv vx vu"), ("vsra", "vv vx vu"),
]
FIXED_BINARY = [
    ("vsaddu", "vv vx vi"), ("vsadd", "vv vx vi"), ("vssubu", "vv vx"), ("vssub", "vv vx"),
    ("vaaddu", "vv vx"), ("vaadd", "vv vx"), ("vasubu", "vv vx"), ("vasub", "vv vx"),
    ("vssrl", "vv vx vu"), ("vssra", "vv vx vu"),
]
INT_COMPARE = [
    ("vmseq", "vv vx vi"), ("vmsne", "vv vx vi"), ("vmsltu", "vv vx"), ("vmslt", "vv vx"),
    ("vmsleu", "vv vx vi"), ("vmsle", "vv vx vi"), ("vmsgtu", "vx vi"), ("vmsgt", "vx vi"),
]
NARROW = [("vnsrl", "wv wx wi"), ("vnsra", "wv wx wi"), ("vnclipu", "wv wx wi"),
          ("vnclip", "wv wx wi")]
WIDEN = ["vwaddu", "vwadd", "vwsubu", "vwsub"]

FP_BINARY = [
    ("vfadd", "vv vf"), ("vfsub", "vv vf"), ("vfrsub", "vf"), ("vfmul", "vv vf"),
    ("vfmin", "vv vf"), ("vfmax", "vv vf"),
    ("vfsgnj", "vv vf"), ("vfsgnjn", "vv vf"), ("vfsgnjx", "vv vf"),
]
FP_FMA = ["vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub"]
FP_WFMA = ["vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"]
FP_COMPARE = [("vmfeq", "vv vf"), ("vmfne", "vv vf"), ("vmflt", "vv vf"), ("vmfle", "vv vf"),
              ("vmfgt", "vf"), ("vmfge", "vf")]
# Multiply and divide (bv_imul) and FP divide (bv_fdiv), drawn by the arith programs
IMUL_BINARY = [
    ("vmul", "vv vx"), ("vmulh", "vv vx"), ("vmulhu", "vv vx"), ("vmulhsu", "vv vx"),
    ("vdivu", "vv vx"), ("vdiv", "vv vx"), ("vremu", "vv vx"), ("vrem", "vv vx"),
]
FIXED_MUL = [("vsmul", "vv vx")]
IMUL_MACC = [("vmacc", "vv vx"), ("vnmsac", "vv vx"), ("vmadd", "vv vx"), ("vnmsub", "vv vx")]
IMUL_WIDEN = [("vwmul", "vv vx"), ("vwmulu", "vv vx"), ("vwmulsu", "vv vx")]
IMUL_WMACC = [("vwmaccu", "vv vx"), ("vwmacc", "vv vx"), ("vwmaccsu", "vv vx"),
              ("vwmaccus", "vx")]
FP_DIVIDE = [("vfdiv", "vv vf"), ("vfrdiv", "vf"), ("vfsqrt", "v")]

FP_CVT = ["vfcvt.xu.f.v", "vfcvt.x.f.v", "vfcvt.rtz.xu.f.v", "vfcvt.rtz.x.f.v",
          "vfcvt.f.xu.v", "vfcvt.f.x.v"]
FP_WCVT_FROM_FP = ["vfwcvt.xu.f.v", "vfwcvt.x.f.v", "vfwcvt.rtz.xu.f.v", "vfwcvt.rtz.x.f.v",
                   "vfwcvt.f.f.v"]
FP_WCVT_FROM_INT = ["vfwcvt.f.xu.v", "vfwcvt.f.x.v"]
FP_NCVT_TO_INT = ["vfncvt.xu.f.w", "vfncvt.x.f.w", "vfncvt.rtz.xu.f.w", "vfncvt.rtz.x.f.w"]
FP_NCVT_TO_FP = ["vfncvt.f.xu.w", "vfncvt.f.x.w", "vfncvt.f.f.w", "vfncvt.rod.f.f.w"]

# Permutation, reduction and mask operations (the perm kind)
PERM_SLIDES = ["vslideup", "vslidedown", "vslide1up", "vslide1down", "vfslide1up",
               "vfslide1down"]
PERM_IRED = ["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu",
             "vredmax"]
PERM_WRED = ["vwredsumu", "vwredsum"]
PERM_FRED = ["vfredosum", "vfredmin", "vfredmax"]
PERM_MLOGIC = ["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"]
PERM_MSET = ["vmsbf.m", "vmsif.m", "vmsof.m"]
PERM_XDEST = ["a3", "a4", "a5"]
# Every permutation-unit instruction and form; a perm program runs on until it has drawn each
PERM_ALL = (
    [f"{name}.{form}" for name in ("vslideup", "vslidedown") for form in ("vx", "vi")]
    + ["vslide1up.vx", "vslide1down.vx", "vfslide1up.vf", "vfslide1down.vf"]
    + ["vrgather.vv", "vrgather.vx", "vrgather.vi", "vrgatherei16.vv", "vcompress.vm"]
    + [f"{name}.vs" for name in PERM_IRED + PERM_WRED + PERM_FRED]
    + ["vfredusum.vs", "vfwredosum.vs", "vfwredusum.vs"]
    + [f"{name}.mm" for name in PERM_MLOGIC] + PERM_MSET
    + ["viota.m", "vid.v", "vcpop.m", "vfirst.m", "vmv.x.s", "vmv.s.x", "vfmv.f.s", "vfmv.s.f"])

# Exponent width, mantissa width and the spread of random exponents around the bias
FP_FORMATS = {16: (5, 10, 6), 32: (8, 23, 20), 64: (11, 52, 60)}

# Units that every burst of a stress program keeps busy, one instruction each
STRESS_UNITS = ("fma", "ialu", "imul", "gather", "reduce")
STRESS_TARGET = 120
# The dot slots read their reload from the first bytes of the data region, where the
# top-level testbench looks for them
DOT_SLOT_BYTES = 1024


def group_size(emul_log):
    return 1 if emul_log <= 0 else 1 << emul_log


def overlaps(base_a, size_a, base_b, size_b):
    return base_a < base_b + size_b and base_b < base_a + size_a


def fp_special(rng, sew):
    exp_bits, man_bits, _ = FP_FORMATS[sew]
    sign = rng.getrandbits(1) << (sew - 1)
    exp_max = (1 << exp_bits) - 1
    bias = exp_max >> 1
    top = 1 << (man_bits - 1)
    choices = [
        0, exp_max << man_bits, exp_max << man_bits | top, exp_max << man_bits | 1,
        1, top - 1 | top, 1 << man_bits, (exp_max - 1) << man_bits | ((1 << man_bits) - 1),
        bias << man_bits, (bias + 1) << man_bits | top,
        exp_max << man_bits | rng.getrandbits(man_bits) | top,
    ]
    return sign | rng.choice(choices)


def fp_value(rng, sew, special=0.15):
    exp_bits, man_bits, spread = FP_FORMATS[sew]
    bias = (1 << (exp_bits - 1)) - 1
    roll = rng.random()
    if roll < special:
        return fp_special(rng, sew)
    if roll < special + 0.07:
        exponent = rng.randint(0, (1 << exp_bits) - 2)
    else:
        exponent = bias + rng.randint(-spread, spread)
    return rng.getrandbits(1) << (sew - 1) | exponent << man_bits | rng.getrandbits(man_bits)


def int_value(rng, bits):
    roll = rng.random()
    mask = (1 << bits) - 1
    if roll < 0.08:
        return 0
    if roll < 0.16:
        return mask
    if roll < 0.22:
        return 1 << (bits - 1)
    if roll < 0.28:
        return (1 << (bits - 1)) - 1
    if roll < 0.40:
        return rng.getrandbits(6)
    return rng.getrandbits(bits)


def int_special(rng, bits):
    mask = (1 << bits) - 1
    low = 1 << (bits - 1)
    roll = rng.random()
    if roll < 0.55:
        return rng.choice((0, 0, 1, mask, mask, low, low, low - 1, low + 1, mask - 1))
    return int_value(rng, bits)


def boxed_scalar(rng, sew):
    value = fp_value(rng, sew)
    if sew < 64:
        if rng.random() < 0.05:
            return rng.getrandbits(64 - sew) << sew | value
        value |= ((1 << 64) - 1) ^ ((1 << sew) - 1)
    return value


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


class Program:

    def __init__(self, kind, seed):
        self.kind = kind
        self.label = kind
        self.seed = seed
        self.rng = random.Random(f"rand_{kind}:{seed}")
        self.name = f"rand_{kind}_{seed}"
        self.lines = []
        self.vector_count = 0
        self.out_offset = 0
        self.sew = 8
        self.lmul_log = 0
        self.vl = 0
        self.recent = []
        self.freg_sew = {}
        self.masked = False
        self.buf_bytes = {"mem": BUF_BYTES, "mix": BUF_BYTES // 2,
                          "chain": BUF_BYTES // 2, "stress": BUF_BYTES // 2}.get(kind, 0)
        # Mnemonic that the next step must emit, while the arith programs cover their list
        self.force = None
        self.last = None
        self.drawn = set()
        self.fp_widths = FP_WIDTHS.get(kind, (16, 32, 64))
        self.all_forms = kind in ("mem", "mix") and seed >= FORMS_SEED or \
            kind in ("chain", "stress")
        self.index_tables = self.make_index_tables() if self.all_forms else {}
        if kind in FP_WIDTHS:
            self.kind = "arith"

    # Emission helpers

    def emit(self, text, vector=False):
        self.lines.append("    " + text)
        if vector:
            self.vector_count += 1
            self.last = text.split()[0]
            self.drawn.add(self.last)

    # Random choices that a forced mnemonic overrides

    def choose_entry(self, table):
        if self.force:
            for entry in table:
                name = entry[0] if isinstance(entry, tuple) else entry
                if self.force == name:
                    return entry
            for entry in table:
                name = entry[0] if isinstance(entry, tuple) else entry
                rest = self.force[len(name) + 1:]
                if self.force.startswith(name + ".") and "." not in rest:
                    return entry
        return self.rng.choice(table)

    def choose_form(self, name, forms):
        if self.force and self.force.startswith(name + "."):
            rest = self.force[len(name) + 1:]
            if rest in forms:
                return rest
            if rest == "vi" and "vu" in forms:
                return "vu"
        return self.rng.choice(forms)

    def comment(self, text):
        self.lines.append("")
        self.lines.append("    # " + text)

    def vlmax(self):
        elements = VLENB * 8 // self.sew
        return elements << self.lmul_log if self.lmul_log >= 0 else elements >> -self.lmul_log

    def count(self, eew):
        emul_log = self.lmul_log + eew.bit_length() - self.sew.bit_length()
        if emul_log < -3 or emul_log > 3:
            return None
        return group_size(emul_log)

    def pick(self, size, avoid=(), allow_v0=None, chain=0.0):
        # v0 is never a data source of a masked instruction, its EEW would then be 1 and SEW
        if allow_v0 is None:
            allow_v0 = not self.masked
        candidates = [base for base in range(0, 32, size)
                      if (allow_v0 or base != 0)
                      and not any(overlaps(base, size, b, s) for b, s in avoid)]
        if not candidates:
            return None
        linked = [base for base in self.recent if base in candidates]
        if linked and self.rng.random() < chain:
            # The chain programs mostly read the result of the instruction just before
            if self.kind == "chain" and linked[0] == self.recent[0] and self.rng.random() < 0.6:
                return linked[0]
            return self.rng.choice(linked)
        return self.rng.choice(candidates)

    def written(self, base):
        self.recent = ([base] + [b for b in self.recent if b != base])[:4]

    def chain(self):
        return {"mix": 0.6, "chain": 0.9, "stress": 0.3}.get(self.kind, 0.25)

    def mask_suffix(self, allowed=True):
        self.masked = allowed and self.rng.random() < 0.35
        return (", v0.t", True) if self.masked else ("", False)

    def xreg(self):
        if self.rng.random() < 0.08:
            register = self.rng.choice(XPOOL)
            self.emit(f"li {register}, {signed64(int_value(self.rng, 64))}")
            return register
        return self.rng.choice(XPOOL)

    def freg(self):
        matching = [r for r, s in self.freg_sew.items() if s == self.sew]
        if matching and self.rng.random() < 0.6:
            return self.rng.choice(matching)
        register = self.rng.choice(FPOOL)
        self.emit(f"li t2, {signed64(boxed_scalar(self.rng, self.sew))}")
        self.emit(f"fmv.d.x {register}, t2")
        self.freg_sew[register] = self.sew
        return register

    def maybe_vstart(self):
        if self.rng.random() < 0.08 and self.vl > 0:
            start = self.rng.randint(1, self.vl)
            if start < 32:
                self.emit(f"csrwi vstart, {start}")
            else:
                self.emit(f"li t2, {start}")
                self.emit("csrw vstart, t2")

    def maybe_vxrm(self):
        if self.rng.random() < 0.2:
            self.emit(f"csrwi vxrm, {self.rng.randint(0, 3)}")

    # Configuration

    def vsetvli(self, fp=False):
        sews = (16, 32, 64) if fp else (8, 16, 32, 64)
        self.sew = self.rng.choice(sews)
        # fractional LMUL only down to SEW/ELEN
        self.lmul_log = self.rng.randint(self.sew.bit_length() - 7, 3)
        vlmax = self.vlmax()
        roll = self.rng.random()
        tail = self.rng.choice(("ta", "tu"))
        mask = self.rng.choice(("ma", "mu"))
        lmul = f"mf{2 ** -self.lmul_log}" if self.lmul_log < 0 else f"m{2 ** self.lmul_log}"
        vtype = f"e{self.sew}, {lmul}, {tail}, {mask}"
        if roll < 0.15:
            self.vl = vlmax
            self.emit(f"vsetvli t0, zero, {vtype}", True)
            return
        if roll < 0.3:
            avl = self.rng.randint(0, 31)
            self.vl = min(avl, vlmax)
            self.emit(f"vsetivli t0, {avl}, {vtype}", True)
            return
        avl = self.rng.choice([0, 1, vlmax - 1, vlmax, vlmax + 1, 2 * vlmax - 1, 2 * vlmax + 3,
                               self.rng.randint(1, vlmax), self.rng.randint(1, vlmax)])
        self.vl = min(avl, vlmax)
        self.emit(f"li t1, {avl}")
        self.emit(f"vsetvli t0, t1, {vtype}", True)

    def load_mask(self):
        offset = self.rng.randint(0, MASK_BYTES - 64)
        self.emit(f"la a0, masks + {offset}")
        self.emit("vlm.v v0, (a0)", True)

    def keep(self):
        if not self.recent:
            return
        base = self.recent[0]
        size = self.rng.choice([n for n in (1, 2, 4, 8) if base % n == 0 and base + n <= 32])
        if self.out_offset + size * VLENB > OUT_BYTES:
            self.out_offset = 0
        shift = self.rng.choice((0, 0, 1, 3, 17))
        if self.out_offset + shift + size * VLENB > OUT_BYTES:
            shift = 0
        self.emit(f"la a1, out + {self.out_offset + shift}")
        self.emit(f"vs{size}r.v v{base}, (a1)", True)
        self.out_offset += size * VLENB

    def reload(self, table, sew, table_bytes):
        size = self.rng.choice((1, 2, 4, 8))
        base = self.pick(size, allow_v0=False)
        offset = self.rng.randrange(0, table_bytes - size * VLENB + 1, sew // 8)
        self.emit(f"la a0, {table} + {offset}")
        self.emit(f"vl{size}re{sew}.v v{base}, (a0)", True)
        self.written(base)

    # Integer and fixed point

    def int_single(self, table, fixed):
        name, forms = self.choose_entry(table)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, masked = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        vd = self.pick(size, allow_v0=False, chain=0.3)
        if fixed:
            self.maybe_vxrm()
        self.maybe_vstart()
        if form == "vv":
            vs1 = self.pick(size, chain=self.chain())
            self.emit(f"{name}.vv v{vd}, v{vs2}, v{vs1}{suffix}", True)
        elif form == "vx":
            self.emit(f"{name}.vx v{vd}, v{vs2}, {self.xreg()}{suffix}", True)
        elif form == "vi":
            self.emit(f"{name}.vi v{vd}, v{vs2}, {self.rng.randint(-16, 15)}{suffix}", True)
        else:
            self.emit(f"{name}.vi v{vd}, v{vs2}, {self.rng.randint(0, 31)}{suffix}", True)
        self.written(vd)

    def int_compare(self):
        name, forms = self.choose_entry(INT_COMPARE)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        avoid = [(vs2, size)]
        operand = None
        if form == "vv":
            vs1 = self.pick(size, chain=self.chain())
            avoid.append((vs1, size))
            operand = f"v{vs1}"
        elif form == "vx":
            operand = self.xreg()
        else:
            operand = str(self.rng.randint(-16, 15))
        vd = self.pick(1, avoid, allow_v0=self.rng.random() < 0.3)
        if vd is None:
            return
        self.maybe_vstart()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)

    def int_carry(self):
        size = self.count(self.sew)
        name = self.choose_entry(("vadc", "vsbc", "vmadc", "vmsbc"))
        forms = ["vv", "vx"] + (["vi"] if name in ("vadc", "vmadc") else [])
        if self.force and self.force.startswith(name + "."):
            form = self.force[len(name) + 1:][:2]
        else:
            form = self.rng.choice(forms)
        if self.force and name in ("vmadc", "vmsbc"):
            carry = self.force.endswith("m")
        else:
            carry = name in ("vadc", "vsbc") or self.rng.random() < 0.5
        self.masked = carry
        vs2 = self.pick(size, chain=self.chain())
        avoid = [(vs2, size)]
        if form == "vv":
            vs1 = self.pick(size, chain=self.chain())
            avoid.append((vs1, size))
            operand = f"v{vs1}"
        elif form == "vx":
            operand = self.xreg()
        else:
            operand = str(self.rng.randint(-16, 15))
        self.maybe_vstart()
        if name in ("vadc", "vsbc"):
            vd = self.pick(size, allow_v0=False, chain=0.3)
            self.emit(f"{name}.{form}m v{vd}, v{vs2}, {operand}, v0", True)
            self.written(vd)
            return
        vd = self.pick(1, avoid + [(0, 1)])
        if vd is None:
            return
        if carry:
            self.emit(f"{name}.{form}m v{vd}, v{vs2}, {operand}, v0", True)
        else:
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}", True)

    def int_narrow(self):
        if self.sew > 32 or self.lmul_log > 2:
            return False
        name, forms = self.choose_entry(NARROW)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        wide = self.count(2 * self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(wide, chain=self.chain())
        vd = self.pick(size, [(vs2, wide)], allow_v0=False)
        if name.startswith("vnclip"):
            self.maybe_vxrm()
        self.maybe_vstart()
        if form == "wv":
            vs1 = self.pick(size, [(vs2, wide)])
            operand = f"v{vs1}"
        elif form == "wx":
            operand = self.xreg()
        else:
            operand = str(self.rng.randint(0, 31))
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)
        return True

    def int_widen(self):
        if self.sew > 32 or self.lmul_log > 2:
            return False
        name = self.choose_entry(WIDEN)
        form = self.choose_form(name, ("vv", "vx", "wv", "wx"))
        size = self.count(self.sew)
        wide = self.count(2 * self.sew)
        suffix, _ = self.mask_suffix()
        vd = self.pick(wide, allow_v0=False, chain=0.3)
        if form[0] == "w":
            vs2 = vd if self.rng.random() < 0.3 else self.pick(wide, chain=self.chain())
        else:
            vs2 = self.pick(size, [(vd, wide)], chain=self.chain())
        self.maybe_vstart()
        if form[1] == "v":
            avoid = [(vd, wide)] + ([(vs2, wide)] if form[0] == "w" else [])
            vs1 = self.pick(size, avoid, chain=self.chain())
            operand = f"v{vs1}"
        else:
            operand = self.xreg()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)
        return True

    def int_extend(self):
        factors = [f for f in (2, 4, 8) if self.sew // f >= 8 and self.count(self.sew // f)]
        if not factors:
            return False
        if self.force and self.force[-1].isdigit() and int(self.force[-1]) in factors:
            factor = int(self.force[-1])
        else:
            factor = self.rng.choice(factors)
        size = self.count(self.sew)
        narrow = self.count(self.sew // factor)
        suffix, _ = self.mask_suffix()
        vd = self.pick(size, allow_v0=False, chain=0.3)
        vs2 = self.pick(narrow, [(vd, size)], chain=self.chain())
        self.maybe_vstart()
        name = self.choose_entry(("vzext", "vsext"))
        self.emit(f"{name}.vf{factor} v{vd}, v{vs2}{suffix}", True)
        self.written(vd)
        return True

    def int_move(self):
        size = self.count(self.sew)
        roll = self.rng.random()
        if self.force:
            roll = {"vmv.v": 0.3, "vmerg": 0.7}.get(self.force[:5], 0.1)
        if roll < 0.25:
            count = self.choose_entry((1, 2, 4, 8)) if not self.force else int(self.force[3])
            vd = self.pick(count, allow_v0=False)
            vs2 = self.pick(count, chain=self.chain())
            if self.rng.random() < 0.3:
                self.maybe_vstart()
            self.emit(f"vmv{count}r.v v{vd}, v{vs2}", True)
            self.written(vd)
            return
        vd = self.pick(size, allow_v0=False, chain=0.3)
        self.masked = roll >= 0.6
        self.maybe_vstart()
        form = self.rng.choice(("v", "x", "i")) if not self.force else self.force[-2 if roll >= 0.6 else -1]
        if form == "v":
            operand = f"v{self.pick(size, chain=self.chain())}"
        elif form == "x":
            operand = self.xreg()
        else:
            operand = str(self.rng.randint(-16, 15))
        if roll < 0.6:
            self.emit(f"vmv.v.{form} v{vd}, {operand}", True)
        else:
            vs2 = self.pick(size, chain=self.chain())
            kind = {"v": "vvm", "x": "vxm", "i": "vim"}[form]
            self.emit(f"vmerge.{kind} v{vd}, v{vs2}, {operand}, v0", True)
        self.written(vd)

    def int_step(self):
        roll = self.rng.random()
        if roll < 0.22:
            self.int_single(INT_BINARY, False)
        elif roll < 0.38:
            self.int_single(FIXED_BINARY, True)
        elif roll < 0.50:
            self.int_compare()
        elif roll < 0.58:
            self.int_carry()
        elif roll < 0.68:
            if not self.int_narrow():
                self.int_single(INT_BINARY, False)
        elif roll < 0.78:
            if not self.int_widen():
                self.int_single(FIXED_BINARY, True)
        elif roll < 0.85:
            if not self.int_extend():
                self.int_compare()
        else:
            self.int_move()

    # Multiply and divide

    def special_load(self, base, size, table):
        # Whole-register load of special operands into a source just before its use
        offset = self.rng.randrange(0, 1024 - size * VLENB + 1, 8)
        self.emit(f"la a0, {table} + {offset}")
        self.emit(f"vl{size}re8.v v{base}, (a0)", True)

    def imul_single(self, table, fixed):
        name, forms = self.choose_entry(table)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        vs1 = self.pick(size, chain=self.chain()) if form == "vv" else None
        vd = self.pick(size, allow_v0=False, chain=0.3)
        # The stress programs keep loads for the memory steps, so that units overlap
        if self.kind != "stress" and self.rng.random() < 0.5:
            self.special_load(vs2, size, f"int{self.sew}")
        if self.kind != "stress" and vs1 is not None and vs1 != vs2 and self.rng.random() < 0.5:
            self.special_load(vs1, size, f"int{self.sew}")
        if fixed:
            self.maybe_vxrm()
        self.maybe_vstart()
        operand = f"v{vs1}" if form == "vv" else self.xreg()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)

    def imul_macc(self):
        name, forms = self.choose_entry(IMUL_MACC)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vd = self.pick(size, allow_v0=False, chain=self.chain())
        vs2 = self.pick(size, chain=self.chain())
        operand = f"v{self.pick(size, chain=self.chain())}" if form == "vv" else self.xreg()
        self.maybe_vstart()
        self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}", True)
        self.written(vd)

    def imul_widen(self):
        if self.sew > 32 or self.lmul_log > 2:
            return False
        table = IMUL_WMACC if self.force in ([f"{n}.{f}" for n, fs in IMUL_WMACC
                                              for f in fs.split()]) else None
        if table is None and not self.force:
            table = IMUL_WMACC if self.rng.random() < 0.5 else IMUL_WIDEN
        name, forms = self.choose_entry(table or IMUL_WIDEN)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        wide = self.count(2 * self.sew)
        suffix, _ = self.mask_suffix()
        vd = self.pick(wide, allow_v0=False, chain=0.3)
        vs2 = self.pick(size, [(vd, wide)], chain=self.chain())
        if form == "vv":
            operand = f"v{self.pick(size, [(vd, wide)], chain=self.chain())}"
        else:
            operand = self.xreg()
        self.maybe_vstart()
        if name.startswith("vwmacc"):
            self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}", True)
        else:
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)
        return True

    def fp_divide(self):
        name, forms = self.choose_entry(FP_DIVIDE)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        vs1 = self.pick(size, chain=self.chain()) if form == "vv" else None
        vd = self.pick(size, allow_v0=False, chain=0.3)
        if self.kind != "stress" and self.rng.random() < 0.4:
            self.special_load(vs2, size, f"fp{self.sew}")
        self.maybe_vstart()
        if form == "v":
            self.emit(f"{name}.v v{vd}, v{vs2}{suffix}", True)
        else:
            operand = f"v{vs1}" if form == "vv" else self.freg()
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)

    # Floating point

    def fp_binary(self):
        name, forms = self.choose_entry(FP_BINARY)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        vd = self.pick(size, allow_v0=False, chain=0.3)
        operand = f"v{self.pick(size, chain=self.chain())}" if form == "vv" else self.freg()
        self.maybe_vstart()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)

    def fp_fma(self):
        name = self.choose_entry(FP_FMA)
        form = self.choose_form(name, ("vv", "vf"))
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vd = self.pick(size, allow_v0=False, chain=self.chain())
        vs2 = self.pick(size, chain=self.chain())
        operand = f"v{self.pick(size, chain=self.chain())}" if form == "vv" else self.freg()
        self.maybe_vstart()
        self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}", True)
        self.written(vd)

    def fp_widen(self):
        if self.sew > 32 or self.lmul_log > 2 or 2 * self.sew not in self.fp_widths:
            return False
        size = self.count(self.sew)
        wide = self.count(2 * self.sew)
        suffix, _ = self.mask_suffix()
        vd = self.pick(wide, allow_v0=False, chain=0.3)
        form = self.rng.choice(("vv", "vf"))
        roll = self.rng.random()
        if self.force:
            form = "vv" if self.force[-1] == "v" else "vf"
            if self.force[:6] in ("vfwadd", "vfwsub") and self.force[-2] == "w":
                roll = 0.5
            elif self.force[:6] in ("vfwadd", "vfwsub", "vfwmul"):
                roll = 0.7
            else:
                roll = 0.1
        if 0.35 <= roll < 0.6:
            vs2 = vd if self.rng.random() < 0.3 else self.pick(wide, chain=self.chain())
            avoid = [(vd, wide), (vs2, wide)]
        else:
            vs2 = self.pick(size, [(vd, wide)], chain=self.chain())
            avoid = [(vd, wide)]
        operand = (f"v{self.pick(size, avoid, chain=self.chain())}" if form == "vv"
                   else self.freg())
        if roll < 0.35:
            name = self.choose_entry(FP_WFMA)
            self.maybe_vstart()
            self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}", True)
        elif roll < 0.6:
            name = self.choose_entry(("vfwadd", "vfwsub"))
            form = "wv" if form == "vv" else "wf"
            self.maybe_vstart()
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        else:
            name = self.choose_entry(("vfwadd", "vfwsub", "vfwmul"))
            self.maybe_vstart()
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)
        return True

    def fp_compare(self):
        name, forms = self.choose_entry(FP_COMPARE)
        form = self.choose_form(name, forms.split())
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        avoid = [(vs2, size)]
        if form == "vv":
            vs1 = self.pick(size, chain=self.chain())
            avoid.append((vs1, size))
            operand = f"v{vs1}"
        else:
            operand = self.freg()
        vd = self.pick(1, avoid, allow_v0=self.rng.random() < 0.3)
        if vd is None:
            return
        self.maybe_vstart()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)

    def fp_unary(self):
        size = self.count(self.sew)
        roll = self.rng.random()
        if self.force:
            roll = {"vfclass.v": 0.1, "vfmv.v.f": 0.3, "vfmerge.vfm": 0.4}.get(self.force, 0.7)
        vd = self.pick(size, allow_v0=False, chain=0.3)
        if roll < 0.2:
            suffix, _ = self.mask_suffix()
            vs2 = self.pick(size, chain=self.chain())
            self.maybe_vstart()
            self.emit(f"vfclass.v v{vd}, v{vs2}{suffix}", True)
        elif roll < 0.35:
            self.maybe_vstart()
            self.emit(f"vfmv.v.f v{vd}, {self.freg()}", True)
        elif roll < 0.5:
            self.masked = True
            vs2 = self.pick(size, chain=self.chain())
            self.maybe_vstart()
            self.emit(f"vfmerge.vfm v{vd}, v{vs2}, {self.freg()}, v0", True)
        else:
            suffix, _ = self.mask_suffix()
            vs2 = self.pick(size, chain=self.chain())
            self.maybe_vstart()
            self.emit(f"{self.choose_entry(FP_CVT)} v{vd}, v{vs2}{suffix}", True)
        self.written(vd)

    def fp_convert_width(self):
        if self.sew > 32 or self.lmul_log > 2 or 2 * self.sew not in self.fp_widths:
            return False
        if self.sew != 8 and self.sew not in self.fp_widths:
            return False
        size = self.count(self.sew)
        wide = self.count(2 * self.sew)
        suffix, _ = self.mask_suffix()
        choices = []
        if self.sew >= 16:
            choices += [(name, "widen") for name in FP_WCVT_FROM_FP]
            choices += [(name, "narrow") for name in FP_NCVT_TO_FP if self.sew >= 16]
        choices += [(name, "widen") for name in FP_WCVT_FROM_INT]
        choices += [(name, "narrow") for name in FP_NCVT_TO_INT]
        name, direction = self.choose_entry(choices)
        if direction == "widen":
            vd = self.pick(wide, allow_v0=False, chain=0.3)
            vs2 = self.pick(size, [(vd, wide)], chain=self.chain())
        else:
            vs2 = self.pick(wide, chain=self.chain())
            vd = self.pick(size, [(vs2, wide)], allow_v0=False)
        self.maybe_vstart()
        self.emit(f"{name} v{vd}, v{vs2}{suffix}", True)
        self.written(vd)
        return True

    def fp_step(self):
        if self.rng.random() < 0.1:
            self.emit(f"fsrmi {self.rng.randint(0, 4)}")
        if self.sew == 8 or self.sew not in self.fp_widths:
            if not self.fp_convert_width():
                self.int_step()
            return
        roll = self.rng.random()
        if roll < 0.22:
            self.fp_binary()
        elif roll < 0.42:
            self.fp_fma()
        elif roll < 0.55:
            if not self.fp_widen():
                self.fp_fma()
        elif roll < 0.67:
            self.fp_compare()
        elif roll < 0.82:
            self.fp_unary()
        elif not self.fp_convert_width():
            self.fp_binary()

    # Memory

    def mem_unit_stride(self, ff=False):
        eew = self.rng.choice((8, 16, 32, 64))
        size = self.count(eew)
        if size is None:
            return
        if ff:
            self.mem_segment_unit(eew, 1, True)
            return
        store = self.rng.random() < 0.45
        suffix, masked = self.mask_suffix()
        register = self.pick(size, allow_v0=not masked and store,
                             chain=self.chain() if store else 0.0)
        footprint = 512
        offset = self.rng.randrange(0, self.buf_bytes - footprint + 1, eew // 8)
        self.emit(f"la a0, buf + {offset}")
        self.maybe_vstart()
        if store:
            self.emit(f"vse{eew}.v v{register}, (a0){suffix}", True)
        else:
            self.emit(f"vle{eew}.v v{register}, (a0){suffix}", True)
            self.written(register)

    # Index tables of the all-forms programs: values that are multiples of 8 (any data
    # SEW), any byte (SEW 8 only), and distinct values for the unordered stores. The EEW 64
    # tables hold some negative offsets, reached by the address wrapping round.
    def make_index_tables(self):
        rng = random.Random(f"rand_{self.kind}:{self.seed}:index")
        reach = self.buf_bytes // 2
        tables = {}
        for eew in (8, 16, 32, 64):
            entries = INDEX_TABLE_BYTES * 8 // eew
            top = min(reach - 64, (1 << eew) - 8)
            for family in ("w", "b"):
                values = []
                repeat = []
                for _ in range(entries):
                    roll = rng.random()
                    if roll < 0.15 and repeat:
                        value = rng.choice(repeat)
                    elif eew == 64 and roll < 0.27:
                        value = -rng.randint(1, reach // 2)
                    else:
                        value = rng.randint(0, top if roll < 0.8 else 64)
                    if family == "w":
                        value -= value % 8
                    repeat = (repeat + [value])[-8:]
                    values.append(value)
                tables[f"ix{family}{eew}"] = (eew, values)
            grain = 8 if eew == 8 else 16
            distinct = list(range(0, min(reach, 256 if eew == 8 else reach), grain))
            rng.shuffle(distinct)
            values = [distinct[n % len(distinct)] for n in range(entries)]
            tables[f"ixp{eew}"] = (eew, values)
        return tables

    def index_table_lines(self):
        lines = []
        directive = {8: "byte", 16: "hword", 32: "word", 64: "dword"}
        for label, (eew, values) in self.index_tables.items():
            lines.append("    .balign 8")
            lines.append(f"{label}:")
            mask = (1 << eew) - 1
            for start in range(0, len(values), 8):
                chunk = values[start:start + 8]
                lines.append(f"    .{directive[eew]} " + ", ".join(str(v & mask) for v in chunk))
        return lines

    def mem_vstart(self):
        if self.vl > 0 and self.rng.random() < 0.15:
            start = min(self.rng.randint(1, self.vl), 511)
            self.emit(f"li t2, {start}")
            self.emit("csrw vstart, t2")

    def base_register(self, offset):
        self.emit(f"la a0, buf{offset:+d}")

    # A register group of NF fields of SIZE registers each, none of them in AVOID
    def pick_fields(self, size, nf, avoid=(), allow_v0=True):
        candidates = [base for base in range(0, 33 - nf * size, size)
                      if (allow_v0 or base != 0)
                      and not any(overlaps(base, nf * size, b, s) for b, s in avoid)]
        if not candidates:
            return None
        linked = [base for base in self.recent if base in candidates]
        if linked and self.rng.random() < self.chain():
            return self.rng.choice(linked)
        return self.rng.choice(candidates)

    def segment_count(self, size):
        return self.rng.randint(2, 8 // size)

    # Unit-stride segments and fault-only-first loads: NF x vl x EEW/8 <= 512 bytes
    def mem_segment_unit(self, eew, nf, ff=False):
        size = self.count(eew)
        if size is None or nf * size > 8:
            return
        store = not ff and self.rng.random() < 0.45
        suffix, masked = self.mask_suffix()
        register = self.pick_fields(size, nf, allow_v0=not masked)
        if register is None:
            return
        offset = self.rng.randrange(0, self.buf_bytes - 512 + 1, eew // 8)
        self.base_register(offset)
        self.mem_vstart()
        segment = f"seg{nf}" if nf > 1 else ""
        if store:
            self.emit(f"vs{segment}e{eew}.v v{register}, (a0){suffix}", True)
        else:
            tail = "ff" if ff else ""
            self.emit(f"vl{segment}e{eew}{tail}.v v{register}, (a0){suffix}", True)
            self.written(register)

    # Positive, negative and zero strides, with the whole walk inside the buffer
    def mem_strided(self, segment=False):
        eew = self.rng.choice((8, 16, 32, 64))
        size = self.count(eew)
        if size is None or (segment and size > 4):
            return
        nf = self.segment_count(size) if segment else 1
        grain = eew // 8
        segment_bytes = nf * grain
        steps = max(self.vl - 1, 1)
        largest = (self.buf_bytes - segment_bytes) // steps // grain * grain
        roll = self.rng.random()
        if roll < 0.12:
            magnitude = 0
        elif roll < 0.35:
            magnitude = min(largest, grain * self.rng.randint(1, nf + 1))
        elif roll < 0.5:
            magnitude = min(largest, segment_bytes)
        elif roll < 0.6:
            magnitude = largest
        else:
            magnitude = grain * self.rng.randint(0, largest // grain)
        negative = magnitude and self.rng.random() < 0.35
        walk = (self.vl - 1) * magnitude if self.vl else 0
        if negative:
            offset = self.rng.randrange(walk, self.buf_bytes - segment_bytes + 1, grain)
        else:
            offset = self.rng.randrange(0, self.buf_bytes - segment_bytes - walk + 1, grain)
        store = self.rng.random() < 0.45
        suffix, masked = self.mask_suffix()
        register = self.pick_fields(size, nf, allow_v0=not masked)
        if register is None:
            return
        self.base_register(offset)
        if magnitude == 0 and self.rng.random() < 0.5:
            stride = "zero"
        else:
            stride = "t1"
            self.emit(f"li t1, {-magnitude if negative else magnitude}")
        self.mem_vstart()
        segment = f"seg{nf}" if nf > 1 else ""
        if store:
            self.emit(f"vss{segment}e{eew}.v v{register}, (a0), {stride}{suffix}", True)
        else:
            self.emit(f"vls{segment}e{eew}.v v{register}, (a0), {stride}{suffix}", True)
            self.written(register)

    # Ordered and unordered indexed accesses. An unordered store whose elements could
    # write one byte twice is made ordered, because memory would then hold either value.
    def mem_indexed(self, nf):
        size = self.count(self.sew)
        if nf * size > 8:
            return
        widths = [eew for eew in (8, 16, 32, 64) if self.count(eew) is not None]
        index_eew = self.rng.choice(widths)
        index_size = self.count(index_eew)
        store = self.rng.random() < 0.45
        ordered = self.rng.random() < 0.5
        if store and not ordered:
            family = "p"
        else:
            family = "b" if self.sew == 8 and self.rng.random() < 0.5 else "w"
        label = f"ix{family}{index_eew}"
        _, values = self.index_tables[label]
        table_offset = self.rng.randrange(0, INDEX_TABLE_BYTES - index_size * VLENB + 1,
                                          index_eew // 8)
        used = values[table_offset * 8 // index_eew:][:max(self.vl, 1)]
        segment_bytes = nf * self.sew // 8
        if family == "p":
            spans = sorted(used)
            if any(b - a < segment_bytes for a, b in zip(spans, spans[1:])):
                ordered = True
        low = min(used)
        high = max(used) + segment_bytes
        grain = self.sew // 8
        first = -(low // grain) * grain
        if first > self.buf_bytes - high:
            return
        offset = self.rng.randrange(first, self.buf_bytes - high + 1, grain)

        suffix, masked = self.mask_suffix()
        index = self.pick(index_size, allow_v0=not masked)
        if index is None:
            return
        # A register gives its sources one EEW only, so data and index never overlap
        register = self.pick_fields(size, nf, [(index, index_size)], allow_v0=not masked)
        if register is None:
            return
        self.emit(f"la a0, {label} + {table_offset}")
        self.emit(f"vl{index_size}re{index_eew}.v v{index}, (a0)", True)
        self.base_register(offset)
        self.mem_vstart()
        name = ("vs" if store else "vl") + ("ox" if ordered else "ux")
        segment = f"seg{nf}" if nf > 1 else ""
        self.emit(f"{name}{segment}ei{index_eew}.v v{register}, (a0), v{index}{suffix}", True)
        if not store:
            self.written(register)

    def mem_segment(self):
        roll = self.rng.random()
        if roll < 0.4:
            eew = self.rng.choice((8, 16, 32, 64))
            size = self.count(eew)
            if size is None or size > 4:
                return
            nf = self.segment_count(size)
            self.mem_segment_unit(eew, nf, ff=self.rng.random() < 0.25)
        elif roll < 0.65:
            self.mem_strided(segment=True)
        else:
            size = self.count(self.sew)
            self.mem_indexed(self.segment_count(size) if size <= 4 else 2)

    def mem_whole(self):
        count = self.rng.choice((1, 2, 4, 8))
        eew = self.rng.choice((8, 16, 32, 64))
        store = self.rng.random() < 0.45
        register = self.pick(count, allow_v0=store, chain=self.chain() if store else 0.0)
        offset = self.rng.randrange(0, self.buf_bytes - count * VLENB + 1, eew // 8)
        self.emit(f"la a0, buf + {offset}")
        if self.rng.random() < 0.1:
            start = self.rng.randint(1, count * VLENB * 8 // eew - 1)
            self.emit(f"li t2, {start}")
            self.emit("csrw vstart, t2")
        if store:
            self.emit(f"vs{count}r.v v{register}, (a0)", True)
        else:
            self.emit(f"vl{count}re{eew}.v v{register}, (a0)", True)
            self.written(register)

    def mem_mask(self):
        offset = self.rng.randint(0, self.buf_bytes - 64)
        self.emit(f"la a0, buf + {offset}")
        if self.rng.random() < 0.5:
            register = self.pick(1, chain=self.chain())
            self.emit(f"vsm.v v{register}, (a0)", True)
        else:
            register = 0 if self.rng.random() < 0.5 else self.pick(1)
            self.emit(f"vlm.v v{register}, (a0)", True)

    def mem_step(self):
        roll = self.rng.random()
        if self.all_forms:
            if roll < 0.18:
                self.mem_unit_stride(ff=self.rng.random() < 0.3)
            elif roll < 0.38:
                self.mem_strided()
            elif roll < 0.62:
                self.mem_indexed(1)
            elif roll < 0.88:
                self.mem_segment()
            elif roll < 0.96:
                self.mem_whole()
            else:
                self.mem_mask()
            return
        if roll < 0.6:
            self.mem_unit_stride()
        elif roll < 0.85:
            self.mem_whole()
        else:
            self.mem_mask()

    # Arithmetic coverage

    def fp_only(self, step):
        def run():
            if self.sew in self.fp_widths:
                step()
        return run

    def arith_catalog(self):
        """Every arithmetic mnemonic that the unit executes, with the step that emits it."""
        catalog = {}

        def add(table, step):
            for entry in table:
                name, forms = entry if isinstance(entry, tuple) else (entry, "")
                for form in forms.split() or [None]:
                    form = "vi" if form == "vu" else form
                    catalog[name if form is None else f"{name}.{form}"] = step

        add(INT_BINARY, lambda: self.int_single(INT_BINARY, False))
        add(FIXED_BINARY, lambda: self.int_single(FIXED_BINARY, True))
        add(INT_COMPARE, self.int_compare)
        add([("vadc", "vvm vxm vim"), ("vsbc", "vvm vxm"), ("vmadc", "vvm vxm vim vv vx vi"),
             ("vmsbc", "vvm vxm vv vx")], self.int_carry)
        add(NARROW, self.int_narrow)
        add([(name, "vv vx wv wx") for name in WIDEN], self.int_widen)
        add([("vzext", "vf2 vf4 vf8"), ("vsext", "vf2 vf4 vf8")], self.int_extend)
        add([("vmv1r", "v"), ("vmv2r", "v"), ("vmv4r", "v"), ("vmv8r", "v"),
             ("vmv.v", "v x i"), ("vmerge", "vvm vxm vim")], self.int_move)
        add(IMUL_BINARY, lambda: self.imul_single(IMUL_BINARY, False))
        add(FIXED_MUL, lambda: self.imul_single(FIXED_MUL, True))
        add(IMUL_MACC, self.imul_macc)
        add(IMUL_WIDEN + IMUL_WMACC, self.imul_widen)
        add(FP_BINARY, self.fp_only(self.fp_binary))
        add([(name, "vv vf") for name in FP_FMA], self.fp_only(self.fp_fma))
        add([(name, "vv vf") for name in FP_WFMA] + [("vfwadd", "vv vf wv wf"),
             ("vfwsub", "vv vf wv wf"), ("vfwmul", "vv vf")], self.fp_only(self.fp_widen))
        add(FP_COMPARE, self.fp_only(self.fp_compare))
        add(["vfclass.v", "vfmv.v.f", "vfmerge.vfm"] + FP_CVT, self.fp_only(self.fp_unary))
        add(FP_WCVT_FROM_FP + FP_WCVT_FROM_INT + FP_NCVT_TO_INT + FP_NCVT_TO_FP,
            self.fp_convert_width)
        add(FP_DIVIDE, self.fp_only(self.fp_divide))
        return catalog

    def arith_step(self, catalog, pending):
        if pending:
            self.force = pending.pop(0)
            self.last = None
            catalog[self.force]()
            if self.last != self.force:
                pending.append(self.force)
            self.force = None
            return
        roll = self.rng.random()
        if roll < 0.25:
            self.int_step()
        elif roll < 0.35:
            self.imul_single(IMUL_BINARY, False)
        elif roll < 0.4:
            self.imul_single(FIXED_MUL, True)
        elif roll < 0.48:
            self.imul_macc()
        elif roll < 0.55:
            if not self.imul_widen():
                self.imul_macc()
        elif roll < 0.85 or self.sew not in self.fp_widths:
            self.fp_step()
        else:
            self.fp_divide()
    # Permutation unit

    def perm_offset(self):
        vlmax = self.vlmax()
        value = self.rng.choice([0, 1, 2, vlmax - 1, vlmax, vlmax + 5, (1 << 32) + 1, -1,
                                 self.rng.randint(0, vlmax), self.rng.randint(0, vlmax)])
        self.emit(f"li t2, {value}")
        return "t2"

    def perm_slide(self):
        name = self.rng.choice(PERM_SLIDES)
        if name.startswith("vf") and self.sew == 8:
            name = "v" + name[2:]
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        up = "up" in name
        vd = self.pick(size, [(vs2, size)] if up else (), chain=0.3)
        if vd is None:
            return
        self.maybe_vstart()
        if name.startswith("vf"):
            form, operand = "vf", self.freg()
        elif "slide1" in name:
            form, operand = "vx", self.xreg()
        elif self.rng.random() < 0.3:
            form, operand = "vi", str(self.rng.randint(0, 31))
        else:
            form, operand = "vx", self.perm_offset()
        self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)

    def perm_index(self, eew, size, avoid):
        base = self.pick(size, avoid)
        if base is not None and self.rng.random() < 0.6:
            offset = self.rng.randrange(0, 1024 - size * VLENB + 1, eew // 8)
            self.emit(f"la a0, index{eew} + {offset}")
            self.emit(f"vl{size}re{eew}.v v{base}, (a0)", True)
        return base

    def perm_gather(self):
        form = self.rng.choice(("vv", "vx", "vi", "ei16", "compress"))
        size = self.count(self.sew)
        if form == "ei16" and self.count(16) is None:
            form = "vv"
        suffix, _ = self.mask_suffix(form != "compress")
        vs2 = self.pick(size, chain=self.chain())
        avoid = [(vs2, size)]
        operand = None
        if form in ("vv", "ei16"):
            eew = self.sew if form == "vv" else 16
            index_size = self.count(eew)
            # RVV 1.0 reserves sources that overlap at different EEWs
            vs1 = self.perm_index(eew, index_size, [(vs2, size)] if eew != self.sew else [])
            if vs1 is None:
                return
            avoid.append((vs1, index_size))
            operand = f"v{vs1}"
        elif form == "compress":
            vs1 = self.pick(1, allow_v0=True)
            # The mask source has EEW 1, so it stays out of the data group
            if overlaps(vs1, 1, vs2, size):
                vs1 = self.pick(1, [(vs2, size)], allow_v0=True)
            avoid.append((vs1, 1))
            operand = f"v{vs1}"
        vd = self.pick(size, avoid, chain=0.3)
        if vd is None:
            return
        if form != "compress":
            self.maybe_vstart()
        if form == "vx":
            operand = self.perm_offset()
        elif form == "vi":
            operand = str(self.rng.randint(0, 31))
        if form == "compress":
            self.emit(f"vcompress.vm v{vd}, v{vs2}, {operand}", True)
        elif form == "ei16":
            self.emit(f"vrgatherei16.vv v{vd}, v{vs2}, {operand}{suffix}", True)
        else:
            self.emit(f"vrgather.{form} v{vd}, v{vs2}, {operand}{suffix}", True)
        self.written(vd)

    # The reference ISS adds vfredusum in element order, so its operands come from the
    # exact tables, where every order gives the same sum and flags.
    def perm_reduce(self):
        size = self.count(self.sew)
        suffix, _ = self.mask_suffix()
        vs2 = self.pick(size, chain=self.chain())
        vs1 = self.pick(1, chain=self.chain())
        vd = self.pick(1, chain=0.3)
        roll = self.rng.random()
        if self.sew == 8 or roll < 0.45:
            if self.sew <= 32 and self.rng.random() < 0.25:
                name = self.rng.choice(PERM_WRED)
            else:
                name = self.rng.choice(PERM_IRED)
        elif roll < 0.75:
            name = self.rng.choice(PERM_FRED + (["vfwredosum"] if self.sew <= 32 else []))
        else:
            name = "vfwredusum" if self.sew <= 32 and self.rng.random() < 0.4 else "vfredusum"
        # Ordered sums take one element per adder latency, which would hold up the stress
        # programs' in-order launch, so those programs order only short groups
        if self.kind == "stress" and self.lmul_log > 0 and name in ("vfredosum", "vfwredosum"):
            name = name.replace("osum", "usum")
        # A widening reduction reads vs1 at 2 x SEW, so it stays out of the vs2 group
        if name[:3] in ("vwr", "vfw") and overlaps(vs1, 1, vs2, size):
            vs1 = self.pick(1, [(vs2, size)], chain=self.chain())
        if name.endswith("usum"):
            wide = 2 * self.sew if name == "vfwredusum" else self.sew
            offset = self.rng.randrange(0, 1024 - size * VLENB + 1, self.sew // 8)
            self.emit(f"la a0, exact{self.sew} + {offset}")
            self.emit(f"vl{size}re{self.sew}.v v{vs2}, (a0)", True)
            self.emit(f"la a0, exact{wide} + {self.rng.randrange(0, 512, wide // 8)}")
            self.emit(f"vl1re{wide}.v v{vs1}, (a0)", True)
        if name.startswith("vf") and self.rng.random() < 0.2:
            self.emit(f"fsrmi {self.rng.randint(0, 4)}")
        self.emit(f"{name}.vs v{vd}, v{vs2}, v{vs1}{suffix}", True)
        self.written(vd)

    def perm_mask(self):
        roll = self.rng.random()
        size = self.count(self.sew)
        if roll < 0.3:
            vs2, vs1, vd = (self.pick(1, allow_v0=True) for _ in range(3))
            self.maybe_vstart()
            self.emit(f"{self.rng.choice(PERM_MLOGIC)}.mm v{vd}, v{vs2}, v{vs1}", True)
        elif roll < 0.55:
            suffix, _ = self.mask_suffix()
            vs2 = self.pick(1, chain=self.chain())
            vd = self.pick(1, [(vs2, 1)])
            self.emit(f"{self.rng.choice(PERM_MSET)} v{vd}, v{vs2}{suffix}", True)
        elif roll < 0.7:
            suffix, _ = self.mask_suffix()
            vs2 = self.pick(1, chain=self.chain())
            vd = self.pick(size, [(vs2, 1)], chain=0.3)
            if vd is None:
                return
            self.emit(f"viota.m v{vd}, v{vs2}{suffix}", True)
        elif roll < 0.8:
            suffix, _ = self.mask_suffix()
            vd = self.pick(size, chain=0.3)
            self.maybe_vstart()
            self.emit(f"vid.v v{vd}{suffix}", True)
        else:
            suffix, _ = self.mask_suffix()
            vs2 = self.pick(1, chain=self.chain())
            name = self.rng.choice(("vcpop.m", "vfirst.m"))
            self.emit(f"{name} {self.rng.choice(PERM_XDEST)}, v{vs2}{suffix}", True)
            return
        self.written(vd)

    def perm_move(self):
        size = self.count(self.sew)
        roll = self.rng.random()
        if self.sew == 8:
            roll = roll / 2
        if roll < 0.25:
            self.emit(f"vmv.x.s {self.rng.choice(PERM_XDEST)}, v{self.pick(size)}", True)
            return
        if roll < 0.5:
            vd = self.pick(1, allow_v0=True)
            self.maybe_vstart()
            self.emit(f"vmv.s.x v{vd}, {self.xreg()}", True)
        elif roll < 0.75:
            self.emit(f"vfmv.f.s ft{self.rng.randint(0, 3)}, v{self.pick(size)}", True)
            return
        else:
            vd = self.pick(1, allow_v0=True)
            self.maybe_vstart()
            self.emit(f"vfmv.s.f v{vd}, {self.freg()}", True)
        self.written(vd)

    # Dense dependent mix: a load goes straight into a permutation, and a scalar result
    # from the permutation unit goes straight into the scalar operands of what follows.
    def chain_step(self):
        roll = self.rng.random()
        if roll < 0.5:
            self.perm_step()
        elif roll < 0.72:
            self.mem_step()
            if self.last and self.last.startswith("vl") and self.rng.random() < 0.7:
                self.masked = False
                self.perm_step()
        elif roll < 0.86:
            self.int_step()
        else:
            self.fp_step()
        self.use_scalar_result()

    def use_scalar_result(self):
        words = self.lines[-1].split()
        if self.last not in ("vcpop.m", "vfirst.m", "vmv.x.s", "vfmv.f.s") or not words or \
                words[0] != self.last:
            return
        result = words[1].rstrip(",")
        if self.last == "vfmv.f.s":
            register = self.rng.choice(FPOOL)
            self.emit(f"fmv.x.d t2, {result}")
            self.emit(f"fmv.d.x {register}, t2")
            self.freg_sew[register] = self.sew
        else:
            register = self.rng.choice(XPOOL)
            self.emit(f"add {register}, {register}, {result}")

    def perm_step(self):
        roll = self.rng.random()
        if roll < 0.22:
            self.perm_slide()
        elif roll < 0.42:
            self.perm_gather()
        elif roll < 0.65:
            self.perm_reduce()
        elif roll < 0.82:
            self.perm_mask()
        elif roll < 0.9:
            self.perm_move()
        elif roll < 0.95 or self.sew == 8:
            self.int_step()
        else:
            self.fp_step()

    # Stress programs

    def raise_flags(self):
        # The testbench adds FP instructions in the dot slots, and QEMU never sees them
        self.comment("NV, OF, UF and NX from the start, so added FP work changes no flag")
        self.emit("vsetivli t0, 4, e32, m1, ta, ma", True)
        self.emit("la a0, flagseed")
        self.emit("vl1re32.v v1, (a0)", True)
        self.emit("la a0, flagseed + 64")
        self.emit("vl1re32.v v2, (a0)", True)
        self.emit("vfmul.vv v3, v1, v2", True)
        self.written(3)

    def flag_table(self):
        first = (0x7F000000, 0x00800000, 0x7F800000, 0x3F800000)
        second = (0x7F000000, 0x00800000, 0x00000000, 0x3F800001)
        lines = ["    .balign 64", "flagseed:"]
        for values in (first, second):
            lines.append("    .word " + ", ".join(f"0x{v:08x}" for v in values))
            lines.append("    .zero 48")
        return lines

    def stress_vsetvli(self):
        self.sew = self.rng.choice((8, 16, 32, 32, 64, 64))
        self.lmul_log = self.rng.choice((0, 1, 1, 2, 2, 3, 3))
        vlmax = self.vlmax()
        avl = vlmax if self.rng.random() < 0.7 else self.rng.randint(1, vlmax)
        self.vl = avl
        tail = self.rng.choice(("ta", "tu"))
        mask = self.rng.choice(("ma", "mu"))
        self.stress_vtype = f"e{self.sew}, m{1 << self.lmul_log}, {tail}, {mask}"
        self.emit(f"li t1, {avl}")
        self.emit(f"vsetvli t0, t1, {self.stress_vtype}", True)

    # A vsetvli and a whole-register load from dotslot. The testbench puts vftrv4 or
    # vfdot4 into the reloaded group between the two, with consumers that write only it.
    def dot_slot(self):
        self.sew = 32
        self.lmul_log = self.rng.choice((0, 0, 1, 1, 2, 3))
        size = 1 << self.lmul_log
        vlmax = self.vlmax()
        avl = vlmax if self.rng.random() < 0.5 else 4 * self.rng.randint(1, vlmax // 4)
        self.vl = avl
        tail = self.rng.choice(("ta", "tu"))
        mask = self.rng.choice(("ma", "mu"))
        self.comment("dot slot")
        self.emit(f"li t1, {avl}")
        self.emit(f"vsetvli t0, t1, e32, m{size}, {tail}, {mask}", True)
        base = self.pick(size, allow_v0=False)
        offset = self.rng.randrange(0, DOT_SLOT_BYTES - size * VLENB + 1, 4)
        self.emit(f"la a0, dotslot + {offset}")
        self.emit(f"vl{size}re32.v v{base}, (a0)", True)
        self.written(base)

    def stress_step(self, unit):
        roll = self.rng.random()
        fp = self.sew in self.fp_widths
        if unit == "fma":
            if not fp:
                if not self.fp_convert_width():
                    self.int_step()
            elif roll < 0.6:
                self.fp_fma()
            elif roll < 0.8 or not self.fp_widen():
                self.fp_binary()
        elif unit == "ialu":
            self.int_step()
        elif unit == "imul":
            if roll < 0.5:
                self.imul_macc()
            elif roll < 0.8 or not self.imul_widen():
                self.force = self.rng.choice(("vmul", "vmulh", "vmulhu", "vmulhsu"))
                self.imul_single(IMUL_BINARY, False)
                self.force = None
        elif unit == "divide":
            # Both dividers are iterative, so a divide runs on a few elements and the
            # burst's vl comes back after it
            burst_vl = self.vl
            if burst_vl > 8:
                self.vl = self.rng.randint(1, 8)
                self.emit(f"vsetivli t0, {self.vl}, {self.stress_vtype}", True)
            if fp and roll < 0.5:
                self.fp_divide()
            else:
                self.force = self.rng.choice(("vdivu", "vdiv", "vremu", "vrem"))
                self.imul_single(IMUL_BINARY, False)
                self.force = None
            if burst_vl > 8:
                self.vl = burst_vl
                self.emit(f"li t1, {burst_vl}")
                self.emit(f"vsetvli t0, t1, {self.stress_vtype}", True)
        elif unit == "gather":
            # Gathers run at element rate, slides and vcompress at slice rate
            if roll < 0.7 and self.lmul_log <= 1:
                self.perm_gather()
            else:
                self.perm_slide()
        elif unit == "reduce":
            if roll < 0.75:
                self.perm_reduce()
            else:
                self.perm_mask()
        else:
            self.stress_memory()

    # Element-rate forms (strided, indexed, segments) only on short groups, because an
    # ordered indexed load of hundreds of elements would hold up every later instruction
    def stress_memory(self):
        roll = self.rng.random()
        if self.vl <= 24 and roll < 0.5:
            self.mem_step()
        elif roll < 0.65:
            self.mem_unit_stride(ff=self.rng.random() < 0.15)
        elif roll < 0.85:
            self.mem_whole()
        else:
            self.mem_mask()

    def stress_body(self, target):
        self.raise_flags()
        while self.vector_count < target:
            self.stress_vsetvli()
            if self.rng.random() < 0.3:
                self.load_mask()
            # Memory first, because decode waits for each memory instruction's answer, and
            # the slow divide last
            units = list(STRESS_UNITS)
            self.rng.shuffle(units)
            for unit in ["memory", "memory"] + units + ["divide"]:
                self.masked = False
                self.stress_step(unit)
            if self.rng.random() < 0.85:
                self.dot_slot()
            if self.rng.random() < 0.3:
                self.keep()

    # Program

    def body(self, target):
        fp_kind = self.kind == "fp"
        since_config = 99
        catalog = self.arith_catalog() if self.kind == "arith" else {}
        pending = list(catalog)
        self.rng.shuffle(pending)
        def perm_missing():
            return self.kind == "perm" and not self.drawn.issuperset(PERM_ALL)

        while self.vector_count < target or (pending and self.vector_count < 4 * target) or \
                (perm_missing() and self.vector_count < 4 * target):
            if since_config > (self.rng.randint(3, 10) if self.kind == "chain"
                               else self.rng.randint(6, 20)):
                self.vsetvli(fp=fp_kind)
                since_config = 0
                if self.kind != "mem" and self.rng.random() < 0.4:
                    self.load_mask()
                if self.kind in ("fp", "mix", "perm", "chain") and self.sew >= 16 and \
                        self.rng.random() < 0.5:
                    self.reload(f"fp{self.sew}", self.sew, 1024)
                if self.kind == "arith" and self.rng.random() < 0.5:
                    table = f"fp{self.sew}" if self.sew >= 16 and self.rng.random() < 0.5 else \
                        f"int{self.sew}"
                    self.reload(table, self.sew, 1024)
            since_config += 1
            self.masked = False
            roll = self.rng.random()
            if self.kind == "int":
                self.int_step()
            elif self.kind == "fp":
                self.fp_step()
            elif self.kind == "mem":
                self.mem_step()
            elif self.kind == "arith":
                self.arith_step(catalog, pending)
            elif self.kind == "perm":
                self.perm_step()
            elif self.kind == "chain":
                self.chain_step()
            elif roll < 0.35:
                self.int_step()
            elif roll < 0.7:
                self.fp_step()
            else:
                self.mem_step()
            if self.kind != "mem" and self.rng.random() < (0.2 if self.kind in ("perm", "chain")
                                                           else 0.06):
                self.keep()
            if self.kind in ("int", "fp") and self.rng.random() < 0.03:
                self.reload("ints" if self.kind == "int" else f"fp{max(self.sew, 16)}",
                            8 if self.kind == "int" else max(self.sew, 16), 1024)
        if pending:
            raise SystemExit(f"{self.name}: never drew {' '.join(pending)}")
        if perm_missing():
            raise SystemExit(f"{self.name}: never drew {' '.join(sorted(set(PERM_ALL) - self.drawn))}")

    def data(self):
        rng = self.rng
        lines = ["", "    .data", "    .balign 64", "data_begin:"]
        if self.kind == "stress":
            lines.append("dotslot:")
            for _ in range(DOT_SLOT_BYTES // 4):
                lines.append(f"    .word 0x{fp_value(rng, 32):08x}")

        def bytes_block(label, payload):
            lines.append(f"{label}:")
            for start in range(0, len(payload), 16):
                chunk = payload[start:start + 16]
                lines.append("    .byte " + ", ".join(f"0x{b:02x}" for b in chunk))

        bytes_block("masks", bytes(rng.choice((0x00, 0xff, rng.getrandbits(8),
                                               rng.getrandbits(8), rng.getrandbits(8)))
                                   for _ in range(MASK_BYTES)))
        if self.buf_bytes:
            payload = bytearray()
            while len(payload) < self.buf_bytes:
                sew = rng.choice((8, 16, 32, 64))
                if sew == 8:
                    payload += bytes([int_value(rng, 8)])
                elif rng.random() < 0.5:
                    payload += fp_value(rng, sew).to_bytes(sew // 8, "little")
                else:
                    payload += int_value(rng, sew).to_bytes(sew // 8, "little")
            bytes_block("buf", bytes(payload[:self.buf_bytes]))
        lines += self.index_table_lines()
        if self.kind != "mem":
            ints = b"".join(int_value(rng, 8 * width).to_bytes(width, "little")
                            for width in (rng.choice((1, 2, 4, 8)) for _ in range(1024)))
            bytes_block("ints", ints[:1024])
            special = 0.35 if self.kind == "arith" else 0.15
            for sew in (16, 32, 64):
                values = b"".join(fp_value(rng, sew, special).to_bytes(sew // 8, "little")
                                  for _ in range(1024 * 8 // sew))
                bytes_block(f"fp{sew}", values)
            if self.kind in ("arith", "stress"):
                for sew in (8, 16, 32, 64):
                    values = b"".join(int_special(rng, sew).to_bytes(sew // 8, "little")
                                      for _ in range(1024 * 8 // sew))
                    bytes_block(f"int{sew}", values)
            if self.kind in ("perm", "chain", "stress"):
                lines += self.perm_tables()
            if self.kind == "stress":
                lines += self.flag_table()
            lines.append("out:")
            lines.append("    .set index, 0")
            lines.append(f"    .rept {OUT_BYTES // 8}")
            lines.append("    .dword 0x5a5a5a5a00000000 | index")
            lines.append("    .set index, index + 1")
            lines.append("    .endr")
        lines += ["    .balign 64", "data_end:"]
        return lines

    # Index tables with small values and some at the top of each width, and integers from
    # -3 to 3 (both zeros among them) in each FP format, whose sums are exact
    def perm_tables(self):
        rng = self.rng
        lines = []
        for eew in (8, 16, 32, 64):
            lines.append(f"index{eew}:")
            for _ in range(1024 * 8 // eew):
                roll = rng.random()
                if roll < 0.1:
                    value = (1 << eew) - 1 - rng.getrandbits(2)
                elif roll < 0.15 and eew > 8:
                    value = 1 << rng.randint(8, eew - 1) | rng.getrandbits(4)
                else:
                    value = rng.randint(0, 80 if roll < 0.7 else 600) & ((1 << eew) - 1)
                lines.append(f"    .{ {8: 'byte', 16: 'hword', 32: 'word', 64: 'dword'}[eew] } {value}")
        ones = {16: (0x3c00, 0x4000, 0x4200), 32: (0x3F800000, 0x40000000, 0x40400000),
                64: (0x3FF0000000000000, 0x4000000000000000, 0x4008000000000000)}
        for sew, values in ones.items():
            lines.append(f"exact{sew}:")
            for _ in range(1024 * 8 // sew):
                magnitude = rng.choice((0,) + values)
                sign = rng.getrandbits(1) << (sew - 1)
                lines.append(f"    .{ {16: 'hword', 32: 'word', 64: 'dword'}[sew] } {sign | magnitude}")
        return lines

    def text(self):
        target = self.rng.randint(200, 400) if self.kind != "arith" else self.rng.randint(450, 550)
        if self.kind == "stress":
            target = STRESS_TARGET
        head = [f"# generated by {COMMAND}, do not edit",
                f"# random {self.label} program, seed {self.seed}", "",
                "    .option norvc", "    .text", "    .globl _start", "_start:"]

        self.comment("scalar operands")
        for register in XPOOL:
            self.emit(f"li {register}, {signed64(int_value(self.rng, 64))}")

        self.comment("fill every register")
        source = "buf" if self.kind == "mem" else "ints"
        tables = [source] if self.kind in ("int", "mem") else ["fp16", "fp32", "fp64", "ints"]
        if self.kind == "arith":
            tables = ["int32", "fp32", "int64", "fp16"]
        for base in range(0, 32, 8):
            table = tables[(base // 8) % len(tables)]
            offset = self.rng.randrange(0, 1024 - 512 + 1, 8)
            self.emit(f"la a0, {table} + {offset}")
            self.emit(f"vl8re64.v v{base}, (a0)", True)

        self.comment("random body")
        if self.kind == "stress":
            self.stress_body(target)
        else:
            self.body(target)

        self.comment("dump region and exit")
        for text in ("la a1, data_begin", "la a2, data_end", "sub a2, a2, a1", "li a0, 1",
                     "li a7, 64", "ecall", "li a0, 0", "li a7, 93", "ecall"):
            self.emit(text)
        return head + self.lines + self.data()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--output", default="dv/tests/cases")
    arguments = parser.parse_args()
    for kind in KINDS:
        for seed in SEEDS.get(kind, (1, 2, 3)):
            program = Program(kind, seed)
            lines = program.text()
            path = os.path.join(arguments.output, f"{program.name}.S")
            with open(path, "w") as output:
                output.write("\n".join(lines) + "\n")
            print(f"{path}: {program.vector_count} vector instructions")


if __name__ == "__main__":
    main()
