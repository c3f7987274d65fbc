#!/usr/bin/env python3
"""Bit-exact model of the mesh row program and an error sweep against the double-precision solve.

The model mirrors program_step of kv_mesh_pkg, kv_mesh_dot and kv_recip for a vertex with rs_en
clear and no lens table. It is not part of make test; it backs the figures of Mesh, Accuracy.

  projection_sweep.py check DUMP         compare the vertices of a tb_mesh +dump=DUMP file with
                                         the model (frames with rs_en clear and no lens table)
  projection_sweep.py sweep N [MODE]     N random vertices near the marker threshold with random
                                         orientations; MODE long (fx 30,000 to 32,768, default),
                                         short (16 to 64) or any; prints the worst error
  projection_sweep.py climb [MODE]       random search for larger errors from the worst of 16 sweeps

--format T,W,Q,O sets the shifts of the rotation's h, of its second step, of the quotient and of
the vertex step: 30,29,6,24 is the engine (h = u x v in Q4.28, quotient in Q8.24), 29,30,2,28 the
program before (t = 2 u x v and the quotient in Q4.28). --focus F puts 60% of the sweep's s.z
within a fraction F above 1/16.
"""
import argparse
import copy
import math
import random
from multiprocessing import Pool

M32 = (1 << 32) - 1
ENGINE = (30, 29, 6, 24)
COORD_MIN = -(1 << 23)
COORD_MAX = (1 << 23) - 1


def s32(v):
    v &= M32
    return v - (1 << 32) if v >> 31 else v


def sat(v, bits):
    hi = (1 << (bits - 1)) - 1
    lo = -(1 << (bits - 1))
    return hi if v > hi else lo if v < lo else v


