"""Bit-accurate model of the equalizer, written from its unit specification.

The trellis keeps each state's whole decision path (register exchange), so the
decisions do not depend on a survivor-pointer traceback.
"""

MIDAMBLE_LEN = 26
TRAIN_SPLIT = 13
MAX_TAPS = 7
ZPAD = 16
BM_SHIFT = 10
BM_MAX = (1 << 19) - 1
METRIC_UNUSED = (1 << 20) - 1
INV_SQRT2 = 23170  # Q0.15
ROT_SHIFT = 15


def tap_products(taps):
    """taps: 7 (i, q) integer pairs. Returns [tap][point] -> (i, q)."""
    table = []
    for bi, bq in taps:
        wi = ((bi - bq) * INV_SQRT2 + (1 << (ROT_SHIFT - 1))) >> ROT_SHIFT
        wq = ((bi + bq) * INV_SQRT2 + (1 << (ROT_SHIFT - 1))) >> ROT_SHIFT
        row = []
        for point in range(8):
            re, im = (bi, bq) if point % 2 == 0 else (wi, wq)
            for _ in range(point // 2):
                re, im = -im, re
            row.append((re, im))
        table.append(row)
    return table


def branch_metric(zi, zq):
    return min(BM_MAX, (zi * zi + zq * zq) >> BM_SHIFT)


class Burst:
    """One burst as the equalizer sees it."""

    def __init__(self, gmsk, train_bits, train_start, burst_len, b_right, b_left, samples):
        self.gmsk = gmsk
        self.num_states = 2 if gmsk else 8
        self.train_bits = train_bits  # list of 26 bits, bit k is training symbol k
        self.train_start = train_start
        self.burst_len = burst_len
        self.tables = {"right": tap_products(b_right), "left": tap_products(b_left)}
        self.samples = samples  # buffer entries, (i, q), entry 0 is burst symbol -ZPAD

    def point(self, state):
        return 4 * state if self.gmsk else state

    def train_state(self, k):
        bit = self.train_bits[k]
        return bit if self.gmsk else 4 * bit

    def residual(self, half, n, src, older):
        """y[n] less the tap-1 term of src and the fed-back older symbols (newest first)."""
        table = self.tables[half]
        yi, yq = self.samples[n + ZPAD]
        pi, pq = table[1][self.point(src)]
        zi, zq = yi - pi, yq - pq
        for k, state in enumerate(older[: MAX_TAPS - 2], start=2):
            pi, pq = table[k][self.point(state)]
            zi, zq = zi - pi, zq - pq
        return zi, zq

    def metrics_from(self, half, n, src, older):
        table = self.tables[half]
        zi, zq = self.residual(half, n, src, older)
        out = []
        for x in range(self.num_states):
            pi, pq = table[0][self.point(x)]
            out.append(branch_metric(zi - pi, zq - pq))
        return out

    # TRAINING SLICES
    def training_symbols(self):
        out = []
        for k in range(MIDAMBLE_LEN):
            n = self.train_start + k
            if k < TRAIN_SPLIT:
                half = "left"
                src = self.train_state(k + 1)
                older = [self.train_state(k + j) for j in range(2, MAX_TAPS)]
            else:
                half = "right"
                src = self.train_state(k - 1)
                older = [self.train_state(k - j) for j in range(2, MAX_TAPS)]
            bms = self.metrics_from(half, n, src, older)
            low = min(bms)
            decision = bms.index(low)
            metric = [m - low for m in bms]
            out.append((n, decision, self.relative(self.pad(metric), decision), bms[decision]))
        return out

    def pad(self, metric):
        return list(metric) + [METRIC_UNUSED] * (8 - len(metric))

    # ONE HALF
    def run_half(self, half):
        if half == "right":
            symbols = list(range(self.train_start + MIDAMBLE_LEN, self.burst_len))
            start = self.train_state(MIDAMBLE_LEN - 1)
            start_older = [self.train_state(MIDAMBLE_LEN - 1 - j) for j in range(1, MAX_TAPS - 1)]
        else:
            symbols = list(range(self.train_start - 1, -1, -1))
            start = self.train_state(0)
            start_older = [self.train_state(j) for j in range(1, MAX_TAPS - 1)]
        if not symbols:
            return []

        states = range(self.num_states)
        hyp = {}
        # survivors: state -> (metric, older symbols newest first, path of (state, bm))
        survivors = None
        for step, n in enumerate(symbols):
            if survivors is None:
                sources = {start: (0, start_older, [])}
            else:
                sources = survivors
            cand = {}
            rows = {}
            for s in sorted(sources):
                pm, older, path = sources[s]
                bms = self.metrics_from(half, n, s, older)
                rows[s] = min(pm + bm for bm in bms)
                for x in states:
                    c = pm + bms[x]
                    if x not in cand or c < cand[x][0]:
                        cand[x] = (c, s, bms[x])
            best = min(c for c, _, _ in cand.values())
            if survivors is not None:
                hyp[symbols[step - 1]] = self.pad([rows[s] - best for s in states])
            new = {}
            for x in states:
                c, s, bm = cand[x]
                pm, older, path = sources[s]
                new[x] = (c - best, ([s] + older)[: MAX_TAPS - 2], path + [(x, bm)])
            survivors = new

        final = [survivors[x][0] for x in states]
        end = final.index(0)
        hyp[symbols[-1]] = self.pad(final)
        path = survivors[end][2]
        out = []
        for n, (state, bm) in zip(symbols, path):
            out.append((n, state, self.relative(hyp[n], state), bm))
        return out

    def relative(self, metric, decision):
        """Metrics against the decision, a competitor the look-ahead row prefers clamped to 0."""
        ref = metric[decision]
        out = [max(0, m - ref) for m in metric[: self.num_states]]
        return self.pad(out)

    def equalize(self):
        """Symbols in the order the equalizer emits them."""
        train = self.training_symbols()
        right = self.run_half("right")
        left = self.run_half("left")
        order = train + right[::-1] + left[::-1]
        return order
