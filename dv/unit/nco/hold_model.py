INDEX_MOD = 1 << 25  # {frame, slot}
HOLD_DEPTH = 2  # estimates held per carrier
HOLD_AHEAD = 3  # slots a held target may lead the last strobe


def index_ahead(a, b):
    """a is 1 to HOLD_AHEAD slots after b, the range of a held target."""
    return 1 <= (a - b) % INDEX_MOD <= HOLD_AHEAD


def hold_insert(held, target, error):
    """Adds an on-time estimate to a carrier's hold; returns the estimates dropped.
    One with the same target is replaced, and a third estimate is dropped."""
    for n, (t, _e) in enumerate(held):
        if t == target:
            held[n] = (target, error)
            return 1
    if len(held) < HOLD_DEPTH:
        held.append((target, error))
        return 0
    return 1


def hold_strobe(held, index):
    """Strobe starting slot index; returns the applied error or None and the drops."""
    hit = None
    dropped = 0
    for t, e in list(held):
        if t == index:
            hit = e
            held.remove((t, e))
        elif not index_ahead(t, index):
            dropped += 1
            held.remove((t, e))
    return hit, dropped
