#!/usr/bin/env python3
"""Write dv/tests/cases/fp32_vertex_vectors.txt from Berkeley SoftFloat.

The block's FP32 rules (denormal inputs flushed, results rounded to 24 bits
with an unbounded exponent and then flushed or overflowed, one quiet NaN) are
applied around softfloat's IEEE operations.  The file holds the operations,
the per-vertex arithmetic, the clipper's polygons and its output corners.
Usage:

    gen_fp_vectors.py [--seed N] [--count N] [--out FILE]

softfloatpy 1.2.3.post1 must be importable (install it into a venv).
"""

import argparse
import math
import os
import random
import struct
import sys

import softfloatpy as sf

VERSION = "1.2.3.post1"
QNAN = 0x7FC00000
MIN_NORMAL = 2.0 ** -126
W_PLANE = 2.0 ** -20
GUARD_LO = -(2 ** 20)
GUARD_HI = 2 ** 20 - 1
NEAR_EVEN = sf.RoundingMode.NEAR_EVEN


def f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def f64(x):
    return sf.Float64.from_float(x)


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_finite(bits):
    return (bits & 0x7F800000) != 0x7F800000


def value(bits):
    """Exact value of a finite FP32 as a Python float (binary64 holds it)."""
    return struct.unpack(">f", struct.pack(">I", bits))[0]


def from_value(x):
    return struct.unpack(">I", struct.pack(">f", x))[0]


def flush(bits):
    if (bits & 0x7F800000) == 0:
        return bits & 0x80000000
    return bits


def fix_result(bits):
    """Block rule for a result that softfloat rounded with the normal exponent range."""
    if is_nan(bits):
        return QNAN
    if (bits & 0x7F800000) == 0:
        return bits & 0x80000000
    return bits


def round_unbounded(x64):
    """Round an exact binary64 value to 24 bits with an unbounded exponent.

    Tiny values are scaled by 2^100 first, so that softfloat's rounding to
    binary32 happens in the normal range, and then flushed when the rounded
    value is below 2^-126.
    """
    if x64.is_nan():
        return QNAN
    x = x64.to_float()
    if x == 0.0:
        return from_value(x)
    if abs(x) >= 2.0 ** -120:
        return fix_result(bits32(sf.f64_to_f32(x64)))
    scaled = sf.f64_mul(x64, f64(2.0 ** 100))
    rounded = bits32(sf.f64_to_f32(scaled))
    if abs(value(rounded)) < 2.0 ** -26:
        return rounded & 0x80000000
    return from_value(value(rounded) * 2.0 ** -100)


def fmul(a, b):
    a = flush(a)
    b = flush(b)
    if not (is_finite(a) and is_finite(b)):
        return fix_result(bits32(sf.f32_mul(f32(a), f32(b))))
    # the product of two 24-bit significands is exact in binary64
    exact = sf.f64_mul(sf.f32_to_f64(f32(a)), sf.f32_to_f64(f32(b)))
    return round_unbounded(exact)


def fadd(a, b):
    # a sum of normal or zero inputs that lands below 2^-126 is exact, so
    # softfloat's denormal result only needs the flush
    a = flush(a)
    b = flush(b)
    return fix_result(bits32(sf.f32_add(f32(a), f32(b))))


def fneg(a):
    return a ^ 0x80000000


def i2f(n):
    sf.set_rounding_mode(NEAR_EVEN)
    return fix_result(bits32(sf.i64_to_f32(sf.Int64.from_int(n))))


def f2i(a):
    """Nearest integer, ties to even; None for NaN or infinity."""
    a = flush(a)
    if not is_finite(a):
        return None
    r = sf.f32_round_to_int(f32(a), NEAR_EVEN, False)
    return int(sf.f32_to_f64(r).to_float())


def recip_seed(i):
    # round(2^24 / (256 + i + 0.5)), computed exactly with integers
    num = 2 ** 25
    den = 2 * 256 + 2 * i + 1
    q, r = divmod(num, den)
    return q + (1 if 2 * r >= den else 0)


RECIP_SEED = [recip_seed(i) for i in range(256)]


