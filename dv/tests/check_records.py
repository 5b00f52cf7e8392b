#!/usr/bin/env python3
"""Independent record checks with floating point and zlib."""

import argparse
import math
import sys
import zlib

import numpy as np

RECORD_BEATS = 52
CAND_BEATS = 48
BEAT_SUMS = 49
BEAT_STATUS = 50
RECORD_VERSION = 0x10

# Header fields an empty record keeps: slot, empty, dropped_records, chain_pos, version
EMPTY_HEADER_MASK = (0xFFFF << 16) | (1 << 33) | (0xFF << 40) | (0x7 << 48) | (0xFF << 56)
SUMS_LOST = 1 << 181
PREV_TRUNCATED = 1 << 193


def field(value, low, width, signed=False):
    result = (value >> low) & ((1 << width) - 1)
    if signed and result >> (width - 1):
        result -= 1 << width
    return result


def read_records(path):
    records = []
    with open(path) as handle:
        lines = iter(handle)
        for line in lines:
            parts = line.split()
            if not parts or parts[0] != "R":
                raise ValueError(f"unexpected line: {line.strip()}")
            count = int(parts[2])
            beats = [int(next(lines), 16) for _ in range(count)]
            records.append((int(parts[1]), beats))
    return records


def angle_error(angle, x, y):
    reference = math.atan2(y, x) / (2 * math.pi) * 4096
    return abs((angle - reference + 2048) % 4096 - 2048)


def check_empty(slot, beats):
    """An empty record carries its slot and the fixed fields only."""
    failures = []
    sent = beats[:-1]
    if sent[0] & ~EMPTY_HEADER_MASK or field(sent[0], 56, 8) != RECORD_VERSION:
        failures.append(f"slot {slot}: empty record header {sent[0]:064x}")
    for index, beat in enumerate(sent[1:], start=1):
        allowed = PREV_TRUNCATED if index == BEAT_STATUS else 0
        if beat & ~allowed:
            failures.append(f"slot {slot}: empty record beat {index} is not zero")
    return failures


def check(records):
    failures = []
    candidates = 0
    counts = {"empty": 0, "sums lost": 0}
    worst = {"px, py": 0.0, "angle": 0.0, "magnitude": 0.0}
    for slot, beats in records:
        sent = len(beats) - 1
        trailer = beats[-1]
        payload = b"".join(beat.to_bytes(32, "little") for beat in beats[:-1])
        if field(trailer, 0, 32) != zlib.crc32(payload):
            failures.append(f"slot {slot}: record CRC differs from zlib")
        if field(trailer, 33, 6) != sent or field(trailer, 32, 1) != (sent != RECORD_BEATS - 1):
            failures.append(f"slot {slot}: trailer count or truncated flag wrong")
        if field(beats[0], 33, 1):
            counts["empty"] += 1
            failures += check_empty(slot, beats)
            continue
        if sent > BEAT_SUMS and beats[BEAT_SUMS] & SUMS_LOST:
            counts["sums lost"] += 1
            if beats[BEAT_SUMS] != SUMS_LOST:
                failures.append(f"slot {slot}: sums beat has fields beside sums_lost")
        if sent != RECORD_BEATS - 1:
            continue

        # Candidate momenta against floating point
        for beat in beats[1:1 + CAND_BEATS]:
            for half in range(2):
                cand = field(beat, 128 * half, 128)
                if field(cand, 0, 2) == 0:
                    continue
                candidates += 1
                pt = field(cand, 2, 14)
                phi = field(cand, 28, 12)
                px = field(cand, 59, 16, True)
                py = field(cand, 75, 16, True)
                angle = 2 * np.pi * phi / 4096
                error = max(abs(px - pt * np.cos(angle)), abs(py - pt * np.sin(angle)))
                worst["px, py"] = max(worst["px, py"], error)
                if error > 2:
                    failures.append(f"slot {slot}: candidate pt {pt} phi {phi} has "
                                    f"({px}, {py})")

        # MET against atan2 and hypot
        sums = beats[BEAT_SUMS]
        merged_px = field(sums, 123, 25, True)
        merged_py = field(sums, 98, 25, True)
        mag = field(sums, 148, 16)
        angle = field(sums, 164, 12)
        overflow = field(sums, 176, 1)
        hypot = math.hypot(merged_px, merged_py)
        if merged_px or merged_py:
            error = angle_error(angle, -merged_px, -merged_py)
            worst["angle"] = max(worst["angle"], error)
            if error > 2:
                failures.append(f"slot {slot}: MET angle {angle} for ({merged_px}, {merged_py})")
        elif angle != 0:
            failures.append(f"slot {slot}: MET angle {angle} for a zero sum")
        if overflow:
            if mag != 65535 or hypot < 65535 / 1.0127 - 1:
                failures.append(f"slot {slot}: magnitude overflow flag with hypot {hypot:.1f}")
        else:
            # Error in units of the bound, 1.0 at the bound itself
            worst["magnitude"] = max(worst["magnitude"], abs(mag - hypot) / (0.0127 * hypot + 1))
        if not overflow and abs(mag - hypot) > 0.0127 * hypot + 1:
            failures.append(f"slot {slot}: magnitude {mag} against hypot {hypot:.1f}")
    return candidates, counts, failures, worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()
    try:
        records = read_records(args.dump)
    except (OSError, ValueError, StopIteration) as error:
        print(f"check_records: cannot read {args.dump}: {error}")
        return 1
    if not records:
        print(f"check_records: no records in {args.dump}")
        return 1
    candidates, counts, failures, worst = check(records)
    for failure in failures[:20]:
        print(f"check_records: {failure}")
    status = "FAIL" if failures else "PASS"
    print(f"check_records: {status} {len(records)} records ({counts['empty']} empty, "
          f"{counts['sums lost']} with sums lost), {candidates} candidates, "
          f"{len(failures)} failures")
    print(f"check_records: worst px, py error {worst['px, py']:.3f} LSB, MET angle error "
          f"{worst['angle']:.3f} LSB, MET magnitude error {worst['magnitude']:.3f} of its bound")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
