#!/usr/bin/env python3
"""Reference vectors for the missing transverse energy."""

import sys
from pathlib import Path

import numpy as np

SEED = 7
SUM_W = 25
HT_W = 27
MET_W = 16
ANGLE_W = 12
ATAN = np.array([524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215,
                 2608, 1304, 652, 326, 163, 81, 41, 20], dtype=np.int64)
MAG_SLOPE = 0.0127
ANGLE_BOUND = 2.0
# Largest merged MHT component of a chain of eight at the largest factor
HT_REACH = 8 * 6289544


def bit_length(values):
    length = np.zeros_like(values)
    for bit in range(63):
        length = np.where(values >> bit != 0, bit + 1, length)
    return length


def magnitude(px, py):
    """Magnitude as the larger of two shift-and-add estimates, saturated."""
    a = np.maximum(np.abs(px), np.abs(py))
    b = np.minimum(np.abs(px), np.abs(py))
    estimate = np.maximum(127 * a + 24 * b, 106 * a + 74 * b)
    mag = (estimate + 64) >> 7
    overflow = mag > (1 << MET_W) - 1
    return np.where(overflow, (1 << MET_W) - 1, mag), overflow


def first_octant(px, py):
    """Vectoring CORDIC angle of (-px, -py) folded into the first octant, before rounding."""
    big_x = -px
    big_y = -py
    a = np.abs(big_x)
    b = np.abs(big_y)
    swapped = b > a
    a, b = np.where(swapped, b, a), np.where(swapped, a, b)
    shift = 28 - bit_length(a)
    x = a << np.maximum(shift, 0)
    y = b << np.maximum(shift, 0)
    z = np.zeros_like(x)
    for i, step in enumerate(ATAN):
        down = y >= 0
        x, y, z = (np.where(down, x + (y >> i), x - (y >> i)),
                   np.where(down, y - (x >> i), y + (x >> i)),
                   np.where(down, z + step, z - step))
    return z, swapped, big_x, big_y, a


def angle(px, py):
    """Binary angle of (-px, -py) by the normalised vectoring CORDIC."""
    z, swapped, big_x, big_y, a = first_octant(px, py)
    turn = (z + 512) >> 10
    turn = np.where(swapped, 1024 - turn, turn)
    turn = np.where(big_x < 0, 2048 - turn, turn)
    turn = np.where(big_y < 0, -turn, turn)
    return np.where(a == 0, 0, turn) % (1 << ANGLE_W)


def cases(rng, width):
    """Vectors of one component width, every edge of that width included."""
    sum_min = -(1 << (width - 1))
    sum_max = (1 << (width - 1)) - 1

    def full(n):
        return rng.integers(sum_min, sum_max + 1, n)

    def within(limit, n):
        return rng.integers(-limit, limit + 1, n)

    px, py = [], []

    def add(x, y):
        px.append(np.asarray(x, dtype=np.int64))
        py.append(np.asarray(y, dtype=np.int64))

    # Zero and every small vector
    small = np.arange(-8, 9)
    grid_x, grid_y = np.meshgrid(small, small)
    add(grid_x.ravel(), grid_y.ravel())
    add(within(100, 1000), within(100, 1000))

    # Axes and diagonals, at the edges too
    steps = np.concatenate([1 << np.arange(width - 1), rng.integers(1, sum_max, 40),
                            [sum_max, 65535, 65536, 66000]])
    zero = np.zeros_like(steps)
    for sx, sy in ((1, 0), (-1, 0), (0, 1), (0, -1)):
        add(sx * steps + zero, sy * steps + zero)
    add([sum_min, 0, sum_min, sum_min, sum_max], [0, sum_min, sum_min, sum_max, sum_min])
    if width == HT_W:
        reach = np.array([HT_REACH, -HT_REACH, HT_REACH, -HT_REACH, 0, 0, HT_REACH - 1])
        add(reach, np.roll(reach, 1))
        add(within(HT_REACH, 2000), within(HT_REACH, 2000))
    for sx in (1, -1):
        for sy in (1, -1):
            add(sx * steps, sy * steps)
            add(sx * steps, sy * (steps - 1))
            add(sx * (steps - 1), sy * steps)

    # Random sums over the full range, unsaturated ranges and the saturation edge
    add(full(2000), full(2000))
    add(within(1 << 16, 2000), within(1 << 16, 2000))
    add(within(1 << 12, 1000), within(1 << 12, 1000))
    direction = rng.uniform(0, 2 * np.pi, 2000)
    radius = rng.uniform(64000, 67000, 2000)
    add(np.rint(radius * np.cos(direction)), np.rint(radius * np.sin(direction)))

    # Vectors whose angle lies within one step of a rounding edge, where a
    # stage that is one LSB off changes the result
    x_pool, y_pool = full(400000), full(400000)
    z, _, _, _, _ = first_octant(x_pool, y_pool)
    edge = np.abs((z + 512) % 1024 - 512) >= 511
    add(x_pool[edge][:400], y_pool[edge][:400])

    # Vectors where x one LSB low after a subtracting stage flips a later
    # direction and so the rounded angle, found by searching random vectors
    add([10086143, 8721773, -12063693, -9214106, 11830516, 5969, -6299, -8489, -637, 2335,
         -1754, -2215, -1351],
        [-12424883, 1965812, -11224111, 6542539, 8210624, -7194, 37856, 60088, 877, 2832, 1274,
         1405, 2389])
    px, py = np.concatenate(px), np.concatenate(py)
    return np.clip(px, sum_min, sum_max), np.clip(py, sum_min, sum_max)


