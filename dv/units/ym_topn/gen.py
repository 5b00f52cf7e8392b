#!/usr/bin/env python3
"""Top-N record CRC vectors from zlib."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from crc_vectors import write_crc_vectors  # noqa: E402

SEED = 15
MESSAGES = 24
BEAT_BYTES = 8
MAX_BEATS = 17


def main():
    # Make the first message a whole top-N record
    path = write_crc_vectors("topn_crc.txt", SEED, MESSAGES, BEAT_BYTES, MAX_BEATS, first_full=True)
    print(f"gen: {MESSAGES} top-N CRC vectors in {path}")


if __name__ == "__main__":
    main()
