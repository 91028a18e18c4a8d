import math
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fme_model as model


def mode_of(gx, gy):
    modes, magnitude = model.gradient_modes(np.array([gx]), np.array([gy]))
    return int(modes[0])


# gradient binning

BINNING = [
    (0, 40, 10),
    (0, -40, 10),
    (40, 0, 26),
    (-40, 0, 26),
    (40, 40, 2),
    (-40, 40, 18),
    (40, -40, 18),
    (1, 32, 10),
    (2, 32, 9),
    (1, -32, 11),
    (32, 1, 26),
    (-32, 1, 25),
    (32, 2, 27),
]


def test_binning():
    for gx, gy, mode in BINNING:
        assert mode_of(gx, gy) == mode, (gx, gy)


def test_sobel_replicates_ctu_border():
    source = np.zeros((64, 64), dtype=np.int64)
    source[:, 32:] = 100
    gx, gy = model.sobel(source)
    assert gx[0, 31] == 400 and gx[63, 32] == 400
    assert gy.max() == 0 and gy.min() == 0
    assert gx[10, 0] == 0 and gx[10, 63] == 0


def test_histogram_of_vertical_edge():
    source = np.zeros((64, 64), dtype=np.int64)
    source[:, 32:] = 100
    hist = model.histograms(source)
    assert hist[0][26] == 2 * 64 * 400
    assert hist[0].sum() == hist[0][26]
    assert hist[1][26] == 32 * 400 and hist[2][26] == 32 * 400
    assert hist[5].sum() == 0


# intra shortlist

def hist_with(values):
    hist = np.zeros(35, dtype=np.int64)
    for mode, value in values.items():
        hist[mode] = value
    return hist


def test_shortlist_directional_wraps_at_mode_2():
    hist = hist_with({2: 10, 34: 5, 3: 5})
    assert model.intra_shortlist(hist, model.TEXTURED) == (2, 34, 3, 0)


def test_shortlist_directional_wraps_at_mode_34():
    hist = hist_with({34: 10, 2: 6, 20: 12})
    assert model.intra_shortlist(hist, model.TEXTURED) == (0, 1, 20, 34)
    hist = hist_with({34: 10, 2: 6, 20: 16})
    assert model.intra_shortlist(hist, model.TEXTURED) == (20, 19, 21, 0)
    hist = hist_with({34: 10, 2: 6, 33: 1, 20: 9})
    assert model.intra_shortlist(hist, model.TEXTURED) == (34, 33, 2, 0)


def test_shortlist_ties_go_to_lower_mode():
    hist = hist_with({7: 10, 5: 10, 20: 9, 10: 9, 30: 9})
    assert model.intra_shortlist(hist, model.TEXTURED) == (0, 1, 5, 7)
    hist = hist_with({2: 10, 20: 9, 10: 9, 30: 9})
    assert model.intra_shortlist(hist, model.TEXTURED) == (0, 1, 2, 10)


def test_shortlist_defaults():
    assert model.intra_shortlist(hist_with({}), model.TEXTURED) == (0, 1, 10, 26)
    busy = hist_with({5: 100})
    assert model.intra_shortlist(busy, model.FLAT) == (0, 1, 10, 26)
    assert model.intra_shortlist(busy, model.HOMOGENEOUS) == (0, 1, 10, 26)


# spatial classes

def test_spatial_class_at_equality():
    source = np.zeros((64, 64), dtype=np.int64)
    source[0:4, 0:8] = 1
    # node 21 has S = 32, Q = 32, so A = 32^2 * 65536 = 32768 * 8^2 * 32 = B(32768)
    assert model.spatial_classes(source, 0, 32768)[21] == model.FLAT
    assert model.spatial_classes(source, 32768, 32769)[21] == model.HOMOGENEOUS
    assert model.spatial_classes(source, 32769, 32770)[21] == model.TEXTURED


def test_zero_node_is_flat_and_flat_test_comes_first():
    source = np.zeros((64, 64), dtype=np.int64)
    assert set(model.spatial_classes(source, 65535, 65535)) == {model.FLAT}
    source[0:4, 0:8] = 1
    assert model.spatial_classes(source, 40000, 32768)[21] == model.FLAT


# tie-break

def test_tie_rank_order():
    positions = np.array([(1, 0), (0, 1), (-1, 0), (0, -1), (2, 1), (0, 0)])
    rank = model.tie_rank(positions, (0, 0))
    order = [tuple(positions[i]) for i in np.argsort(rank)]
    assert order == [(0, 0), (0, -1), (-1, 0), (1, 0), (0, 1), (2, 1)]
    rank = model.tie_rank(positions, (2, 1))
    assert tuple(positions[int(np.argmin(rank))]) == (2, 1)


def test_tie_break_prefers_smaller_norm_then_vy_then_vx():
    positions = np.array([(3, 0), (1, 2), (2, -1), (2, 1)])
    rank = model.tie_rank(positions, (2, 0))
    order = [tuple(positions[i]) for i in np.argsort(rank)]
    assert order == [(2, -1), (3, 0), (2, 1), (1, 2)]


def test_coarse_search_on_flat_plane_picks_anchor():
    tile = np.full((16, 16), 5, dtype=np.int64)
    reference = model.Reference(np.full((128, 128), 80), np.full((32, 32), 5))
    assert model.coarse_search(tile, reference, 64, 64, 64, 64, 8, 4, (9, -7))[0] == (2, -2)
    assert model.coarse_search(tile, reference, 64, 64, 64, 64, 8, 4, (0, 0))[0] == (0, 0)
    assert model.coarse_search(tile, reference, 64, 64, 64, 64, 1, 1, (-40, 40))[0] == (-1, 1)


# coarse search against the specification
#
# spec_coarse is written from the Algorithm specification (Motion search: Coarse search, Tie-break,
# Anchor) alone, one candidate at a time, and shares no code with the model's vectorised search.

def spec_weight(n, whole):
    if whole:
        return (1 << 20) // (16 * n)
    return (1 << 20) // (16 * n - (math.isqrt(1024 * n - 1) + 1))


def spec_activity(tile_rows, rows, cols):
    activity = [[0] * cols for _ in range(rows)]
    for i in range(rows):
        for j in range(cols):
            right = abs(tile_rows[i][j] - tile_rows[i][j + 1]) if j + 1 <= cols - 1 else 0
            down = abs(tile_rows[i][j] - tile_rows[i + 1][j]) if i + 1 <= rows - 1 else 0
            activity[i][j] = right + down
    return activity


def spec_coarse(tile, dec, x0, y0, w, h, crx, cry, anchor, gate=True):
    """The coarse best, the alternate and, for each candidate, (n, SAD, An, eligible, L, score); without
    the gate the activity test is left out, to tell where it decides."""
    rows, cols = h // 4, w // 4
    total = rows * cols
    plane_rows, plane_cols = len(dec), len(dec[0])
    d = [[int(tile[i][j]) for j in range(cols)] for i in range(rows)]
    g = [[int(s) for s in row] for row in dec]
    activity = spec_activity(d, rows, cols)
    act_all = sum(sum(row) for row in activity)
    u0, v0 = x0 // 4, y0 // 4
    ax, ay = anchor[0] >> 2, anchor[1] >> 2
    table = {}
    best = {True: None, False: None}
    for dy in range(-cry, cry + 1):
        for dx in range(-crx, crx + 1):
            r0 = max(0, -(v0 + dy))
            r1 = min(rows, plane_rows - v0 - dy)
            c0 = max(0, -(u0 + dx))
            c1 = min(cols, plane_cols - u0 - dx)
            n = max(0, r1 - r0) * max(0, c1 - c0)
            # the bounds are those of the samples that meet the plane
            counted_rows = [i for i in range(rows) if 0 <= v0 + i + dy < plane_rows]
            counted_cols = [j for j in range(cols) if 0 <= u0 + j + dx < plane_cols]
            assert n == len(counted_rows) * len(counted_cols)
            if n:
                assert counted_rows == list(range(r0, r1)) and counted_cols == list(range(c0, c1))
            sad = 0
            act_counted = 0
            for i in range(r0, r1):
                g_row = g[v0 + i + dy]
                d_row = d[i]
                a_row = activity[i]
                for j in range(c0, c1):
                    sad += abs(d_row[j] - g_row[u0 + j + dx])
                    act_counted += a_row[j]
            whole = n == total
            active = 4 * total * act_counted >= 3 * n * act_all or not gate
            eligible = whole or (n >= 16 and 8 * n >= total and active)
            weight = spec_weight(n, whole) if eligible else None
            score = sad * weight if eligible else None
            table[(dx, dy)] = (n, sad, act_counted, eligible, weight, score)
            if eligible:
                key = (score, abs(dx - ax) + abs(dy - ay), abs(dx) + abs(dy), dy, dx)
                if best[whole] is None or key < best[whole]:
                    best[whole] = key
    # the kind of the best decides which kind gives the alternate
    kinds = sorted((key, whole) for whole, key in best.items() if key is not None)
    winner = kinds[0][0]
    alternate = (kinds[1][0][4], kinds[1][0][3]) if len(kinds) == 2 else None
    return SimpleNamespace(best=(winner[4], winner[3]), alternate=alternate, best_whole=kinds[0][1],
                           table=table, activity=act_all, total=total)