def recip(a):
    a = flush(a)
    assert is_finite(a) and (a & 0x7FFFFFFF) != 0
    sign = a >> 31
    exponent = ((a >> 23) & 0xFF) - 127
    fraction = a & 0x7FFFFF
    x = 0x3F800000 | fraction
    r0 = from_value(RECIP_SEED[fraction >> 15] * 2.0 ** -16)
    two = 0x40000000
    t1 = fmul(x, r0)
    r1 = fmul(r0, fadd(two, fneg(t1)))
    t2 = fmul(x, r1)
    r2 = fmul(r1, fadd(two, fneg(t2)))
    scaled = sf.f64_mul(sf.f32_to_f64(f32(r2)), f64(2.0 ** -exponent))
    result = round_unbounded(scaled)
    return result | (sign << 31) if (result & 0x7FFFFFFF) else (sign << 31)


def less(a, b):
    """Exact FP32 a < b on flushed, non-NaN inputs."""
    return value(a) < value(b)


def vertex(x, y, z, w, vp):
    """Per-vertex arithmetic of the specification. Returns the output fields."""
    x, y, z, w = flush(x), flush(y), flush(z), flush(w)
    scale_x, offset_x, scale_y, offset_y = vp
    out = {}
    bad = any(not is_finite(c) for c in (x, y, z, w))
    out["bad"] = int(bad)
    if bad:
        return out
    neg_w = fneg(w)
    codes = 0
    codes |= int(less(x, neg_w)) << 0
    codes |= int(less(w, x)) << 1
    codes |= int(less(y, neg_w)) << 2
    codes |= int(less(w, y)) << 3
    codes |= int(less(z, 0)) << 4
    codes |= int(less(w, z)) << 5
    codes |= int(value(w) < W_PLANE) << 6
    out["outcode"] = codes
    if codes & 0x40:
        return out
    rw = recip(w)
    xn = fmul(x, rw)
    yn = fmul(y, rw)
    zn = fmul(z, rw)
    xs = fadd(fmul(xn, scale_x), offset_x)
    ys = fadd(fmul(yn, scale_y), offset_y)
    out.update(rw=rw, xn=xn, yn=yn, zn=zn, xs=xs, ys=ys)
    xi = f2i(fmul(xs, 0x43800000)) if is_finite(xs) else None
    yi = f2i(fmul(ys, 0x43800000)) if is_finite(ys) else None
    inside = (xi is not None and yi is not None and GUARD_LO <= xi <= GUARD_HI
              and GUARD_LO <= yi <= GUARD_HI)
    out["guard"] = int(not inside)
    if inside:
        out["X"] = xi
        out["Y"] = yi
    zf = fmul(zn, from_value(16777215.0))
    zi = f2i(zf)
    if zi is None:
        zi = 0 if is_nan(zf) or (zf >> 31) else 16777215
    out["Z"] = min(max(zi, 0), 16777215)
    return out


CLIP_BAND = from_value(4096.0)
CLIP_BAND_SEGMENT = from_value(4032.0)
CLIP_MAX = 10
ONE = 0x3F800000


def clip_distance(v, plane, vp, band):
    x, y, z, w = v[:4]
    sx, ox, sy, oy = vp
    if plane == 0:
        return fadd(w, fneg(from_value(W_PLANE)))
    if plane == 1:
        return z
    if plane == 2:
        return fadd(w, fneg(z))
    if plane == 3:
        return fadd(fmul(x, sx), fmul(w, fadd(ox, band)))
    if plane == 4:
        return fadd(fmul(x, fneg(sx)), fmul(w, fadd(band, fneg(ox))))
    if plane == 5:
        return fadd(fmul(y, sy), fmul(w, fadd(oy, band)))
    return fadd(fmul(y, fneg(sy)), fmul(w, fadd(band, fneg(oy))))


def outside(d):
    return (d >> 31) == 1 and (d & 0x7FFFFFFF) != 0


def clip_intersect(a, da, b, db):
    """Edge intersection from the endpoints in key order; None when not finite."""
    key_a = tuple(a[:4])
    key_b = tuple(b[:4])
    if key_b < key_a:
        a, da, b, db = b, db, a, da
    q = fadd(da, fneg(db))
    if not is_finite(q):
        return None
    t = fmul(da, recip(q))
    out = tuple(fadd(ce, fmul(t, fadd(cf, fneg(ce)))) for ce, cf in zip(a, b))
    if not all(is_finite(c) for c in out):
        return None
    return out


