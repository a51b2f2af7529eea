#!/usr/bin/env python3
"""Stimulus and expected ring contents for the DMA smoke test.

The model places records one at a time in input order. Tails, enables and stop clears change
only between phases, while the DMA is idle, so the outcome does not depend on bus timing.
"""
import sys
from pathlib import Path

import numpy as np

SEED = 20250
SLOT_BYTES = 512
MASK32 = 0xFFFF_FFFF

RING_BASE = [0x0000_0012_3400_0000, 0x0000_0000_0002_0000, 0xFFFF_0000_0100_0000, 0x0000_0000_4000_0000]
RING_LOG2 = [2, 1, 3, 2]


class Ring:
    def __init__(self, base, log2):
        self.base = base
        self.slots = 1 << log2
        self.mask = 2 * self.slots - 1
        self.head = 0
        self.tail = 0
        self.seq = 1
        self.drops = 0
        self.stopped = False
        self.enabled = False

    def full(self):
        return ((self.head - self.tail) & self.mask) >= self.slots

    def slot_addr(self, pointer):
        return self.base + (pointer & (self.slots - 1)) * SLOT_BYTES


def make_record(rng, ring, words):
    data = [int.from_bytes(rng.bytes(16), "little") for _ in range(words)]
    length = 16 * words
    data[0] = (data[0] & ~0xFFFF) | length
    return {"ring": ring, "words": data, "length": length}