def check_coarse(tile, reference, x0, y0, w, h, crx, cry, anchor):
    spec = spec_coarse(tile, reference.dec, x0, y0, w, h, crx, cry, anchor)
    got, alternate = model.coarse_search(tile, reference, x0, y0, w, h, crx, cry, anchor)
    assert got == spec.best, ((x0, y0, w, h, crx, cry, anchor), got, spec.best, spec.table[spec.best],
                              spec.table.get(tuple(got)))
    assert alternate == spec.alternate, ((x0, y0, w, h, crx, cry, anchor), alternate, spec.alternate)
    return spec


def random_reference(rng, width, height, top=1024):
    luma = rng.integers(0, 1024, size=(height, width))
    return model.Reference(luma, rng.integers(0, top, size=(height // 4, width // 4)))


COARSE_RANGES = [(1, 1), (32, 16), (2, 4), (8, 4), (0, 0), (5, 13), (32, 1), (0, 3), (16, 16), (3, 0)]
COARSE_ANCHORS = [(0, 0), (-512, -512), (511, 511), (-512, 511), (-5, -3), (7, -1), (300, -200), (-3, 6)]


def test_coarse_matches_spec_on_every_ctu():
    """Every CTU of small pictures, each edge and corner, whole and partial, with random content."""
    rng = np.random.default_rng(2024)
    turn = 0
    for width, height in ((64, 64), (72, 64), (72, 72), (200, 136), (176, 120), (128, 96), (64, 200)):
        geometry = model.Geometry(width, height)
        for index in range(geometry.count):
            cx, cy, x0, y0, w, h = geometry.ctu(index)
            # small amplitudes make many scores equal, so that the tie-break decides
            for top in (1024, 3, 2, 1024, 16, 2):
                crx, cry = COARSE_RANGES[turn % len(COARSE_RANGES)]
                anchor = COARSE_ANCHORS[turn % len(COARSE_ANCHORS)]
                turn += 1
                reference = random_reference(rng, width, height, top)
                # samples of the tile outside the picture are junk that must not count
                tile = rng.integers(0, top, size=(16, 16))
                check_coarse(tile, reference, x0, y0, w, h, crx, cry, anchor)


def test_coarse_matches_spec_on_displaced_content():
    """Tiles cut from an extended plane at a displacement, so that one candidate matches its counted samples."""
    rng = np.random.default_rng(77)
    hits = 0
    runs = 0
    for width, height in ((64, 64), (72, 72), (200, 136), (96, 64)):
        geometry = model.Geometry(width, height)
        for index in range(geometry.count):
            cx, cy, x0, y0, w, h = geometry.ctu(index)
            crx, cry = [(8, 4), (32, 16), (4, 8), (13, 3)][index % 4]
            ty, tx = int(rng.integers(-cry, cry + 1)), int(rng.integers(-crx, crx + 1))
            wd, hd = width // 4, height // 4
            extended = rng.integers(0, 1024, size=(hd + 64, wd + 96))
            dec = extended[32:32 + hd, 48:48 + wd]
            tile = extended[32 + y0 // 4 + ty:32 + y0 // 4 + ty + 16, 48 + x0 // 4 + tx:48 + x0 // 4 + tx + 16]
            reference = model.Reference(rng.integers(0, 1024, size=(height, width)), dec)
            anchor = (int(rng.integers(-512, 512)), int(rng.integers(-512, 512)))
            spec = check_coarse(tile, reference, x0, y0, w, h, crx, cry, anchor)
            runs += 1
            hits += spec.table[(tx, ty)][3] and spec.best == (tx, ty)
    # most displacements are found, the rest are partial candidates that are not eligible
    assert hits >= runs // 2, (hits, runs)


def test_coarse_matches_spec_on_full_ranges():
    rng = np.random.default_rng(5)
    reference = random_reference(rng, 384, 256)
    geometry = model.Geometry(384, 256)
    for index in (0, 3, 5, 8, 11):
        cx, cy, x0, y0, w, h = geometry.ctu(index)
        for crx, cry in ((1, 1), (32, 16), (32, 0), (0, 16)):
            tile = rng.integers(0, 1024, size=(16, 16))
            check_coarse(tile, reference, x0, y0, w, h, crx, cry, (int(rng.integers(-512, 512)), -4))


def matching_reference(rng, width, height, tile, x0, y0, dx, dy, rows, cols):
    """A random reference whose decimated plane repeats the tile rows and columns given at (dx, dy)."""
    dec = rng.integers(0, 1024, size=(height // 4, width // 4))
    for i in rows:
        for j in cols:
            dec[y0 // 4 + i + dy, x0 // 4 + j + dx] = tile[i, j]
    return model.Reference(rng.integers(0, 1024, size=(height, width)), dec)


def test_coarse_eligibility_at_16_counted_samples():
    # CTU (1, 1) of 104x104 is 40x40, T = 100; (6, 6) counts a 4x4 corner, (5, 7) a 3x5 one
    rng = np.random.default_rng(16)
    for (dx, dy), n, wins in (((6, 6), 16, True), ((5, 7), 15, False), ((8, 2), 16, True), ((7, 5), 15, False)):
        tile = rng.integers(0, 1024, size=(16, 16))
        reference = matching_reference(rng, 104, 104, tile, 64, 64, dx, dy, range(10 - dy), range(10 - dx))
        spec = check_coarse(tile, reference, 64, 64, 40, 40, 8, 8, (0, 0))
        counted, sad, act_counted, eligible, _, _ = spec.table[(dx, dy)]
        assert (counted, sad, spec.total) == (n, 0, 100)
        assert 4 * spec.total * act_counted >= 3 * counted * spec.activity
        assert eligible == wins and (spec.best == (dx, dy)) == wins, spec.best


def test_coarse_eligibility_at_8n_equal_to_t():
    # a whole CTU, T = 256: (0, -14) counts two rows, n = 32 and 8 n = T; (-1, -14) counts 30
    rng = np.random.default_rng(8)
    for (dx, dy), n, wins in (((0, -14), 32, True), ((-1, -14), 30, False), ((14, 0), 32, True),
                              ((-14, 1), 30, False)):
        tile = rng.integers(0, 64, size=(16, 16))
        # the counted part carries more activity than the rest, so that the gate passes
        rows = range(max(0, -dy), min(16, 16 - dy))
        cols = range(max(0, -dx), min(16, 16 - dx))
        tile[np.ix_(rows, cols)] = rng.integers(0, 1024, size=(len(rows), len(cols)))
        reference = matching_reference(rng, 64, 64, tile, 0, 0, dx, dy, rows, cols)
        spec = check_coarse(tile, reference, 0, 0, 64, 64, 16, 16, (0, 0))
        counted, sad, act_counted, eligible, _, _ = spec.table[(dx, dy)]
        assert (counted, sad) == (n, 0) and (8 * counted >= spec.total) == wins
        assert 4 * spec.total * act_counted >= 3 * counted * spec.activity
        assert eligible == wins and (spec.best == (dx, dy)) == wins, spec.best


def test_coarse_eligibility_of_a_32_wide_ctu():
    # CTU (1, 0) of 96x64 is 32x64, T = 128: (7, 0) counts one column, n = 16 and 8 n = T
    rng = np.random.default_rng(32)
    for (dx, dy), n, wins in (((7, 0), 16, True), ((7, 1), 15, False), ((7, -1), 15, False), ((6, 8), 16, True)):
        tile = rng.integers(0, 64, size=(16, 16))
        rows = range(max(0, -dy), min(16, 16 - dy))
        cols = range(0, min(8, 8 - dx))
        tile[np.ix_(rows, cols)] = rng.integers(0, 1024, size=(len(rows), len(cols)))
        reference = matching_reference(rng, 96, 64, tile, 64, 0, dx, dy, rows, cols)
        spec = check_coarse(tile, reference, 64, 0, 32, 64, 8, 8, (-8, 0))
        counted, sad, act_counted, eligible, _, _ = spec.table[(dx, dy)]
        assert (counted, sad, spec.total) == (n, 0, 128)
        assert eligible == wins and (spec.best == (dx, dy)) == wins, spec.best


def spike_tile(spikes):
    tile = np.zeros((16, 16), dtype=np.int64)
    for (i, j), value in spikes.items():
        tile[i, j] = value
    return tile


def test_coarse_activity_gate_at_equality():
    # (0, -8) counts rows 8 to 15, n = 128 of T = 256, so the gate is 8 An >= 3 A. An interior spike
    # of value s adds 4 s of activity, to its own row and the row above, one on the top or bottom row
    # 3 s, and a corner spike of 1 adds 2.
    # Mirrored top to bottom, (0, 8) counts rows 0 to 7 with the same activities.
    counted = {(9, 4): 30, (12, 7): 40, (14, 11): 50}
    rest = {(2, 5): 35, (3, 9): 45, (5, 6): 55, (6, 10): 65}
    cases = [({}, 1280, True),                       # 8 * 480 = 3 * 1280
             ({(6, 10): 66}, 1284, False),           # one more, not eligible
             ({(6, 10): 64}, 1276, True),            # one less, eligible
             ({(0, 15): 1}, 1282, False),            # 8 * 480 = 3 * 1282 - 6
             ({(2, 5): 0, (0, 5): 47}, 1281, False)]  # an edge spike adds 3 s: 8 * 480 = 3 * 1281 - 3
    rng = np.random.default_rng(3)
    for dy in (-8, 8):
        for change, act_all, wins in cases:
            spikes = {**counted, **rest, **change}
            if dy > 0:
                spikes = {(15 - i, j): value for (i, j), value in spikes.items()}
            tile = spike_tile(spikes)
            dec = rng.integers(1, 1024, size=(16, 16))
            if dy < 0:
                dec[0:8, :] = tile[8:16, :]
            else:
                dec[8:16, :] = tile[0:8, :]
            reference = model.Reference(rng.integers(0, 1024, size=(64, 64)), dec)
            spec = check_coarse(tile, reference, 0, 0, 64, 64, 2, 8, (0, 0))
            n, sad, act_counted, eligible, _, _ = spec.table[(0, dy)]
            assert (n, sad, act_counted, spec.activity) == (128, 0, 4 * 120, act_all)
            assert eligible == wins and (spec.best == (0, dy)) == wins, (dy, spec.best)
            # no other candidate matches exactly
            assert [v for v, e in spec.table.items() if e[1] == 0 and e[0]] == [(0, dy)]


def test_coarse_activity_gate_decides():
    """Tiles busy on one side and nearly flat on the other, over a nearly flat reference, so that partial
    candidates counting the flat side match best and the gate rules on them, with busy junk outside."""
    rng = np.random.default_rng(34)
    decided = 0
    runs = 0
    for width, height in ((200, 136), (176, 120), (64, 64), (72, 72), (96, 64)):
        geometry = model.Geometry(width, height)
        for index in range(geometry.count):
            cx, cy, x0, y0, w, h = geometry.ctu(index)
            rows, cols = h // 4, w // 4
            for side in range(4):
                tile = rng.integers(0, 1024, size=(16, 16))
                tile[:rows, :cols] = 500 + rng.integers(-1, 2, size=(rows, cols))
                busy = int(rng.integers(1, max(2, (cols if side < 2 else rows) // 2 + 1)))
                part = [np.s_[:rows, :busy], np.s_[:rows, cols - busy:cols],
                        np.s_[:busy, :cols], np.s_[rows - busy:rows, :cols]][side]
                tile[part] = rng.integers(0, 1024, size=tile[part].shape)
                dec = 500 + rng.integers(-2, 3, size=(height // 4, width // 4))
                reference = model.Reference(np.zeros((height, width)), dec)
                crx, cry = [(8, 8), (32, 16), (4, 12), (16, 4)][(index + side) % 4]
                anchor = COARSE_ANCHORS[(index + side) % len(COARSE_ANCHORS)]
                spec = check_coarse(tile, reference, x0, y0, w, h, crx, cry, anchor)
                runs += 1
                decided += spec.best != spec_coarse(tile, dec, x0, y0, w, h, crx, cry, anchor, gate=False).best
    assert decided >= runs // 2, (decided, runs)


def test_coarse_score_decides_before_the_tie_break():
    # A flat tile over a reference high everywhere except two low corners: (8, 8) counts the bottom-right
    # 8x8 corner, n = 64 and L = 1365, and (-8, -9) the top-left 7 rows by 8 columns, n = 56 and L = 1598.
    # One sample in each corner sets the two SADs so that the scores differ by 1, and the anchor sits
    # on the loser, dozens of ranks ahead of the winner.
    tile = np.zeros((16, 16), dtype=np.int64)
    for a, b, winner, loser in ((775, 662, (8, 8), (-8, -9)), (823, 703, (-8, -9), (8, 8))):
        dec = np.full((16, 16), 1000)
        dec[8:16, 8:16] = 0
        dec[0:7, 0:8] = 0
        dec[15, 15], dec[0, 0] = a, b
        reference = model.Reference(np.zeros((64, 64)), dec)
        spec = check_coarse(tile, reference, 0, 0, 64, 64, 12, 12, (4 * loser[0], 4 * loser[1]))
        assert spec.table[winner][5] + 1 == spec.table[loser][5] and spec.best == winner


def test_coarse_flat_tile():
    # A = 0, so every partial candidate with n >= 16 and 8 n >= T passes the gate
    rng = np.random.default_rng(0)
    tile = np.full((16, 16), 517)
    flat = model.Reference(np.full((64, 64), 300), np.full((16, 16), 517))
    # all scores are 0: the candidate nearest the anchor (-128, 127) with n >= 32 is (-12, 8)
    assert check_coarse(tile, flat, 0, 0, 64, 64, 32, 16, (-512, 511)).best == (-12, 8)
    # towards (127, -128) the same distance is reached by (8, -12) to (12, -8), and the smallest vy wins
    assert check_coarse(tile, flat, 0, 0, 64, 64, 32, 16, (511, -512)).best == (8, -12)
    # decimated anchors round down: (-5, -3) is (-2, -1)
    assert check_coarse(tile, flat, 0, 0, 64, 64, 4, 4, (-5, -3)).best == (-2, -1)
    assert check_coarse(tile, flat, 0, 0, 64, 64, 4, 4, (-4, -1)).best == (-1, -1)
    for width, height in ((64, 64), (72, 72), (200, 136)):
        geometry = model.Geometry(width, height)
        for index in range(geometry.count):
            cx, cy, x0, y0, w, h = geometry.ctu(index)
            crx, cry = COARSE_RANGES[index % len(COARSE_RANGES)]
            anchor = COARSE_ANCHORS[index % len(COARSE_ANCHORS)]
            value = int(rng.integers(0, 1024))
            tile = rng.integers(0, 1024, size=(16, 16))
            tile[:h // 4, :w // 4] = value
            reference = random_reference(rng, width, height)
            spec = check_coarse(tile, reference, x0, y0, w, h, crx, cry, anchor)
            assert spec.activity == 0
            # a reference flat at another level makes every SAD proportional to n
            flat = model.Reference(np.zeros((height, width)), np.full((height // 4, width // 4), value ^ 1))
            check_coarse(tile, flat, x0, y0, w, h, crx, cry, anchor)


def test_coarse_weight_and_score_widths():
    sizes = [rows * cols for rows in range(2, 17, 2) for cols in range(2, 17, 2)]
    largest_weight = max([spec_weight(t, True) for t in sizes] + [spec_weight(n, False) for n in range(16, 256)])
    assert largest_weight == 16384 and largest_weight < 1 << 15
    # a decimated sample is at most (16 * 1023 + 8) >> 4 = 1023
    scores = [1023 * t * spec_weight(t, True) for t in sizes]
    scores += [1023 * n * spec_weight(n, False) for n in range(16, 256)]
    assert max(scores) == 1023 * 16 * 8192 and max(scores) < 1 << 27
    # the divisor of a partial weight is 16 n - ceil(32 sqrt(n))
    for n in range(16, 256):
        assert (1 << 20) // (16 * n - math.ceil(32 * math.sqrt(n) - 1e-9)) == spec_weight(n, False)
    for t in sizes:
        assert model.COARSE_WEIGHT_WHOLE[t] == spec_weight(t, True)
    for n in range(16, 256):
        assert model.COARSE_WEIGHT_PARTIAL[n] == spec_weight(n, False)


def spec_tile(plane, x0, y0):
    height, width = plane.shape
    tile = np.zeros((16, 16), dtype=np.int64)
    for i in range(16):
        for j in range(16):
            total = 0
            for a in range(4):
                for b in range(4):
                    total += int(plane[min(y0 + 4 * i + a, height - 1), min(x0 + 4 * j + b, width - 1)])
            tile[i, j] = (total + 8) >> 4
    return tile


def test_coarse_of_a_picture_follows_the_anchor_rule():
    rng = np.random.default_rng(11)
    for width, height, rx, ry, colmv_use in ((136, 72, 128, 64, True), (72, 136, 12, 20, False),
                                             (200, 72, 32, 16, True)):
        geometry = model.Geometry(width, height)
        source = rng.integers(0, 1024, size=(height, width))
        luma = [rng.integers(0, 1024, size=(height, width)) for _ in range(2)]
        refs = [model.Reference(luma[r], rng.integers(0, 1024, size=(height // 4, width // 4))) for r in range(2)]
        colmv = [[[tuple(int(c) for c in rng.integers(-512, 512, size=2)) for _ in range(64)] for _ in range(2)]
                 for _ in range(geometry.count)]
        cfg = {"width": width, "height": height, "refs": 2, "range_x": rx, "range_y": ry, "thr_h": 4, "thr_v": 1}
        job = {"cfg": cfg, "source": source, "ctx": 0, "poc": 1, "epoch": 0, "qp": 30,
               "qp_row": (65470, 65523, 480), "ref_use": [1, 1], "colmv_use": colmv_use}
        picture = model.run_picture(job, refs, colmv)
        for ctu in picture.results:
            cx, cy, x0, y0, w, h = geometry.ctu(ctu.index)
            tile = spec_tile(source, x0, y0)
            for r in range(2):
                if cx > 0:
                    anchor = picture.results[ctu.index - 1].vectors[r][0]
                elif cy > 0:
                    anchor = picture.results[ctu.index - 1].vectors[r][0]
                elif colmv_use:
                    anchor = colmv[ctu.index][r][(w // 2) // 8 + 8 * ((h // 2) // 8)]
                else:
                    anchor = (0, 0)
                assert tuple(ctu.anchor[r]) == tuple(anchor), (ctu.index, r)
                spec = spec_coarse(tile, refs[r].dec, x0, y0, w, h, rx // 4, ry // 4, anchor)
                assert tuple(ctu.coarse[r]) == spec.best, (width, height, ctu.index, r, ctu.coarse[r], spec.best)
                assert ctu.alternate[r] == spec.alternate, (width, height, ctu.index, r, ctu.alternate[r])


# coarse alternate

def planted_corners(rng, whole_noise, partial_noise):
    """CTU 0 of 128x128 with range 8: the tile is planted whole at (8, 8) and, on its bottom-right
    quarter, partial at (-8, -8), the two plants apart in the plane, each raised on a few samples."""
    tile = rng.integers(0, 1024, size=(16, 16))
    dec = rng.integers(0, 1024, size=(32, 32))
    dec[8:24, 8:24] = tile
    dec[0:8, 0:8] = tile[8:16, 8:16]
    dec[8 + 3, 8 + 5] += whole_noise
    dec[2, 6] += partial_noise
    return tile, model.Reference(np.zeros((128, 128)), dec)


def test_coarse_alternate_of_a_whole_best():
    rng = np.random.default_rng(41)
    tile, reference = planted_corners(rng, 0, 3)
    spec = check_coarse(tile, reference, 0, 0, 64, 64, 8, 8, (0, 0))
    assert spec.best == (8, 8) and spec.best_whole
    n, sad, _, eligible, _, _ = spec.table[(-8, -8)]
    assert spec.alternate == (-8, -8) and (n, sad, eligible) == (64, 3, True)
    # the alternate is taken whatever the anchor, since every other partial candidate scores more
    assert check_coarse(tile, reference, 0, 0, 64, 64, 8, 8, (32, 32)).alternate == (-8, -8)


def test_coarse_alternate_of_a_partial_best():
    rng = np.random.default_rng(42)
    tile, reference = planted_corners(rng, 2, 0)
    spec = check_coarse(tile, reference, 0, 0, 64, 64, 8, 8, (0, 0))
    assert spec.best == (-8, -8) and not spec.best_whole
    assert spec.alternate == (8, 8) and spec.table[(8, 8)][:2] == (256, 2)


def test_coarse_without_eligible_partial():
    rng = np.random.default_rng(43)
    # inside the plane at every candidate: no partial candidate at all
    reference = random_reference(rng, 192, 192)
    tile = rng.integers(0, 1024, size=(16, 16))
    spec = check_coarse(tile, reference, 64, 64, 64, 64, 4, 4, (0, 0))
    assert spec.alternate is None and all(entry[0] == 256 for entry in spec.table.values())
    assert model.coarse_search(tile, reference, 0, 0, 64, 64, 0, 0, (0, 0)) == ((0, 0), None)
    # activity in column 0 alone, which (-1, 0) leaves out, so the gate rules out the one partial candidate
    tile = np.full((16, 16), 300)
    tile[:, 0] = rng.integers(0, 1024, size=16)
    reference = random_reference(rng, 128, 128)
    spec = check_coarse(tile, reference, 0, 0, 64, 64, 1, 0, (0, 0))
    assert spec.table[(-1, 0)][0] == 240 and not spec.table[(-1, 0)][3]
    assert spec.alternate is None and spec.best_whole


def moved_noise_picture(width, height, shift, seed, colmv_use, rx=32, ry=16):
    """Reference 0 is uniform noise and the source is cut from the same still at the shift, with the
    co-located field at (4, -4) on every block."""
    rng = np.random.default_rng(seed)
    still = rng.integers(0, 1024, size=(height + 64, width + 64))
    reference = still[32:32 + height, 32:32 + width]
    source = still[32 + shift[1]:32 + shift[1] + height, 32 + shift[0]:32 + shift[0] + width]
    geometry = model.Geometry(width, height)
    tiles = [model.decimate(model.clamped_source(reference, *geometry.ctu(i)[2:4])) for i in range(geometry.count)]
    refs = [model.Reference(reference, model.decimated_plane(tiles, geometry)), None]
    colmv = [[[(4, -4)] * 64, [(0, 0)] * 64] for _ in range(geometry.count)]
    cfg = {"width": width, "height": height, "refs": 1, "range_x": rx, "range_y": ry, "thr_h": 4, "thr_v": 1}
    job = {"cfg": cfg, "source": source, "ctx": 0, "poc": 1, "epoch": 0, "qp": 30,
           "qp_row": (65470, 65523, 480), "ref_use": [1, 0], "colmv_use": colmv_use}
    return model.run_picture(job, refs, colmv), source, refs


def test_alternate_finds_a_window_moved_up():
    # the true window of CTU 0 lies two and a half decimated rows above the plane, off the grid
    picture, source, refs = moved_noise_picture(128, 64, (2, -14), 1, False)
    ctu = picture.results[0]
    spec = spec_coarse(spec_tile(source, 0, 0), refs[0].dec, 0, 0, 64, 64, 8, 4, (0, 0))
    assert (tuple(ctu.coarse[0]), ctu.alternate[0]) == (spec.best, spec.alternate)
    # the refinement around the coarse best does not reach the true vector
    assert spec.best_whole and max(abs(4 * spec.best[0] - 2), abs(4 * spec.best[1] + 14)) > 3
    assert spec.table[spec.alternate][0] < 256
    assert ctu.predictors[0][1] == (4 * spec.alternate[0], 4 * spec.alternate[1])
    assert ctu.vectors[0][0] == (2, -14)


def test_fill_list_of_first_ctu_and_top_row():
    for colmv_use in (False, True):
        picture, _, _ = moved_noise_picture(192, 128, (6, -13), 2, colmv_use)
        results = picture.results
        for ctu in results:
            best = (4 * ctu.coarse[0][0], 4 * ctu.coarse[0][1])
            alternate = ctu.alternate[0]
            alternate = (4 * alternate[0], 4 * alternate[1]) if alternate is not None else None
            if ctu.index == 0:
                # first CTU of the picture: no neighbour, so the alternate is P1
                assert alternate is not None
                wanted = [best, alternate, (4, -4) if colmv_use else (0, 0)]
            elif ctu.index in (1, 2):
                # top row: A1 alone, then the alternate or (0, 0) without the field
                a1 = results[ctu.index - 1].vectors[0][105 + model.interleave(7, 7)]
                second = (4, -4) if colmv_use else (alternate if alternate is not None else (0, 0))
                wanted = [best, a1, second]
            else:
                continue
            deduplicated = []
            for p in wanted:
                if p not in deduplicated:
                    deduplicated.append(p)
            assert ctu.predictors[0] == deduplicated, (colmv_use, ctu.index, ctu.predictors[0], deduplicated)
        assert results[0].vectors[0][0] == (6, -13)


# predictors

def fake_ctu(marker):
    vectors = [(marker, 100 + z) for z in range(64)]
    return SimpleNamespace(vectors=[[(0, 0)] * 105 + vectors, [(0, 0)] * 169])


def test_neighbour_candidates():
    left, above, above_left, above_right = (fake_ctu(k) for k in (1, 2, 3, 4))
    a1 = (1, 100 + model.interleave(7, 6))
    b0 = (4, 100 + model.interleave(0, 7))
    b1 = (2, 100 + model.interleave(7, 7))
    b2 = (3, 100 + model.interleave(7, 7))
    assert model.neighbour_candidates((left, above, above_left, above_right), 0, 64, 56) == [a1, b0, b1, b2]
    assert model.neighbour_candidates((None, above, None, above_right), 0, 64, 64) == [None, b0, b1, None]
    narrow = model.neighbour_candidates((None, above, None, None), 0, 24, 64)
    assert narrow == [None, None, (2, 100 + model.interleave(2, 7)), None]
    assert model.neighbour_candidates((None, None, None, None), 0, 64, 64) == [None] * 4
    assert model.neighbour_candidates((left, above, above_left, above_right), 1, 64, 64) == [(0, 0)] * 4


def test_fill_list():
    assert model.fill_list([None] * 4, None) == [(0, 0), (0, 0)]
    assert model.fill_list([None] * 4, (3, -2)) == [(12, -8), (0, 0), (0, 0)]
    assert model.fill_list([None, None, (16, 0), None], (-1, 0)) == [(16, 0), (-4, 0), (0, 0), (0, 0)]
    assert model.fill_list([(8, 8), (12, -4), (16, 0), (4, 4)], (3, -2)) == [
        (8, 8), (12, -4), (16, 0), (4, 4), (12, -8), (0, 0), (0, 0)]
    # an alternate of (0, 0) is still listed
    assert model.fill_list([(8, 8), None, None, None], (0, 0)) == [(8, 8), (0, 0), (0, 0), (0, 0)]


def test_predictor_list():
    # left and above available and different, co-located field used: the field gives P2
    candidates = [(8, 8), (12, -4), (16, 0), (4, 4)]
    fill = model.fill_list(candidates, (5, 5))
    assert model.predictor_list((1, 2), fill, (20, 20), 64, 32) == [(4, 8), (8, 8), (20, 20)]
    # without the field P2 is the second of the fill list
    assert model.predictor_list((1, 2), fill, None, 64, 32) == [(4, 8), (8, 8), (12, -4)]
    fill = model.fill_list([None, None, (16, 0), (4, 4)], None)
    assert model.predictor_list((1, 2), fill, None, 64, 32) == [(4, 8), (16, 0), (4, 4)]
    # equal candidates are not passed over, so the duplicate is skipped after clamping
    fill = model.fill_list([(8, 8), (8, 8), (16, 0), None], (5, 5))
    assert model.predictor_list((1, 2), fill, None, 64, 32) == [(4, 8), (8, 8)]
    # one neighbour: the alternate follows it, else (0, 0)
    assert model.predictor_list((1, 2), model.fill_list([(8, 8), None, None, None], None), None, 64, 32) == [
        (4, 8), (8, 8), (0, 0)]
    assert model.predictor_list((1, 2), model.fill_list([(8, 8), None, None, None], (-3, 1)), None, 64, 32) == [
        (4, 8), (8, 8), (-12, 4)]
    # no neighbour: the alternate gives P1
    assert model.predictor_list((1, 2), model.fill_list([None] * 4, None), (20, 20), 64, 32) == [
        (4, 8), (0, 0), (20, 20)]
    assert model.predictor_list((1, 2), model.fill_list([None] * 4, (-2, 0)), (20, 20), 64, 32) == [
        (4, 8), (-8, 0), (20, 20)]
    assert model.predictor_list((1, 2), model.fill_list([None] * 4, (-2, 0)), None, 64, 32) == [
        (4, 8), (-8, 0), (0, 0)]
    assert model.predictor_list((0, 0), model.fill_list([None] * 4, None), None, 64, 32) == [(0, 0)]
    # clamping
    fill = model.fill_list([(80, 0), (90, 0), None, None], (16, -8))
    assert model.predictor_list((0, 0), fill, (5, 5), 64, 32) == [(0, 0), (64, 0), (5, 5)]
    assert model.predictor_list((0, 0), fill, None, 64, 32) == [(0, 0), (64, 0)]
    assert model.predictor_list((0, 0), model.fill_list([None] * 4, (16, -8)), None, 32, 16) == [
        (0, 0), (32, -16)]


def test_predictors_of_a_picture_with_colocated_field():
    # a ramp moving one sample right, searched over three CTU columns and two rows
    width, height = 192, 128
    ramp = np.add.outer(7 * np.arange(height), 13 * np.arange(width + 8)) % 1024
    source, reference = ramp[:, 4:4 + width], ramp[:, :width]
    tiles = [model.decimate(model.clamped_source(reference, 64 * (i % 3), 64 * (i // 3))) for i in range(6)]
    refs = [model.Reference(reference, model.decimated_plane(tiles, model.Geometry(width, height))), None]
    colmv = [[[(-12 + i, 8)] * 64, [(0, 0)] * 64] for i in range(6)]
    cfg = {"width": width, "height": height, "refs": 1, "range_x": 32, "range_y": 16, "thr_h": 4, "thr_v": 1}
    job = {"cfg": cfg, "source": source, "ctx": 0, "poc": 1, "epoch": 0, "qp": 30,
           "qp_row": (65470, 65523, 480), "ref_use": [1, 0], "colmv_use": True}
    picture = model.run_picture(job, refs, colmv)
    for ctu in picture.results:
        coarse = (4 * ctu.coarse[0][0], 4 * ctu.coarse[0][1])
        spatial = [v for v in model.neighbour_candidates(ctu.neighbours, 0, ctu.w, ctu.h) if v is not None]
        alternate = ctu.alternate[0]
        fill = spatial + ([(4 * alternate[0], 4 * alternate[1])] if alternate is not None else []) + [(0, 0)]
        wanted = [coarse]
        for p in (fill[0], (-12 + ctu.index, 8)):
            if p not in wanted:
                wanted.append(p)
        assert ctu.predictors[0] == wanted, (ctu.index, ctu.predictors[0], wanted)

    # CTU 4 with neighbours of different vectors: A1 gives P1, and P2 is the field's with it, B0's without
    def uniform(v):
        return SimpleNamespace(vectors=[[v] * 169, [(0, 0)] * 169], field=[[v] * 64, [(0, 0)] * 64])

    results = {index: ctu for index, ctu in enumerate(picture.results)}
    results.update({0: uniform((4, 4)), 1: uniform((-8, 0)), 2: uniform((12, -4)), 3: uniform((8, 4))})
    ctu = model.run_ctu(picture, 4, results)
    coarse = (4 * ctu.coarse[0][0], 4 * ctu.coarse[0][1])
    assert coarse not in ((8, 4), (-8, 8), (12, -4))
    assert ctu.predictors[0] == [coarse, (8, 4), (-8, 8)]
    picture.colmv_use = False
    ctu = model.run_ctu(picture, 4, results)
    assert ctu.predictors[0] == [coarse, (8, 4), (12, -4)]
    # on the last column B0 is missing, so B1 follows A1
    ctu = model.run_ctu(picture, 5, {**results, 4: uniform((0, -4))})
    assert ctu.predictors[0][1:] == [(0, -4), (12, -4)]


def test_neighbours_at_picture_edges():
    geometry = model.Geometry(200, 192)
    results = {k: k for k in range(geometry.count)}
    assert model.neighbour_ctus(results, geometry, 0) == (None, None, None, None)
    assert model.neighbour_ctus(results, geometry, 5) == (4, 1, 0, 2)
    # last column is 8 wide, so it has no above-right and the column before has none either
    assert model.neighbour_ctus(results, geometry, 7) == (6, 3, 2, None)
    assert model.neighbour_ctus(results, geometry, 6) == (5, 2, 1, 3)


# partial CTU

def flat_job(width, height, plane):
    cfg = {"width": width, "height": height, "refs": 1, "range_x": 8, "range_y": 8, "thr_h": 4, "thr_v": 1}
    job = {"cfg": cfg, "source": plane, "ctx": 2, "poc": 7, "epoch": 3, "qp": 30,
           "qp_row": (65470, 65523, 480), "ref_use": [0, 0], "colmv_use": False}
    return model.run_picture(job, [None, None], None)


def test_56_row_ctu_source_and_tile():
    plane = np.tile(np.arange(120)[:, None], (1, 64))
    picture = flat_job(64, 120, plane)
    ctu = picture.results[1]
    assert (ctu.cx, ctu.cy, ctu.w, ctu.h) == (0, 1, 64, 56)
    source = model.clamped_source(plane, 0, 64)
    assert source[55, 0] == 119 and source[63, 5] == 119
    assert ctu.tile[0, 0] == 66 and ctu.tile[13, 3] == 118 and ctu.tile[15, 15] == 119


def test_56_row_ctu_quadtree():
    plane = np.full((120, 64), 300)
    picture = flat_job(64, 120, plane)
    leaves = picture.results[1].leaves
    assert len(leaves) == 14
    assert leaves[:2] == [(32, 0, 0), (32, 32, 0)]
    assert leaves[2:8] == [(16, 0, 32), (16, 16, 32), (8, 0, 48), (8, 8, 48), (8, 16, 48), (8, 24, 48)]
    assert picture.results[0].leaves == [(64, 0, 0)]
    header = picture.results[1].record[0]
    assert header & 0xFF == 2 and (header >> 8) & 0xFF == 0 and (header >> 24) & 0xFF == 14
    assert (header >> 112) & 0xFFFF == 3
    assert (header >> 64) & 0x7FF == 1 and (header >> 88) & 0x3F == 1
    assert (header >> 168) & 3 == model.FLAT


def test_leaf_beat_of_flat_leaf_without_inter():
    plane = np.full((64, 64), 300)
    picture = flat_job(64, 64, plane)
    beat = picture.results[0].record[1]
    assert beat == (3 << 6) | (model.FLAT << 8) | (1 << 22) | (10 << 28) | (26 << 34)


# cost pieces

def test_bitlen():
    assert [model.bitlen(k) for k in (0, 1, 2, 3, 4, 131)] == [0, 1, 2, 2, 3, 8]


def test_motion_field_saturation():
    raw = np.zeros((64, 4), dtype="<i2")
    raw[0] = (-32768, 32767, 511, -513)
    field = model.parse_motion_field(raw.tobytes())
    assert field[0][0] == (-512, 511)
    assert field[1][0] == (511, -512)


def test_z_order_numbering():
    assert model.node_number(32, 32, 0) == 2
    assert model.node_number(16, 16, 32) == 5 + 9
    assert model.node_parts(8, 56, 56) == [168]
    assert model.node_parts(32, 0, 32) == [15, 16, 17, 18, 19]
    assert model.PARTS[16] == (0, 32, 32, 16)


# temporal classes

def temporal_ctu(blocks, col=None):
    field = [[(0, 0)] * 64, [(0, 0)] * 64]
    for b, v in blocks.items():
        field[0][b] = v
    vectors = [[(0, 0)] * 169, [(0, 0)] * 169]
    for b in range(64):
        vectors[0][105 + model.interleave(b % 8, b // 8)] = field[0][b]
    ctu = SimpleNamespace(x0=0, y0=0, cx=0, cy=0, searched=[1, 0], field=field, vectors=vectors,
                          neighbours=(None, None, None, None))
    picture = SimpleNamespace(geometry=model.Geometry(64, 64), thr_h=4, thr_v=1)
    return picture, ctu


def test_temporal_deviation_threshold():
    # node 5 is the 16x16 node at (0, 0), blocks 0, 1, 8 and 9
    picture, ctu = temporal_ctu({9: (1, 0)})
    ctu.vectors[0][25] = (0, 0)
    model.temporal(picture, ctu, None)
    assert ctu.temporal[5] == (1, 0, 1)
    picture, ctu = temporal_ctu({9: (4, 0)})
    ctu.vectors[0][25] = (0, 0)
    model.temporal(picture, ctu, None)
    assert ctu.temporal[5] == (0, 0, 0)
    assert ctu.temporal[21 + model.interleave(1, 1)] == (1, 0, 0)


def test_temporal_neighbours_inside_ctu():
    # 8x8 node of block 9 has A1 = block 8 and B1 = block 1
    picture, ctu = temporal_ctu({9: (4, 0), 8: (4, 0), 1: (5, 0)})
    model.temporal(picture, ctu, None)
    assert ctu.temporal[21 + model.interleave(1, 1)] == (1, 1, 1)
    picture, ctu = temporal_ctu({9: (4, 0), 8: (6, 0), 1: (5, 0)})
    model.temporal(picture, ctu, None)
    assert ctu.temporal[21 + model.interleave(1, 1)] == (1, 0, 0)
    # without neighbours the corner block is never a skip candidate but may terminate early
    assert ctu.temporal[21] == (1, 0, 1)
    col = [[(0, 0)] * 64, [(9, 9)] * 64]
    model.temporal(picture, ctu, col)
    assert ctu.temporal[21] == (1, 1, 1)


def commits(ctx, count):
    cfg = {"width": 64, "height": 64, "range_x": 0, "range_y": 0, "refs": 0}
    staged = []
    for _ in range(count):
        model.run_jobs([{"op": "cfg", "ctx": 0, "cfg": cfg}, {"op": "commit", "ctx": 0}], {}, contexts={0: ctx})
        staged.append(ctx.staged["epoch"])
    return staged


def test_commit_skips_active_epoch():
    assert model.commit_epoch(5, None) == 5
    assert model.commit_epoch(5, {"epoch": 4}) == 5
    assert model.commit_epoch(255, {"epoch": 255}) == 256
    assert model.commit_epoch(65535, {"epoch": 65535}) == 0
    # 256 commits over a bound epoch 2 pass 255 without wrapping or skipping
    ctx = model.Context()
    ctx.active = {"epoch": 2}
    ctx.next_epoch = 3
    assert commits(ctx, 256) == list(range(3, 259))
    assert ctx.next_epoch == 259


def test_epoch_wraps_at_16_bits():
    ctx = model.Context()
    assert commits(ctx, 257) == list(range(257))
    ctx = model.Context()
    ctx.active = {"epoch": 1}
    ctx.next_epoch = 65534
    # 65,534 and 65,535, then 0 modulo 65,536, then 1 is the active epoch and is skipped
    assert commits(ctx, 4) == [65534, 65535, 0, 2]
    assert ctx.next_epoch == 3


def stale_run(mask):
    """One descriptor held before the enable, with 256 further commits of its context ahead of dispatch."""
    cfg = {"width": 64, "height": 64, "range_x": 16, "range_y": 8, "refs": 0, "thr_h": 4, "thr_v": 1}
    table = {"op": "qp", "ctx": 0, "qp": 30, "row": (65470, 65523, 480)}
    submit = {"op": "submit", "ctx": 0, "poc": 0, "qp": 30, "flags": 0, "src": 512, "ref": [0, 0],
              "ref_dec": [0, 0], "colmv": 0, "out": 1 << 20, "deferred": True}
    operations = [{"op": "cfg", "ctx": 0, "cfg": cfg}, table, {"op": "commit", "ctx": 0}, submit]
    operations += [{"op": "commit", "ctx": 0}] * 256 + [{"op": "dispatch", "ctx": 0}]
    saved = model.EPOCH_MASK
    model.EPOCH_MASK = mask
    try:
        contexts = {}
        result = model.run_jobs(operations, {512: np.full((64, 64), 300)}, contexts=contexts)
    finally:
        model.EPOCH_MASK = saved
    return result[3], contexts[0]


def test_stale_descriptor_after_256_commits():
    completions, ctx = stale_run(0xFFFF)
    assert completions == [(0, 0, model.STATUS["EPOCH_ERROR"], 0)]
    assert ctx.staged["epoch"] == 256 and ctx.active is None
    # the same sequence with 8-bit epochs would have matched and run the picture
    completions, ctx = stale_run(0xFF)
    assert completions == [(0, 0, model.STATUS["OK"], 1)]


def test_commit_during_copy_is_rejected():
    cfg = {"width": 64, "height": 64, "range_x": 0, "range_y": 0, "refs": 0}
    ctx = model.Context()
    operations = [{"op": "cfg", "ctx": 0, "cfg": cfg}, {"op": "commit", "ctx": 0},
                  {"op": "commit", "ctx": 0}, {"op": "commit", "ctx": 0, "during_copy": True}]
    model.run_jobs(operations, {}, contexts={0: ctx})
    assert ctx.staged["epoch"] == 1 and ctx.next_epoch == 2 and ctx.rejected == 1


def test_injected_outcomes():
    status = model.STATUS
    both = (status["READ_ERROR"], status["WRITE_ERROR"])
    assert model.injected_outcome({"read_fault": "ref1_dec"}, [1, 1], False, 6) == (status["READ_ERROR"], -7)
    assert model.injected_outcome({"read_fault": "colmv"}, [0, 0], True, 6) == (status["READ_ERROR"], -7)
    # the CTU whose source read failed has started and finishes, and later ones may have started
    assert model.injected_outcome({"source_fault": 0}, [0, 0], False, 6) == (status["READ_ERROR"], (1, 3))
    assert model.injected_outcome({"source_fault": 3}, [0, 0], False, 6) == (status["READ_ERROR"], (4, 6))
    assert model.injected_outcome({"source_fault": 4}, [0, 0], False, 6) == (status["READ_ERROR"], (5, 6))
    assert model.injected_outcome({"source_fault": 5}, [0, 0], False, 6) == (status["READ_ERROR"], 6)
    assert model.injected_outcome({"source_fault": 4, "source_fault_late": True}, [0, 0], False,
                                  6) == (status["READ_ERROR"], 6)
    assert model.injected_outcome({"write_faults": [(5, "record")]}, [0, 0], False, 6) == (status["WRITE_ERROR"], 5)
    assert model.injected_outcome({"write_faults": [(0, "tile")]}, [0, 0], False, 6) == (status["WRITE_ERROR"], 0)
    assert model.injected_outcome({}, [1, 1], True, 6) is None
    # the earliest failing CTU decides
    faults = {"write_faults": [(4, "field"), (2, "tile"), (3, "record")]}
    assert model.injected_outcome(faults, [0, 0], False, 6) == (status["WRITE_ERROR"], 2)
    # a source read error after the failed write leaves the CTUs done exact, any other event bounds them
    assert model.injected_outcome({"write_faults": [(1, "record")], "source_fault": 4}, [0, 0], False, 6) == (both, 1)
    assert model.injected_outcome({"write_faults": [(3, "record")], "source_fault": 3}, [0, 0], False, 6) == (both, -4)
    assert model.injected_outcome({"write_faults": [(2, "field")], "read_fault": "ref0_dec"}, [1, 0], False,
                                  6) == (both, -3)
    assert model.injected_outcome({"write_faults": [(1, "record")]}, [0, 0], False, 6,
                                  {"ABORTED"}) == ((status["ABORTED"], status["WRITE_ERROR"]), -2)
    assert model.injected_outcome({"write_faults": [(0, "field")]}, [1, 1], True, 6,
                                  {"DEPENDENCY"}) == ((status["WRITE_ERROR"], status["DEPENDENCY"]), -1)
    assert model.injected_outcome({}, [1, 0], False, 6, {"DEPENDENCY"}) == (status["DEPENDENCY"], -7)
    # an abort can land after the last CTU has started, unless the case fixes where it lands
    assert model.injected_outcome({}, [1, 0], False, 6, {"ABORTED"}) == (status["ABORTED"], -7)
    assert model.injected_outcome({"abort_after": 5}, [1, 0], False, 6, {"ABORTED"}) == (status["ABORTED"], 6)
    assert model.injected_outcome({"abort_after": 2}, [1, 0], False, 6, {"ABORTED"}) == (status["ABORTED"], (3, 6))
    # a write error that the case lets reach the picture first sets the status alone
    assert model.injected_outcome({"write_faults": [(1, "record")], "source_fault": 2, "write_first": True},
                                  [0, 0], False, 6) == (status["WRITE_ERROR"], 1)
    assert model.injected_outcome({"write_faults": [(1, "record")], "write_first": True}, [0, 0], False, 6,
                                  {"ABORTED"}) == (status["WRITE_ERROR"], 1)
    for op in ({"write_faults": [(6, "record")]}, {"write_faults": [(1, "descriptor")]}, {"read_fault": "source"},
               {"read_fault": "ref1_full"}, {"read_fault": "colmv"}, {"source_fault": -1}, {"source_fault": 6}):
        try:
            model.injected_outcome(op, [1, 0], False, 6)
        except ValueError:
            continue
        raise AssertionError(f"{op} was accepted")


def test_status_sets():
    assert model.status_codes("READ_ERROR|WRITE_ERROR") == {5, 6}
    assert model.status_codes((5, 6)) == model.status_codes("WRITE_ERROR|READ_ERROR")
    assert model.status_codes(0) == model.status_codes("OK")
    assert model.status_text((6, 7)) == "6|7" and model.status_text(1) == "1"


def dependency_run(failing, flags):
    """Three pictures of 128x64, the second failing as given, the third searching with the given flags."""
    width, height = 128, 64
    ramp = np.add.outer(5 * np.arange(height), 11 * np.arange(width + 8)) % 1024
    planes = {512 * (k + 1): ramp[:, 4 * k:4 * k + width] for k in range(3)}
    cfg = {"width": width, "height": height, "range_x": 16, "range_y": 8, "refs": 2, "thr_h": 4, "thr_v": 1}
    operations = [{"op": "cfg", "ctx": 0, "cfg": cfg}, {"op": "qp", "ctx": 0, "qp": 30, "row": (65470, 65523, 480)},
                  {"op": "commit", "ctx": 0}]
    out = [(1 << 20) * (k + 1) for k in range(3)]
    for k in range(3):
        picture_flags = (0, 5, flags)[k]
        submit = {"op": "submit", "ctx": 0, "poc": k, "qp": 30, "flags": picture_flags, "src": 512 * (k + 1),
                  "ref": [512 * k, 512 * (k - 1)], "ref_dec": [out[k - 1] + 3072 * 2, out[k - 2] + 3072 * 2],
                  "colmv": out[k - 1] + 2560 * 2, "out": out[k]}
        if k == 1:
            submit.update(failing)
        operations.append(submit)
    return model.run_jobs(operations, planes)[3]


def test_dependency_outcomes():
    status = model.STATUS
    # searching the failed predecessor's output
    completions = dependency_run({"write_faults": [(1, "record")]}, 1)
    assert completions[1][2:] == (status["WRITE_ERROR"], 1)
    assert completions[2][2:] == (status["DEPENDENCY"], -3)
    # an aborted predecessor has failed once it is known to have run, and is left out otherwise
    completions = dependency_run({"expect": "ABORTED", "dispatched": True, "abort_after": 1}, 1)
    assert completions[1][2:] == (status["ABORTED"], 2)
    assert completions[2][2:] == (status["DEPENDENCY"], -3)
    completions = dependency_run({"expect": "ABORTED"}, 1)
    assert completions[1][2:] == (status["ABORTED"], -3)
    assert completions[2][2:] == (status["OK"], 2)
    # searching only the picture before it, whose output is exact, and taking the failed field
    completions = dependency_run({"write_faults": [(1, "record")]}, 6)
    assert completions[2][2:] == ((status["OK"], status["DEPENDENCY"]), -3)
    # a clean predecessor leaves the third picture alone
    completions = dependency_run({}, 7)
    assert [c[2:] for c in completions] == [(status["OK"], 2)] * 3


def test_write_error_on_middle_ctu():
    width, height = 192, 128
    plane = np.add.outer(np.arange(height), 3 * np.arange(width)) % 1024
    cfg = {"width": width, "height": height, "range_x": 16, "range_y": 8, "refs": 0, "thr_h": 4, "thr_v": 1}
    out = 1 << 20
    for region in model.WRITE_REGIONS:
        submit = {"op": "submit", "ctx": 1, "poc": 9, "qp": 30, "flags": 0, "src": 512, "ref": [0, 0],
                  "ref_dec": [0, 0], "colmv": 0, "out": out, "write_faults": [(2, region)]}
        operations = [{"op": "cfg", "ctx": 1, "cfg": cfg}, {"op": "qp", "ctx": 1, "qp": 30, "row": (65470, 65523, 480)},
                      {"op": "commit", "ctx": 1}, submit]
        pictures, beats, notify, completions = model.run_jobs(operations, {512: plane})
        assert completions == [(1, 9, model.STATUS["WRITE_ERROR"], 2)], region
        assert notify == [(1, 9, 0), (1, 9, 1)], region
        assert pictures[0].exact_ctus == 2
        assert model.write_range(out, 6, 2, region) == {"record": (out + 5120, 2560), "field": (out + 16384, 512),
                                                         "tile": (out + 19456, 512)}[region]
        # every region of CTUs 0 and 1 is exact, whichever write of CTU 2 failed
        assert model.exact_ranges(out, 6, 2) == [(out, 5120), (out + 15360, 1024), (out + 18432, 1024)]
        exact = [(start, start + size) for start, size in model.exact_ranges(out, 6, 2)]
        held = [address for address in beats if any(lo <= address < hi for lo, hi in exact)]
        assert len(held) == 16 * 4 + sum(len(c.record) for c in pictures[0].results[:2])


def test_colocated_field_needs_a_searching_predecessor():
    width, height = 128, 64
    ramp = np.add.outer(5 * np.arange(height), 11 * np.arange(width + 8)) % 1024
    planes = {512 * (k + 1): ramp[:, 4 * k:4 * k + width] for k in range(4)}
    cfg = {"width": width, "height": height, "range_x": 16, "range_y": 8, "refs": 1, "thr_h": 4, "thr_v": 1}
    operations = [{"op": "cfg", "ctx": 0, "cfg": cfg}, {"op": "qp", "ctx": 0, "qp": 30, "row": (65470, 65523, 480)},
                  {"op": "commit", "ctx": 0}]
    out = [(1 << 20) * (k + 1) for k in range(4)]
    # the first picture searches nothing, so the second leaves the field out, and a third submitted
    # without its reference keeps the fourth from the field
    for third_flags, used in ((5, [False, False, True, True]), (4, [False, False, True, False])):
        submits = []
        for k in range(4):
            flags = 0 if k == 0 else (third_flags if k == 2 else 5)
            previous = out[k - 1] if k else 0
            submits.append({"op": "submit", "ctx": 0, "poc": k, "qp": 30, "flags": flags, "src": 512 * (k + 1),
                            "ref": [512 * k, 0], "ref_dec": [previous + 3072 * 2, 0], "colmv": previous + 2560 * 2,
                            "out": out[k]})
        pictures = model.run_jobs(operations + submits, planes)[0]
        assert [p.colmv_use for p in pictures] == used, third_flags
        assert [any(p.ref_use) for p in pictures] == [False, True, third_flags == 5, True]


def test_descriptor_read_error_never_runs():
    cfg = {"width": 64, "height": 64, "range_x": 16, "range_y": 8, "refs": 1, "thr_h": 4, "thr_v": 1}
    submit = {"op": "submit", "ctx": 0, "poc": 3, "qp": 60, "flags": 0, "src": 1, "ref": [0, 0],
              "ref_dec": [0, 0], "colmv": 0, "out": 512, "descriptor_fault": True}
    contexts = {}
    pictures, beats, notify, completions = model.run_jobs(
        [{"op": "cfg", "ctx": 0, "cfg": cfg}, {"op": "commit", "ctx": 0}, submit], {}, contexts=contexts)
    # the read error wins over the malformed QP, since the descriptor never arrived
    assert completions == [(0, 3, model.STATUS["DESC_READ"], 0)]
    assert not pictures and not beats and not notify
    assert contexts[0].active is None and contexts[0].staged["epoch"] == 0


if __name__ == "__main__":
    failed = 0
    names = [name for name in dir() if name.startswith("test_")]
    for name in names:
        try:
            globals()[name]()
        except Exception as error:
            failed += 1
            print(f"FAIL {name}: {error!r}")
    print(f"{len(names) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)
