#!/usr/bin/env python3
# Golden program generator

import argparse
import random
import sys
from fractions import Fraction

VLEN = 256
DATA_BASE = 0x80020000
DATA_SIZE = 0x10000
INIT_BYTES = 32 * VLEN // 8
INDEX_BASE = DATA_BASE + INIT_BYTES
INDEX_BYTES = 8 * VLEN // 8
INDEX_SPAN = 0x8000
BUFFER_BASE = INDEX_BASE + 4 * INDEX_BYTES
BUFFER_END = DATA_BASE + DATA_SIZE
CHECK_EVERY = 16

SEWS = (8, 16, 32, 64)
LMULS = {
    Fraction(1, 8): "mf8",
    Fraction(1, 4): "mf4",
    Fraction(1, 2): "mf2",
    Fraction(1): "m1",
    Fraction(2): "m2",
    Fraction(4): "m4",
    Fraction(8): "m8",
}
LMUL_CODES = {
    Fraction(1): 0,
    Fraction(2): 1,
    Fraction(4): 2,
    Fraction(8): 3,
    Fraction(1, 8): 5,
    Fraction(1, 4): 6,
    Fraction(1, 2): 7,
}
SEW_CODES = {8: 0, 16: 1, 32: 2, 64: 3}

# Integer operations and the forms each takes
INTEGER_OPS = {
    "vadd": "vv vx vi",
    "vsub": "vv vx",
    "vrsub": "vx vi",
    "vand": "vv vx vi",
    "vor": "vv vx vi",
    "vxor": "vv vx vi",
    "vsll": "vv vx vu",
    "vsrl": "vv vx vu",
    "vsra": "vv vx vu",
    "vminu": "vv vx",
    "vmin": "vv vx",
    "vmaxu": "vv vx",
    "vmax": "vv vx",
}
COMPARE_OPS = {
    "vmseq": "vv vx vi",
    "vmsne": "vv vx vi",
    "vmsltu": "vv vx",
    "vmslt": "vv vx",
    "vmsleu": "vv vx vi",
    "vmsle": "vv vx vi",
    "vmsgtu": "vx vi",
    "vmsgt": "vx vi",
}


def legal(sew, lmul):
    return lmul >= 1 or sew <= lmul * 64


def legal_pairs():
    return [(sew, lmul) for lmul in LMULS for sew in SEWS if legal(sew, lmul)]


