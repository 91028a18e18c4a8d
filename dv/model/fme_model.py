import math
import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

CTU = 64
EPOCH_MASK = 0xFFFF
BOUNDARIES = (-58, -47, -38, -30, -22, -14, -7, -2, 2, 7, 14, 22, 30, 38, 47, 58)
NODE_BASE = {64: 0, 32: 1, 16: 5, 8: 21}
PART_BASE = {64: 0, 32: 5, 16: 25, 8: 105}
SIZE_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
TEXTURED, HOMOGENEOUS, FLAT = 0, 1, 2
STATUS = {"OK": 0, "ABORTED": 1, "EPOCH_ERROR": 2, "DESC_ERROR": 3,
          "DESC_READ": 4, "READ_ERROR": 5, "WRITE_ERROR": 6, "DEPENDENCY": 7}


def bitlen(k):
    return int(k).bit_length()


def interleave(x, y):
    z = 0
    for bit in range(3):
        z |= ((x >> bit) & 1) << (2 * bit)
        z |= ((y >> bit) & 1) << (2 * bit + 1)
    return z


def deinterleave(z):
    x = y = 0
    for bit in range(3):
        x |= ((z >> (2 * bit)) & 1) << bit
        y |= ((z >> (2 * bit + 1)) & 1) << bit
    return x, y


# node and partition tables

