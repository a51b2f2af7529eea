"""Files the testbenches read: hex words one per line, and plain text fields."""

import json
import os

import numpy as np

from . import params as P


def twos(value, bits):
    return int(value) & ((1 << bits) - 1)


def pack_iq(i, q, bits):
    """{Q, I} with I in the low bits, as in_iq_t and iq_t."""
    return (twos(q, bits) << bits) | twos(i, bits)


def pack_ant_iq(sample, antennas=P.MAX_ANT, bits=P.IQ_BITS):
    """ant_iq_t: antenna a in bits [2*bits*(a+1)-1 : 2*bits*a], missing antennas zero."""
    word = 0
    for a in range(min(len(sample), antennas)):
        v = sample[a]
        word |= pack_iq(int(np.real(v)), int(np.imag(v)), bits) << (2 * bits * a)
    return word


def write_words(path, words, bits):
    digits = (bits + 3) // 4
    with open(path, "w") as f:
        for w in words:
            f.write(f"{int(w):0{digits}x}\n")


def write_antenna_streams(folder, i_words, q_words):
    """ant<a>.hex: one 32-bit {Q, I} sample per line, per antenna."""
    for a in range(i_words.shape[0]):
        words = [pack_iq(i, q, P.IN_IQ_BITS) for i, q in zip(i_words[a], q_words[a])]
        write_words(os.path.join(folder, f"ant{a}.hex"), words, 2 * P.IN_IQ_BITS)


def write_windows(path, windows):
    """One ant_iq_t per line (96 bits), windows one after another."""
    words = []
    for w in windows:
        for k in range(w.shape[1]):
            words.append(pack_ant_iq(w[:, k]))
    write_words(path, words, 2 * P.IQ_BITS * P.MAX_ANT)


def record_words(record_bytes):
    """128-bit words of a record, byte 0 in bits 7:0."""
    out = []
    for k in range(0, len(record_bytes), 16):
        chunk = record_bytes[k : k + 16]
        out.append(int.from_bytes(chunk, "little"))
    return out


def write_records(path, records):
    words = []
    for r in records:
        words += record_words(r.to_bytes())
    write_words(path, words, 128)


def write_text(path, rows):
    with open(path, "w") as f:
        for row in rows:
            f.write(" ".join(str(int(v)) for v in row) + "\n")


def write_json(path, obj):
    with open(path, "w") as f:
        json.dump(obj, f, indent=1, default=_plain)


def _plain(v):
    if isinstance(v, (np.integer,)):
        return int(v)
    if isinstance(v, (np.floating,)):
        return float(v)
    if isinstance(v, np.ndarray):
        if np.iscomplexobj(v):
            return [[float(x.real), float(x.imag)] for x in v.ravel()]
        return v.tolist()
    if isinstance(v, complex):
        return [v.real, v.imag]
    raise TypeError(type(v))
