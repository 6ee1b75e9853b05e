#!/usr/bin/env python3
"""Independent motion search for the model self-test.

Generates crosscheck_expected.txt: the block and area records of small jobs whose
pictures are defined by formulas, computed straight from the interface specification,
for jobs with further references also their passes, windows, centres, traffic and
sums, and for jobs with the chroma term their records, sums and traffic.
"""
import functools
import os

RECIP = [0, 16384, 8192, 5461, 4096, 3277, 2731, 2341, 2048, 1820, 1638, 1489, 1365,
         1260, 1170, 1092, 1024]
PARTS = [(0, 0, 16, 16), (0, 0, 16, 8), (0, 8, 16, 8), (0, 0, 8, 16), (8, 0, 8, 16),
         (0, 0, 8, 8), (8, 0, 8, 8), (0, 8, 8, 8), (8, 8, 8, 8)]
# Area partitions as the block columns and rows they cover inside the area
AREA_PARTS = [(range(4), range(4)), (range(4), range(2)), (range(4), range(2, 4)),
              (range(2), range(4)), (range(2, 4), range(4)), (range(2), range(2)),
              (range(2, 4), range(2)), (range(2), range(2, 4)), (range(2, 4), range(2, 4))]


def ref_formula(kind, x, y):
    if kind == 0:
        return (x * 37 + y * 91 + ((x * y) % 13) * 7) & 255
    if kind == 1:
        return (x * 23 + y * 59 + ((x + 3 * y) % 11) * 13) & 255
    # Further references are the first two moved by (3 kind, kind)
    return ref_formula(kind % 2, x + 3 * kind, y + kind)


# Ten-bit pictures wrap around often, so the 8-tap filter overshoots at both ends
def ref_formula10(kind, x, y):
    if kind == 0:
        return (x * 151 + y * 367 + ((x * y) % 29) * 23) & 1023
    return (x * 89 + y * 233 + ((x + 5 * y) % 17) * 41) & 1023


def clampv(v, lo, hi):
    return max(lo, min(hi, v))


def floor_div(a, b):
    return a // b