def _build_nodes():
    nodes = []
    for size in (64, 32, 16, 8):
        for z in range((64 // size) ** 2):
            gx, gy = deinterleave(z)
            nodes.append((size, gx * size, gy * size, z))
    return nodes


NODES = _build_nodes()


def node_number(size, ox, oy):
    return NODE_BASE[size] + interleave(ox // size, oy // size)


def part_rects(size, ox, oy):
    half = size // 2
    if size == 8:
        return [(ox, oy, 8, 8)]
    return [(ox, oy, size, size), (ox, oy, size, half), (ox, oy + half, size, half),
            (ox, oy, half, size), (ox + half, oy, half, size)]


def _build_parts():
    parts = [None] * 169
    for size, ox, oy, z in NODES:
        for t, rect in enumerate(part_rects(size, ox, oy)):
            parts[PART_BASE[size] + (z if size == 8 else 5 * z + t)] = rect
    return parts


PARTS = _build_parts()
PART_BLOCKS = np.zeros((169, 64), dtype=np.int64)
for _p, (_x, _y, _w, _h) in enumerate(PARTS):
    for _by in range(_y // 8, (_y + _h) // 8):
        for _bx in range(_x // 8, (_x + _w) // 8):
            PART_BLOCKS[_p, 8 * _by + _bx] = 1


def node_parts(size, ox, oy):
    z = interleave(ox // size, oy // size)
    if size == 8:
        return [PART_BASE[8] + z]
    return [PART_BASE[size] + 5 * z + t for t in range(5)]


# geometry and source

class Geometry:
    def __init__(self, width, height):
        self.width = width
        self.height = height
        self.cols = -(-width // CTU)
        self.rows = -(-height // CTU)
        self.count = self.cols * self.rows

    def ctu(self, index):
        cx, cy = index % self.cols, index // self.cols
        x0, y0 = CTU * cx, CTU * cy
        return cx, cy, x0, y0, min(64, self.width - x0), min(64, self.height - y0)


def clamped_source(plane, x0, y0):
    height, width = plane.shape
    rows = np.minimum(y0 + np.arange(CTU), height - 1)
    cols = np.minimum(x0 + np.arange(CTU), width - 1)
    return plane[np.ix_(rows, cols)].astype(np.int64)


def decimate(source):
    sums = source.reshape(16, 4, 16, 4).sum(axis=(1, 3))
    return (sums + 8) >> 4


def decimated_plane(tiles, geometry):
    plane = np.zeros((geometry.rows * 16, geometry.cols * 16), dtype=np.int64)
    for index, tile in enumerate(tiles):
        cx, cy = index % geometry.cols, index // geometry.cols
        plane[16 * cy:16 * cy + 16, 16 * cx:16 * cx + 16] = tile
    return plane[:geometry.height // 4, :geometry.width // 4]


# spatial classes

def spatial_class(total, squares, size, thr_homogeneous, thr_flat):
    a = total * total * 65536
    if a >= thr_flat * size * size * squares:
        return FLAT
    if a >= thr_homogeneous * size * size * squares:
        return HOMOGENEOUS
    return TEXTURED


def spatial_classes(source, thr_homogeneous, thr_flat):
    classes = [0] * 85
    for number, (size, ox, oy, _) in enumerate(NODES):
        block = source[oy:oy + size, ox:ox + size]
        total = int(block.sum())
        squares = int((block * block).sum())
        classes[number] = spatial_class(total, squares, size, thr_homogeneous, thr_flat)
    return classes


# direction histograms

def sobel(source):
    p = np.pad(source, 1, mode="edge")
    c = lambda di, dj: p[1 + di:65 + di, 1 + dj:65 + dj]
    gx = c(-1, 1) + 2 * c(0, 1) + c(1, 1) - c(-1, -1) - 2 * c(0, -1) - c(1, -1)
    gy = c(1, -1) + 2 * c(1, 0) + c(1, 1) - c(-1, -1) - 2 * c(-1, 0) - c(-1, 1)
    return gx, gy


def gradient_modes(gx, gy):
    gx = np.asarray(gx, dtype=np.int64)
    gy = np.asarray(gy, dtype=np.int64)
    vertical = np.abs(gy) >= np.abs(gx)
    q = np.where(vertical, np.where(gy > 0, gx, -gx), np.where(gx > 0, gy, -gy))
    d = np.where(vertical, np.abs(gy), np.abs(gx))
    bounds = np.array(BOUNDARIES, dtype=np.int64)
    k = (64 * q[..., None] > bounds * d[..., None]).sum(axis=-1)
    modes = np.where(vertical, 18 - k, 18 + k)
    magnitude = np.abs(gx) + np.abs(gy)
    return modes, magnitude


def histograms(source):
    gx, gy = sobel(source)
    modes, magnitude = gradient_modes(gx, gy)
    modes = np.where(magnitude > 0, modes, 0)
    block_hist = np.zeros((8, 8, 35), dtype=np.int64)
    block_of = (np.arange(64) // 8)
    flat_index = ((block_of[:, None] * 8 + block_of[None, :]) * 35 + modes).ravel()
    np.add.at(block_hist.reshape(-1), flat_index, magnitude.ravel())
    result = []
    for size, ox, oy, _ in NODES:
        sub = block_hist[oy // 8:(oy + size) // 8, ox // 8:(ox + size) // 8]
        result.append(sub.sum(axis=(0, 1)))
    return result


def prev_mode(b):
    return 34 if b == 2 else b - 1


def next_mode(b):
    return 2 if b == 34 else b + 1


def intra_shortlist(hist, spatial):
    if spatial != TEXTURED:
        return (0, 1, 10, 26)
    angular = [int(hist[m]) for m in range(2, 35)]
    total = sum(angular)
    b1 = 2 + max(range(33), key=lambda i: (angular[i], -i))
    if hist[b1] == 0:
        return (0, 1, 10, 26)
    r = int(hist[prev_mode(b1)] + hist[b1] + hist[next_mode(b1)])
    if 2 * r >= total:
        return (b1, prev_mode(b1), next_mode(b1), 0)
    rest = [i for i in range(33) if i + 2 != b1]
    b2 = 2 + max(rest, key=lambda i: (angular[i], -i))
    return (0, 1, b1, b2)


# tie-break

def tie_rank(positions, anchor):
    vx = positions[:, 0]
    vy = positions[:, 1]
    danchor = np.abs(vx - anchor[0]) + np.abs(vy - anchor[1])
    norm = np.abs(vx) + np.abs(vy)
    order = np.lexsort((vx, vy, norm, danchor))
    rank = np.empty(len(positions), dtype=np.int64)
    rank[order] = np.arange(len(positions))
    return rank


def tie_key(v, anchor):
    return (abs(v[0] - anchor[0]) + abs(v[1] - anchor[1]), abs(v[0]) + abs(v[1]), v[1], v[0])


# reference planes

class Reference:
    def __init__(self, luma, decimated):
        self.height, self.width = luma.shape
        self.luma = luma.astype(np.int64)
        self.pad = CTU + 128 + 8
        self.padded = np.pad(self.luma.astype(np.int32), self.pad, mode="edge")
        self.luma_windows = sliding_window_view(self.padded, (CTU, CTU))
        self.dec = decimated.astype(np.int64)
        self.dec_pad = 16 + 32 + 4
        self.dec_padded = np.pad(self.dec.astype(np.int32), self.dec_pad, mode="edge")


def coarse_weight(n, whole):
    """Weight of a coarse candidate with n counted samples (Algorithm specification, Coarse search)."""
    divisor = 16 * n if whole else 16 * n - (math.isqrt(1024 * n - 1) + 1)
    return (1 << 20) // divisor


COARSE_WEIGHT_WHOLE = np.array([0] + [coarse_weight(n, True) for n in range(1, 257)], dtype=np.int64)
COARSE_WEIGHT_PARTIAL = np.array([0] * 16 + [coarse_weight(n, False) for n in range(16, 257)], dtype=np.int64)


def coarse_activity(source):
    act = np.zeros(source.shape, dtype=np.int64)
    act[:, :-1] += np.abs(source[:, 1:] - source[:, :-1])
    act[:-1, :] += np.abs(source[1:, :] - source[:-1, :])
    return act


def coarse_search(tile, reference, x0, y0, w, h, crx, cry, anchor):
    rows, cols = h // 4, w // 4
    total = rows * cols
    source = tile[:rows, :cols].astype(np.int64)
    hd, wd = reference.dec.shape
    u0, v0 = x0 // 4, y0 // 4
    dys = np.arange(-cry, cry + 1)
    dxs = np.arange(-crx, crx + 1)
    # counted rows and columns of each candidate
    r0 = np.maximum(0, -(v0 + dys))
    r1 = np.minimum(rows, hd - v0 - dys)
    c0 = np.maximum(0, -(u0 + dxs))
    c1 = np.minimum(cols, wd - u0 - dxs)
    index = np.arange(max(rows, cols))
    row_mask = (index[None, :rows] >= r0[:, None]) & (index[None, :rows] < r1[:, None])
    col_mask = (index[None, :cols] >= c0[:, None]) & (index[None, :cols] < c1[:, None])
    counted = np.maximum(0, r1 - r0)[:, None] * np.maximum(0, c1 - c0)[None, :]
    # SADs of the counted samples; the clamped samples beyond the plane are masked out
    pu = u0 + reference.dec_pad
    pv = v0 + reference.dec_pad
    region = reference.dec_padded[pv - cry:pv + cry + rows, pu - crx:pu + crx + cols].astype(np.int64)
    windows = sliding_window_view(region, (rows, cols))
    diff = np.abs(windows - source)
    sads = np.einsum("yxij,yi,xj->yx", diff, row_mask.astype(np.int64), col_mask.astype(np.int64))
    # activity of the counted part, from a prefix table of the tile
    act = coarse_activity(source)
    act_all = int(act.sum())
    pre = np.zeros((rows + 1, cols + 1), dtype=np.int64)
    pre[1:, 1:] = act.cumsum(0).cumsum(1)
    rr0, rr1 = np.clip(r0, 0, rows), np.clip(r1, 0, rows)
    cc0, cc1 = np.clip(c0, 0, cols), np.clip(c1, 0, cols)
    act_counted = (pre[rr1[:, None], cc1[None, :]] - pre[rr0[:, None], cc1[None, :]]
                   - pre[rr1[:, None], cc0[None, :]] + pre[rr0[:, None], cc0[None, :]])
    whole = counted == total
    eligible = whole | ((counted >= 16) & (8 * counted >= total) & (4 * total * act_counted >= 3 * counted * act_all))
    weight = np.where(whole, COARSE_WEIGHT_WHOLE[counted], COARSE_WEIGHT_PARTIAL[counted])
    scores = sads * weight
    dyg, dxg = np.meshgrid(dys, dxs, indexing="ij")
    positions = np.stack([dxg.ravel(), dyg.ravel()], axis=1)
    rank = tie_rank(positions, (anchor[0] >> 2, anchor[1] >> 2))
    key = scores.ravel() * len(positions) + rank
    key[~eligible.ravel()] = np.iinfo(np.int64).max
    pick = int(np.argmin(key))
    best = (int(positions[pick, 0]), int(positions[pick, 1]))

    # alternate among the eligible candidates of the other kind
    other = eligible.ravel() & (whole.ravel() != whole.ravel()[pick])
    if not other.any():
        return best, None
    pick = int(np.argmin(np.where(other, key, np.iinfo(np.int64).max)))
    return best, (int(positions[pick, 0]), int(positions[pick, 1]))


def block_sads(source, reference, x0, y0, positions):
    ys = y0 + positions[:, 1] + reference.pad
    xs = x0 + positions[:, 0] + reference.pad
    patches = reference.luma_windows[ys, xs]
    diff = np.abs(patches - source.astype(np.int32)[None])
    sads = diff.reshape(len(positions), 8, 8, 8, 8).sum(axis=(2, 4), dtype=np.int64)
    return sads.reshape(len(positions), 64)


def saturate(v):
    return max(-512, min(511, int(v)))


# motion field encoding

def motion_field_bytes(vectors):
    out = np.zeros((64, 4), dtype="<i2")
    for r in range(2):
        for b in range(64):
            out[b, 2 * r] = vectors[r][b][0]
            out[b, 2 * r + 1] = vectors[r][b][1]
    return out.tobytes()


def parse_motion_field(data):
    values = np.frombuffer(data, dtype="<i2").reshape(64, 4).astype(np.int64)
    return [[(saturate(values[b, 2 * r]), saturate(values[b, 2 * r + 1])) for b in range(64)]
            for r in range(2)]


def tile_bytes(tile):
    return np.asarray(tile, dtype="<u2").tobytes()


# one CTU

def neighbour_ctus(results, geometry, index):
    cx, cy, _, _, w, _ = geometry.ctu(index)
    left = results.get(index - 1) if cx > 0 else None
    above = results.get(index - geometry.cols) if cy > 0 else None
    above_left = results.get(index - geometry.cols - 1) if cx > 0 and cy > 0 else None
    above_right = (results.get(index - geometry.cols + 1)
                   if cy > 0 and w == 64 and cx + 1 < geometry.cols else None)
    return left, above, above_left, above_right


def neighbour_candidates(neighbours, r, w, h):
    """Vectors of the spatial candidates A1, B0, B1 and B2, None where unavailable."""
    left, above, above_left, above_right = neighbours
    candidates = []
    for owner, bx, by in ((left, 7, (h - 1) // 8), (above_right, 0, 7), (above, (w - 1) // 8, 7),
                          (above_left, 7, 7)):
        candidates.append(owner.vectors[r][105 + interleave(bx, by)] if owner is not None else None)
    return candidates


def fill_list(candidates, alternate):
    fill = [v for v in candidates if v is not None]
    if alternate is not None:
        fill.append((4 * alternate[0], 4 * alternate[1]))
    return fill + [(0, 0), (0, 0)]


def predictor_list(coarse, fill, colocated, rx, ry):
    first = fill[0]
    second = colocated if colocated is not None else fill[1]
    predictors = []
    for p in ((4 * coarse[0], 4 * coarse[1]), first, second):
        p = (max(-rx, min(rx, p[0])), max(-ry, min(ry, p[1])))
        if p not in predictors:
            predictors.append(p)
    return predictors


class CtuResult:
    pass


def run_ctu(picture, index, results):
    geometry = picture.geometry
    cx, cy, x0, y0, w, h = geometry.ctu(index)
    ctu = CtuResult()
    ctu.index, ctu.cx, ctu.cy, ctu.x0, ctu.y0, ctu.w, ctu.h = index, cx, cy, x0, y0, w, h
    source = clamped_source(picture.source, x0, y0)
    ctu.tile = decimate(source)

    # analysis
    ctu.spatial = spatial_classes(source, picture.thr_homogeneous, picture.thr_flat)
    hist = histograms(source)
    ctu.intra = [intra_shortlist(hist[n], ctu.spatial[n]) for n in range(85)]

    # inside blocks
    inside_block = np.zeros(64, dtype=bool)
    for by in range(8):
        for bx in range(8):
            inside_block[8 * by + bx] = 8 * bx < w and 8 * by < h
    ctu.inside_block = inside_block
    part_matrix = PART_BLOCKS * inside_block[None, :]
    part_valid_geom = part_matrix.sum(axis=1) > 0

    # co-located field
    centre = ((w // 2) // 8) + 8 * ((h // 2) // 8)
    col = picture.colmv[index] if picture.colmv_use else None

    ctu.searched = list(picture.ref_use)
    ctu.anchor = [(0, 0), (0, 0)]
    ctu.vectors = [[(0, 0)] * 169, [(0, 0)] * 169]
    ctu.sads = [[0] * 169, [0] * 169]
    ctu.valid = [[False] * 169, [False] * 169]
    ctu.positions = [None, None]
    ctu.coarse = [None, None]
    ctu.alternate = [None, None]
    ctu.predictors = [None, None]
    ctu.neighbours = neighbour_ctus(results, geometry, index)
    left = ctu.neighbours[0]

    for r in range(2):
        if not ctu.searched[r]:
            continue
        reference = picture.refs[r]

        # anchor
        if cx > 0:
            anchor = left.vectors[r][0]
        elif cy > 0:
            anchor = results[index - 1].vectors[r][0]
        elif col is not None:
            anchor = col[r][centre]
        else:
            anchor = (0, 0)
        ctu.anchor[r] = anchor

        # coarse
        (cbx, cby), alternate = coarse_search(ctu.tile, reference, x0, y0, w, h, picture.crx, picture.cry, anchor)
        ctu.coarse[r] = (cbx, cby)
        ctu.alternate[r] = alternate

        # predictors
        fill = fill_list(neighbour_candidates(ctu.neighbours, r, w, h), alternate)
        colocated = col[r][centre] if col is not None else None
        predictors = predictor_list((cbx, cby), fill, colocated, picture.rx, picture.ry)
        ctu.predictors[r] = predictors
        seen = set()
        for p in predictors:
            for oy in range(-3, 4):
                for ox in range(-3, 4):
                    seen.add((p[0] + ox, p[1] + oy))
        positions = np.array(sorted(seen), dtype=np.int64)
        ctu.positions[r] = positions

        # refinement
        sads8 = block_sads(source, reference, x0, y0, positions)
        part_sads = sads8 @ part_matrix.T
        rank = tie_rank(positions, anchor)
        key = part_sads * len(positions) + rank[:, None]
        best = np.argmin(key, axis=0)
        vectors, sads, valid = [], [], []
        for p in range(169):
            if part_valid_geom[p]:
                v = positions[best[p]]
                vectors.append((int(v[0]), int(v[1])))
                sads.append(int(part_sads[best[p], p]))
                valid.append(True)
            else:
                vectors.append((0, 0))
                sads.append(0)
                valid.append(False)
        ctu.vectors[r], ctu.sads[r], ctu.valid[r] = vectors, sads, valid

    # motion field
    field = [[(0, 0)] * 64, [(0, 0)] * 64]
    for r in range(2):
        for b in range(64):
            p = 105 + interleave(b % 8, b // 8)
            if ctu.valid[r][p]:
                field[r][b] = ctu.vectors[r][p]
    ctu.field = field

    temporal(picture, ctu, col)
    decide(picture, ctu)
    ctu.record = record_beats(picture, ctu)
    return ctu


def node_state(picture, ctu, size, ox, oy):
    width, height = picture.geometry.width, picture.geometry.height
    if ctu.x0 + ox >= width or ctu.y0 + oy >= height:
        return "outside"
    if ctu.x0 + ox + size <= width and ctu.y0 + oy + size <= height:
        return "inside"
    return "partial"


# temporal classes

def block_vector_at(picture, ctu, x, y):
    geometry = picture.geometry
    if x < 0 or y < 0 or x >= geometry.width or y >= geometry.height:
        return None
    tx, ty = x // 64, y // 64
    if (tx, ty) == (ctu.cx, ctu.cy):
        owner = ctu
    elif (tx, ty) == (ctu.cx - 1, ctu.cy):
        owner = ctu.neighbours[0]
    elif (tx, ty) == (ctu.cx, ctu.cy - 1):
        owner = ctu.neighbours[1]
    else:
        raise AssertionError("temporal neighbour outside the snapshot")
    bx, by = (x % 64) // 8, (y % 64) // 8
    return owner.field[0][8 * by + bx]


def temporal(picture, ctu, col):
    ctu.temporal = [(0, 0, 0)] * 85
    if not ctu.searched[0]:
        return
    for number, (size, ox, oy, _) in enumerate(NODES):
        if node_state(picture, ctu, size, ox, oy) != "inside":
            continue
        m = (size // 8) ** 2
        blocks = [ctu.field[0][8 * by + bx] for by in range(oy // 8, (oy + size) // 8)
                  for bx in range(ox // 8, (ox + size) // 8)]
        sum_x = sum(v[0] for v in blocks)
        sum_y = sum(v[1] for v in blocks)
        dx = sum(abs(m * v[0] - sum_x) for v in blocks)
        dy = sum(abs(m * v[1] - sum_y) for v in blocks)
        homogeneous = size == 8 or (4 * dx <= picture.thr_h * m * m and 4 * dy <= picture.thr_v * m * m)
        vn = ctu.vectors[0][node_parts(size, ox, oy)[0]]
        neighbours = []
        for x, y in ((ctu.x0 + ox - 1, ctu.y0 + oy + size - 1), (ctu.x0 + ox + size - 1, ctu.y0 + oy - 1)):
            v = block_vector_at(picture, ctu, x, y)
            if v is not None:
                neighbours.append(v)
        if col is not None:
            cb = (ox + size // 2) // 8 + 8 * ((oy + size // 2) // 8)
            neighbours.append(col[0][cb])
        skip = homogeneous and any(u == vn for u in neighbours)
        early = homogeneous and all(4 * abs(vn[0] - u[0]) <= picture.thr_h and
                                    4 * abs(vn[1] - u[1]) <= picture.thr_v for u in neighbours)
        ctu.temporal[number] = (int(homogeneous), int(skip), int(early))


# decision

def unit_choice(ctu, part):
    choice = None
    for r in range(2):
        if ctu.searched[r] and ctu.valid[r][part]:
            if choice is None or ctu.sads[r][part] < ctu.sads[choice][part]:
                choice = r
    return choice


def unit_rate(ctu, r, part):
    v = ctu.vectors[r][part]
    a = ctu.anchor[r]
    return 2 + bitlen(abs(v[0] - a[0])) + bitlen(abs(v[1] - a[1]))


def type_cost(picture, ctu, parts, header):
    total_sad = 0
    total_rate = 0
    for part in parts:
        r = unit_choice(ctu, part)
        total_sad += ctu.sads[r][part]
        total_rate += unit_rate(ctu, r, part)
    return total_sad + ((picture.lam * (header + total_rate)) >> 4)


def decide(picture, ctu):
    inter = any(ctu.searched)
    ctu.inter = inter
    homogeneous = [ctu.spatial[n] != TEXTURED or ctu.temporal[n][0] == 1 for n in range(85)]
    ctu.homogeneous = homogeneous
    type_costs = {}
    leaf_cost = {}
    tree_cost = {}

    def costs(size, ox, oy):
        number = node_number(size, ox, oy)
        parts = node_parts(size, ox, oy)
        if size == 8:
            types = [type_cost(picture, ctu, parts, 1)]
        else:
            types = [type_cost(picture, ctu, parts[0:1], 1),
                     type_cost(picture, ctu, parts[1:3], 3),
                     type_cost(picture, ctu, parts[3:5], 3)]
        type_costs[number] = types
        if size == 8 or homogeneous[number]:
            leaf_cost[number] = types[0]
            tree_cost[number] = types[0]
            return types[0]
        leaf_cost[number] = min(types)
        half = size // 2
        children = sum(costs(half, ox + dx, oy + dy) for dy in (0, half) for dx in (0, half))
        tree_cost[number] = min(leaf_cost[number], children)
        return tree_cost[number]

    leaves = []

    def walk(size, ox, oy):
        state = node_state(picture, ctu, size, ox, oy)
        if state == "outside":
            return
        number = node_number(size, ox, oy)
        half = size // 2
        split = False
        if state == "partial":
            split = True
        elif homogeneous[number]:
            split = False
        elif size == 64:
            split = True
        elif size == 8:
            split = False
        elif not inter:
            split = True
        else:
            if number not in leaf_cost:
                costs(size, ox, oy)
            children = sum(costs(half, ox + dx, oy + dy) for dy in (0, half) for dx in (0, half))
            split = not leaf_cost[number] <= children
        if split:
            for dy in (0, half):
                for dx in (0, half):
                    walk(half, ox + dx, oy + dy)
        else:
            leaves.append((size, ox, oy))

    walk(64, 0, 0)
    ctu.leaves = leaves

    ctu.leaf_info = []
    for size, ox, oy in leaves:
        number = node_number(size, ox, oy)
        mask = 0
        units = []
        if inter:
            if number not in type_costs:
                costs(size, ox, oy)
            types = type_costs[number]
            if size == 8 or size == 64 or homogeneous[number]:
                mask = 1
            else:
                cmin = leaf_cost[number]
                for t, c in enumerate(types):
                    if c <= cmin + (cmin >> 3):
                        mask |= 1 << t
            for part in node_parts(size, ox, oy):
                r = unit_choice(ctu, part)
                units.append((r, ctu.vectors[r][part], ctu.sads[r][part]))
        ctu.leaf_info.append((size, ox, oy, number, mask, units))


# record

def signed_field(value, width):
    return value & ((1 << width) - 1)


def record_beats(picture, ctu):
    header = picture.ctx & 0xFF
    header |= (picture.qp & 0x3F) << 16
    header |= len(ctu.leaves) << 24
    header |= (picture.poc & 0xFFFFFFFF) << 32
    header |= ctu.index << 64
    header |= ctu.cx << 80
    header |= ctu.cy << 88
    header |= ctu.searched[0] << 96
    header |= ctu.searched[1] << 97
    header |= int(picture.colmv_use) << 98
    header |= (picture.epoch & EPOCH_MASK) << 112
    header |= signed_field(ctu.anchor[0][0], 10) << 128
    header |= signed_field(ctu.anchor[0][1], 10) << 138
    header |= signed_field(ctu.anchor[1][0], 10) << 148
    header |= signed_field(ctu.anchor[1][1], 10) << 158
    header |= ctu.spatial[0] << 168
    beats = [header]
    for size, ox, oy, number, mask, units in ctu.leaf_info:
        beat = (ox // 8) | ((oy // 8) << 3) | (SIZE_CODE[size] << 6)
        beat |= ctu.spatial[number] << 8
        homogeneous, skip, early = ctu.temporal[number]
        beat |= homogeneous << 10 | skip << 11 | early << 12
        beat |= mask << 13
        for k, mode in enumerate(ctu.intra[number]):
            beat |= mode << (16 + 6 * k)
        for u, (r, v, sad) in enumerate(units):
            field = r | signed_field(v[0], 10) << 1 | signed_field(v[1], 10) << 11 | sad << 21
            beat |= field << (40 + 43 * u)
        beats.append(beat)
    return beats


def beat_bytes(value):
    return value.to_bytes(32, "little")


# picture

class Picture:
    pass


def run_picture(job, refs, colmv_fields):
    picture = Picture()
    cfg = job["cfg"]
    picture.geometry = Geometry(cfg["width"], cfg["height"])
    picture.source = job["source"]
    picture.ctx = job["ctx"]
    picture.poc = job["poc"]
    picture.epoch = job["epoch"]
    picture.qp = job["qp"]
    row = job["qp_row"]
    picture.thr_homogeneous, picture.thr_flat, picture.lam = row
    picture.rx, picture.ry = cfg["range_x"], cfg["range_y"]
    picture.crx, picture.cry = picture.rx // 4, picture.ry // 4
    picture.thr_h, picture.thr_v = cfg["thr_h"], cfg["thr_v"]
    picture.ref_use = job["ref_use"]
    picture.colmv_use = job["colmv_use"]
    picture.refs = refs
    picture.colmv = colmv_fields
    results = {}
    for index in range(picture.geometry.count):
        results[index] = run_ctu(picture, index, results)
    picture.results = [results[i] for i in range(picture.geometry.count)]
    picture.dec_plane = decimated_plane([c.tile for c in picture.results], picture.geometry)
    return picture


# job level

def cfg_valid(cfg, max_width, max_height):
    return (cfg["width"] % 8 == 0 and cfg["height"] % 8 == 0 and
            64 <= cfg["width"] <= max_width and 64 <= cfg["height"] <= max_height and
            cfg["range_x"] % 4 == 0 and cfg["range_x"] <= 128 and
            cfg["range_y"] % 4 == 0 and cfg["range_y"] <= 64 and cfg["refs"] <= 2)


class Context:
    def __init__(self):
        self.edit = {"cfg": None, "table": {}}
        self.staged = None
        self.active = None
        self.next_epoch = 0
        self.geometry_key = None
        self.last_failed = False
        self.last_searched = False
        self.deferred = []
        self.rejected = 0
        # decimated plane, field and failure of the last two pictures dispatched
        self.ran = []


def depends_on_failed(ctx, ref_use, op, field_usable):
    """How a picture depends on a failed picture: "output" when a searched decimated reference is
    the output of its predecessor or of the picture dispatched before it and that picture failed,
    "field" when only the predecessor's co-located field ties it to the failure, else None.

    The field is used only when the predecessor had not failed by the dispatch, which timing
    decides, so a dependency on the field alone may or may not end the picture.
    """
    dependency = None
    for number, (dec_base, field_base, failed) in enumerate(ctx.ran):
        searched = any(ref_use[r] and op["ref_dec"][r] == dec_base for r in range(2))
        field = field_usable and number == len(ctx.ran) - 1 and op["colmv"] == field_base
        if (searched or field) and failed is None:
            raise ValueError(f"POC {op['poc']} reads the output of a picture that may or may not have failed")
        if failed and searched:
            return "output"
        if failed and field:
            dependency = "field"
    return dependency


def commit_epoch(next_epoch, active):
    """Epoch a commit takes. The active epoch is skipped, so the staged epoch never equals it."""
    if active is not None and next_epoch == active["epoch"]:
        return (next_epoch + 1) & EPOCH_MASK
    return next_epoch


def output_regions(out, count):
    return out, out + 2560 * count, out + 3072 * count


# Writes a case can fail, each named by its region of the output buffer.
WRITE_REGIONS = ("record", "field", "tile")


def write_range(out, count, ctu, region):
    """First byte and size of the write of one CTU to one region of the output buffer."""
    records, field_base, dec_base = output_regions(out, count)
    if region == "record":
        return records + 2560 * ctu, 2560
    if region == "field":
        return field_base + 512 * ctu, 512
    if region == "tile":
        return dec_base + 512 * ctu, 512
    raise ValueError(f"unknown write region {region}")


def exact_ranges(out, count, done):
    """First byte and size of each region's part that holds the model's values once `done` CTUs are done.

    After a write error every region of the failing CTU and of the CTUs after it is undefined,
    even where their own writes succeeded.
    """
    records, field_base, dec_base = output_regions(out, count)
    return [(records, 2560 * done), (field_base, 512 * done), (dec_base, 512 * done)]


def descriptor_malformed(op):
    used = [op["src"], op["out"]]
    for r in range(2):
        if op["flags"] >> r & 1:
            used += [op["ref"][r], op["ref_dec"][r]]
    if op["flags"] >> 2 & 1:
        used.append(op["colmv"])
    return op["qp"] > 51 or any(address & 0x1FF or address >> 40 for address in used)


# A picture that fails while it runs is modelled in full, so the CTUs it did finish can be
# compared. Where its CTUs done are known only to fall short of a bound n, the completion
# gives them as -n, and where they lie between two counts, as the pair (least, most).

# Reads a picture makes, each named as a case injects an error response on it.
WINDOW_READS = ("ref0_full", "ref1_full", "ref0_dec", "ref1_dec", "colmv")


def status_value(names):
    """Completion status of a set of status names: one code, or a tuple of codes where timing
    decides which event reaches the picture first."""
    codes = sorted({STATUS[name] for name in names})
    return codes[0] if len(codes) == 1 else tuple(codes)


def status_codes(value):
    """Codes a completion status allows, from a code, a tuple of codes or names joined by "|"."""
    if isinstance(value, str):
        return frozenset(STATUS[name] for name in value.split("|"))
    if isinstance(value, tuple):
        return frozenset(value)
    return frozenset([value])


def ctus_range(least, most):
    """CTUs done known to lie from least to most, as an exact count where the two meet."""
    return least if least == most else (least, most)


def ctus_exact(done):
    """An exact count of CTUs done, or None for a bound or a range."""
    return done if isinstance(done, int) and done >= 0 else None


def ctus_text(done):
    """CTUs done as the host script writes them: a count, "<n" or "least..most"."""
    if isinstance(done, tuple):
        return f"{done[0]}..{done[1]}"
    return str(done) if done >= 0 else f"<{-done}"


def status_text(value):
    """A completion status as the host script writes it."""
    return "|".join(str(code) for code in sorted(status_codes(value)))


def injected_outcome(op, ref_use, colmv_use, count, events=()):
    """Status and CTUs done of a picture that ran with injected error responses, or with other
    events (abort, failed dependency) that can reach it.

    The first event to reach a picture sets its status, so where several can, the status is a
    tuple of codes. Whatever the status, the CTUs done end before the earliest CTU with a failed
    write, and write responses of a picture return in order, so a write error alone leaves
    exactly the CTUs before that CTU done. A source read error at a later CTU changes nothing,
    because every CTU before the failed read had started and finishes. With any other event the
    earliest failing CTU may never start, so the count is only bounded by it, unless the case
    holds the other event back until the write error has reached the picture ("write_first").

    Without a write error any event can land after the last CTU has started, so the count is at
    most the CTU count. The CTU whose source read failed has started, so it finishes, and with
    "source_fault_late" the case holds that read back until the next CTU has started as well. An
    abort that the case holds until CTU "abort_after" has started leaves every CTU up to it done.
    """
    names = set(events)
    read = op.get("read_fault")
    if read is not None:
        if read not in WINDOW_READS:
            raise ValueError(f"unknown read fault {read}")
        made = colmv_use if read == "colmv" else ref_use[int(read[3])]
        if not made:
            raise ValueError(f"read fault on {read}, which the picture does not read")
        names.add("READ_ERROR")
    source = op.get("source_fault")
    if source is not None:
        if not 0 <= source < count:
            raise ValueError(f"source read fault on CTU {source} of a picture of {count} CTUs")
        names.add("READ_ERROR")
    faults = op.get("write_faults")
    first_write = None
    if faults:
        for ctu, region in faults:
            if not 0 <= ctu < count:
                raise ValueError(f"write fault on CTU {ctu} of a picture of {count} CTUs")
            if region not in WRITE_REGIONS:
                raise ValueError(f"unknown write region {region}")
        first_write = min(ctu for ctu, _ in faults)
        names.add("WRITE_ERROR")
    if not names:
        return None
    status = status_value(names)
    if first_write is not None:
        others = names - {"WRITE_ERROR"}
        if op.get("write_first"):
            return STATUS["WRITE_ERROR"], first_write
        if not others or (others == {"READ_ERROR"} and read is None and source > first_write):
            return status, first_write
        return status, -(first_write + 1)
    if names == {"READ_ERROR"} and read is None:
        # the source fetch takes up to three CTUs ahead of the first read of the oldest
        started = source + 2 if op.get("source_fault_late") else source + 1
        return status, ctus_range(min(started, count), min(source + 3, count))
    if names == {"ABORTED"} and op.get("abort_after") is not None:
        return status, ctus_range(op["abort_after"] + 1, count)
    return status, -(count + 1)


def run_jobs(operations, planes, fields=None, max_width=1920, max_height=1080, contexts=None):
    if contexts is None:
        contexts = {}
    outputs = {}
    beats = {}
    notify = []
    completions = []
    pictures = []
    pending = list(operations)
    while pending:
        op = pending.pop(0)
        kind = op["op"]
        ctx = contexts.setdefault(op["ctx"], Context())
        if kind == "submit" and op.get("deferred") and "bound_epoch" not in op:
            # fme_submit reads the epoch now, dispatch comes at the next dispatch step
            epoch = ctx.staged["epoch"] if ctx.staged is not None else ctx.active["epoch"]
            ctx.deferred.append(dict(op, bound_epoch=epoch))
            continue
        if kind == "dispatch":
            pending[0:0] = ctx.deferred
            ctx.deferred = []
            continue
        if kind == "cfg":
            ctx.edit["cfg"] = dict(op["cfg"])
        elif kind == "qp":
            ctx.edit["table"][op["qp"]] = tuple(op["row"])
        elif kind == "commit":
            # the second commit of a back-to-back pair lands while the first one's table copy runs
            if (op.get("during_copy") or ctx.edit["cfg"] is None
                    or not cfg_valid(ctx.edit["cfg"], max_width, max_height)):
                ctx.rejected += 1
                continue
            epoch = commit_epoch(ctx.next_epoch, ctx.active)
            ctx.staged = {"cfg": dict(ctx.edit["cfg"]), "table": dict(ctx.edit["table"]),
                          "epoch": epoch}
            ctx.next_epoch = (epoch + 1) & EPOCH_MASK
        elif kind == "submit":
            epoch = ctx.staged["epoch"] if ctx.staged is not None else ctx.active["epoch"]
            if op.get("epoch") is not None:
                epoch = op["epoch"]
            if op.get("bound_epoch") is not None:
                epoch = op["bound_epoch"]
            if op.get("descriptor_fault"):
                completions.append((op["ctx"], op["poc"], STATUS["DESC_READ"], 0))
                continue
            if descriptor_malformed(op):
                completions.append((op["ctx"], op["poc"], STATUS["DESC_ERROR"], 0))
                continue
            first = False
            if ctx.active is not None and epoch == ctx.active["epoch"]:
                bank = ctx.active
            elif ctx.staged is not None and epoch == ctx.staged["epoch"]:
                bank = ctx.staged
                key = (bank["cfg"]["width"], bank["cfg"]["height"], bank["cfg"]["refs"])
                if ctx.active is None or key != (ctx.active["cfg"]["width"], ctx.active["cfg"]["height"],
                                                 ctx.active["cfg"]["refs"]):
                    first = True
                ctx.active = bank
                ctx.staged = None
            else:
                completions.append((op["ctx"], op["poc"], STATUS["EPOCH_ERROR"], 0))
                continue
            cfg = bank["cfg"]
            geometry = Geometry(cfg["width"], cfg["height"])
            flags = op["flags"]
            ref_use = [int(bool(flags >> r & 1) and r < cfg["refs"] and not first) for r in range(2)]
            colmv_use = bool(flags >> 2 & 1) and not first and not ctx.last_failed and ctx.last_searched
            refs = [None, None]
            for r in range(2):
                if ref_use[r]:
                    luma = planes[op["ref"][r]]
                    dec_out = outputs[op["ref_dec"][r]]
                    refs[r] = Reference(luma, dec_out)
            colmv_fields = None
            if colmv_use:
                colmv_fields = outputs.get(("field", op["colmv"]))
                if colmv_fields is None:
                    colmv_fields = fields[op["colmv"]]
            job = {"cfg": cfg, "source": planes[op["src"]], "ctx": op["ctx"], "poc": op["poc"],
                   "epoch": epoch, "qp": op["qp"], "qp_row": bank["table"][op["qp"]],
                   "ref_use": ref_use, "colmv_use": colmv_use}
            picture = run_picture(job, refs, colmv_fields)
            picture.first_of_geometry = first
            picture.out = op["out"]
            pictures.append(picture)
            records, field_base, dec_base = output_regions(op["out"], geometry.count)
            events = set()
            if "ABORTED" in str(op.get("expect") or "").split("|"):
                events.add("ABORTED")
            field_usable = bool(flags >> 2 & 1) and not first and ctx.last_searched
            dependency = depends_on_failed(ctx, ref_use, op, field_usable)
            if dependency:
                events.add("DEPENDENCY")
            injected = injected_outcome(op, ref_use, colmv_use, geometry.count, events)
            status, done = injected if injected is not None else (STATUS["OK"], geometry.count)
            if dependency == "field" and status == STATUS["DEPENDENCY"]:
                status, done = (STATUS["OK"], STATUS["DEPENDENCY"]), -(geometry.count + 1)
            picture.status, picture.done = status, done
            # a picture cut short at an unknown CTU keeps every beat, and the testbench drops those past
            # the CTUs done of its completion
            picture.exact_ctus = done if ctus_exact(done) is not None else geometry.count
            for ctu in picture.results:
                field = motion_field_bytes(ctu.field)
                for k in range(16):
                    beats[field_base + 512 * ctu.index + 32 * k] = field[32 * k:32 * k + 32]
                tile = tile_bytes(ctu.tile)
                for k in range(16):
                    beats[dec_base + 512 * ctu.index + 32 * k] = tile[32 * k:32 * k + 32]
                for k, beat in enumerate(ctu.record):
                    beats[records + 2560 * ctu.index + 32 * k] = beat_bytes(beat)
                if ctu.index < picture.exact_ctus:
                    notify.append((op["ctx"], op["poc"], ctu.index))
            outputs[dec_base] = picture.dec_plane
            outputs[("field", field_base)] = [c.field for c in picture.results]
            completions.append((op["ctx"], op["poc"], status, done))
            codes = status_codes(status)
            failed = None if STATUS["OK"] in codes and len(codes) > 1 else status != STATUS["OK"]
            ctx.last_failed = failed is not False
            # A picture that the host's abort can end may never have been dispatched, unless the
            # case injects an error on its own transfers or holds the abort until it has started.
            faulted = any(op.get(key) is not None for key in ("read_fault", "source_fault", "write_faults"))
            if STATUS["ABORTED"] not in codes or faulted or op.get("dispatched"):
                ctx.ran = (ctx.ran + [(dec_base, field_base, failed)])[-2:]
            # a picture that searched nothing leaves a field of zero vectors, which the next one does not use
            ctx.last_searched = any(ref_use)
    return pictures, beats, notify, completions


# true displacement

def true_displacement_blocks(picture, shift):
    """Blocks that count towards the true-displacement share, each with whether it reports the shift."""
    blocks = []
    if not picture.ref_use[0]:
        return blocks
    width, height = picture.geometry.width, picture.geometry.height
    dx, dy = shift
    for ctu in picture.results:
        for b in range(64):
            bx, by = b % 8, b // 8
            x, y = ctu.x0 + 8 * bx, ctu.y0 + 8 * by
            if not ctu.inside_block[b] or ctu.spatial[NODE_BASE[8] + interleave(bx, by)] != TEXTURED:
                continue
            # a match that reaches past the reference edge meets repeated samples, so it is left out
            if x + dx < 0 or x + dx + 8 > width or y + dy < 0 or y + dy + 8 > height:
                continue
            blocks.append((ctu.index, b, tuple(ctu.field[0][b]) == (dx, dy)))
    return blocks


# brute-force check

def check_picture(picture, ctu_limit=None):
    geometry = picture.geometry
    width, height = geometry.width, geometry.height
    errors = []
    checked = 0
    for ctu in picture.results:
        cover = np.zeros((64, 64), dtype=np.int64)
        for size, ox, oy in ctu.leaves:
            cover[oy:oy + size, ox:ox + size] += 1
        inside = np.zeros((64, 64), dtype=np.int64)
        inside[:ctu.h, :ctu.w] = 1
        if not np.array_equal(cover, inside):
            errors.append(f"ctu {ctu.index}: quadtree does not cover the picture part once")

    for ctu in picture.results[:ctu_limit]:
        x0, y0 = ctu.x0, ctu.y0

        for r in range(2):
            if not ctu.searched[r]:
                if any(ctu.valid[r]):
                    errors.append(f"ctu {ctu.index} ref {r}: result without search")
                continue
            luma = picture.refs[r].luma
            positions = [tuple(int(c) for c in p) for p in ctu.positions[r]]
            anchor = ctu.anchor[r]
            vx = np.array([v[0] for v in positions])[:, None, None]
            vy = np.array([v[1] for v in positions])[:, None, None]
            for part, (px, py, pw, ph) in enumerate(PARTS):
                xs = np.arange(x0 + px, min(x0 + px + pw, width))
                ys = np.arange(y0 + py, min(y0 + py + ph, height))
                if len(xs) == 0 or len(ys) == 0:
                    if ctu.valid[r][part]:
                        errors.append(f"ctu {ctu.index} ref {r} part {part}: valid outside")
                    continue
                current = picture.source[np.ix_(ys, xs)].astype(np.int64)
                rows = np.clip(ys[None, :, None] + vy, 0, height - 1)
                cols = np.clip(xs[None, None, :] + vx, 0, width - 1)
                sads = np.abs(current[None] - luma[rows, cols]).sum(axis=(1, 2))
                best = min((int(sad),) + tie_key(v, anchor) + (v,) for sad, v in zip(sads, positions))
                got = (ctu.vectors[r][part], ctu.sads[r][part])
                if not ctu.valid[r][part] or got != (best[-1], best[0]):
                    errors.append(f"ctu {ctu.index} ref {r} part {part}: model {got} brute {(best[-1], best[0])}")
                checked += 1
    return checked, errors
