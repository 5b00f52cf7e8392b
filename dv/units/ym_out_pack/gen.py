#!/usr/bin/env python3
"""Record CRC vectors from zlib."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from crc_vectors import write_crc_vectors  # noqa: E402

SEED = 6
MESSAGES = 12
BEAT_BYTES = 32
MAX_BEATS = 56


def main():
    path = write_crc_vectors("record_crc.txt", SEED, MESSAGES, BEAT_BYTES, MAX_BEATS)
    print(f"gen: {MESSAGES} record CRC vectors in {path}")


if __name__ == "__main__":
    main()