def clip(poly, segment, vp, band):
    """Returns ("kept", vertices), ("empty", []) or ("dropped", [])."""
    for plane in range(7):
        dist = [clip_distance(v, plane, vp, band) for v in poly]
        if not all(is_finite(d) for d in dist):
            return "dropped", []
        outs = [outside(d) for d in dist]
        if not any(outs):
            continue
        if all(outs):
            return "empty", []
        if segment:
            cut = clip_intersect(poly[0], dist[0], poly[1], dist[1])
            if cut is None:
                return "dropped", []
            poly = [cut if outs[0] else poly[0], cut if outs[1] else poly[1]]
            continue
        result = []
        for i in range(len(poly)):
            j = (i + 1) % len(poly)
            if not outs[i]:
                result.append(poly[i])
            if outs[i] != outs[j]:
                cut = clip_intersect(poly[i], dist[i], poly[j], dist[j])
                if cut is None:
                    return "dropped", []
                result.append(cut)
        if len(result) > CLIP_MAX:
            return "dropped", []
        poly = result
    return "kept", poly


def clip_corner(v, vp):
    """Divide, viewport and fixed point of an output corner; None drops it."""
    x, y, z, w, b1, b2 = v
    sx, ox, sy, oy = vp
    rw = recip(w)
    xs = fadd(fmul(fmul(x, rw), sx), ox)
    ys = fadd(fmul(fmul(y, rw), sy), oy)
    if not (is_finite(xs) and is_finite(ys)):
        return None

    def clamp_int(f, lo, hi):
        n = f2i(f)
        if n is None:
            n = 0 if is_nan(f) else (lo if f >> 31 else hi)
        return min(max(n, lo), hi)

    scale = 0x43800000
    big = from_value(2.0 ** 20)
    xi = clamp_int(fmul(xs, scale), GUARD_LO, GUARD_HI)
    yi = clamp_int(fmul(ys, scale), GUARD_LO, GUARD_HI)
    zi = clamp_int(fmul(fmul(z, rw), from_value(16777215.0)), 0, 16777215)
    return xi, yi, zi, w, clamp_int(fmul(b1, big), 0, 2 ** 20), clamp_int(fmul(b2, big), 0, 2 ** 20)


def clip_space(px, py, depth, w, vp):
    """Clip-space vertex that lands on screen (px, py) under vp."""
    sx, ox, sy, oy = (value(c) for c in vp)
    return (from_value((px - ox) / sx * w), from_value((py - oy) / sy * w),
            from_value(depth * w), from_value(w))


