"""Records and reset points for tb_stream_out.

Usage: gen_stream_out.py FOLDER. Every record is 4 to 26 words of 16 bytes, with its length in
bytes 0 and 1 as in a record header. The expected beats are the words split in two, low half
first, with tlast on the last beat.
"""

import sys
from pathlib import Path

import numpy as np

SEED = 3201
NUM_RECORDS = 90
MIN_WORDS, MAX_WORDS = 4, 26


def main(folder):
    rng = np.random.default_rng(SEED)
    records = []
    for r in range(NUM_RECORDS):
        if r % 9 == 0:
            words = MAX_WORDS
        elif r % 9 == 1:
            words = MIN_WORDS
        else:
            words = int(rng.integers(MIN_WORDS, MAX_WORDS + 1))
        data = [int.from_bytes(rng.bytes(16), "little") for _ in range(words)]
        data[0] = (data[0] & ~0xFFFF) | (16 * words)
        records.append(data)

    # soft reset while record 40 is on the port, rst_n while record 65 is
    drain_record, drain_beat = 40, int(rng.integers(1, 2 * len(records[40]) - 1))
    reset_record, reset_beat = 65, int(rng.integers(1, 2 * len(records[65]) - 1))

    with open(folder / "records.txt", "w") as f:
        f.write(f"{NUM_RECORDS:x} {drain_record:x} {drain_beat:x} {reset_record:x} {reset_beat:x}\n")
        for data in records:
            f.write(f"{len(data):x}\n")
            for w in data:
                f.write(f"{w:032x}\n")

    with open(folder / "beats.txt", "w") as f:
        for data in records:
            beats = []
            for w in data:
                beats += [w & ((1 << 64) - 1), w >> 64]
            f.write(f"{len(beats):x}\n")
            for i, b in enumerate(beats):
                f.write(f"{b:016x} {int(i == len(beats) - 1):x}\n")


if __name__ == "__main__":
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    main(out)
