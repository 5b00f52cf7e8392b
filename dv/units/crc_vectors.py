"""CRC vectors from zlib for the record and top-N unit tests."""

import random
import sys
import zlib
from pathlib import Path


def write_crc_vectors(name, seed, messages, beat_bytes, max_beats, first_full=False):
    """Write random messages of whole beats with their CRC to the cases folder."""
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    # Shift the stream for every run seed but 1
    run_seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = random.Random(seed + 1000 * (run_seed - 1))
    path = outdir / name
    with open(path, "w") as out:
        for index in range(messages):
            count = max_beats if first_full and index == 0 else rng.randint(1, max_beats)
            beats = [rng.getrandbits(8 * beat_bytes) for _ in range(count)]
            message = b"".join(beat.to_bytes(beat_bytes, "little") for beat in beats)
            out.write(f"{len(beats)} {zlib.crc32(message):08x}\n")
            for beat in beats:
                out.write(f"{beat:0{2 * beat_bytes}x}\n")
    return path