def run_phase(rings, phase, stats):
    """Apply a phase's records to the rings; return the commits and the pulse counts."""
    commits = []
    full_pulses = 0
    error_pulses = 0
    errors = set(phase["errors"])
    for index, rec in enumerate(phase["records"]):
        if phase["drain"] and index in (1, 2):
            # buffered behind the started record, or offered during the drain
            stats["discarded"] += 1
            continue
        ring = rings[rec["ring"]]
        if not ring.enabled or ring.stopped:
            ring.drops += 1
            stats["dropped"] += 1
            continue
        if ring.full():
            ring.drops += 1
            full_pulses += 1
            stats["dropped"] += 1
            continue
        addr = ring.slot_addr(ring.head)
        hit = {addr, addr + 16} & errors
        if hit:
            errors -= hit
            ring.drops += 1
            ring.stopped = True
            error_pulses += 1
            stats["dropped"] += 1
            continue
        desc = (ring.seq & MASK32) | (rec["length"] << 32) | (1 << 48) | ((ring.drops & MASK32) << 64)
        commits.append((index, addr, desc))
        ring.drops = 0
        ring.seq += 1
        ring.head = (ring.head + 1) & ring.mask
        stats["committed"] += 1
    return commits, full_pulses, error_pulses


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    rings = [Ring(b, l) for b, l in zip(RING_BASE, RING_LOG2)]
    stats = {"committed": 0, "dropped": 0, "discarded": 0}

    def records(count, weights, shortest=4, longest=26):
        recs = []
        for _ in range(count):
            ring = int(rng.choice(4, p=weights))
            words = int(rng.integers(shortest, longest + 1))
            recs.append(make_record(rng, ring, words))
        return recs

    phases = []
    # full rings and a disabled ring, tails left at 0
    phases.append({"enable": [1, 1, 1, 0], "tail_to_head": False, "clear": 0, "errors": [],
                   "records": records(16, [0.35, 0.25, 0.25, 0.15]), "busy": 20})
    # software has read every slot; one body error on ring 2, one descriptor error on ring 0
    phases.append({"enable": [1, 1, 1, 1], "tail_to_head": True, "clear": 0, "errors": "auto",
                   "records": records(14, [0.3, 0.1, 0.45, 0.15]), "busy": 40})
    # stops cleared, the first records carry the counts
    phases.append({"enable": [1, 1, 1, 1], "tail_to_head": True, "clear": 0b0101, "errors": [],
                   "records": records(12, [0.3, 0.2, 0.3, 0.2]), "busy": 60})
    # heavy backpressure with one ring disabled
    phases.append({"enable": [1, 0, 1, 1], "tail_to_head": True, "clear": 0, "errors": [],
                   "records": records(12, [0.25, 0.25, 0.25, 0.25]), "busy": 75})
    # soft reset with one record started, one buffered and one offered during the drain
    phases.append({"enable": [1, 1, 1, 1], "tail_to_head": True, "clear": 0, "errors": [],
                   "records": records(8, [0.4, 0.2, 0.2, 0.2]), "busy": 30, "drain": True})
    # short records back to back on an idle bus, shorter than the allocation pipeline
    short = [make_record(rng, ring, 1) for ring in (0, 1, 2, 3)]
    phases.append({"enable": [1, 1, 1, 1], "tail_to_head": True, "clear": 0, "errors": [],
                   "records": short + records(16, [0.4, 0.2, 0.2, 0.2], 1, 2), "busy": 0})
    for phase in phases:
        phase.setdefault("drain", False)

    lines = []
    expect = []
    lines.append(f"{len(rings):x}")
    for ring in rings:
        lines.append(f"{ring.base:016x} {ring.slots.bit_length() - 1:x}")
    lines.append(f"{len(phases):x}")
    for number, phase in enumerate(phases):
        for ring, enable in zip(rings, phase["enable"]):
            ring.enabled = bool(enable)
        if phase["tail_to_head"]:
            for ring in rings:
                ring.tail = ring.head
        for r, ring in enumerate(rings):
            if phase["clear"] >> r & 1:
                ring.stopped = False
        if phase["errors"] == "auto":
            # the second ring-2 record's first body burst and the first ring-0 descriptor
            errors = []
            ring2 = [i for i, rec in enumerate(phase["records"]) if rec["ring"] == 2]
            ring0 = [i for i, rec in enumerate(phase["records"]) if rec["ring"] == 0]
            assert len(ring2) >= 3 and len(ring0) >= 1
            r2 = rings[2]
            errors.append(r2.slot_addr(r2.head + 1) + 16)
            errors.append(rings[0].slot_addr(rings[0].head))
            phase["errors"] = errors
        enable_mask = sum(e << r for r, e in enumerate(phase["enable"]))
        lines.append(f"{enable_mask:x} {phase['clear']:x} {phase['busy']:x} {int(phase['drain']):x}")
        lines.append(" ".join(f"{ring.tail:x}" for ring in rings))
        lines.append(f"{len(phase['errors']):x} " + " ".join(f"{a:016x}" for a in phase["errors"]))
        lines.append(f"{len(phase['records']):x}")
        for rec in phase["records"]:
            lines.append(f"{rec['ring']:x} {len(rec['words']):x} " +
                         " ".join(f"{w:032x}" for w in rec["words"]))
        commits, full_pulses, error_pulses = run_phase(rings, phase, stats)
        expect.append(" ".join(f"{ring.head:x}" for ring in rings))
        expect.append(" ".join(f"{ring.drops & MASK32:x}" for ring in rings))
        stopped = sum(int(ring.stopped) << r for r, ring in enumerate(rings))
        full = sum(int(ring.full()) << r for r, ring in enumerate(rings))
        expect.append(f"{stopped:x} {full:x} {full_pulses:x} {error_pulses:x} {len(commits):x}")
        for index, addr, desc in commits:
            expect.append(f"{index:x} {addr:016x} {desc:032x}")
        print(f"phase {number}: {len(phase['records'])} records, {len(commits)} committed, "
              f"{full_pulses} full drops, {error_pulses} errors")
    (out / "dma_case.txt").write_text("\n".join(lines) + "\n")
    (out / "dma_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"committed {stats['committed']}, dropped {stats['dropped']}, "
          f"discarded {stats['discarded']}")


if __name__ == "__main__":
    main()