class Generator:
    def __init__(self, seed):
        self.random = random.Random(seed)
        self.lines = []
        self.sew = 8
        self.lmul = Fraction(1)
        self.vl = 0
        self.vstart = 0
        self.since_check = 0
        self.want_masked = None
        self.eew_turn = None
        self.turns = {}
        self.tables = []
        self.bit_tables = {}

    def emit(self, text):
        self.lines.append("  " + text)

    def vlmax(self, sew=None, lmul=None):
        return int(VLEN * (lmul or self.lmul) / (sew or self.sew))

    def vtype_text(self, sew, lmul, tail=None, mask=None):
        rng = self.random
        tail = tail if tail is not None else rng.choice(("ta", "tu"))
        mask = mask if mask is not None else rng.choice(("ma", "mu"))
        return f"e{sew}, {LMULS[lmul]}, {tail}, {mask}"

    def vtype_value(self, sew, lmul, tail, mask):
        return SEW_CODES[sew] << 3 | LMUL_CODES[lmul] | tail << 6 | mask << 7

    # Set SEW, LMUL and vl, with AVL picked from the interesting values
    def configure(self, sew, lmul, avl=None):
        vlmax = self.vlmax(sew, lmul)
        if avl is None:
            avl = self.pick_vl(vlmax)
        self.emit(f"li t0, {avl}")
        self.emit(f"vsetvli t1, t0, {self.vtype_text(sew, lmul)}")
        self.sew, self.lmul, self.vl = sew, lmul, min(avl, vlmax)
        self.vstart = 0

    def pick_vl(self, vlmax):
        rng = self.random
        return rng.choice((0, 1, vlmax - 1, vlmax, vlmax + rng.randrange(1, 9), rng.randrange(0, vlmax + 1)))

    def random_config(self):
        sew, lmul = self.random.choice(legal_pairs())
        self.configure(sew, lmul)

    # Pick an aligned register group that avoids the listed registers
    def group(self, emul, avoid=(), mask_register=False):
        size = max(1, int(emul))
        first = 0 if mask_register else size if size > 1 else 1
        choices = []
        for base in range(first, 32, size):
            span = set(range(base, base + size))
            if not span & set(avoid):
                choices.append(base)
        return self.random.choice(choices)

    def span(self, base, emul):
        return list(range(base, base + max(1, int(emul))))

    def scalar(self, register="a1"):
        rng = self.random
        value = rng.choice((0, 1, -1, rng.getrandbits(64), rng.randrange(-300, 300), 1 << (self.sew - 1)))
        self.emit(f"li {register}, {value if value < 1 << 63 else value - (1 << 64)}")
        return register

    def masked(self):
        if self.want_masked is not None:
            return self.want_masked
        return self.random.random() < 0.5

    # Take the EEWs in turn during a sweep, at random otherwise
    def pick_eew(self, eews):
        if self.eew_turn is None:
            return self.random.choice(eews)
        self.eew_turn += 1
        return eews[self.eew_turn % len(eews)]

    # Take the choices in turn during a sweep, so that every one is seen
    def pick_turn(self, key, choices):
        if self.eew_turn is None:
            return self.random.choice(choices)
        turn = self.turns.get(key, 0)
        self.turns[key] = turn + 1
        return choices[turn % len(choices)]

    def mask_suffix(self, masked):
        return ", v0.t" if masked else ""

    # Occasionally start the next instruction at a nonzero vstart
    def maybe_vstart(self):
        if self.vl > 1 and self.random.random() < 0.08:
            start = self.random.randrange(1, self.vl)
            self.emit(f"csrwi vstart, {min(start, 31)}")

    def address(self, eew, size):
        span = BUFFER_END - BUFFER_BASE - size
        offset = self.random.randrange(0, span) & ~(eew // 8 - 1)
        return BUFFER_BASE + offset

    def checkpoint(self):
        reads = (("a2", "vl"), ("a3", "vtype"), ("a4", "vstart"), ("a5", "vxsat"), ("a6", "fflags"), ("a7", "vlenb"))
        for register, name in reads:
            self.emit(f"csrr {register}, {name}")
        self.since_check = 0

    def step(self):
        self.since_check += 1
        if self.since_check >= CHECK_EVERY:
            self.checkpoint()


# Instruction classes


def config_class(g):
    rng = g.random
    sew, lmul = rng.choice(legal_pairs())
    tail, mask = rng.randrange(2), rng.randrange(2)
    vlmax = g.vlmax(sew, lmul)
    avl = g.pick_vl(vlmax)
    form = rng.choice(("vsetvli", "vsetivli", "vsetvl", "vlmax", "illegal"))
    policy = f"e{sew}, {LMULS[lmul]}, {'ta' if tail else 'tu'}, {'ma' if mask else 'mu'}"
    if form == "vsetvli":
        g.emit(f"li t0, {avl}")
        g.emit(f"vsetvli t1, t0, {policy}")
    elif form == "vsetivli":
        avl = min(avl, 31)
        g.emit(f"vsetivli t1, {avl}, {policy}")
    elif form == "vsetvl":
        g.emit(f"li t0, {avl}")
        g.emit(f"li t2, {g.vtype_value(sew, lmul, tail, mask)}")
        g.emit("vsetvl t1, t0, t2")
    elif form == "vlmax":
        avl = vlmax
        g.emit(f"vsetvli t1, x0, {policy}")
    else:
        bad = rng.choice(((1 << 8) | 0, 4, 4 << 3, (3 << 3) | 5, (2 << 3) | 6))
        g.emit(f"li t0, {avl}")
        g.emit(f"li t2, {bad}")
        g.emit("vsetvl t1, t0, t2")
        g.emit("csrr a3, vtype")
        g.emit("csrr a2, vl")
        g.random_config()
        return
    g.sew, g.lmul, g.vl, g.vstart = sew, lmul, min(avl, vlmax), 0


def integer_class(g):
    rng = g.random
    kind = rng.choice(("arith", "arith", "arith", "compare", "merge", "move", "carry", "extend"))
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    emul = g.lmul
    if kind == "arith":
        op = rng.choice(list(INTEGER_OPS))
        form = rng.choice(INTEGER_OPS[op].split())
        single_width_form(g, op, form, masked)
    elif kind == "compare":
        op = rng.choice(list(COMPARE_OPS))
        form = rng.choice(COMPARE_OPS[op].split())
        vs2 = g.group(emul)
        vd = g.group(1, avoid=g.span(vs2, emul), mask_register=not masked)
        if form == "vv":
            vs1 = g.group(emul)
            vd = g.group(1, avoid=g.span(vs2, emul) + g.span(vs1, emul), mask_register=not masked)
            g.emit(f"{op}.vv v{vd}, v{vs2}, v{vs1}{suffix}")
        elif form == "vx":
            g.emit(f"{op}.vx v{vd}, v{vs2}, {g.scalar()}{suffix}")
        else:
            g.emit(f"{op}.vi v{vd}, v{vs2}, {rng.randrange(-16, 16)}{suffix}")
    elif kind == "merge":
        vd, vs2 = g.group(emul), g.group(emul)
        form = rng.choice(("vvm", "vxm", "vim"))
        operand = f"v{g.group(emul)}" if form == "vvm" else g.scalar() if form == "vxm" else rng.randrange(-16, 16)
        g.emit(f"vmerge.{form} v{vd}, v{vs2}, {operand}, v0")
    elif kind == "move":
        vd = g.group(emul, mask_register=True)
        form = rng.choice(("v", "x", "i"))
        operand = f"v{g.group(emul)}" if form == "v" else g.scalar() if form == "x" else rng.randrange(-16, 16)
        g.emit(f"vmv.v.{form} v{vd}, {operand}")
    elif kind == "carry":
        op = rng.choice(("vadc", "vsbc", "vmadc", "vmsbc"))
        carry = rng.random() < 0.7
        forms = ("vv", "vx") + (("vi",) if op in ("vadc", "vmadc") else ())
        form = rng.choice(forms)
        vs2 = g.group(emul)
        vs1 = g.group(emul)
        if form == "vv":
            operand = f"v{vs1}"
        elif form == "vx":
            operand = g.scalar()
        else:
            operand = rng.randrange(-16, 16)
        if op in ("vadc", "vsbc"):
            vd = g.group(emul)
            g.emit(f"{op}.{form}m v{vd}, v{vs2}, {operand}, v0")
        else:
            sources = g.span(vs2, emul) + (g.span(vs1, emul) if form == "vv" else [])
            vd = g.group(1, avoid=sources, mask_register=True)
            if carry:
                g.emit(f"{op}.{form}m v{vd}, v{vs2}, {operand}, v0")
            else:
                g.emit(f"{op}.{form} v{vd}, v{vs2}, {operand}")
    else:
        factors = [f for f in (2, 4, 8) if g.sew // f >= 8 and g.lmul / f >= Fraction(1, 8)]
        if not factors:
            g.emit(f"vadd.vv v{g.group(emul)}, v{g.group(emul)}, v{g.group(emul)}{suffix}")
            return
        factor = rng.choice(factors)
        vd = g.group(emul)
        vs2 = g.group(emul / factor, avoid=g.span(vd, emul))
        g.emit(f"{rng.choice(('vzext', 'vsext'))}.vf{factor} v{vd}, v{vs2}{suffix}")


FIXED_POINT_OPS = {
    "vsaddu": "vv vx vi",
    "vsadd": "vv vx vi",
    "vssubu": "vv vx",
    "vssub": "vv vx",
    "vaaddu": "vv vx",
    "vaadd": "vv vx",
    "vasubu": "vv vx",
    "vasub": "vv vx",
    "vsmul": "vv vx",
    "vssrl": "vv vx vu",
    "vssra": "vv vx vu",
}
MULTIPLY_OPS = {
    "vmul": "vv vx",
    "vmulh": "vv vx",
    "vmulhu": "vv vx",
    "vmulhsu": "vv vx",
    "vmacc": "vv vx",
    "vnmsac": "vv vx",
    "vmadd": "vv vx",
    "vnmsub": "vv vx",
    "vdivu": "vv vx",
    "vdiv": "vv vx",
    "vremu": "vv vx",
    "vrem": "vv vx",
}
WIDENING_OPS = {
    "vwaddu": "vv vx wv wx",
    "vwadd": "vv vx wv wx",
    "vwsubu": "vv vx wv wx",
    "vwsub": "vv vx wv wx",
    "vwmulu": "vv vx",
    "vwmul": "vv vx",
    "vwmulsu": "vv vx",
    "vwmaccu": "vv vx",
    "vwmacc": "vv vx",
    "vwmaccsu": "vv vx",
    "vwmaccus": "vx",
}
NARROWING_OPS = ("vnsrl", "vnsra", "vnclipu", "vnclip")


# Emit a single-width operation from a table of forms
def single_width(g, table):
    rng = g.random
    op = rng.choice(list(table))
    form = rng.choice(table[op].split())
    single_width_form(g, op, form, g.masked())


# Pick the registers of a single-width form and emit it
def single_width_form(g, op, form, masked):
    rng = g.random
    suffix = g.mask_suffix(masked)
    vd = g.group(g.lmul, mask_register=not masked)
    vs2 = g.group(g.lmul, mask_register=not masked)
    if form == "vv":
        g.emit(f"{op}.vv v{vd}, v{vs2}, v{g.group(g.lmul, mask_register=not masked)}{suffix}")
    elif form == "vx" and op in ("vmacc", "vnmsac", "vmadd", "vnmsub"):
        g.emit(f"{op}.vx v{vd}, {g.scalar()}, v{vs2}{suffix}")
    elif form == "vx":
        g.emit(f"{op}.vx v{vd}, v{vs2}, {g.scalar()}{suffix}")
    elif form == "vi":
        g.emit(f"{op}.vi v{vd}, v{vs2}, {rng.randrange(-16, 16)}{suffix}")
    else:
        g.emit(f"{op}.vi v{vd}, v{vs2}, {rng.randrange(0, 32)}{suffix}")


def fixed_point_class(g):
    g.emit(f"csrwi vxrm, {g.random.randrange(4)}")
    if g.random.random() < 0.2:
        g.emit("csrwi vxsat, 0")
    if g.random.random() < 0.25 and g.sew <= 32 and g.lmul <= 4:
        narrowing(g, g.random.choice(NARROWING_OPS[2:]))
    else:
        single_width(g, FIXED_POINT_OPS)


def multiply_divide_class(g):
    single_width(g, MULTIPLY_OPS)


# Sources of one EMUL and a destination of twice that, kept apart
def narrowing(g, op):
    rng = g.random
    masked = g.masked()
    wide = g.lmul * 2
    vs2 = g.group(wide, mask_register=not masked)
    vd = g.group(g.lmul, avoid=g.span(vs2, wide), mask_register=not masked)
    form = rng.choice(("wv", "wx", "wi"))
    if form == "wv":
        operand = f"v{g.group(g.lmul, avoid=g.span(vs2, wide), mask_register=not masked)}"
    elif form == "wx":
        operand = g.scalar()
    else:
        operand = rng.randrange(0, 32)
    g.emit(f"{op}.{form} v{vd}, v{vs2}, {operand}{g.mask_suffix(masked)}")


# Pick the registers of a widening form and emit it. The destination and the
# wide vs2 of a .w form take twice LMUL, and vs1 keeps clear of both. With
# separate_sources, vs1 also keeps clear of a narrow vs2.
def widening_form(g, op, form, scalar, multiply_add, separate_sources=False):
    masked = g.masked()
    wide = g.lmul * 2
    vd = g.group(wide, mask_register=not masked)
    clear = g.span(vd, wide)
    if form[0] == "w":
        vs2 = vd if g.random.random() < 0.3 else g.group(wide, avoid=clear, mask_register=not masked)
        sources = clear + g.span(vs2, wide)
    else:
        vs2 = g.group(g.lmul, avoid=clear, mask_register=not masked)
        sources = clear + g.span(vs2, g.lmul) if separate_sources else clear
    if form[1] == "v":
        operand = f"v{g.group(g.lmul, avoid=sources, mask_register=not masked)}"
    else:
        operand = scalar(g)
    if multiply_add:
        g.emit(f"{op}.{form} v{vd}, {operand}, v{vs2}{g.mask_suffix(masked)}")
    else:
        g.emit(f"{op}.{form} v{vd}, v{vs2}, {operand}{g.mask_suffix(masked)}")


def widening_class(g):
    rng = g.random
    if g.sew > 32 or g.lmul > 4:
        return
    if rng.random() < 0.25:
        narrowing(g, rng.choice(NARROWING_OPS[:2]))
        return
    op = rng.choice(list(WIDENING_OPS))
    form = rng.choice(WIDENING_OPS[op].split())
    widening_form(g, op, form, Generator.scalar, op.startswith("vwmacc"))


REDUCTION_OPS = ("vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu", "vredmax")
MASK_LOGIC_OPS = ("vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor")


# Pick the registers of a reduction and emit it. The scalar vd keeps clear of
# vs2, and so does vs1 of a widening reduction.
def reduction_form(g, op, widening, masked):
    vs2 = g.group(g.lmul, mask_register=not masked)
    vd = g.group(1, avoid=g.span(vs2, g.lmul), mask_register=not masked)
    vs1 = g.group(1, avoid=g.span(vs2, g.lmul) if widening else (), mask_register=not masked)
    g.emit(f"{op}.vs v{vd}, v{vs2}, v{vs1}{g.mask_suffix(masked)}")


def reduction_class(g):
    rng = g.random
    masked = g.masked()
    widening = g.sew <= 32 and rng.random() < 0.25
    op = rng.choice(("vwredsumu", "vwredsum")) if widening else rng.choice(REDUCTION_OPS)
    reduction_form(g, op, widening, masked)


def permute_class(g):
    rng = g.random
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    kind = rng.choice(("gather", "gather16", "compress", "slide", "slide1", "whole_move", "scalar_move"))
    vs2 = g.group(g.lmul, mask_register=not masked or kind == "compress")
    clear = g.span(vs2, g.lmul)
    if kind == "gather":
        form = rng.choice(("vv", "vx", "vi"))
        if form == "vv":
            vs1 = g.group(g.lmul, mask_register=not masked)
            vd = g.group(g.lmul, avoid=clear + g.span(vs1, g.lmul), mask_register=not masked)
            g.emit(f"vrgather.vv v{vd}, v{vs2}, v{vs1}{suffix}")
        elif form == "vx":
            g.emit(f"li a1, {rng.choice((0, 1, rng.randrange(g.vlmax() + 2), -1))}")
            g.emit(f"vrgather.vx v{g.group(g.lmul, avoid=clear, mask_register=not masked)}, v{vs2}, a1{suffix}")
        else:
            vd = g.group(g.lmul, avoid=clear, mask_register=not masked)
            g.emit(f"vrgather.vi v{vd}, v{vs2}, {rng.randrange(32)}{suffix}")
    elif kind == "gather16":
        index_emul = Fraction(16, g.sew) * g.lmul
        if not Fraction(1, 8) <= index_emul <= 8:
            return
        vs1 = g.group(index_emul, avoid=clear if g.sew != 16 else (), mask_register=not masked)
        vd = g.group(g.lmul, avoid=clear + g.span(vs1, index_emul), mask_register=not masked)
        g.emit(f"vrgatherei16.vv v{vd}, v{vs2}, v{vs1}{suffix}")
    elif kind == "compress":
        vs1 = g.group(1, avoid=clear, mask_register=True)
        vd = g.group(g.lmul, avoid=clear + [vs1], mask_register=True)
        g.emit(f"vcompress.vm v{vd}, v{vs2}, v{vs1}")
    elif kind == "slide":
        op = rng.choice(("vslideup", "vslidedown"))
        vd = g.group(g.lmul, avoid=clear, mask_register=not masked)
        if rng.random() < 0.5:
            g.emit(f"li a1, {rng.choice((0, 1, rng.randrange(g.vlmax() + 2), 1 << 40))}")
            g.emit(f"{op}.vx v{vd}, v{vs2}, a1{suffix}")
        else:
            g.emit(f"{op}.vi v{vd}, v{vs2}, {rng.randrange(32)}{suffix}")
    elif kind == "slide1":
        op = rng.choice(("vslide1up", "vslide1down"))
        vd = g.group(g.lmul, avoid=clear, mask_register=not masked)
        g.emit(f"{op}.vx v{vd}, v{vs2}, {g.scalar()}{suffix}")
    elif kind == "whole_move":
        registers = rng.choice((1, 2, 4, 8))
        g.emit(f"vmv{registers}r.v v{rng.randrange(0, 32, registers)}, v{rng.randrange(0, 32, registers)}")
    elif rng.random() < 0.5:
        g.emit(f"vmv.x.s a3, v{rng.randrange(32)}")
    else:
        g.emit(f"vmv.s.x v{rng.randrange(32)}, {g.scalar()}")


def mask_class(g):
    rng = g.random
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    kind = rng.choice(("logic", "logic", "count", "set_first", "iota", "index"))
    vs2 = rng.randrange(32)
    if kind == "logic":
        op = rng.choice(MASK_LOGIC_OPS)
        g.emit(f"{op}.mm v{rng.randrange(32)}, v{vs2}, v{rng.randrange(32)}")
    elif kind == "count":
        g.emit(f"{rng.choice(('vcpop.m', 'vfirst.m'))} a3, v{vs2}{suffix}")
    elif kind == "set_first":
        vd = g.group(1, avoid=[vs2], mask_register=not masked)
        g.emit(f"{rng.choice(('vmsbf.m', 'vmsif.m', 'vmsof.m'))} v{vd}, v{vs2}{suffix}")
    elif kind == "iota":
        vd = g.group(g.lmul, avoid=[vs2], mask_register=not masked)
        g.emit(f"viota.m v{vd}, v{vs2}{suffix}")
    else:
        g.emit(f"vid.v v{g.group(g.lmul, mask_register=not masked)}{suffix}")


FP_OPS = {
    "vfadd": "vv vf",
    "vfsub": "vv vf",
    "vfrsub": "vf",
    "vfmul": "vv vf",
    "vfdiv": "vv vf",
    "vfrdiv": "vf",
    "vfmin": "vv vf",
    "vfmax": "vv vf",
    "vfsgnj": "vv vf",
    "vfsgnjn": "vv vf",
    "vfsgnjx": "vv vf",
}
FP_FMA_OPS = ("vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub")
FP_UNARY_OPS = ("vfsqrt.v", "vfrec7.v", "vfrsqrt7.v", "vfclass.v", "vfcvt.xu.f.v", "vfcvt.x.f.v",
                "vfcvt.rtz.xu.f.v", "vfcvt.rtz.x.f.v", "vfcvt.f.xu.v", "vfcvt.f.x.v")
FP_COMPARE_OPS = {"vmfeq": "vv vf", "vmfne": "vv vf", "vmflt": "vv vf", "vmfle": "vv vf", "vmfgt": "vf", "vmfge": "vf"}


FP_SPECIALS = {
    16: (0x0000, 0x8000, 0x0001, 0x03FF, 0x0400, 0x3C00, 0xBC00, 0x7BFF, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x5800),
    32: (0x00000000, 0x80000000, 0x00000001, 0x00800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0x7F800000,
         0xFF800000, 0x7FC00000, 0x7F800001, 0x4B000001),
    64: (0, 1 << 63, 1, 0x0010000000000000, 0x3FF0000000000000, 0xBFF0000000000000, 0x7FEFFFFFFFFFFFFF,
         0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000, 0x7FF0000000000001),
}


# Load f1 with a NaN-boxed value, now and then with one that is not
def fp_scalar(g, register="f1"):
    rng = g.random
    if g.sew != 16:
        g.scalar()
        boxed = g.sew == 32 and rng.random() < 0.9
        g.emit(f"fmv.{'w' if boxed else 'd'}.x {register}, a1")
        return register
    value = rng.choice(FP_SPECIALS[16]) if rng.random() < 0.4 else rng.getrandbits(16)
    roll = rng.random()
    if roll < 0.85:
        value |= 0xFFFFFFFFFFFF0000
    elif roll < 0.9:
        value |= 0xFFFFFFFF00000000
    elif roll < 0.95:
        value |= (0xFFFFFFFFFFFF0000 ^ 1 << rng.randrange(16, 64))
    g.emit(f"li a1, {value if value < 1 << 63 else value - (1 << 64)}")
    g.emit(f"fmv.d.x {register}, a1")
    return register


# Set frm in turn during a sweep, now and then otherwise, and clear fflags
def fp_prepare(g):
    rng = g.random
    if g.eew_turn is not None:
        g.emit(f"csrwi frm, {g.pick_turn('frm', (0, 1, 2, 3, 4))}")
    elif rng.random() < 0.2:
        g.emit(f"csrwi frm, {rng.randrange(5)}")
    g.emit("csrwi fflags, 0")


def fp_class(g):
    rng = g.random
    if g.sew < 16:
        return
    fp_prepare(g)
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    kind = g.pick_turn("fp", ("arith", "arith", "fma", "unary", "compare", "move"))
    vd = g.group(g.lmul, mask_register=not masked)
    vs2 = g.group(g.lmul, mask_register=not masked)
    if kind == "arith":
        op = g.pick_turn("fp_arith", list(FP_OPS))
        form = rng.choice(FP_OPS[op].split())
        operand = f"v{g.group(g.lmul, mask_register=not masked)}" if form == "vv" else fp_scalar(g)
        g.emit(f"{op}.{form} v{vd}, v{vs2}, {operand}{suffix}")
    elif kind == "fma":
        form = rng.choice(("vv", "vf"))
        operand = f"v{g.group(g.lmul, mask_register=not masked)}" if form == "vv" else fp_scalar(g)
        g.emit(f"{g.pick_turn('fp_fma', FP_FMA_OPS)}.{form} v{vd}, {operand}, v{vs2}{suffix}")
    elif kind == "unary":
        g.emit(f"{g.pick_turn('fp_unary', FP_UNARY_OPS)} v{vd}, v{vs2}{suffix}")
    elif kind == "compare":
        op = g.pick_turn("fp_compare", list(FP_COMPARE_OPS))
        form = rng.choice(FP_COMPARE_OPS[op].split())
        sources = g.span(vs2, g.lmul)
        operand = fp_scalar(g)
        if form == "vv":
            vs1 = g.group(g.lmul, mask_register=not masked)
            sources += g.span(vs1, g.lmul)
            operand = f"v{vs1}"
        vd = g.group(1, avoid=sources, mask_register=not masked)
        g.emit(f"{op}.{form} v{vd}, v{vs2}, {operand}{suffix}")
    elif rng.random() < 0.5:
        g.emit(f"vfmerge.vfm v{g.group(g.lmul)}, v{g.group(g.lmul)}, {fp_scalar(g)}, v0")
    else:
        g.emit(f"vfmv.v.f v{g.group(g.lmul, mask_register=True)}, {fp_scalar(g)}")


FP_WIDENING_OPS = {
    "vfwadd": "vv vf wv wf",
    "vfwsub": "vv vf wv wf",
    "vfwmul": "vv vf",
    "vfwmacc": "vv vf",
    "vfwnmacc": "vv vf",
    "vfwmsac": "vv vf",
    "vfwnmsac": "vv vf",
}


# Widening FP arithmetic from binary16 or binary32, sources kept clear of vd
def fp_widening_class(g):
    rng = g.random
    if g.sew not in (16, 32) or g.lmul > 4:
        return
    fp_prepare(g)
    op = g.pick_turn("fp_widening", list(FP_WIDENING_OPS))
    form = rng.choice(FP_WIDENING_OPS[op].split())
    multiply_add = op.startswith("vfwm") and op != "vfwmul" or op.startswith("vfwn")
    widening_form(g, op, form, fp_scalar, multiply_add, separate_sources=True)


# Conversions with their shape and the SEWs at which each is legal
FP_CONVERSIONS = {
    "vfcvt.xu.f.v": ("single", (16, 32, 64)),
    "vfcvt.x.f.v": ("single", (16, 32, 64)),
    "vfcvt.rtz.xu.f.v": ("single", (16, 32, 64)),
    "vfcvt.rtz.x.f.v": ("single", (16, 32, 64)),
    "vfcvt.f.xu.v": ("single", (16, 32, 64)),
    "vfcvt.f.x.v": ("single", (16, 32, 64)),
    "vfwcvt.xu.f.v": ("widen", (16, 32)),
    "vfwcvt.x.f.v": ("widen", (16, 32)),
    "vfwcvt.rtz.xu.f.v": ("widen", (16, 32)),
    "vfwcvt.rtz.x.f.v": ("widen", (16, 32)),
    "vfwcvt.f.xu.v": ("widen", (8, 16, 32)),
    "vfwcvt.f.x.v": ("widen", (8, 16, 32)),
    "vfwcvt.f.f.v": ("widen", (16, 32)),
    "vfwcvtbf16.f.f.v": ("widen", (16,)),
    "vfncvt.xu.f.w": ("narrow", (8, 16, 32)),
    "vfncvt.x.f.w": ("narrow", (8, 16, 32)),
    "vfncvt.rtz.xu.f.w": ("narrow", (8, 16, 32)),
    "vfncvt.rtz.x.f.w": ("narrow", (8, 16, 32)),
    "vfncvt.f.xu.w": ("narrow", (16, 32)),
    "vfncvt.f.x.w": ("narrow", (16, 32)),
    "vfncvt.f.f.w": ("narrow", (16, 32)),
    "vfncvt.rod.f.f.w": ("narrow", (16, 32)),
    "vfncvtbf16.f.f.w": ("narrow", (16,)),
}


def fp_convert_class(g):
    choices = [name for name, (shape, sews) in FP_CONVERSIONS.items()
               if g.sew in sews and (shape == "single" or g.lmul <= 4)]
    if not choices:
        return
    fp_prepare(g)
    name = g.pick_turn(f"fp_convert_{g.sew}", choices)
    shape = FP_CONVERSIONS[name][0]
    masked = g.masked()
    narrow, wide = g.lmul, g.lmul * (1 if shape == "single" else 2)
    if shape == "single":
        vd = g.group(narrow, mask_register=not masked)
        vs2 = g.group(narrow, mask_register=not masked)
    elif shape == "widen":
        vd = g.group(wide, mask_register=not masked)
        vs2 = g.group(narrow, avoid=g.span(vd, wide), mask_register=not masked)
    else:
        vs2 = g.group(wide, mask_register=not masked)
        vd = g.group(narrow, avoid=g.span(vs2, wide), mask_register=not masked)
    g.emit(f"{name} v{vd}, v{vs2}{g.mask_suffix(masked)}")


# Single-width FP reductions, and the widening ones from binary16 and binary32
def fp_reduction_class(g):
    if g.sew < 16:
        return
    fp_prepare(g)
    choices = ["vfredusum", "vfredosum", "vfredmin", "vfredmax"]
    if g.sew <= 32:
        choices += ["vfwredusum", "vfwredosum"]
    op = g.pick_turn(f"fp_reduction_{g.sew}", choices)
    widening = op.startswith("vfw")
    masked = g.masked()
    reduction_form(g, op, widening, masked)


# Scalar moves and one-element slides with an FP scalar
def fp_move_class(g):
    if g.sew < 16:
        return
    fp_prepare(g)
    kind = g.pick_turn("fp_move", ("to_scalar", "from_scalar", "slide1up", "slide1down"))
    masked = g.masked()
    if kind == "to_scalar":
        g.emit(f"vfmv.f.s f2, v{g.random.randrange(32)}")
    elif kind == "from_scalar":
        g.emit(f"vfmv.s.f v{g.random.randrange(32)}, {fp_scalar(g)}")
    else:
        vs2 = g.group(g.lmul, mask_register=not masked)
        vd = g.group(g.lmul, avoid=g.span(vs2, g.lmul), mask_register=not masked)
        g.emit(f"vf{kind}.vf v{vd}, v{vs2}, {fp_scalar(g)}{g.mask_suffix(masked)}")


def memory_emul(g, eew):
    return Fraction(eew, g.sew) * g.lmul


def memory_eews(g):
    return [eew for eew in SEWS if Fraction(1, 8) <= memory_emul(g, eew) <= 8]


def unit_stride_class(g, fault_first=False):
    rng = g.random
    eew = g.pick_eew(memory_eews(g))
    emul = memory_emul(g, eew)
    masked = g.masked()
    size = g.vlmax() * eew // 8
    base = g.address(eew, size)
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    if fault_first:
        g.emit(f"vle{eew}ff.v v{g.group(emul)}, (a0){g.mask_suffix(masked)}")
        g.emit("csrr a2, vl")
    elif rng.random() < 0.5:
        g.emit(f"vle{eew}.v v{g.group(emul, mask_register=not masked)}, (a0){g.mask_suffix(masked)}")
    else:
        g.emit(f"vse{eew}.v v{g.group(emul, mask_register=not masked)}, (a0){g.mask_suffix(masked)}")


def fault_first_class(g):
    unit_stride_class(g, fault_first=True)


# Pick a destination of fields registers of EMUL each, clear of the listed ones
def field_group(g, emul, fields, avoid=(), allow_v0=False):
    size = max(1, int(emul))
    choices = []
    for base in range(0 if allow_v0 else size, 32 - fields * size + 1, size):
        span = set(range(base, base + fields * size))
        if not span & set(avoid):
            choices.append(base)
    return g.random.choice(choices) if choices else None


# Load an index vector from its table, leaving it in a group of its own
def index_vector(g, index_eew, avoid=()):
    emul = memory_emul(g, index_eew)
    register = g.group(emul, avoid=avoid)
    table = INDEX_BASE + SEWS.index(index_eew) * INDEX_BYTES
    g.emit(f"li a2, {table}")
    g.emit(f"vle{index_eew}.v v{register}, (a2)")
    return register, emul


def strided_class(g):
    rng = g.random
    eew = g.pick_eew(memory_eews(g))
    emul = memory_emul(g, eew)
    masked = g.masked()
    width = eew // 8
    stride = rng.choice((0, width, 2 * width, -width, width * rng.randrange(-24, 25), None))
    reach = abs(stride or 0) * max(g.vlmax(), 1) + width
    base = g.address(eew, reach)
    if stride is not None and stride < 0:
        base += reach - width
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    operand = "x0"
    if stride is not None:
        g.emit(f"li a1, {stride}")
        operand = "a1"
    if rng.random() < 0.5:
        g.emit(f"vlse{eew}.v v{g.group(emul, mask_register=not masked)}, (a0), {operand}{g.mask_suffix(masked)}")
    else:
        g.emit(f"vsse{eew}.v v{g.group(emul)}, (a0), {operand}{g.mask_suffix(masked)}")


def indexed_class(g):
    rng = g.random
    index_eew = g.pick_eew(memory_eews(g))
    masked = g.masked()
    index, index_emul = index_vector(g, index_eew)
    base = g.address(64, INDEX_SPAN + 8)
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    order = rng.choice(("u", "o"))
    suffix = g.mask_suffix(masked)
    if rng.random() < 0.5:
        vd = g.group(g.lmul, avoid=g.span(index, index_emul), mask_register=not masked)
        g.emit(f"vl{order}xei{index_eew}.v v{vd}, (a0), v{index}{suffix}")
    else:
        data_avoid = g.span(index, index_emul) if index_eew != g.sew else ()
        g.emit(f"vs{order}xei{index_eew}.v v{g.group(g.lmul, avoid=data_avoid)}, (a0), v{index}{suffix}")


def segment_class(g):
    rng = g.random
    mode = rng.choice(("unit", "unit", "first", "strided", "indexed"))
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    load = mode == "first" or rng.random() < 0.5
    eews = [eew for eew in memory_eews(g) if memory_emul(g, eew) <= 4]
    if g.lmul > 4:
        mode = "unit"
    if not eews:
        return
    if mode == "indexed":
        index_eew = g.pick_eew(memory_eews(g))
        emul, width = g.lmul, g.sew // 8
    else:
        eew = g.pick_eew(eews)
        emul, width = memory_emul(g, eew), eew // 8
    fields = rng.choice([n for n in range(2, 9) if n * max(emul, 1) <= 8])
    avoid = ()
    if mode == "indexed":
        index, index_emul = index_vector(g, index_eew)
        avoid = g.span(index, index_emul)
    register = field_group(g, emul, fields, avoid=avoid, allow_v0=not masked)
    if register is None:
        return
    stride = fields * width * rng.choice((1, 1, 2, 0)) if mode == "strided" else fields * width
    reach = INDEX_SPAN + fields * width if mode == "indexed" else stride * max(g.vlmax(), 1) + fields * width
    g.maybe_vstart()
    g.emit(f"li a0, {g.address(width * 8, reach)}")
    kind = "l" if load else "s"
    if mode == "unit":
        g.emit(f"v{kind}seg{fields}e{eew}.v v{register}, (a0){suffix}")
    elif mode == "first":
        g.emit(f"vlseg{fields}e{eew}ff.v v{register}, (a0){suffix}")
        g.emit("csrr a2, vl")
    elif mode == "strided":
        g.emit(f"li a1, {stride}")
        g.emit(f"v{kind}sseg{fields}e{eew}.v v{register}, (a0), a1{suffix}")
    else:
        order = rng.choice(("u", "o"))
        g.emit(f"v{kind}{order}xseg{fields}ei{index_eew}.v v{register}, (a0), v{index}{suffix}")


def whole_register_class(g):
    rng = g.random
    registers = rng.choice((1, 2, 4, 8))
    eew = g.pick_eew(SEWS)
    base = g.address(eew, registers * VLEN // 8)
    g.emit(f"li a0, {base}")
    register = rng.randrange(0, 32, registers)
    if rng.random() < 0.5:
        g.emit(f"vl{registers}re{eew}.v v{register}, (a0)")
    else:
        g.emit(f"vs{registers}r.v v{register}, (a0)")


def mask_memory_class(g):
    rng = g.random
    base = g.address(8, VLEN // 8)
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    register = rng.randrange(0, 32)
    if rng.random() < 0.5:
        g.emit(f"vlm.v v{register}, (a0)")
    else:
        g.emit(f"vsm.v v{register}, (a0)")


# Zvbb forms; vwsll is legal at SEW 8 to 32 with LMUL up to 4
BITMANIP_FORMS = ("vandn.vv", "vandn.vx", "vbrev.v", "vbrev8.v", "vrev8.v", "vclz.v", "vctz.v", "vcpop.v",
                  "vrol.vv", "vrol.vx", "vror.vv", "vror.vx", "vror.vi", "vwsll.vv", "vwsll.vx", "vwsll.vi")
BIT_TABLE_BYTES = 4 * VLEN // 8 * 8


# Zero, all-ones and single-bit elements, each bit position in turn
def bit_values(sew):
    values = []
    for index in range(BIT_TABLE_BYTES * 8 // sew):
        kind = index % 4
        if kind < 2:
            values.append(0 if kind == 0 else (1 << sew) - 1)
        else:
            values.append(1 << ((index // 4) * 2 + kind - 2) % sew)
    return values


# Amounts around SEW and 2 x SEW, which rotates and vwsll cut to their low bits
def bit_amounts(sew):
    corners = (0, 1, sew - 1, sew, sew + 1, 2 * sew - 1, 2 * sew, 2 * sew + 1, (1 << sew) - 1, sew // 2 + 3)
    return [corners[index % len(corners)] for index in range(BIT_TABLE_BYTES * 8 // sew)]


# Place the value and amount tables of this SEW in the data area once
def place_bit_tables(g):
    if g.sew not in g.bit_tables:
        width = g.sew // 8
        values = b"".join(value.to_bytes(width, "little") for value in bit_values(g.sew))
        amounts = b"".join(value.to_bytes(width, "little") for value in bit_amounts(g.sew))
        g.bit_tables[g.sew] = (data_table(g, values), data_table(g, amounts))
    return g.bit_tables[g.sew]


# Load a register group from a table at SEW, from an element offset that
# moves on each time
def load_bit_table(g, register, table):
    offset = g.pick_turn("bit_offset", range(0, 72, 3)) * g.sew // 8
    g.emit(f"li a0, {table + offset}")
    g.emit(f"vle{g.sew}.v v{register}, (a0)")


def bitmanip_class(g):
    rng = g.random
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    wide_legal = g.sew <= 32 and g.lmul <= 4
    form = g.pick_turn("bitmanip", BITMANIP_FORMS)
    while form.startswith("vwsll") and not wide_legal:
        form = g.pick_turn("bitmanip", BITMANIP_FORMS)
    op, kind = form.split(".")

    # Pick the groups; a vwsll source may sit in the high half of vd
    if op == "vwsll":
        wide = g.lmul * 2
        vd = g.group(wide, mask_register=not masked)
        high = vd + int(wide) // 2 if g.lmul >= 1 else None
        clear = g.span(vd, wide)
        vs2 = high if high is not None and rng.random() < 0.25 else g.group(g.lmul, avoid=clear, mask_register=not masked)
        vs1 = high if high is not None and rng.random() < 0.25 else g.group(g.lmul, avoid=clear, mask_register=not masked)
    else:
        vd = g.group(g.lmul, mask_register=not masked)
        vs2 = g.group(g.lmul, mask_register=not masked)
        vs1 = g.group(g.lmul, mask_register=not masked)

    # Fill the sources with corner values most of the time
    values, amounts = place_bit_tables(g)
    if g.pick_turn("bit_values", (True, True, False) if kind == "v" else (True, False, False)):
        load_bit_table(g, vs2, values)
    if kind == "vv" and g.pick_turn("bit_amounts", (True, True, False)):
        load_bit_table(g, vs1, amounts)

    if kind == "v":
        g.emit(f"{form} v{vd}, v{vs2}{suffix}")
    elif kind == "vv":
        g.emit(f"{form} v{vd}, v{vs2}, v{vs1}{suffix}")
    elif kind == "vx" and op == "vandn":
        g.emit(f"{form} v{vd}, v{vs2}, {g.scalar()}{suffix}")
    elif kind == "vx":
        sew = g.sew
        amount = g.pick_turn("bit_scalar", (0, sew - 1, sew, sew + 1, 2 * sew - 1, 2 * sew, 63, 64, -1, None))
        amount = rng.getrandbits(64) - (1 << 63) if amount is None else amount
        g.emit(f"li a1, {amount}")
        g.emit(f"{form} v{vd}, v{vs2}, a1{suffix}")
    elif op == "vror":
        amount = g.pick_turn("bit_rotate", (0, 1, g.sew - 1, g.sew, 32, 40, 63, None))
        amount = rng.randrange(64) if amount is None else min(amount, 63)
        g.emit(f"{form} v{vd}, v{vs2}, {amount}{suffix}")
    else:
        amount = g.pick_turn("bit_shift", (0, 1, 2 * g.sew - 1, 2 * g.sew, 31, None))
        amount = rng.randrange(32) if amount is None else min(amount, 31)
        g.emit(f"{form} v{vd}, v{vs2}, {amount}{suffix}")


# Zvkned forms, all at SEW 32 on element groups of four elements
AES_FORMS = ("vaesef.vv", "vaesef.vs", "vaesem.vv", "vaesem.vs", "vaesdf.vv", "vaesdf.vs", "vaesdm.vv",
             "vaesdm.vs", "vaesz.vs", "vaeskf1.vi", "vaeskf2.vi")
AES_LMULS = (Fraction(1, 2), Fraction(1), Fraction(2), Fraction(4), Fraction(8))
AES_GROUP = 4


# Reload a register group, or a single register, from random bytes of the data area
def load_random(g, register, registers):
    g.emit(f"li a0, {g.address(64, registers * VLEN // 8)}")
    g.emit(f"vl{registers}re32.v v{register}, (a0)")


# Emit one AES form with legal registers. The round number of the key
# schedule is taken in turn unless given.
def aes_form(g, form, key_round=None, fresh=True):
    rng = g.random
    op, kind = form.split(".")
    size = max(1, int(g.lmul))
    vd = g.group(g.lmul, mask_register=True)
    if kind == "vs":
        vs2 = rng.choice([register for register in range(32) if register not in g.span(vd, g.lmul)])
        key_registers = 1
    else:
        vs2 = vd if rng.random() < 0.2 else g.group(g.lmul, mask_register=True)
        key_registers = size
    if fresh:
        load_random(g, vd, size)
        if vs2 not in g.span(vd, g.lmul):
            load_random(g, vs2, key_registers)
    if kind == "vi":
        if key_round is None:
            key_round = g.pick_turn(op, range(16))
        g.emit(f"{form} v{vd}, v{vs2}, {key_round}")
    else:
        g.emit(f"{form} v{vd}, v{vs2}")


# Switch to SEW 32 with a whole number of groups when the current type does not allow AES
def aes_class(g):
    rng = g.random
    if g.sew != 32 or g.lmul < Fraction(1, 2) or g.vl % AES_GROUP:
        lmul = rng.choice(AES_LMULS)
        groups = g.vlmax(32, lmul) // AES_GROUP
        g.configure(32, lmul, AES_GROUP * rng.choice((0, 1, groups, rng.randrange(groups + 1))))
    aes_form(g, g.pick_turn("aes", AES_FORMS), fresh=rng.random() < 0.5)


# Every AES form at each LMUL from 1/2 to 8, at a few vl values or at every
# multiple of four up to VLMAX. The short sweep takes the round numbers in
# turn. The full one gives every encoding of the round number, bit 4 (which
# is ignored) included, and now and then leaves the operands as the earlier
# rounds wrote them.
def aes_sweep(g, every_vl):
    for lmul in AES_LMULS:
        vlmax = g.vlmax(32, lmul)
        if every_vl:
            lengths = range(0, vlmax + 1, AES_GROUP)
        else:
            lengths = sorted({0, AES_GROUP, min(vlmax // 2 + AES_GROUP, vlmax), vlmax - AES_GROUP, vlmax})
        for vl in lengths:
            g.configure(32, lmul, vl)
            g.step()
            for form in AES_FORMS:
                rounds = (None,)
                if every_vl:
                    rounds = range(32) if form.endswith(".vi") else (None,) * 4
                for key_round in rounds:
                    aes_form(g, form, key_round, fresh=not every_vl or g.random.random() < 0.7)
                    g.step()



# Misaligned elements: every addressing mode at EEW 16 to 64, with bases,
# strides and index offsets that are not multiples of the element size
MISALIGNED_FORMS = ("unit_load", "unit_store", "fault_first", "strided_load", "strided_store", "indexed_load",
                    "indexed_store", "segment_load", "segment_store", "segment_first", "whole_load", "whole_store")
MISALIGNED_STRIDES = ("odd", "negative", "zero", "x0", "element", "reverse")
MISALIGNED_INDICES = ("table", "random", "pitch")
RANDOM_BYTES = DATA_BASE


def wide_eews(g):
    return [eew for eew in memory_eews(g) if eew >= 16]


# Pick an address off the element size, sometimes with the first element across a line
def misaligned_address(g, width, size):
    base = g.address(width * 8, size + 128)
    if width == 1:
        return base
    if g.random.random() < 0.3:
        base = (base | 63) + 1 - width
    return base + g.random.randrange(1, width)


def misaligned_stride(g, kind, width, fields):
    rng = g.random
    segment = width * fields
    if kind == "odd":
        return segment * rng.randrange(1, 9) + rng.randrange(1, width)
    if kind == "negative":
        return -(segment * rng.randrange(1, 9) + rng.randrange(1, width))
    if kind in ("zero", "x0"):
        return 0
    return segment if kind == "element" else -segment


def misaligned_strided(g, fields, eew):
    width = eew // 8
    kind = g.pick_turn("misaligned_stride", MISALIGNED_STRIDES)
    stride = misaligned_stride(g, kind, width, fields)
    reach = abs(stride) * max(g.vlmax(), 1) + width * fields
    base = misaligned_address(g, width, reach)
    if stride < 0:
        base += reach - width * fields
    return base, stride, kind


# Fill an index group under its own EEW with offsets that are mostly odd, then restore vtype
def misaligned_indices(g, index_eew, fields, avoid=()):
    rng = g.random
    emul = memory_emul(g, index_eew)
    register = g.group(emul, avoid=avoid)
    lmul = max(emul, Fraction(index_eew, 64))
    sew, saved_lmul, vl = g.sew, g.lmul, g.vl
    g.emit(f"vsetvli t1, x0, e{index_eew}, {LMULS[lmul]}, ta, mu")
    source = g.pick_turn("misaligned_index", MISALIGNED_INDICES)
    if source == "table":
        g.emit(f"li a2, {INDEX_BASE + SEWS.index(index_eew) * INDEX_BYTES}")
        g.emit(f"vle{index_eew}.v v{register}, (a2)")
        g.emit(f"vadd.vi v{register}, v{register}, {rng.randrange(1, 8)}")
    elif source == "random":
        g.emit(f"li a2, {RANDOM_BYTES + rng.randrange(0, INIT_BYTES - 8 * VLEN // 8, 8)}")
        g.emit(f"vle{index_eew}.v v{register}, (a2)")
        g.emit(f"li a3, {INDEX_SPAN - 1}")
        g.emit(f"vand.vx v{register}, v{register}, a3")
    else:
        g.emit("vid.v v" + str(register))
        g.emit(f"li a3, {fields * sew // 8 * rng.choice((1, 1, 2))}")
        g.emit(f"vmul.vx v{register}, v{register}, a3")
        g.emit(f"vadd.vi v{register}, v{register}, {rng.randrange(1, 8)}")
    g.emit(f"li t0, {vl}")
    g.emit(f"vsetvli t1, t0, {g.vtype_text(sew, saved_lmul)}")
    return register, emul


def misaligned_indexed(g, load, fields):
    index_eew = g.pick_turn("misaligned_index_eew", memory_eews(g))
    order = g.pick_turn(f"misaligned_order_{load}_{fields}", ("u", "o"))
    masked = g.masked()
    index, index_emul = misaligned_indices(g, index_eew, fields)
    avoid = g.span(index, index_emul)
    width = g.sew // 8
    base = misaligned_address(g, width, INDEX_SPAN + 64 * fields)
    suffix = g.mask_suffix(masked)
    if fields == 1:
        data_avoid = avoid if load or index_eew != g.sew else ()
        register = g.group(g.lmul, avoid=data_avoid, mask_register=not masked)
    else:
        register = field_group(g, g.lmul, fields, avoid=avoid, allow_v0=not masked)
        if register is None:
            return
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    kind = "l" if load else "s"
    segment = f"seg{fields}" if fields > 1 else ""
    g.emit(f"v{kind}{order}x{segment}ei{index_eew}.v v{register}, (a0), v{index}{suffix}")


def misaligned_segment(g, form):
    eews = [eew for eew in wide_eews(g) if memory_emul(g, eew) <= 4]
    mode = g.pick_turn("misaligned_segment", ("unit", "strided", "indexed")) if form != "segment_first" else "first"
    if mode == "indexed":
        if g.lmul > 4:
            return
        fields = g.pick_turn("misaligned_fields_index", [n for n in range(2, 9) if n * max(g.lmul, 1) <= 8])
        misaligned_indexed(g, form == "segment_load", fields)
        return
    if not eews:
        return
    eew = g.pick_turn("misaligned_eew", eews)
    emul = memory_emul(g, eew)
    fields = g.pick_turn(f"misaligned_fields_{emul}", [n for n in range(2, 9) if n * max(emul, 1) <= 8])
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    register = field_group(g, emul, fields, allow_v0=not masked)
    if register is None:
        return
    width = eew // 8
    kind = "l" if form != "segment_store" else "s"
    if mode == "strided":
        base, stride, stride_kind = misaligned_strided(g, fields, eew)
        g.maybe_vstart()
        g.emit(f"li a0, {base}")
        if stride_kind == "x0":
            g.emit(f"v{kind}sseg{fields}e{eew}.v v{register}, (a0), x0{suffix}")
        else:
            g.emit(f"li a1, {stride}")
            g.emit(f"v{kind}sseg{fields}e{eew}.v v{register}, (a0), a1{suffix}")
        return
    base = misaligned_address(g, width, fields * width * max(g.vlmax(), 1))
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    if mode == "first":
        g.emit(f"vlseg{fields}e{eew}ff.v v{register}, (a0){suffix}")
        g.emit("csrr a2, vl")
    else:
        g.emit(f"v{kind}seg{fields}e{eew}.v v{register}, (a0){suffix}")


def misaligned_class(g):
    form = g.pick_turn("misaligned_form", MISALIGNED_FORMS)
    load = "load" in form or "first" in form
    if form.startswith("whole"):
        registers = g.pick_turn("misaligned_whole", (1, 2, 4, 8))
        eew = g.pick_turn("misaligned_whole_eew", (16, 32, 64))
        base = misaligned_address(g, eew // 8, registers * VLEN // 8)
        register = g.random.randrange(0, 32, registers)
        g.emit(f"li a0, {base}")
        if load:
            g.emit(f"vl{registers}re{eew}.v v{register}, (a0)")
        else:
            g.emit(f"vs{registers}r.v v{register}, (a0)")
        return
    if form.startswith("segment"):
        misaligned_segment(g, form)
        return
    if form.startswith("indexed"):
        misaligned_indexed(g, load, 1)
        return
    eews = wide_eews(g)
    if not eews:
        return
    eew = g.pick_turn("misaligned_eew", eews)
    emul = memory_emul(g, eew)
    masked = g.masked()
    suffix = g.mask_suffix(masked)
    register = g.group(emul, mask_register=not masked)
    if form.startswith("strided"):
        base, stride, kind = misaligned_strided(g, 1, eew)
        g.maybe_vstart()
        g.emit(f"li a0, {base}")
        operand = "x0"
        if kind != "x0":
            g.emit(f"li a1, {stride}")
            operand = "a1"
        g.emit(f"v{'l' if load else 's'}se{eew}.v v{register}, (a0), {operand}{suffix}")
        return
    base = misaligned_address(g, eew // 8, g.vlmax() * eew // 8)
    g.maybe_vstart()
    g.emit(f"li a0, {base}")
    if form == "fault_first":
        g.emit(f"vle{eew}ff.v v{register}, (a0){suffix}")
        g.emit("csrr a2, vl")
    else:
        g.emit(f"v{'l' if load else 's'}e{eew}.v v{register}, (a0){suffix}")


CLASSES = {
    "config": config_class,
    "integer": integer_class,
    "unit_stride": unit_stride_class,
    "fault_first": fault_first_class,
    "whole_register": whole_register_class,
    "mask_memory": mask_memory_class,
    "strided": strided_class,
    "indexed": indexed_class,
    "segment": segment_class,
    "fixed_point": fixed_point_class,
    "widening": widening_class,
    "multiply_divide": multiply_divide_class,
    "reduction": reduction_class,
    "permute": permute_class,
    "mask": mask_class,
    "fp": fp_class,
    "fp_widening": fp_widening_class,
    "fp_convert": fp_convert_class,
    "fp_reduction": fp_reduction_class,
    "fp_move": fp_move_class,
    "bitmanip": bitmanip_class,
    "aes": aes_class,
    "misaligned": misaligned_class,
}

# Classes the design executes, which every sweep and mix takes; a class
# joins them with one line here once its pipe is built
BUILT = [
    "config",
    "integer",
    "unit_stride",
    "fault_first",
    "whole_register",
    "mask_memory",
    "strided",
    "indexed",
    "segment",
    "fixed_point",
    "widening",
    "multiply_divide",
    "fp",
    "fp_widening",
    "fp_convert",
    "fp_reduction",
    "fp_move",
    "reduction",
    "permute",
    "mask",
]

# Classes built after the mixed programs above were fixed, with the number of
# forms that a full sweep takes at each setting. Each is swept and mixed in
# programs of its own, so that the older programs keep their bytes.
LATER_BUILT = {
    "bitmanip": len(BITMANIP_FORMS),
    "aes": len(AES_FORMS),
    "misaligned": len(MISALIGNED_FORMS),
}

# Classes that walk settings of their own in a sweep
OWN_SWEEPS = {
    "aes": aes_sweep,
}


def prologue(g):
    g.lines += [
        "  .section .text.init",
        "  .globl _start",
        "_start:",
    ]
    g.emit("li t0, (1 << 9) | (1 << 13)")
    g.emit("csrs mstatus, t0")
    g.emit("la t0, trap")
    g.emit("csrw mtvec, t0")
    g.emit(f"li t0, {DATA_BASE}")
    for register in range(0, 32, 8):
        g.emit(f"vl8re8.v v{register}, (t0)")
        g.emit(f"addi t0, t0, {8 * VLEN // 8}")
    g.configure(8, Fraction(1), VLEN // 8)


def epilogue(g, data_random):
    g.checkpoint()
    g.emit("li t0, 1")
    g.emit("la t1, tohost")
    g.emit("sd t0, 0(t1)")
    g.lines += [
        "1:",
        "  j 1b",
        "",
        "  .align 2",
        "trap:",
        "  li t0, 3",
        "  la t1, tohost",
        "  sd t0, 0(t1)",
        "2:",
        "  j 2b",
        "",
        '  .section .tohost, "aw"',
        "  .align 6",
        "  .globl tohost",
        "tohost: .dword 0",
        "  .globl fromhost",
        "fromhost: .dword 0",
        "",
        "  .data",
        "data:",
    ]
    content = bytearray(data_random.getrandbits(8) for _ in range(DATA_SIZE))

    # Fill the index tables with aligned offsets, 8-bit ones below 256
    for position, eew in enumerate(SEWS):
        table = INDEX_BASE - DATA_BASE + position * INDEX_BYTES
        limit = min(1 << eew, INDEX_SPAN) // 8
        for element in range(INDEX_BYTES // (eew // 8)):
            value = 8 * data_random.randrange(limit)
            content[table + element * eew // 8:table + (element + 1) * eew // 8] = value.to_bytes(eew // 8, "little")

    # Place the value tables of the directed cases
    for address, data in g.tables:
        content[address - DATA_BASE:address - DATA_BASE + len(data)] = data
    for offset in range(0, DATA_SIZE, 32):
        g.lines.append("  .byte " + ", ".join(f"0x{b:02x}" for b in content[offset:offset + 32]))


# Corner values of the directed half-precision cases
BINARY16_TO_INT8 = (0xC580, 0x5BF8, 0x5C00, 0xD800, 0xD808, 0x7E00, 0x7C01, 0xFC00, 0x7C00, 0x3800, 0x3E00,
                    0xB800, 0x3C01, 0x0001, 0x8000, 0x57F0, 0xBC00, 0x5A00, 0xD7F8, 0x4170)
BINARY32_ROUND_ODD = (0x3F801000, 0x3F800000, 0x7F7FFFFF, 0x477FF000, 0x477FEFFF, 0x33000001, 0x387FC000,
                      0x7F800001, 0xFF800000, 0x80000001, 0x38800000, 0x3F801FFF, 0xC7800000, 0x7FC00000,
                      0xB3800001, 0x3F802000)
BINARY64_ROUND_ODD = (0x3FF0000010000000, 0x3FF0000000000000, 0x47EFFFFFF0000000, 0x47F0000000000000,
                      0x3690000000000001, 0x0000000000000001, 0x7FF0000000000001, 0xFFF0000000000000,
                      0xBFF0000030000000, 0x380FFFFFF0000000, 0x7FF8000000000000, 0x3FF0000020000001)
BINARY32_TO_BFLOAT16 = (0x7FC00000, 0x7F800001, 0xFFC12345, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F7F8000, 0x3F808000,
                        0x3F818000, 0x3F80FFFF, 0x00000001, 0x00400000, 0x007FFFFF, 0x80008000, 0x807F8000,
                        0x7F800000, 0x00000000, 0xBF80C000, 0x3F7FFFFF, 0x00008000, 0x80000000)
BFLOAT16_TO_BINARY32 = (0x7F81, 0xFFC0, 0x0001, 0x8001, 0x7F80, 0xFF80, 0x3F80, 0x0000, 0x8000, 0x007F, 0x0080,
                        0x7F7F, 0xFFFF, 0x7FBF, 0xC2F7, 0x0C01)


def data_table(g, data):
    address = BUFFER_BASE + sum(len(table) for _, table in g.tables)
    g.tables.append((address, data))
    return address


def value_table(g, values, width):
    data = b"".join(value.to_bytes(width, "little") for value in values)
    data = (data * (8 * VLEN // 8 // len(data) + 1))[:8 * VLEN // 8]
    return data_table(g, data)


def vsetvli_max(g, sew, lmul):
    g.emit(f"vsetvli t1, x0, e{sew}, {LMULS[lmul]}, ta, mu")
    g.sew, g.lmul, g.vl = sew, lmul, g.vlmax(sew, lmul)


# Run one conversion under every rounding mode, each with its own flags
def convert_each_mode(g, name, vd, vs2, masked=False):
    for frm in range(5):
        g.emit(f"csrwi frm, {frm}")
        g.emit("csrwi fflags, 0")
        g.emit(f"{name} v{vd}, v{vs2}{g.mask_suffix(masked)}")
        g.emit("csrr a6, fflags")
    g.emit("csrwi frm, 0")


# Directed cases at SEW 8 and 16 on values with known results
def half_cases(g):
    narrow_table = value_table(g, BINARY16_TO_INT8, 2)
    odd_table = value_table(g, BINARY32_ROUND_ODD, 4)
    odd_wide_table = value_table(g, BINARY64_ROUND_ODD, 8)
    bfloat_table = value_table(g, BINARY32_TO_BFLOAT16, 4)
    widen_table = value_table(g, BFLOAT16_TO_BINARY32, 2)

    # Run each SEW 8 conversion from mf8 to m4
    for lmul in (Fraction(1, 8), Fraction(1, 4), Fraction(1, 2), Fraction(1), Fraction(2), Fraction(4)):
        wide = lmul * 2
        vsetvli_max(g, 16, wide)
        g.emit(f"li a0, {narrow_table}")
        g.emit("vle16.v v16, (a0)")
        vsetvli_max(g, 8, lmul)
        for name in ("vfncvt.x.f.w", "vfncvt.xu.f.w"):
            convert_each_mode(g, name, 8, 16)
        for name in ("vfncvt.rtz.x.f.w", "vfncvt.rtz.xu.f.w", "vfwcvt.f.x.v", "vfwcvt.f.xu.v"):
            g.emit("csrwi fflags, 0")
            source = 16 if name.startswith("vfn") else 0
            g.emit(f"{name} v8, v{source}")
            g.emit("csrr a6, fflags")
        g.emit("vfncvt.rtz.x.f.w v8, v16, v0.t")

    # Convert -5.5 to int8 by round toward zero at e8 mf2
    g.emit("li t0, 0xC580")
    vsetvli_max(g, 16, Fraction(1))
    g.emit("vmv.s.x v2, t0")
    g.emit("vsetivli t1, 1, e8, mf2, ta, mu")
    g.emit("csrwi fflags, 0")
    g.emit("vfncvt.rtz.x.f.w v1, v2")
    g.emit("csrr a6, fflags")

    # Round to odd at SEW 16 and 32
    for sew, table, width in ((16, odd_table, 32), (32, odd_wide_table, 64)):
        for lmul in (Fraction(1, 2), Fraction(1), Fraction(4)):
            if not legal(sew, lmul):
                continue
            vsetvli_max(g, width, lmul * 2)
            g.emit(f"li a0, {table}")
            g.emit(f"vle{width}.v v16, (a0)")
            vsetvli_max(g, sew, lmul)
            convert_each_mode(g, "vfncvt.rod.f.f.w", 8, 16)

    # Use scalars that are not NaN-boxed at SEW 16, and read them back
    vsetvli_max(g, 16, Fraction(1))
    for scalar in (0x0000000000003C00, 0xFFFFFFFFFFFF3C00, 0xFFFFFFFF00003C00, 0x7FFFFFFFFFFF3C00):
        g.emit(f"li a1, {scalar if scalar < 1 << 63 else scalar - (1 << 64)}")
        g.emit("fmv.d.x f1, a1")
        g.emit("csrwi fflags, 0")
        g.emit("vfwadd.wf v4, v8, f1")
        g.emit("vfmerge.vfm v6, v8, f1, v0")
        g.emit("vfadd.vf v7, v8, f1")
        g.emit("vfmv.v.f v10, f1")
        g.emit("vfmv.s.f v11, f1")
        g.emit("vfslide1down.vf v12, v8, f1")
        g.emit("csrr a6, fflags")
        g.emit("vfmv.f.s f2, v6")
        g.emit("vfmv.f.s f3, v11")
    for sew in (32, 64):
        vsetvli_max(g, sew, Fraction(1))
        g.emit("vfmv.f.s f2, v6")

    # Convert corner values to and from bfloat16 under every rounding mode
    for lmul in (Fraction(1, 4), Fraction(1), Fraction(4)):
        vsetvli_max(g, 32, lmul * 2)
        g.emit(f"li a0, {bfloat_table}")
        g.emit("vle32.v v16, (a0)")
        vsetvli_max(g, 16, lmul)
        g.emit(f"li a0, {widen_table}")
        g.emit("vle16.v v4, (a0)")
        convert_each_mode(g, "vfncvtbf16.f.f.w", 8, 16)
        convert_each_mode(g, "vfwcvtbf16.f.f.v", 24, 4)
        g.emit("vfncvtbf16.f.f.w v8, v16, v0.t")
    g.configure(8, Fraction(1), VLEN // 8)


# Walk every legal SEW and LMUL, five vl values and both mask settings, with
# repeat instructions of each class at every setting
def sweep(g, classes, repeat=1, every_vl=False):
    g.eew_turn = 0
    for name in classes:
        if name in OWN_SWEEPS:
            OWN_SWEEPS[name](g, every_vl)
            continue
        for sew, lmul in legal_pairs():
            vlmax = g.vlmax(sew, lmul)
            for avl in sorted({0, 1, vlmax // 2 + 1, vlmax - 1, vlmax}):
                g.configure(sew, lmul, avl)
                g.step()
                for masked in (False, True):
                    g.want_masked = masked
                    for _ in range(repeat):
                        CLASSES[name](g)
                        g.step()
    g.want_masked = None


def mix(g, classes, length):
    g.random_config()
    for _ in range(length):
        name = g.random.choice(classes)
        if name != "config" and g.random.random() < 0.1:
            g.random_config()
        CLASSES[name](g)
        g.step()


def main():
    parser = argparse.ArgumentParser(description="Write a generated vector program as assembly.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--mode", choices=("sweep", "mix", "cases"), default="mix")
    parser.add_argument("--classes", default=",".join(BUILT))
    parser.add_argument("--length", type=int, default=300)
    parser.add_argument("--repeat", type=int, default=1, help="instructions of each class per sweep setting")
    parser.add_argument("--every-vl", action="store_true",
                        help="sweep every vl that a class with settings of its own allows")
    parser.add_argument("--output", required=True)
    arguments = parser.parse_args()

    classes = arguments.classes.split(",")
    unknown = [name for name in classes if name not in CLASSES]
    if unknown:
        sys.exit(f"generate: unknown class {', '.join(unknown)}")

    g = Generator(arguments.seed)
    prologue(g)
    if arguments.mode == "sweep":
        sweep(g, classes, arguments.repeat, arguments.every_vl)
    elif arguments.mode == "cases":
        half_cases(g)
    else:
        mix(g, classes, arguments.length)
    epilogue(g, random.Random(arguments.seed ^ 0x5EED))

    with open(arguments.output, "w") as output:
        output.write("\n".join(g.lines) + "\n")


if __name__ == "__main__":
    main()