def clip_cases(rng, count):
    cases = []
    pixel_vp = (from_value(512.0), from_value(512.0), from_value(384.0), from_value(384.0))

    def corner(px, py, depth, w, vp=pixel_vp):
        return clip_space(px, py, depth, w, vp)

    # one plane at a time: w, near, far and each side of the band
    for _ in range(count // 8):
        vp = pixel_vp if rng.random() < 0.7 else viewport(rng)
        kind = rng.randrange(6)
        tri = []
        for _ in range(3):
            px = rng.uniform(-500, 1500)
            py = rng.uniform(-500, 1200)
            depth = rng.uniform(0.05, 0.95)
            w = rng.uniform(0.2, 40.0)
            tri.append(list(corner(px, py, depth, w, vp)))
        k = rng.randrange(3)
        if kind == 0:
            tri[k][3] = from_value(rng.choice([-1.0, -rng.uniform(0, 5), 0.0, 2.0 ** -21, 2.0 ** -30]))
        elif kind == 1:
            tri[k][2] = from_value(-rng.uniform(0, 3) * value(tri[k][3]))
        elif kind == 2:
            tri[k][2] = from_value(rng.uniform(1.01, 3) * value(tri[k][3]))
        elif kind in (3, 4):
            axis = rng.randrange(2)
            reach = rng.choice([-1, 1]) * rng.uniform(4100, 60000)
            sx, ox, sy, oy = (value(c) for c in vp)
            w = value(tri[k][3])
            if axis == 0:
                tri[k][0] = from_value((reach - ox) / sx * w)
            else:
                tri[k][1] = from_value((reach - oy) / sy * w)
        else:
            for v in tri:
                v[2] = from_value(rng.uniform(-1, 2) * value(v[3]))
                v[3] = from_value(rng.choice([1.0, -1.0]) * rng.uniform(0, 10))
        cases.append(([tuple(v) for v in tri], False, vp))

    # the reversed-depth floor: one corner behind the eye at w = -1
    for _ in range(count // 16):
        n = rng.uniform(0.01, 0.5)
        far = rng.uniform(5, 100)
        tri = [(from_value(-far), from_value(-1.0), from_value(n), from_value(far)),
               (from_value(far), from_value(-1.0), from_value(n), from_value(far)),
               (from_value(rng.uniform(-2, 2)), from_value(-1.0), from_value(n), from_value(-1.0))]
        rng.shuffle(tri)
        cases.append((tri, False, pixel_vp))

    # many planes at once, up to the largest polygon
    for _ in range(count // 8):
        tri = []
        for _ in range(3):
            w = rng.uniform(-2, 6)
            tri.append((from_value(rng.uniform(-12, 12) * abs(w)), from_value(rng.uniform(-12, 12) * abs(w)),
                        from_value(rng.uniform(-1, 2) * abs(w)), from_value(w)))
        cases.append((tri, False, (from_value(400.0), from_value(0.0), from_value(400.0), from_value(0.0))))

    # the largest polygon: a triangle around the guard-band square cuts three of
    # its corners, and the near and far planes each cut one more vertex
    band_vp = (from_value(400.0), from_value(0.0), from_value(400.0), from_value(0.0))
    reach = 4096.0 / 400.0
    for _ in range(count // 32):
        radius = rng.uniform(2.05, 2.7) * reach
        turn = rng.uniform(0, 2 * math.pi)
        tri = [(radius * math.cos(turn + 2 * math.pi * k / 3), radius * math.sin(turn + 2 * math.pi * k / 3))
               for k in range(3)]
        flat = [(from_value(px), from_value(py), from_value(0.5), ONE) for px, py in tri]
        _, ring = clip(weights_of(flat), False, band_vp, CLIP_BAND)
        angle = rng.uniform(0, 2 * math.pi)
        along = sorted(value(v[0]) * math.cos(angle) + value(v[1]) * math.sin(angle) for v in ring)
        if len(along) < 4:
            continue
        near = along[0] + rng.uniform(0.2, 0.8) * (along[1] - along[0])
        far = along[-1] - rng.uniform(0.2, 0.8) * (along[-1] - along[-2])
        corners = []
        for px, py in tri:
            depth = (px * math.cos(angle) + py * math.sin(angle) - near) / (far - near)
            corners.append((from_value(px), from_value(py), from_value(depth), ONE))
        cases.append((corners, False, band_vp))

    # segments through the same planes
    for _ in range(count // 8):
        seg = []
        for _ in range(2):
            w = rng.uniform(-1, 8)
            seg.append((from_value(rng.uniform(-15, 15) * abs(w)), from_value(rng.uniform(-15, 15) * abs(w)),
                        from_value(rng.uniform(-0.5, 1.5) * abs(w)), from_value(w)))
        cases.append((seg, True, (from_value(400.0), from_value(0.0), from_value(400.0), from_value(0.0))))

    # special values: zero distances, signed zeros, denormals, huge and non-finite results
    specials = [0x00000000, 0x80000000, 0x00000001, 0x80000001, from_value(W_PLANE),
                from_value(W_PLANE) - 1, 0x7F7FFFFF, 0xFF7FFFFF, 0x7E000000, ONE]
    for _ in range(count // 8):
        tri = []
        for _ in range(3):
            v = [from_value(rng.uniform(-3, 3)), from_value(rng.uniform(-3, 3)), from_value(rng.uniform(-1, 2)),
                 from_value(rng.uniform(-1, 3))]
            for _ in range(rng.randrange(3)):
                v[rng.randrange(4)] = rng.choice(specials)
            tri.append(tuple(v))
        segment = rng.random() < 0.2
        cases.append((tri[:2] if segment else tri, segment, (from_value(400.0), from_value(0.0), from_value(400.0),
                                                from_value(0.0))))

    # two triangles on one edge, in both orders, must give the same cut
    for _ in range(count // 16):
        p = corner(rng.uniform(0, 1000), rng.uniform(0, 700), -0.3, rng.uniform(0.5, 4))
        q = corner(rng.uniform(0, 1000), rng.uniform(0, 700), 0.5, rng.uniform(0.5, 4))
        r = corner(rng.uniform(0, 1000), rng.uniform(0, 700), 0.5, rng.uniform(0.5, 4))
        s = corner(rng.uniform(0, 1000), rng.uniform(0, 700), 0.5, rng.uniform(0.5, 4))
        cases.append(([p, q, r], False, pixel_vp))
        cases.append(([q, p, s], False, pixel_vp))
    return cases


def weights_of(corners):
    zero = 0
    base = [(zero, zero), (ONE, zero), (zero, ONE)]
    return [tuple(flush(c) for c in v) + base[i] for i, v in enumerate(corners)]


def clip_line(corners, segment, vp):
    poly = weights_of(corners)
    outcome, result = clip(poly, segment, vp, CLIP_BAND_SEGMENT if segment else CLIP_BAND)
    fields = ["S" if segment else "T"] + [hex32(c) for c in vp]
    for v in corners:
        fields += [hex32(c) for c in v]
    out = [outcome, str(len(result))]
    for v in result:
        out += [hex32(c) for c in v]
    return "clip " + " ".join(fields) + " : " + " ".join(out), result if outcome == "kept" else []


def corner_line(v, vp):
    out = clip_corner(v, vp)
    fields = [hex32(c) for c in v] + [hex32(c) for c in vp]
    result = "drop" if out is None else " ".join(str(out[i]) for i in range(3)) + " " + hex32(out[3]) + \
        " " + " ".join(str(out[i]) for i in (4, 5))
    return "corner " + " ".join(fields) + " : " + result


def hex32(b):
    return "%08x" % b


def rand_float(rng, lo_exp, hi_exp, negative=True):
    e = rng.randint(lo_exp, hi_exp)
    if e + 127 <= 0:
        bits = rng.getrandbits(23) | 1
    else:
        bits = ((e + 127) << 23) | rng.getrandbits(23)
    if negative and rng.random() < 0.5:
        bits |= 0x80000000
    return bits


def edge_operands():
    ops = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000,
           0x00800001, 0x3F800000, 0xBF800000, 0x3F7FFFFF, 0x3F800001, 0x7F7FFFFF,
           0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
           0x35800000, 0x35800001, 0x357FFFFF, 0x40000000, 0x4B000000, 0x4AFFFFFF,
           0x3F000000, 0x00FFFFFF, 0x01000000, 0x7F000000, 0x5F000000, 0xDF000000]
    return ops


def op_vectors(rng, count):
    lines = []
    edges = edge_operands()
    pairs = [(a, b) for a in edges for b in edges]
    for _ in range(count):
        a = rand_float(rng, -130, 130)
        b = rand_float(rng, -130, 130)
        pairs.append((a, b))
    # products straddling the smallest normal and the overflow point
    for _ in range(count // 4):
        a = rand_float(rng, -70, -56)
        b = rand_float(rng, -70, -56)
        pairs.append((a, b))
        a = rand_float(rng, 60, 66)
        b = rand_float(rng, 60, 66)
        pairs.append((a, b))
    for m in (0x7FFFFF, 0x7FFFFE, 0x400000, 0x000001):
        pairs.append((0x00800000 | m, 0x3F000000))
        pairs.append((0x3F800000 | m, 0x00800000))
        pairs.append((0x3F7FFFFF, 0x00800000 | m))
    for a, b in pairs:
        lines.append("fmul %s %s %s" % (hex32(a), hex32(b), hex32(fmul(a, b))))
    for a, b in pairs:
        lines.append("fadd %s %s %s" % (hex32(a), hex32(b), hex32(fadd(a, b))))
    # cancellation and near-equal sums
    for _ in range(count // 2):
        a = rand_float(rng, -126, 40)
        b = fneg(a) ^ rng.getrandbits(rng.randint(1, 8))
        lines.append("fadd %s %s %s" % (hex32(a), hex32(b), hex32(fadd(a, b))))
    f2i_inputs = list(edges) + [0x3F000000, 0xBF000000, 0x3FC00000, 0xBFC00000,
                                0x40200000, 0xC0200000, 0x49800000, 0x497FFFF8,
                                0x497FFFF0, 0x497FFFFC, 0xC9800000, 0xC9800008]
    for _ in range(count):
        f2i_inputs.append(rand_float(rng, -8, 40))
    for a in f2i_inputs:
        r = f2i(a)
        if r is not None and abs(r) >= 2 ** 63:
            continue
        lines.append("f2i %s %s" % (hex32(a), "none" if r is None else str(r)))
    ints = [0, 1, -1, 2 ** 24, 2 ** 24 + 1, 2 ** 24 + 3, -(2 ** 24) - 1, 2 ** 31 - 1,
            -(2 ** 31), 2 ** 43 - 1, -(2 ** 43) + 1, 2 ** 46 + 2 ** 22 + 1]
    for _ in range(count // 2):
        ints.append(rng.randint(-(2 ** 45), 2 ** 45))
    for n in ints:
        lines.append("i2f %d %s" % (n, hex32(i2f(n))))
    recip_inputs = [0x3F800000, 0xBF800000, 0x3FFFFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF,
                    0x7F000000, 0x7E800000, 0x7E800001, 0x7EFFFFFF, 0x35800000, 0x357FFFFF,
                    0x40000000, 0x40400000, 0x3F7FFFFF, 0x00FFFFFF, 0x45800000, 0xC5800000]
    for i in range(256):
        recip_inputs.append(0x3F800000 | (i << 15) | rng.getrandbits(15))
    for _ in range(count):
        recip_inputs.append(rand_float(rng, -126, 127))
    for a in recip_inputs:
        lines.append("recip %s %s" % (hex32(a), hex32(recip(a))))
    return lines


def viewport(rng):
    kind = rng.randrange(4)
    if kind == 0:
        width = rng.choice([1920, 2048, 1000, 640, 16, 1])
        height = rng.choice([720, 2048, 600, 480, 16, 1])
        return (from_value(width / 2.0), from_value(width / 2.0),
                from_value(height / 2.0), from_value(height / 2.0))
    if kind == 1:
        return (0x3F800000, 0x00000000, 0x3F800000, 0x00000000)
    if kind == 2:
        return (from_value(-1024.0), from_value(1024.0), from_value(-1024.0), from_value(1024.0))
    return (rand_float(rng, -2, 12), rand_float(rng, -4, 12),
            rand_float(rng, -2, 12), rand_float(rng, -4, 12))


def guard_edge_vertices(rng):
    """Vertices whose screen position lands on the guard-band edges."""
    unit = (0x3F800000, 0x00000000, 0x3F800000, 0x00000000)
    one = 0x3F800000
    half = 0x3F000000
    cases = []
    for pixel in (-4096.0, -4096.0 - 2.0 ** -9, -4096.0 - 2.0 ** -8, -4096.0 + 2.0 ** -9,
                  4096.0 - 2.0 ** -8, 4096.0 - 2.0 ** -9, 4096.0 - 3 * 2.0 ** -10, 4096.0,
                  4095.0, -4095.5, 0.0, -0.0):
        p = from_value(pixel)
        cases.append(((p, p, half, one), unit))
        cases.append(((p, 0, half, one), unit))
        cases.append(((0, p, half, one), unit))
    # the same positions reached through the divide and a pixel viewport
    for target in (-4096.0, 4096.0 - 2.0 ** -8, 4096.0 - 2.0 ** -9, 4095.999):
        for _ in range(6):
            w = rand_float(rng, -6, 6, negative=False)
            scale = 1024.0
            xn = target / scale
            x = fmul(from_value(xn), w)
            vp = (from_value(scale), 0, from_value(scale), 0)
            jitter = rng.randint(-2, 2)
            x = (x + jitter) & 0xFFFFFFFF if (x & 0x7FFFFFFF) else x
            cases.append(((x, x, half, w), vp))
    return cases


def special_vertices(rng):
    one = 0x3F800000
    half = 0x3F000000
    big = 0x7F7FFFFF
    cases = []
    ws = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000, 0xBF800000,
          0xC2C80000, from_value(2.0 ** -20), from_value(2.0 ** -20) - 1,
          from_value(2.0 ** -20) + 1, from_value(2.0 ** -21), from_value(2.0 ** -19),
          0x00800000, 0x7F7FFFFF, 0x7F000000, one]
    for w in ws:
        for xyz in ((0, 0, 0), (one, one, half), (half, 0xBF000000, 0x3E800000),
                    (0x00000001, 0x80000001, 0x00000002), (big, 0xFF7FFFFF, half)):
            cases.append(((xyz[0], xyz[1], xyz[2], w), viewport(rng)))
    for comp in range(4):
        for bad in (0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001):
            v = [half, half, half, one]
            v[comp] = bad
            cases.append((tuple(v), viewport(rng)))
    for _ in range(40):
        v = [rand_float(rng, 120, 127), rand_float(rng, 120, 127),
             rand_float(rng, 100, 127, negative=False), rand_float(rng, 100, 127, negative=False)]
        if rng.random() < 0.5:
            v[3] = one
        cases.append((tuple(v), viewport(rng)))
    for _ in range(20):
        v = [rand_float(rng, -149, -127), rand_float(rng, -149, -127),
             rand_float(rng, -149, -127, negative=False), rand_float(rng, -2, 2, negative=False)]
        cases.append((tuple(v), viewport(rng)))
    return cases


def random_vertices(rng, count):
    cases = []
    for _ in range(count):
        w = rand_float(rng, -8, 12, negative=rng.random() < 0.1)
        wv = abs(value(w))
        comps = []
        for _ in range(3):
            spread = rng.choice([0.5, 1.0, 1.2, 4.0, 1000.0])
            comps.append(from_value(rng.uniform(-spread, spread) * wv))
        comps[2] = from_value(abs(value(comps[2]))) if rng.random() < 0.8 else comps[2]
        cases.append(((comps[0], comps[1], comps[2], w), viewport(rng)))
    return cases


def vertex_line(v, vp):
    out = vertex(*v, vp)
    fields = [hex32(c) for c in v] + [hex32(c) for c in vp]
    result = [str(out["bad"])]
    result.append("%02x" % out["outcode"] if "outcode" in out else "-")
    for key in ("rw", "xn", "yn", "zn", "xs", "ys"):
        result.append(hex32(out[key]) if key in out else "-")
    result.append(str(out["guard"]) if "guard" in out else "-")
    for key in ("X", "Y", "Z"):
        result.append(str(out[key]) if key in out else "-")
    return "vertex " + " ".join(fields) + " : " + " ".join(result)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1000)
    here = os.path.dirname(os.path.abspath(__file__))
    default_out = os.path.join(here, "..", "dv", "tests", "cases", "fp32_vertex_vectors.txt")
    parser.add_argument("--out", default=os.path.normpath(default_out))
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = [
        "# generated by scripts/gen_fp_vectors.py with softfloatpy %s, seed %d, count %d"
        % (VERSION, args.seed, args.count),
        "# fmul A B R | fadd A B R | recip A R | f2i A N|none | i2f N R   (fp32 as hex bits)",
        "# vertex X Y Z W SCALE_X OFFSET_X SCALE_Y OFFSET_Y : BAD OUTCODE RW XN YN ZN XS YS"
        " GUARD XI YI ZI",
        "# outcode bits: 0 left, 1 right, 2 bottom, 3 top, 4 near, 5 far, 6 w-plane;"
        " '-' where the specification computes no value",
        "# clip T|S SCALE_X OFFSET_X SCALE_Y OFFSET_Y (X Y Z W) per corner : kept|empty|dropped N"
        " (X Y Z W B1 B2) per output vertex",
        "# corner X Y Z W B1 B2 SCALE_X OFFSET_X SCALE_Y OFFSET_Y : XI YI ZI W WEIGHT1 WEIGHT2 | drop",
    ]
    lines += op_vectors(rng, args.count)
    cases = special_vertices(rng) + guard_edge_vertices(rng) + random_vertices(rng, args.count)
    for v, vp in cases:
        lines.append(vertex_line(v, vp))
    corners = []
    for polygon, segment, vp in clip_cases(rng, args.count):
        line, result = clip_line(polygon, segment, vp)
        lines.append(line)
        corners += [(v, vp) for v in result]
    for v, vp in corners:
        lines.append(corner_line(v, vp))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("wrote %d lines to %s" % (len(lines), args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