def check(name, px, py, mag, overflow, turn):
    hypot = np.hypot(px, py)
    fine = ~overflow
    mag_error = np.abs(mag - hypot)[fine] - (MAG_SLOPE * hypot[fine] + 1)
    if mag_error.max() > 0:
        sys.exit(f"gen: {name} magnitude outside |mag - H| <= {MAG_SLOPE} H + 1 "
                 f"by {mag_error.max():.3f}")
    if np.any(hypot[overflow] < ((1 << MET_W) - 1) / (1 + MAG_SLOPE)):
        sys.exit(f"gen: {name} magnitude saturated well below full scale")
    nonzero = (px != 0) | (py != 0)
    reference = np.arctan2(-py, -px) / (2 * np.pi) * (1 << ANGLE_W)
    wrapped = (turn - reference + 2048) % 4096 - 2048
    worst = np.abs(wrapped[nonzero]).max()
    if worst > ANGLE_BOUND:
        sys.exit(f"gen: {name} angle error {worst:.3f} LSB exceeds {ANGLE_BOUND}")
    if np.any(turn[~nonzero] != 0):
        sys.exit(f"gen: {name} zero vector has a nonzero angle")
    ratio = (np.abs(mag - hypot)[fine] / (MAG_SLOPE * hypot[fine] + 1)).max()
    print(f"gen: {name}: {px.size} vectors up to |{int(np.abs(np.concatenate([px, py])).max())}|, "
          f"worst angle error {worst:.3f} LSB, worst magnitude error {ratio:.3f} of the bound, "
          f"{int(overflow.sum())} saturated magnitudes")


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    # Shift the stream for every run seed but 1
    run_seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    seed = SEED + 1000 * (run_seed - 1)
    rng = np.random.default_rng(seed)
    sets = {}
    for name, width in (("MET", SUM_W), ("MHT", HT_W)):
        px, py = cases(rng, width)
        mag, overflow = magnitude(px, py)
        turn = angle(px, py)
        check(name, px, py, mag, overflow, turn)
        sets[name] = (width, px, py, mag, overflow, turn)

    def fields(name, i):
        width, px, py, mag, overflow, turn = sets[name]
        mask = (1 << width) - 1
        return (f"{int(px[i]) & mask:07x} {int(py[i]) & mask:07x} {int(mag[i]):04x} "
                f"{int(turn[i]):03x} {int(overflow[i])}")

    # Send every vector of the wider set as an MHT, with two vectors of the
    # narrower set as the MET and track MET of the same report
    count = sets["MHT"][1].size
    met_pick = rng.permutation(count) % sets["MET"][1].size
    trk_pick = rng.permutation(count) % sets["MET"][1].size
    with open(outdir / "met.txt", "w") as out:
        for i in range(count):
            out.write(f"{fields('MET', met_pick[i])} {fields('MHT', i)} "
                      f"{fields('MET', trk_pick[i])}\n")
    print(f"gen: {count} reports of MET, MHT and track MET vectors in {outdir / 'met.txt'}")

if __name__ == "__main__":
    main()