# kv_recip: seed i is 1 / (1 + (i + 0.5) / 256) in 12 fraction bits, then two Newton steps in Q2.30.
SEED = [((1 << 22) // (512 + 2 * i + 1) + 1) // 2 for i in range(256)]


def recip(x):
    """(mant Q1.31, exp, zero) of kv_recip for an unsigned 32-bit x."""
    x &= M32
    zero = x == 0
    if zero:
        x = 1
    lead = 32 - x.bit_length()
    norm = (x << lead) & M32
    xs = s32(norm >> 1)
    y = SEED[(norm >> 23) & 0xFF] << 18
    for _ in range(2):
        d = s32((2 << 30) - (((xs * s32(y)) >> 30) & M32))
        p = s32(y) * d
        y = (p >> 30) & M32
    return (p >> 29) & M32, 31 - lead, zero


def dot(terms, c=0):
    """kv_mesh_dot: each product shifted and saturated to 34 bits, negated, summed with c."""
    total = s32(c)
    for a, b, neg, shift in terms:
        t = sat((s32(a) * s32(b)) >> shift, 34)
        total += -t if neg else t
    return total


def dot_w(terms, c=0):
    return sat(dot(terms, c), 32)


def out(terms, c, invalid):
    r = (dot(terms, c) + 128) >> 8
    if invalid or r < COORD_MIN:
        return COORD_MIN
    return COORD_MAX if r > COORD_MAX else r


def vertex(cfg, i, j, fmt=ENGINE):
    """Raw Q16.8 vertex (x, y) of the program, steps 0 to 11 and 13 to 23 with q_m = q_frame."""
    t_sh, w_sh, q_sh, o_sh = fmt
    one = 1 << 28
    cell_w = (cfg['out_w'] + 31) >> 5
    cell_h = (cfg['out_h'] + 15) >> 4
    kx = s32((cfg['crop_x'] << 9) - (1 << 16) - ((cfg['cx'] << 1) & M32))
    ky = s32((cfg['crop_y'] << 9) - (1 << 16) - ((cfg['cy'] << 1) & M32))
    dx = dot_w([(cfg['scale_x'], 2 * i * cell_w + 1, 0, 0)], kx)
    dy = dot_w([(cfg['scale_y'], 2 * j * cell_h + 1, 0, 0)], ky)
    m, e, _ = recip(cfg['fx'])
    dx = dot_w([(dx, m >> 1, 0, 3 + e)])
    m, e, _ = recip(cfg['fy'])
    dy = dot_w([(dy, m >> 1, 0, 3 + e)])
    vw, vx, vy, vz = cfg['qv']
    tx = dot_w([(vy, one, 0, t_sh), (vz, dy, 1, t_sh)])
    ty = dot_w([(vz, dx, 0, t_sh), (vx, one, 1, t_sh)])
    tz = dot_w([(vx, dy, 0, t_sh), (vy, dx, 1, t_sh)])
    wx = dot_w([(vw, tx, 0, w_sh), (vy, tz, 0, w_sh), (vz, ty, 1, w_sh)], dx)
    wy = dot_w([(vw, ty, 0, w_sh), (vz, tx, 0, w_sh), (vx, tz, 1, w_sh)], dy)
    wz = dot_w([(vw, tz, 0, w_sh), (vx, ty, 0, w_sh), (vy, tx, 1, w_sh)], one)
    mw, mx, my, mz = cfg['qf']
    tx = dot_w([(mz, wy, 0, t_sh), (my, wz, 1, t_sh)])
    ty = dot_w([(mx, wz, 0, t_sh), (mz, wx, 1, t_sh)])
    tz = dot_w([(my, wx, 0, t_sh), (mx, wy, 1, t_sh)])
    sx = dot_w([(mw, tx, 0, w_sh), (mz, ty, 0, w_sh), (my, tz, 1, w_sh)], wx)
    sy = dot_w([(mw, ty, 0, w_sh), (mx, tz, 0, w_sh), (mz, tx, 1, w_sh)], wy)
    sz = dot_w([(mw, tz, 0, w_sh), (my, tx, 0, w_sh), (mx, ty, 1, w_sh)], wz)
    m, e, zero = recip(sz)
    invalid = sz < (1 << 24) or zero
    qx = dot_w([(sx, m >> 1, 0, q_sh + e)])
    qy = dot_w([(sy, m >> 1, 0, q_sh + e)])
    return (out([(cfg['fx'], qx, 0, o_sh)], cfg['cx'], invalid),
            out([(cfg['fy'], qy, 0, o_sh)], cfg['cy'], invalid))


def rot(q, v):
    w, x, y, z = q
    return [
        (1 - 2 * (y * y + z * z)) * v[0] + 2 * (x * y - w * z) * v[1] + 2 * (x * z + w * y) * v[2],
        2 * (x * y + w * z) * v[0] + (1 - 2 * (x * x + z * z)) * v[1] + 2 * (y * z - w * x) * v[2],
        2 * (x * z - w * y) * v[0] + 2 * (y * z + w * x) * v[1] + (1 - 2 * (x * x + y * y)) * v[2],
    ]


def reference(cfg, i, j):
    """Double-precision vertex from the same raw settings, as tb_mesh solves it, and s."""
    cell_w = (cfg['out_w'] + 31) >> 5
    cell_h = (cfg['out_h'] + 15) >> 4
    fx, fy = cfg['fx'] / 65536.0, cfg['fy'] / 65536.0
    cx, cy = cfg['cx'] / 65536.0, cfg['cy'] / 65536.0
    xc = cfg['crop_x'] / 256.0 + cfg['scale_x'] / 65536.0 * (i * cell_w + 0.5) - 0.5
    yc = cfg['crop_y'] / 256.0 + cfg['scale_y'] / 65536.0 * (j * cell_h + 0.5) - 0.5
    qv = [c / 2.0 ** 30 for c in cfg['qv']]
    qf = [c / 2.0 ** 30 for c in cfg['qf']]
    s = rot([qf[0], -qf[1], -qf[2], -qf[3]], rot(qv, [(xc - cx) / fx, (yc - cy) / fy, 1.0]))
    if s[2] < 1.0 / 16:
        return -32768.0, -32768.0, s
    clamp = lambda v: min(max(v, -32768.0), 32768.0 - 1.0 / 256)
    return clamp(fx * s[0] / s[2] + cx), clamp(fy * s[1] / s[2] + cy), s


def error(cfg, i, j, fmt):
    """Largest error of a coordinate inside the vertex range, None at or near the threshold."""
    xr, yr, s = reference(cfg, i, j)
    if s[2] < 1.0 / 16 + 1e-7:
        return None
    x, y = vertex(cfg, i, j, fmt)
    worst = 0.0
    for got, want in ((x, xr), (y, yr)):
        if -32768.0 < want < 32768.0 - 1.0 / 256:
            worst = max(worst, abs(got / 256.0 - want))
    return worst


# SWEEP
def norm3(v):
    n = math.sqrt(sum(c * c for c in v))
    return [c / n for c in v]


def axis_angle(axis, angle):
    axis = norm3(axis)
    return [math.cos(angle / 2)] + [c * math.sin(angle / 2) for c in axis]


def qmul(a, b):
    return [a[0] * b[0] - a[1] * b[1] - a[2] * b[2] - a[3] * b[3],
            a[0] * b[1] + a[1] * b[0] + a[2] * b[3] - a[3] * b[2],
            a[0] * b[2] - a[1] * b[3] + a[2] * b[0] + a[3] * b[1],
            a[0] * b[3] + a[1] * b[2] - a[2] * b[1] + a[3] * b[0]]


def fixed(q):
    return [int(math.floor(c * 2 ** 30 + 0.5)) for c in q]


def sample(r, mode, focus):
    """A random legal vertex whose q_frame puts s just above the threshold and one coordinate in range."""
    if mode == 'long':
        fx = r.uniform(30000, 32767.99)
    elif mode == 'short':
        fx = r.uniform(16, 64)
    else:
        fx = math.exp(r.uniform(math.log(16), math.log(32767.99)))
    fy = min(fx * r.uniform(0.97, 1.03), 32767.99)
    width, height = 2 * r.randint(128, 4096), 2 * r.randint(128, 2048)
    out_w, out_h = 4 * r.randint(64, 1024), 2 * r.randint(128, 2048)
    sx, sy = r.randint(0x4000, 0x20000), r.randint(0x4000, 0x20000)
    cfg = dict(fx=int(fx * 65536), fy=int(fy * 65536), cx=int(r.uniform(0, width - 1) * 65536),
               cy=int(r.uniform(0, height - 1) * 65536), scale_x=sx, scale_y=sy, out_w=out_w, out_h=out_h,
               crop_x=r.randint(0, max(0, width * 256 - (sx * out_w >> 8))),
               crop_y=r.randint(0, max(0, height * 256 - (sy * out_h >> 8))))
    i, j = r.randint(0, 32), r.randint(0, 16)
    cfg['qv'] = fixed(norm3([r.gauss(0, 1) for _ in range(4)]))
    cfg['qf'] = [1 << 30, 0, 0, 0]
    d = reference(dict(cfg, qv=[1 << 30, 0, 0, 0]), i, j)[2]
    if abs(d[0]) >= 4 or abs(d[1]) >= 4:
        return None
    w = rot([c / 2.0 ** 30 for c in cfg['qv']], d)
    length = math.sqrt(sum(c * c for c in d))
    sz = (1 + (r.uniform(0, focus) if r.random() < 0.6 else r.uniform(0, 15))) / 16
    if sz > length:
        sz = length * r.uniform(0.1, 1)
    rest = length * length - sz * sz
    axis = r.randint(0, 1)
    f = cfg['fy' if axis else 'fx'] / 65536
    c = cfg['cy' if axis else 'cx'] / 65536
    target = r.uniform(-32768, 32767.99) if r.random() < 0.5 else r.choice([-1, 1]) * r.uniform(30000, 32767.99)
    a = (target - c) / f * sz
    if a * a > rest:
        a = math.copysign(math.sqrt(rest) * r.uniform(0, 1), a)
    b = math.copysign(math.sqrt(max(rest - a * a, 0)), r.uniform(-1, 1))
    s = norm3([b, a, sz] if axis else [a, b, sz])
    wn = norm3(w)
    turn = [s[1] * wn[2] - s[2] * wn[1], s[2] * wn[0] - s[0] * wn[2], s[0] * wn[1] - s[1] * wn[0]]
    angle = math.atan2(math.sqrt(sum(t * t for t in turn)), sum(p * q for p, q in zip(s, wn)))
    if sum(t * t for t in turn) < 1e-30:
        turn = [1, 0, 0]
    qm = qmul(axis_angle(turn, angle), axis_angle(s, r.uniform(-math.pi, math.pi)))
    cfg['qf'] = fixed([-c for c in qm] if r.random() < 0.5 else qm)
    return cfg, i, j


def run(args):
    seed, count, mode, fmt, focus = args
    r = random.Random(seed)
    worst, tried = (0.0, None), 0
    for _ in range(count):
        case = sample(r, mode, focus)
        if case is None:
            continue
        e = error(*case, fmt)
        if e is None:
            continue
        tried += 1
        if e > worst[0]:
            worst = (e, case)
    return worst, tried


def climb(args):
    seed, (cfg, i, j), fmt = args
    r = random.Random(seed)
    best = error(cfg, i, j, fmt) or 0.0
    for _ in range(30000):
        c = copy.deepcopy(cfg)
        k, step = r.randint(0, 9), r.choice([-1, 1]) << r.randint(0, 16)
        if k < 4:
            c['qf'][k] += step
        elif k < 8:
            c['qv'][k - 4] += step
        else:
            key = 'fx' if k == 8 else 'fy'
            c[key] = min(c[key] + step * 64, (32768 << 16) - 1)
        e = error(c, i, j, fmt)
        if e is not None and e > best:
            best, cfg = e, c
    return best, (cfg, i, j)


def show(name, worst):
    e, (cfg, i, j) = worst
    print('%s: worst error %.5f pixel at vertex (%d, %d)' % (name, e, i, j))
    print('  ', cfg)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument('action', choices=['check', 'sweep', 'climb'])
    parser.add_argument('args', nargs='*')
    parser.add_argument('--format', default=','.join(map(str, ENGINE)))
    parser.add_argument('--focus', type=float, default=0.002)
    parser.add_argument('--jobs', type=int, default=4)
    opts = parser.parse_args()
    fmt = tuple(int(v) for v in opts.format.split(','))
    if opts.action == 'check':
        setups, compared, differ = {}, 0, 0
        for line in open(opts.args[0]):
            w = line.split()
            if w[0] == 'S':
                v = list(map(int, w[1:]))
                setups[(v[0], v[1])] = dict(fx=v[2], fy=v[3], cx=v[4], cy=v[5], crop_x=v[6], crop_y=v[7],
                                            scale_x=v[8], scale_y=v[9], out_w=v[10], out_h=v[11],
                                            qv=v[12:16], qf=v[16:20], plain=not any(v[20:22]) and not (v[22] and v[23]))
                continue
            n, frame, row, col, x, y = map(int, w[:6])
            cfg = setups.get((n, frame))
            if cfg is None or not cfg['plain']:
                continue
            compared += 1
            if vertex(cfg, col, row, fmt) != (x, y):
                differ += 1
                if differ <= 10:
                    print('stream %d frame %d vertex (%d, %d): engine (%d, %d), model (%d, %d)'
                          % (n, frame, col, row, x, y, *vertex(cfg, col, row, fmt)))
        print('%d vertices compared, %d differ' % (compared, differ))
        raise SystemExit(1 if differ or not compared else 0)
    mode = opts.args[1] if opts.action == 'sweep' and len(opts.args) > 1 else \
        (opts.args[0] if opts.action == 'climb' and opts.args else 'long')
    count = int(opts.args[0]) if opts.action == 'sweep' else 100000
    chunks = opts.jobs * 4
    with Pool(opts.jobs) as pool:
        results = pool.map(run, [(k * 104729 + 7, count // chunks, mode, fmt, opts.focus) for k in range(chunks)])
        print('%d vertices in front of the threshold' % sum(t for _, t in results))
        if opts.action == 'sweep':
            show('sweep ' + mode, max((w for w, _ in results), key=lambda w: w[0]))
        else:
            climbed = pool.map(climb, [(k, w[1], fmt) for k, (w, _) in enumerate(results) if w[1]])
            show('climb ' + mode, max(climbed, key=lambda w: w[0]))


if __name__ == '__main__':
    main()