def ceil_div(a, b):
    return -((-a) // b)


class Job:
    def __init__(self, w, h, cplus, frac, refs, taps, shift, length, rx, ry, srx, sry,
                 lam, table, pred, temporal, aggregate=False, blocks=True, split=False,
                 scene=None, picture=0):
        self.w, self.h, self.cplus, self.frac, self.refs = w, h, cplus, frac, refs
        self.taps, self.shift, self.length = taps, shift, length
        self.rx, self.ry, self.srx, self.sry = rx, ry, srx, sry
        self.lam, self.table, self.pred, self.temporal = lam, table, pred, temporal
        self.aggregate, self.blocks, self.split = aggregate, blocks, split
        # None for 8-bit pictures, "wrap" or "bright" for the two 10-bit scenes
        self.scene = scene
        # Picture B of a pair job, 8-bit only
        self.picture = picture
        self.top = 255 if scene is None else 1023
        self.clipped = set()

    def ref(self, kind, x, y):
        x, y = clampv(x, 0, self.w - 1), clampv(y, 0, self.h - 1)
        if self.scene is None:
            return ref_formula(kind, x, y)
        if self.scene == "bright":
            return ref_formula10(kind, x, y) >> 2
        return ref_formula10(kind, x, y)

    def cur(self, x, y):
        x, y = min(x, self.w - 1), min(y, self.h - 1)
        if self.picture == 1:
            return (ref_formula(0, max(x - 1, 0), min(y + 1, self.h - 1)) +
                    ((x + 2 * y) & 3)) & 255
        if self.scene == "wrap":
            return (ref_formula10(0, min(x + 1, self.w - 1), max(y - 2, 0)) +
                    ((3 * x ^ y) & 7)) & 1023
        # A bright current picture on a dark reference, so that 64x64 SADs pass 2^21
        if self.scene == "bright":
            return 1023 - (ref_formula10(0, min(x + 1, self.w - 1), max(y - 2, 0)) >> 2) - \
                ((x ^ y) & 3)
        # With split, the lower half moves the other way and has no noise
        if self.split and y >= 32:
            return ref_formula(0, max(x - 3, 0), min(y + 2, self.h - 1))
        return (ref_formula(0, min(x + 2, self.w - 1), max(y - 1, 0)) + ((x ^ y) & 3)) & 255

    def clip(self, v):
        if v < 0:
            self.clipped.add("low")
        if v > self.top:
            self.clipped.add("high")
        return clampv(v, 0, self.top)

    def used(self, k):
        return -(self.length // 2 - 1) <= k <= self.length // 2

    def hraw(self, kind, x, y):
        return sum(self.taps[k + 3] * self.ref(kind, x + k, y) for k in range(-3, 5)
                   if self.used(k))

    def rnd(self, v, s):
        return (v + (1 << (s - 1))) >> s if s > 0 else v

    # Each sample is needed by many candidates and partitions
    @functools.lru_cache(maxsize=None)
    def even(self, kind, a, b):
        x, y = a >> 2, b >> 2
        half_x, half_y = (a & 3) == 2, (b & 3) == 2
        if not half_x and not half_y:
            return self.ref(kind, x, y)
        if half_x and not half_y:
            return self.clip(self.rnd(self.hraw(kind, x, y), self.shift))
        if not half_x:
            v = sum(self.taps[k + 3] * self.ref(kind, x, y + k) for k in range(-3, 5)
                    if self.used(k))
            return self.clip(self.rnd(v, self.shift))
        v = sum(self.taps[m + 3] * self.hraw(kind, x, y + m) for m in range(-3, 5)
                if self.used(m))
        return self.clip(self.rnd(v, 2 * self.shift))

    def sample(self, kind, a, b):
        odd_a, odd_b = a & 1, b & 1
        if not odd_a and not odd_b:
            return self.even(kind, a, b)
        if odd_a and not odd_b:
            return (self.even(kind, a - 1, b) + self.even(kind, a + 1, b) + 1) >> 1
        if odd_b and not odd_a:
            return (self.even(kind, a, b - 1) + self.even(kind, a, b + 1) + 1) >> 1
        return (self.even(kind, a - 1, b - 1) + self.even(kind, a + 1, b + 1) + 1) >> 1

    def mvcost(self, q, p):
        dx = min(abs(q[0] - p[0]), 63)
        dy = min(abs(q[1] - p[1]), 63)
        return (self.lam * self.table[dx] + self.lam * self.table[dy] + 8) >> 4

    def key(self, cost, q):
        return (cost, abs(q[0]) + abs(q[1]), q[1], q[0])


def scale_t(v, dist_cur, dist_src):
    f = dist_cur * (1 if dist_src > 0 else -1) * RECIP[abs(dist_src)]
    return clampv((v * f + 8192) >> 14, -32768, 32767)


def run(job):
    bw, bh = (job.w + 15) // 16, (job.h + 15) // 16
    # Temporal vectors are one for the job or one per block, at distance 1
    preds = {}
    for by in range(bh):
        for bx in range(bw):
            v = job.temporal(bx, by) if callable(job.temporal) else job.temporal
            preds[(bx, by)] = (scale_t(v[0], 1, 1), scale_t(v[1], 1, 1)) \
                if job.pred & 0x80 else (0, 0)
    rows = 2 if job.cplus else 1
    out = {}
    regions = {}
    for r0 in range(0, bh, rows):
        nrows = min(rows, bh - r0)
        n, hgt, y0 = bw * nrows, 16 * nrows, 16 * r0
        R = (1 << 24) // n
        ax = (sum(preds[(bx, by)][0] for by in range(r0, r0 + nrows) for bx in range(bw))
              * R) >> 24
        ay = (sum(preds[(bx, by)][1] for by in range(r0, r0 + nrows) for bx in range(bw))
              * R) >> 24
        cx = 16 * ((ax + 32) >> 6)
        cy = 4 * ((ay + 8) >> 4)
        cx = clampv(cx, 16 * ceil_div(-job.rx - 15, 16),
                    16 * floor_div(job.w - 1 - 16 * (bw - 1) + job.rx, 16))
        cy = clampv(cy, 4 * ceil_div(-(y0 + hgt + job.ry - 1), 4),
                    4 * floor_div(job.h - 1 - y0 + job.ry, 4))
        for by in range(r0, r0 + nrows):
            for bx in range(bw):
                X0, Y0 = 16 * bx, 16 * by
                P = preds[(bx, by)]
                for kind in range(job.refs):
                    regions[(kind, bx, by)] = region(job, kind, X0, Y0, cx, cy, P)
                if not job.blocks:
                    continue
                recs = []
                for kind in range(job.refs):
                    recs.append(search(job, kind, X0, Y0, cx, cy, P))
                if job.refs == 2:
                    q0, q1 = recs[0][0][0], recs[1][0][0]
                    sad = 0
                    for w in range(16):
                        for u in range(16):
                            p0 = job.sample(0, 4 * (X0 + u) + q0[0], 4 * (Y0 + w) + q0[1])
                            p1 = job.sample(1, 4 * (X0 + u) + q1[0], 4 * (Y0 + w) + q1[1])
                            sad += abs(job.cur(X0 + u, Y0 + w) - ((p0 + p1 + 1) >> 1))
                    bi = sad + job.mvcost(q0, P) + job.mvcost(q1, P)
                else:
                    bi = None
                for kind in range(job.refs):
                    out[(kind, by * bw + bx)] = (recs[kind], bi if kind == 1 else None)
    return out, bw * bh, regions, preds


def sad_at(job, kind, X0, Y0, part, q):
    u0, w0, pw, ph = PARTS[part]
    return sum(abs(job.cur(X0 + u, Y0 + w) -
                   job.sample(kind, 4 * (X0 + u) + q[0], 4 * (Y0 + w) + q[1]))
               for w in range(w0, w0 + ph) for u in range(u0, u0 + pw))


def predictor_candidates(job, cx, cy, P):
    xlo, xhi, ylo, yhi = cx - job.rx, cx + job.rx, cy - job.ry, cy + job.ry
    preds = []
    if job.pred & 1:
        preds.append((0, 0))
    if job.pred & 2:
        preds.append((4 * cx, 4 * cy))
    if job.pred & 0x80:
        preds.append(P)
    return [(clampv((p[0] + 2) >> 2, xlo, xhi), clampv((p[1] + 2) >> 2, ylo, yhi))
            for p in preds]


def region(job, kind, X0, Y0, cx, cy, P):
    """Top-left corner of the refinement region."""
    xlo, xhi, ylo, yhi = cx - job.rx, cx + job.rx, cy - job.ry, cy + job.ry
    cands = predictor_candidates(job, cx, cy, P)
    best_pred = (cx, cy)
    if cands:
        best_pred = min(cands, key=lambda v: job.key(
            sad_at(job, kind, X0, Y0, 0, (4 * v[0], 4 * v[1])) +
            job.mvcost((4 * v[0], 4 * v[1]), P), (4 * v[0], 4 * v[1])))
    left = clampv(best_pred[0] - job.srx, xlo, xhi - 2 * job.srx)
    top = clampv(best_pred[1] - job.sry, ylo, yhi - 2 * job.sry)
    return left, top


def search(job, kind, X0, Y0, cx, cy, P):
    xlo, xhi, ylo, yhi = cx - job.rx, cx + job.rx, cy - job.ry, cy + job.ry
    cands = predictor_candidates(job, cx, cy, P)
    left, top = region(job, kind, X0, Y0, cx, cy, P)
    cands += [(x, y) for y in range(top, top + 2 * job.sry + 1)
              for x in range(left, left + 2 * job.srx + 1)]
    result = []
    for part in range(9):
        scored = []
        for v in cands:
            q = (4 * v[0], 4 * v[1])
            c = sad_at(job, kind, X0, Y0, part, q) + job.mvcost(q, P)
            scored.append((job.key(c, q), q, c))
        best = min(scored)
        if job.frac:
            for step in (2, 1):
                centre = best
                for dy in (-step, 0, step):
                    for dx in (-step, 0, step):
                        if dx == 0 and dy == 0:
                            continue
                        q = (centre[1][0] + dx, centre[1][1] + dy)
                        if not inside(job, q[0], X0 + PARTS[part][0], PARTS[part][2],
                                      X0 + xlo, X0 + xhi + 15):
                            continue
                        if not inside(job, q[1], Y0 + PARTS[part][1], PARTS[part][3],
                                      Y0 + ylo, Y0 + yhi + 15):
                            continue
                        c = sad_at(job, kind, X0, Y0, part, q) + job.mvcost(q, P)
                        if job.key(c, q) < best[0]:
                            best = (job.key(c, q), q, c)
        result.append((best[1], best[2]))
    return result


def sad16(job, kind, X0, Y0, v):
    """16x16 SAD at an integer vector, on plain pixels."""
    return sum(abs(job.cur(X0 + u, Y0 + w) - job.ref(kind, X0 + u + v[0], Y0 + w + v[1]))
               for w in range(16) for u in range(16))


def area_records(job, kind, regions, preds):
    """Valid bit, vector and cost of the nine partitions of every area."""
    bw, bh = (job.w + 15) // 16, (job.h + 15) // 16
    aw, ah = (bw + 3) // 4, (bh + 3) // 4
    vectors = {}
    sads = {}
    for by in range(bh):
        for bx in range(bw):
            left, top = regions[(kind, bx, by)]
            vectors[(bx, by)] = {(x, y) for x in range(left, left + 2 * job.srx + 1)
                                 for y in range(top, top + 2 * job.sry + 1)}
            sads[(bx, by)] = {v: sad16(job, kind, 16 * bx, 16 * by, v)
                              for v in vectors[(bx, by)]}
    out = {}
    for r in range(ah):
        for a in range(aw):
            def blocks(p):
                cols, rows = AREA_PARTS[p]
                return [(4 * a + c, 4 * r + w) for w in rows for c in cols]

            def exists(p):
                return all(bx < bw and by < bh for bx, by in blocks(p))

            # The cost predictor is the top-left block's
            def key(p, v):
                P = preds[blocks(p)[0]]
                cost = sum(sads[b][v] for b in blocks(p)) + job.mvcost((4 * v[0], 4 * v[1]), P)
                return job.key(cost, (4 * v[0], 4 * v[1])), cost

            def common(p):
                return set.intersection(*(vectors[b] for b in blocks(p)))

            cands = {}
            for p in (1, 2, 5, 6, 7, 8):
                cands[p] = common(p) if exists(p) else set()
            carried = sorted(cands[1], key=lambda v: key(1, v)[0])[:4]
            for p, lower in ((0, 2), (3, 7), (4, 8)):
                cands[p] = {v for v in carried
                            if all(v in vectors[b] for b in blocks(lower))} if exists(p) else set()
            parts = []
            for p in range(9):
                if not cands[p]:
                    parts.append((0, 0, 0, 0))
                    continue
                v = min(cands[p], key=lambda v: key(p, v)[0])
                parts.append((1, 4 * v[0], 4 * v[1], key(p, v)[1]))
            out[(a, r)] = parts
    return out


def inside(job, q, start, size, lo, hi):
    first = start + (q >> 2)
    last = first + size - 1
    if q & 3:
        first -= job.length // 2 - 1
        last += job.length // 2
    return lo <= first and last <= hi


def mixed_vector(bx, by):
    return [(16, 8), (0, 0), (-30, 14), (6, -10)][(bx + 3 * by) % 4]


# Jobs with further references


class Multi:
    """A job with up to four references per list.

    lists maps the search s of the descriptor to its list, one tuple per reference
    index: (reference picture, temporal vector or function of the block, dist_cur,
    dist_src).
    """

    def __init__(self, w, h, cplus, frac, rx, ry, srx, sry, lam, table, lists, pair=False,
                 pairing=False, merged=False, aggregate=False):
        h264 = [0, 1, -5, 20, 20, -5, 1, 0]
        self.pics = [Job(w, h, cplus, frac, 1, h264, 5, 6, rx, ry, srx, sry, lam, table, 0x83,
                         (0, 0), aggregate=aggregate, picture=p) for p in range(2)]
        self.w, self.h, self.cplus, self.rx, self.ry = w, h, cplus, rx, ry
        self.lists, self.pair, self.pairing = lists, pair, pairing
        self.merged, self.aggregate = merged, aggregate
        self.bw, self.bh = (w + 15) // 16, (h + 15) // 16

    def searches(self):
        """Present searches (s, i) in walk order: index first, then list."""
        return sorted(((s, i) for s, refs in self.lists.items() for i in range(len(refs))),
                      key=lambda si: (si[1], si[0]))

    def entries(self):
        """Table entries in memory order."""
        return [(s, i) for (s, i) in self.searches() if i > 0]

    def kind(self, si):
        return self.lists[si[0]][si[1]][0]

    def predictor(self, si, bx, by):
        _, vec, dist_cur, dist_src = self.lists[si[0]][si[1]]
        v = vec(bx, by) if callable(vec) else vec
        return (scale_t(v[0], dist_cur, dist_src), scale_t(v[1], dist_cur, dist_src))


def windows_of(job, searches):
    """Searches of a pass grouped by reference, in walk order."""
    groups = {}
    for si in sorted(searches, key=lambda si: (si[1], si[0])):
        groups.setdefault(job.kind(si), []).append(si)
    return list(groups.values())


def plan(job):
    """Passes as lists of index groups, each group a list of searches."""
    most_searches = 4 if job.aggregate else 8
    most_windows = 2 if job.merged else 4
    pictures = [(0, 1), (2, 3)] if job.pair and not job.pairing else [(0, 1, 2, 3)]
    passes = []
    for lists in pictures:
        left = []
        for i in range(4):
            group = [si for si in job.searches() if si[1] == i and si[0] in lists]
            if group:
                left.append((i, group))
        while left:
            taken = [left.pop(0)]
            for candidate in list(left):
                trial = [si for _, group in taken for si in group] + candidate[1]
                if len(trial) <= most_searches and \
                        len(windows_of(job, trial)) <= most_windows:
                    taken.append(candidate)
                    left.remove(candidate)
            passes.append(taken)
    return passes


def clamped_centre(job, si, r0, nrows):
    n, hgt, y0 = job.bw * nrows, 16 * nrows, 16 * r0
    R = (1 << 24) // n
    blocks = [(bx, by) for by in range(r0, r0 + nrows) for bx in range(job.bw)]
    ax = (sum(job.predictor(si, bx, by)[0] for bx, by in blocks) * R) >> 24
    ay = (sum(job.predictor(si, bx, by)[1] for bx, by in blocks) * R) >> 24
    cx = clampv(16 * ((ax + 32) >> 6), 16 * ceil_div(-job.rx - 15, 16),
                16 * floor_div(job.w - 1 - 16 * (job.bw - 1) + job.rx, 16))
    cy = clampv(4 * ((ay + 8) >> 4), 4 * ceil_div(-(y0 + hgt + job.ry - 1), 4),
                4 * floor_div(job.h - 1 - y0 + job.ry, 4))
    return cx, cy


def window_tiles(job, cx, cy, r0, nrows):
    """Tiles of one window fill that lie in the picture."""
    y0, hgt = 16 * r0, 16 * nrows
    cols = range(cx // 16 - ceil_div(job.rx, 16), job.bw + cx // 16 + ceil_div(job.rx, 16))
    rows = range(floor_div(y0 + cy - job.ry, 4), floor_div(y0 + hgt + cy + job.ry - 1, 4) + 1)
    return sum(1 for c in cols for t in rows
               if 0 <= c < job.bw and 0 <= t < (job.h + 3) // 4)


def run_multi(job):
    rows = 2 if job.cplus else 1
    records, centres, regions, traffic = {}, {}, {}, []
    passes = plan(job)
    for groups in passes:
        searches = [si for _, group in groups for si in group]
        windows = windows_of(job, searches)
        pictures = sorted({si[0] // 2 for si in searches})
        ref_bytes = 0
        for r0 in range(0, job.bh, rows):
            nrows = min(rows, job.bh - r0)
            centre = {}
            for window in windows:
                own = [clamped_centre(job, si, r0, nrows) for si in window]
                n = len(window)
                shared = (16 * (sum(c[0] for c in own) // (16 * n)),
                          4 * (sum(c[1] for c in own) // (4 * n)))
                for si in window:
                    centre[si] = shared
                ref_bytes += 64 * window_tiles(job, shared[0], shared[1], r0, nrows)
            for si in searches:
                centres[(si, r0)] = centre[si]
            for by in range(r0, r0 + nrows):
                for bx in range(job.bw):
                    X0, Y0 = 16 * bx, 16 * by
                    for si in searches:
                        pic = job.pics[si[0] // 2]
                        cx, cy = centre[si]
                        P = job.predictor(si, bx, by)
                        regions[(si, bx, by)] = region(pic, job.kind(si), X0, Y0, cx, cy, P)
                        records[(si, bx, by)] = [search(pic, job.kind(si), X0, Y0, cx, cy, P),
                                                 None]
                    # Bi-prediction of each picture and index with both lists
                    for s0, i in searches:
                        if s0 % 2 or (s0 + 1, i) not in searches:
                            continue
                        pic = job.pics[s0 // 2]
                        l0, l1 = (s0, i), (s0 + 1, i)
                        q0 = records[(l0, bx, by)][0][0][0]
                        q1 = records[(l1, bx, by)][0][0][0]
                        sad = 0
                        for w in range(16):
                            for u in range(16):
                                p0 = pic.sample(job.kind(l0), 4 * (X0 + u) + q0[0],
                                                4 * (Y0 + w) + q0[1])
                                p1 = pic.sample(job.kind(l1), 4 * (X0 + u) + q1[0],
                                                4 * (Y0 + w) + q1[1])
                                sad += abs(pic.cur(X0 + u, Y0 + w) - ((p0 + p1 + 1) >> 1))
                        records[(l1, bx, by)][1] = sad + \
                            pic.mvcost(q0, job.predictor(l0, bx, by)) + \
                            pic.mvcost(q1, job.predictor(l1, bx, by))
        traffic.append((ref_bytes, 4 * 64 * job.bw * job.bh * len(pictures)))
    return passes, records, centres, regions, traffic


def multi_lines(j, job):
    top = (1 << 32) - 1
    passes, records, centres, regions, traffic = run_multi(job)
    flags = [job.cplus, job.pics[0].frac, job.pair, job.pairing, job.merged, job.aggregate]
    lines = [f"job {j} {job.w} {job.h} {job.rx} {job.ry} {job.pics[0].srx} {job.pics[0].sry} "
             f"{job.pics[0].lam} " + " ".join(str(int(f)) for f in flags)]
    for s, i in job.searches():
        kind, vec, dist_cur, dist_src = job.lists[s][i]
        vectors = [vec(bx, by) if callable(vec) else vec
                   for by in range(job.bh) for bx in range(job.bw)]
        entry = job.entries().index((s, i)) if i > 0 else -1
        lines.append(f"search {j} {4 * i + s} {kind} {dist_cur} {dist_src} {entry} " +
                     " ".join(f"{v[0]} {v[1]}" for v in vectors))
    for p, groups in enumerate(passes):
        searches = [si for _, group in groups for si in group]
        windows = windows_of(job, searches)
        fields = [len(groups)] + [i for i, _ in groups] + [len(windows)]
        for window in windows:
            fields += [len(window)] + [4 * i + s for s, i in window]
        lines.append(f"pass {j} {p} " + " ".join(str(f) for f in fields))
        lines.append(f"traffic {j} {p} {traffic[p][0]} {traffic[p][1]}")
    cost_sum, bi_sum = {}, {}
    for s, i in job.searches():
        k = 4 * i + s
        cost_sum[(s, i)], bi_sum[(s, i)] = 0, 0
        for by in range(job.bh):
            for bx in range(job.bw):
                rec, bi = records[((s, i), bx, by)]
                fields = " ".join(f"{q[0]} {q[1]} {c}" for q, c in rec)
                lines.append(f"{j} {by * job.bw + bx} {k} {fields} {bi if bi is not None else -1}")
                cost_sum[(s, i)] = min(cost_sum[(s, i)] + rec[0][1], top)
                bi_sum[(s, i)] = min(bi_sum[(s, i)] + (bi or 0), top)
        for r0 in range(0, job.bh, 2 if job.cplus else 1):
            cx, cy = centres[((s, i), r0)]
            lines.append(f"centre {j} {k} {r0} {cx} {cy}")
        if job.aggregate:
            own = {(job.kind((s, i)), bx, by): regions[((s, i), bx, by)]
                   for by in range(job.bh) for bx in range(job.bw)}
            preds = {(bx, by): job.predictor((s, i), bx, by)
                     for by in range(job.bh) for bx in range(job.bw)}
            areas = area_records(job.pics[s // 2], job.kind((s, i)), own, preds)
            for (a, r), parts in sorted(areas.items(), key=lambda item: (item[0][1], item[0][0])):
                fields = " ".join(" ".join(str(x) for x in part) for part in parts)
                lines.append(f"area {j} {k} {a} {r} {fields}")
    sums = [cost_sum.get((s, 0), 0) for s in range(4)] + \
        [bi_sum.get((1, 0), 0), bi_sum.get((3, 0), 0)]
    lines.append(f"sums {j} " + " ".join(str(x) for x in sums))
    for e, si in enumerate(job.entries()):
        lines.append(f"table {j} {e} {cost_sum[si]} {bi_sum[si]}")
    return lines, passes


def multi_jobs(table):
    """The jobs of the self-test's further-reference cases, from job 8 on."""
    def drift(x0, y0, step_x, step_y):
        return lambda bx, by: (x0 + step_x * bx, y0 + step_y * by)

    # Centres (16, 8), (48, -4) and (-32, 4) in the upper stripe; (-16, -4), (16, 0) and
    # (-32, 0) in the lower, whose negative sums take floor below the truncated quotient
    def third(a, b):
        return lambda bx, by: a if by == 0 else b

    return [
        # P picture with four references, each search on a predictor of its own
        Multi(32, 32, 0, 1, 8, 6, 2, 2, 14, table,
              {0: [(0, (9, -5), 1, 1), (2, drift(-20, 4, 6, -3), 1, 1),
                   (4, (-40, -16), 2, 1), (6, (12, 30), -1, 2)]}),
        # B picture with two references per list
        Multi(40, 24, 0, 1, 6, 4, 2, 2, 20, table,
              {0: [(0, (9, -5), 1, 1), (2, (-14, -6), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (20, 8), 3, -2)]}),
        # The example of the specification: P0, P-8, P8 and P16 as pictures 0, 2, 1 and 3
        Multi(48, 32, 1, 1, 8, 4, 2, 1, 12, table,
              {0: [(0, (9, -5), 1, 1), (2, (-20, 6), 1, 1), (1, (40, -8), 1, 1),
                   (3, drift(-8, 2, 10, -6), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (6, -10), 1, 1), (0, (-40, -12), 1, 1),
                   (2, (28, 20), 1, 1)]}),
        # The first-fit example: index group 3 joins pass 0, index group 2 takes pass 1
        Multi(32, 32, 0, 0, 10, 6, 3, 2, 16, table,
              {0: [(0, (9, -5), 1, 1), (2, (-14, 6), 1, 1), (4, (-44, -20), 1, 1),
                   (1, (36, 4), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (22, -8), 1, 1), (5, (8, 40), 1, 1),
                   (0, (-6, -18), 1, 1)]}),
        # More references on list 1 than on list 0
        Multi(32, 32, 0, 1, 8, 4, 2, 2, 18, table,
              {0: [(0, (9, -5), 1, 1), (2, (-14, -6), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (20, 8), 1, 1), (5, (-4, 12), 1, 1),
                   (0, (30, -20), 1, 1)]}),
        # Pair with pairing: picture 0 is shared by (0, 0), (2, 0) and (3, 1)
        Multi(48, 32, 0, 1, 40, 8, 2, 2, 10, table,
              {0: [(0, third((64, 32), (-64, -16)), 1, 1)],
               1: [(1, (100, 20), 1, 1)],
               2: [(0, third((192, -16), (64, 0)), 1, 1), (2, (-60, 8), 1, 1)],
               3: [(1, (-20, -12), 1, 1), (0, third((-128, 16), (-128, 0)), 1, 1)]},
              pair=True, pairing=True),
        # The example of the specification with aggregation: two passes on four pictures
        Multi(64, 64, 1, 0, 8, 4, 2, 2, 12, table,
              {0: [(0, (9, -5), 1, 1), (2, (-20, 6), 1, 1), (1, (40, -8), 1, 1),
                   (3, drift(-8, 2, 10, -6), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (6, -10), 1, 1), (0, (-40, -12), 1, 1),
                   (2, (28, 20), 1, 1)]},
              aggregate=True),
        # Merged pair with pairing clear: two passes of picture A, then one of B, whose
        # lists name pictures 0 and 1 in turn and so share two windows
        Multi(32, 32, 0, 0, 12, 4, 2, 2, 15, table,
              {0: [(0, (9, -5), 1, 1), (2, (-14, 6), 1, 1)],
               1: [(1, (-30, 14), 1, 1), (3, (22, -8), 1, 1)],
               2: [(0, (-12, 10), 1, 1), (1, (40, -4), 1, 1)],
               3: [(1, (4, 24), 1, 1), (0, (-36, -8), 1, 1)]},
              pair=True, merged=True),
    ]



# Chroma term in the cost

BILINEAR = [[0, 8 - p, p, 0] for p in range(8)]
# Eighth-pel four-tap filter of the common codecs, normalized to 64 per pass
CODEC4 = [[0, 64, 0, 0], [-2, 58, 10, -2], [-4, 54, 16, -2], [-6, 46, 28, -4],
          [-4, 36, 36, -4], [-4, 28, 46, -6], [-2, 16, 54, -4], [-2, 10, 58, -2]]
# Sharp taps whose phase 0 is no identity, with an unnormalized sum of 80
SHARP = [[-12, 100, -12, 4], [-16, 90, 14, -8], [-20, 76, 32, -8], [-20, 60, 48, -8],
         [-14, 54, 54, -14], [-8, 48, 60, -20], [-8, 32, 76, -20], [-8, 14, 90, -16]]


def chroma_formula(kind, c, x, y):
    return (x * 41 + y * 67 + c * 97 + ((x * y + 3 * c + kind) % 7) * 19 + 61 * kind) & 255


def chroma_formula10(kind, c, x, y):
    return (x * 173 + y * 311 + c * 421 + ((x * y + 5 * c + kind) % 13) * 37 + 211 * kind) & 1023


class ChromaJob(Job):
    """A single-picture job with the chroma term.

    Scenes: 0 texture at 8 bits, 1 texture at 10 bits, 2 flat at 8 bits (every
    candidate costs the same), 3 a current picture moved past the search range at 8
    bits, 4 one moved 44 rows down at 10 bits.
    """

    def __init__(self, w, h, scene, wc, taps, shift, rx, ry, srx, sry, lam, refs, vector,
                 cplus=0, merged=0, table=None, vector1=None):
        lam_table = table if table is not None else [(i * 3) & 255 for i in range(64)]
        h264 = [0, 1, -5, 20, 20, -5, 1, 0]
        super().__init__(w, h, cplus, 1, refs, h264, 5, 6, rx, ry, srx, sry, lam, lam_table,
                         0x83, vector, scene="wrap" if scene in (1, 4) else None)
        self.kind_scene, self.wc, self.ctaps, self.cshift = scene, wc, taps, shift
        self.merged = merged
        self.vectors = [vector, vector if vector1 is None else vector1]
        self.depth10 = scene in (1, 4)
        self.cw, self.ch = (w + 1) // 2, (h + 1) // 2
        self.ctop = 1023 if self.depth10 else 255
        self.chroma_clipped = set()
        self.area_clamps = 0
        self.edge_best = 0

    def ref(self, kind, x, y):
        x, y = clampv(x, 0, self.w - 1), clampv(y, 0, self.h - 1)
        if self.kind_scene == 2:
            return 90
        return super().ref(kind, x, y)

    def cur(self, x, y):
        x, y = min(x, self.w - 1), min(y, self.h - 1)
        if self.kind_scene == 2:
            return 100
        if self.kind_scene == 3:
            return ref_formula(0, min(x + 7, self.w - 1), min(y + 5, self.h - 1))
        if self.kind_scene == 4:
            return ref_formula10(0, min(x + 1, self.w - 1), max(y - 44, 0))
        return super().cur(x, y)

    # Chroma planes, component c 0 for Cb and 1 for Cr
    def cref_pic(self, kind, c, x, y):
        if self.kind_scene == 2:
            return 100 + 3 * kind + c
        if self.depth10:
            return chroma_formula10(kind, c, x, y)
        return chroma_formula(kind, c, x, y)

    def ccur(self, c, x, y):
        x, y = min(x, self.cw - 1), min(y, self.ch - 1)
        if self.kind_scene == 2:
            return 120 + c
        if self.kind_scene == 3:
            return chroma_formula(0, c, min(x + 4, self.cw - 1), min(y + 3, self.ch - 1))
        if self.kind_scene == 4:
            return chroma_formula10(0, c, x, max(y - 22, 0))
        if self.picture == 1:
            return (chroma_formula(0, c, max(x - 1, 0), min(y + 1, self.ch - 1)) +
                    ((x + 2 * y + c) & 3)) & 255
        if self.depth10:
            return (chroma_formula10(0, c, min(x + 1, self.cw - 1), max(y - 1, 0)) +
                    ((x ^ y ^ c) & 7)) & 1023
        return (chroma_formula(0, c, min(x + 1, self.cw - 1), y) + ((x + y + c) & 3)) & 255

    def cint(self, kind, c, x, y, area):
        """Integer chroma sample: nearest sample of the window area, then the picture."""
        x0, x1, y0, y1 = area
        ax = clampv(clampv(x, x0, x1), 0, self.cw - 1)
        ay = clampv(clampv(y, y0, y1), 0, self.ch - 1)
        # Counted only where the area gives another sample than the picture's edge would
        if (ax, ay) != (clampv(x, 0, self.cw - 1), clampv(y, 0, self.ch - 1)):
            self.area_clamps += 1
        return self.cref_pic(kind, c, ax, ay)

    @functools.lru_cache(maxsize=None)
    def csample(self, kind, c, a, b, area):
        """Chroma sample at eighth-pel position (a, b)."""
        x, px, y, py = a >> 3, a & 7, b >> 3, b & 7
        rows = [sum(self.ctaps[px][k + 1] * self.cint(kind, c, x + k, y + m, area)
                    for k in range(-1, 3)) for m in range(-1, 3)]
        v = sum(self.ctaps[py][m + 1] * rows[m + 1] for m in range(-1, 3))
        if self.cshift:
            v = (v + (1 << (2 * self.cshift - 1))) >> (2 * self.cshift)
        if v < 0:
            self.chroma_clipped.add("low")
        if v > self.ctop:
            self.chroma_clipped.add("high")
        return clampv(v, 0, self.ctop)

    def carea(self, X0, Y0, cx, cy):
        return ((X0 + cx - self.rx) // 2, (X0 + cx + self.rx + 15) // 2,
                (Y0 + cy - self.ry) // 2, (Y0 + cy + self.ry + 15) // 2)

    def csad(self, kind, X0, Y0, part, q, area):
        u0, w0, pw, ph = PARTS[part]
        total = 0
        for c in range(2):
            for w in range(w0 // 2, (w0 + ph) // 2):
                for u in range(u0 // 2, (u0 + pw) // 2):
                    x, y = X0 // 2 + u, Y0 // 2 + w
                    total += abs(self.ccur(c, x, y) -
                                 self.csample(kind, c, 8 * x + q[0], 8 * y + q[1], area))
        return total

    def term(self, sad):
        return (self.wc * sad + 8) >> 4


def chroma_search(job, kind, X0, Y0, cx, cy, P):
    """Nine partition results of one block with the chroma term."""
    xlo, xhi, ylo, yhi = cx - job.rx, cx + job.rx, cy - job.ry, cy + job.ry
    area = job.carea(X0, Y0, cx, cy)
    cands = predictor_candidates(job, cx, cy, P)
    left, top = region(job, kind, X0, Y0, cx, cy, P)
    cands += [(x, y) for y in range(top, top + 2 * job.sry + 1)
              for x in range(left, left + 2 * job.srx + 1)]
    result = []
    for part in range(9):
        # Integer best on luma alone
        best = None
        for v in cands:
            q = (4 * v[0], 4 * v[1])
            c = sad_at(job, kind, X0, Y0, part, q) + job.mvcost(q, P)
            if best is None or job.key(c, q) < best[0]:
                best = (job.key(c, q), q, c)
        # Its cost as the half pass compares it
        before = job.area_clamps
        c = best[2] + job.term(job.csad(kind, X0, Y0, part, best[1], area))
        if job.area_clamps != before:
            job.edge_best += 1
        best = (job.key(c, best[1]), best[1], c)
        for step in (2, 1):
            centre = best[1]
            for dy in (-step, 0, step):
                for dx in (-step, 0, step):
                    if dx == 0 and dy == 0:
                        continue
                    q = (centre[0] + dx, centre[1] + dy)
                    if not inside(job, q[0], X0 + PARTS[part][0], PARTS[part][2],
                                  X0 + xlo, X0 + xhi + 15):
                        continue
                    if not inside(job, q[1], Y0 + PARTS[part][1], PARTS[part][3],
                                  Y0 + ylo, Y0 + yhi + 15):
                        continue
                    c = sad_at(job, kind, X0, Y0, part, q) + job.mvcost(q, P) + \
                        job.term(job.csad(kind, X0, Y0, part, q, area))
                    if job.key(c, q) < best[0]:
                        best = (job.key(c, q), q, c)
        result.append((best[1], best[2]))
    return result


def tiles_in(cols, rows, width_tiles, height_tiles):
    return sum(1 for c in cols for t in rows if 0 <= c < width_tiles and 0 <= t < height_tiles)


def chroma_run(job):
    """Records, sums and traffic of a chroma job."""
    bw, bh = (job.w + 15) // 16, (job.h + 15) // 16
    # Each list has a temporal vector of its own, and so its own centre and window
    P = [(scale_t(v[0], 1, 1), scale_t(v[1], 1, 1)) for v in job.vectors[:job.refs]]
    rows = 2 if job.cplus else 1
    records = {}
    luma_ref = chroma_ref = 0
    for r0 in range(0, bh, rows):
        nrows = min(rows, bh - r0)
        n, hgt, y0 = bw * nrows, 16 * nrows, 16 * r0
        R = (1 << 24) // n
        centres = []
        for kind in range(job.refs):
            ax, ay = (n * P[kind][0] * R) >> 24, (n * P[kind][1] * R) >> 24
            cx = clampv(16 * ((ax + 32) >> 6), 16 * ceil_div(-job.rx - 15, 16),
                        16 * floor_div(job.w - 1 - 16 * (bw - 1) + job.rx, 16))
            cy = clampv(4 * ((ay + 8) >> 4), 4 * ceil_div(-(y0 + hgt + job.ry - 1), 4),
                        4 * floor_div(job.h - 1 - y0 + job.ry, 4))
            centres.append((cx, cy))
            # The window's chroma rows are those under its luma rows
            cols = range(cx // 16 - ceil_div(job.rx, 16), bw + cx // 16 + ceil_div(job.rx, 16))
            first, last = y0 + cy - job.ry, y0 + hgt + cy + job.ry - 1
            luma_ref += 64 * tiles_in(cols, range(first // 4, last // 4 + 1), bw,
                                      (job.h + 3) // 4)
            chroma_ref += 64 * tiles_in(cols, range(first // 2 // 4, last // 2 // 4 + 1), bw,
                                        (job.ch + 3) // 4)
            if job.depth10:
                luma_ref += 64 * tiles_in(cols, range(first // 16, last // 16 + 1), bw,
                                          (job.h + 15) // 16)
                chroma_ref += 64 * tiles_in(cols, range(first // 2 // 16, last // 2 // 16 + 1),
                                            bw, (job.ch + 15) // 16)
        for by in range(r0, r0 + nrows):
            for bx in range(bw):
                X0, Y0 = 16 * bx, 16 * by
                recs = [chroma_search(job, kind, X0, Y0, *centres[kind], P[kind])
                        for kind in range(job.refs)]
                bi = None
                if job.refs == 2:
                    q0, q1 = recs[0][0][0], recs[1][0][0]
                    sad = 0
                    for w in range(16):
                        for u in range(16):
                            p0 = job.sample(0, 4 * (X0 + u) + q0[0], 4 * (Y0 + w) + q0[1])
                            p1 = job.sample(1, 4 * (X0 + u) + q1[0], 4 * (Y0 + w) + q1[1])
                            sad += abs(job.cur(X0 + u, Y0 + w) - ((p0 + p1 + 1) >> 1))
                    # Each prediction clamped to its own search's window area
                    area0 = job.carea(X0, Y0, *centres[0])
                    area1 = job.carea(X0, Y0, *centres[1])
                    csad = 0
                    for c in range(2):
                        for w in range(8):
                            for u in range(8):
                                x, y = X0 // 2 + u, Y0 // 2 + w
                                p0 = job.csample(0, c, 8 * x + q0[0], 8 * y + q0[1], area0)
                                p1 = job.csample(1, c, 8 * x + q1[0], 8 * y + q1[1], area1)
                                csad += abs(job.ccur(c, x, y) - ((p0 + p1 + 1) >> 1))
                    bi = sad + job.term(csad) + job.mvcost(q0, P[0]) + job.mvcost(q1, P[1])
                for kind in range(job.refs):
                    records[(kind, by * bw + bx)] = (recs[kind], bi if kind == 1 else None)
    luma_cur = (5 if job.depth10 else 4) * 64 * bw * bh
    chroma_cur = (3 if job.depth10 else 2) * 64 * bw * bh
    traffic = (luma_ref + chroma_ref, luma_cur + chroma_cur, chroma_ref, chroma_cur)
    return records, bw * bh, traffic


class ChromaMulti(Multi):
    """A job with further references and the chroma term, 8-bit pictures of scene 0."""

    def __init__(self, w, h, cplus, rx, ry, srx, sry, lam, lists, wc, taps, shift, pair=False,
                 pairing=False):
        super().__init__(w, h, cplus, 1, rx, ry, srx, sry, lam, None, lists, pair=pair,
                         pairing=pairing)
        self.pics = []
        for picture in range(2):
            pic = ChromaJob(w, h, 0, wc, taps, shift, rx, ry, srx, sry, lam, 1, (0, 0),
                            cplus=cplus)
            pic.picture = picture
            self.pics.append(pic)
        self.wc, self.taps, self.shift = wc, taps, shift


def chroma_multi_run(job):
    """Records, centres and per-pass traffic of a chroma job with further references."""
    rows = 2 if job.cplus else 1
    ch = (job.h + 1) // 2
    records, centres, traffic = {}, {}, []
    passes = plan(job)
    for groups in passes:
        searches = [si for _, group in groups for si in group]
        windows = windows_of(job, searches)
        pictures = sorted({si[0] // 2 for si in searches})
        ref_bytes = 0
        for r0 in range(0, job.bh, rows):
            nrows = min(rows, job.bh - r0)
            y0, hgt = 16 * r0, 16 * nrows
            centre = {}
            for window in windows:
                own = [clamped_centre(job, si, r0, nrows) for si in window]
                n = len(window)
                cx = 16 * (sum(c[0] for c in own) // (16 * n))
                cy = 4 * (sum(c[1] for c in own) // (4 * n))
                for si in window:
                    centre[si] = (cx, cy)
                cols = range(cx // 16 - ceil_div(job.rx, 16),
                             job.bw + cx // 16 + ceil_div(job.rx, 16))
                first, last = y0 + cy - job.ry, y0 + hgt + cy + job.ry - 1
                ref_bytes += 64 * tiles_in(cols, range(first // 4, last // 4 + 1), job.bw,
                                           (job.h + 3) // 4)
                ref_bytes += 64 * tiles_in(cols, range(first // 8, last // 8 + 1), job.bw,
                                           (ch + 3) // 4)
            for si in searches:
                centres[(si, r0)] = centre[si]
            for by in range(r0, r0 + nrows):
                for bx in range(job.bw):
                    X0, Y0 = 16 * bx, 16 * by
                    for si in searches:
                        pic = job.pics[si[0] // 2]
                        records[(si, bx, by)] = [
                            chroma_search(pic, job.kind(si), X0, Y0, *centre[si],
                                          job.predictor(si, bx, by)), None]
                    for s0, i in searches:
                        if s0 % 2 or (s0 + 1, i) not in searches:
                            continue
                        pic = job.pics[s0 // 2]
                        l0, l1 = (s0, i), (s0 + 1, i)
                        q0 = records[(l0, bx, by)][0][0][0]
                        q1 = records[(l1, bx, by)][0][0][0]
                        sad = 0
                        for w in range(16):
                            for u in range(16):
                                p0 = pic.sample(job.kind(l0), 4 * (X0 + u) + q0[0],
                                                4 * (Y0 + w) + q0[1])
                                p1 = pic.sample(job.kind(l1), 4 * (X0 + u) + q1[0],
                                                4 * (Y0 + w) + q1[1])
                                sad += abs(pic.cur(X0 + u, Y0 + w) - ((p0 + p1 + 1) >> 1))
                        area0 = pic.carea(X0, Y0, *centre[l0])
                        area1 = pic.carea(X0, Y0, *centre[l1])
                        csad = 0
                        for c in range(2):
                            for w in range(8):
                                for u in range(8):
                                    x, y = X0 // 2 + u, Y0 // 2 + w
                                    p0 = pic.csample(job.kind(l0), c, 8 * x + q0[0],
                                                     8 * y + q0[1], area0)
                                    p1 = pic.csample(job.kind(l1), c, 8 * x + q1[0],
                                                     8 * y + q1[1], area1)
                                    csad += abs(pic.ccur(c, x, y) - ((p0 + p1 + 1) >> 1))
                        records[(l1, bx, by)][1] = sad + pic.term(csad) + \
                            pic.mvcost(q0, job.predictor(l0, bx, by)) + \
                            pic.mvcost(q1, job.predictor(l1, bx, by))
        traffic.append((ref_bytes, 6 * 64 * job.bw * job.bh * len(pictures)))
    return passes, records, centres, traffic


def chroma_multi_lines(table):
    """A pair with pairing and a further reference, with the chroma term."""
    top = (1 << 32) - 1
    # Clamped centres (16, 8) and (32, 0) share (16, 4) on picture 0, and (0, 4) and
    # (0, -4) share (0, 0) on picture 1
    job = ChromaMulti(48, 32, 1, 20, 4, 2, 1, 12,
                      {0: [(0, (64, 32), 1, 1), (2, (-20, 6), 1, 1)],
                       1: [(1, (-30, 14), 1, 1)],
                       2: [(0, (128, 0), 1, 1)],
                       3: [(1, (6, -10), 1, 1)]},
                      24, CODEC4, 6, pair=True, pairing=True)
    for pic in job.pics:
        pic.table = table
    passes, records, centres, traffic = chroma_multi_run(job)
    lines = [f"chroma_multi_job 0 {job.w} {job.h} {job.rx} {job.ry} {job.pics[0].srx} "
             f"{job.pics[0].sry} {job.pics[0].lam} {job.cplus} {int(job.pair)} "
             f"{int(job.pairing)} {job.wc} {job.shift} " +
             " ".join(str(t) for p in job.taps for t in p)]
    for s, i in job.searches():
        kind, vec, dist_cur, dist_src = job.lists[s][i]
        entry = job.entries().index((s, i)) if i > 0 else -1
        lines.append(f"chroma_multi_search 0 {4 * i + s} {kind} {entry} {vec[0]} {vec[1]}")
    for p, groups in enumerate(passes):
        searches = [si for _, group in groups for si in group]
        lines.append(f"chroma_multi_pass 0 {p} {len(windows_of(job, searches))} "
                     f"{traffic[p][0]} {traffic[p][1]}")
    cost_sum, bi_sum = {}, {}
    for s, i in job.searches():
        k = 4 * i + s
        cost_sum[(s, i)], bi_sum[(s, i)] = 0, 0
        for by in range(job.bh):
            for bx in range(job.bw):
                rec, bi = records[((s, i), bx, by)]
                text = " ".join(f"{q[0]} {q[1]} {c}" for q, c in rec)
                lines.append(f"chroma_multi_record 0 {by * job.bw + bx} {k} {text} "
                             f"{bi if bi is not None else -1}")
                cost_sum[(s, i)] = min(cost_sum[(s, i)] + rec[0][1], top)
                bi_sum[(s, i)] = min(bi_sum[(s, i)] + (bi or 0), top)
        for r0 in range(0, job.bh, 2 if job.cplus else 1):
            lines.append(f"chroma_multi_centre 0 {k} {r0} {centres[((s, i), r0)][0]} "
                         f"{centres[((s, i), r0)][1]}")
    sums = [cost_sum.get((s, 0), 0) for s in range(4)] + \
        [bi_sum.get((1, 0), 0), bi_sum.get((3, 0), 0)]
    lines.append("chroma_multi_sums 0 " + " ".join(str(x) for x in sums))
    for e, si in enumerate(job.entries()):
        lines.append(f"chroma_multi_table 0 {e} {cost_sum[si]} {bi_sum[si]}")
    # One pass of three windows, two of them shared by a search of each picture
    assert [len(w) for w in windows_of(job, job.searches())] == [2, 2, 1]
    assert len(passes) == 1
    assert centres[((0, 0), 0)] == (16, 4) and centres[((1, 0), 0)] == (0, 0), centres
    return lines


def chroma_jobs():
    """The chroma jobs of the self-test, numbered from 0 in their own ring."""
    return [
        # Weight 16 at 8 bits with the reset filter
        ChromaJob(40, 24, 0, 16, BILINEAR, 3, 6, 4, 2, 2, 20, 1, (9, -5)),
        # Weight 63 at 10 bits, the codec filter clipped at 0 and 1023, bi-prediction of
        # two searches on windows of their own
        ChromaJob(48, 40, 1, 63, CODEC4, 6, 8, 4, 3, 2, 11, 2, (-14, 10), cplus=1,
                  vector1=(40, -22)),
        # Weight 63 at 8 bits, sharp taps clipped at 0 and 255, odd width and height
        # and the whole range searched
        ChromaJob(41, 27, 0, 63, SHARP, 6, 5, 3, 5, 3, 4, 1, (6, 10)),
        # Weight 16 at 10 bits, Ry 23 over the whole range, so windows start on odd
        # luma rows, and motion past the range puts the integer best on the window's
        # top edge inside the picture
        ChromaJob(32, 80, 4, 16, SHARP, 6, 2, 23, 1, 23, 6, 1, (0, -64)),
        # Current picture moved past the range: integer bests at the window's edge
        ChromaJob(48, 32, 3, 63, CODEC4, 6, 3, 2, 3, 2, 8, 1, (0, 0)),
        # Merged window, range x above 48
        ChromaJob(64, 32, 0, 16, CODEC4, 6, 56, 4, 2, 2, 10, 1, (-150, 8), merged=1),
        # Two references at 8 bits with bi-prediction, list 1 on a window 16 columns
        # and 8 rows away
        ChromaJob(40, 24, 0, 63, BILINEAR, 3, 6, 4, 2, 2, 20, 2, (9, -5), vector1=(-70, 30)),
        # Flat pictures and lambda zero: every candidate of the range costs the same
        ChromaJob(32, 32, 2, 16, BILINEAR, 3, 4, 4, 4, 4, 0, 2, (64, -32)),
    ]


def chroma_lines():
    top = (1 << 32) - 1
    jobs = chroma_jobs()
    lines = []
    for j, job in enumerate(jobs):
        records, blocks, traffic = chroma_run(job)
        fields = [job.w, job.h, int(job.depth10), job.kind_scene, job.wc, job.rx, job.ry,
                  job.srx, job.sry, job.lam, job.refs, job.cplus, job.merged,
                  job.vectors[0][0], job.vectors[0][1], job.vectors[1][0], job.vectors[1][1],
                  job.cshift] + [t for p in job.ctaps for t in p]
        lines.append(f"chroma_job {j} " + " ".join(str(f) for f in fields))
        sums = [0, 0, 0]
        for b in range(blocks):
            for kind in range(job.refs):
                rec, bi = records[(kind, b)]
                text = " ".join(f"{q[0]} {q[1]} {c}" for q, c in rec)
                lines.append(f"chroma_record {j} {b} {kind} {text} "
                             f"{bi if bi is not None else -1}")
                sums[kind] = min(sums[kind] + rec[0][1], top)
                if bi is not None:
                    sums[2] = min(sums[2] + bi, top)
        lines.append(f"chroma_sums {j} " + " ".join(str(x) for x in sums))
        lines.append(f"chroma_traffic {j} " + " ".join(str(x) for x in traffic))
    # The jobs must reach the cases they were chosen for
    assert jobs[1].chroma_clipped == {"low", "high"}, jobs[1].chroma_clipped
    assert jobs[2].chroma_clipped == {"low", "high"}, jobs[2].chroma_clipped
    assert (jobs[2].w % 2, jobs[2].h % 2) == (1, 1)
    assert jobs[3].edge_best > 0 and jobs[4].edge_best > 0, (jobs[3].edge_best,
                                                             jobs[4].edge_best)
    return lines

def main():
    table = [(i * 3) & 255 for i in range(64)]
    h264 = [0, 1, -5, 20, 20, -5, 1, 0]
    hevc = [-1, 4, -11, 40, 40, -11, 4, -1]
    jobs = [
        Job(40, 24, 0, 1, 2, h264, 5, 6, 6, 4, 2, 2, 20, table, 0x83, (9, -5)),
        Job(40, 40, 1, 1, 1, hevc, 6, 8, 8, 4, 3, 1, 7, table, 0x81, (-30, 14)),
        Job(24, 18, 0, 0, 2, h264, 5, 6, 5, 3, 5, 3, 40, table, 0x02, (0, 0)),
        # Temporal vectors that change from block to block, some far from the others, so
        # that regions overlap in part or not at all
        Job(104, 88, 1, 1, 2, h264, 5, 6, 10, 6, 2, 2, 12, table, 0x83, mixed_vector,
            aggregate=True),
        # 1,225-vector regions that move with the best predictor, and a lower stripe
        # whose motion is not among the four vectors carried from the upper one
        Job(64, 64, 1, 0, 1, h264, 5, 6, 30, 16, 24, 12, 9, table, 0x83, (9, -5),
            aggregate=True, blocks=False, split=True),
        # Ten-bit jobs: the 8-tap filter clipped at 0 and 1023, bi-prediction, and an
        # aggregating job whose 64x64 costs need bit 21
        Job(48, 40, 1, 1, 1, hevc, 6, 8, 8, 4, 3, 2, 11, table, 0x83, (-14, 10),
            scene="wrap"),
        Job(40, 24, 0, 1, 2, h264, 5, 6, 6, 4, 2, 2, 20, table, 0x83, (9, -5),
            scene="wrap"),
        Job(64, 64, 1, 0, 1, h264, 5, 6, 8, 8, 3, 3, 30, table, 0x83, (6, -10),
            aggregate=True, scene="bright"),
    ]
    lines = ["# Generated by crosscheck.py, do not edit",
             "# job block search vx vy cost per partition, then bi cost or -1",
             "# area job search a r, then valid vx vy cost per area partition",
             "# search is 4 i + s for reference index i of list s",
             "# pass job pass, index groups (count, indices), windows (count, then for each",
             "#   the count and searches sharing it)",
             "# traffic job pass reference bytes current bytes",
             "# centre job search first block row of the stripe cx cy",
             "# sums job cost_sum[0..3] bi_sum_a bi_sum_b",
             "# table job entry cost_sum bi_sum",
             "# job job width height Rx Ry rx ry lambda level_cplus frac_enable pair pairing",
             "#   merged aggregate",
             "# search job search picture dist_cur dist_src table entry (-1 for none), then",
             "#   the temporal vector of each block",
             "# chroma_job job width height depth10 scene chroma_weight Rx Ry rx ry lambda",
             "#   refs level_cplus merged temporal vectors x y of lists 0 and 1, chroma",
             "#   shift, then the 32 chroma taps by phase",
             "# chroma_record job block list vx vy cost per partition, then bi cost or -1",
             "# chroma_sums job cost_sum[0] cost_sum[1] bi_sum_a",
             "# chroma_traffic job reference bytes, current bytes, and the chroma part of",
             "#   each",
             "# chroma_multi_job job width height Rx Ry rx ry lambda level_cplus pair",
             "#   pairing chroma_weight chroma shift, then the 32 chroma taps by phase",
             "# chroma_multi_search job search picture table entry (-1 for none) and its",
             "#   temporal vector",
             "# chroma_multi_pass job pass windows reference bytes current bytes",
             "# chroma_multi_record, _centre, _sums and _table as record, centre, sums and",
             "#   table"]
    areas = {}
    for j, job in enumerate(jobs):
        out, blocks, regions, preds = run(job)
        if job.blocks:
            for b in range(blocks):
                for kind in range(job.refs):
                    rec, bi = out[(kind, b)]
                    fields = " ".join(f"{q[0]} {q[1]} {c}" for q, c in rec)
                    lines.append(f"{j} {b} {kind} {fields} {bi if bi is not None else -1}")
        if job.aggregate:
            for kind in range(job.refs):
                areas[(j, kind)] = area_records(job, kind, regions, preds)
                for (a, r), parts in sorted(areas[(j, kind)].items(),
                                            key=lambda item: (item[0][1], item[0][0])):
                    fields = " ".join(" ".join(str(x) for x in part) for part in parts)
                    lines.append(f"area {j} {kind} {a} {r} {fields}")
    # The 10-bit jobs must reach the cases they were chosen for
    assert jobs[5].clipped == {"low", "high"}, jobs[5].clipped
    wide = [parts[0] for parts in areas[(7, 0)].values() if parts[0][0]]
    assert wide and all(part[3] >= 1 << 21 for part in wide), wide

    # Jobs with further references, and the pass plans they were chosen for
    shapes = {}
    for j, job in enumerate(multi_jobs(table), start=len(jobs)):
        more, passes = multi_lines(j, job)
        lines += more
        shapes[j] = [[i for i, _ in groups] for groups in passes]
    assert shapes == {8: [[0, 1, 2, 3]], 9: [[0, 1]], 10: [[0, 1, 2, 3]],
                      11: [[0, 1, 3], [2]], 12: [[0, 1, 3], [2]], 13: [[0, 1]],
                      14: [[0, 1], [2, 3]], 15: [[0], [1], [0, 1]]}, shapes
    assert "pass 13 0 2 0 1 3 3 0 2 7 2 1 3 1 6" in lines
    assert "centre 13 0 0 0 0" in lines and "centre 13 0 1 -16 -4" in lines
    lines += chroma_lines()
    lines += chroma_multi_lines(table)
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "crosscheck_expected.txt")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
