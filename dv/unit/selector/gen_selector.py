import argparse
from pathlib import Path

import numpy as np

import selector_model as M

# WINDOW AND TABLES
BUFFER = 512
WIN_MAX = 376
LAYOUT = (
    (3, 58, 61, 87, 58, 148),
    (3, 57, 58, 84, 61, 145),
)
COV_ENTRIES = 36
MODES = ("main", "reset", "cycles")


def signed(value, width):
    return int(value) & ((1 << width) - 1)


def hexw(value, width):
    return format(signed(value, width), "0{}x".format((width + 3) // 4))


# STIMULUS
def draw_window(rng):
    scale = rng.choice([64, 512, 2048], size=(BUFFER, M.MAX_ANT, 1))
    values = np.floor(rng.random((BUFFER, M.MAX_ANT, 2)) * 2 * scale - scale).astype(int)
    pick = rng.integers(0, 20, size=(BUFFER, M.MAX_ANT))
    corners = rng.choice([-2048, 2047], size=(BUFFER, M.MAX_ANT, 2))
    values[pick == 0] = corners[pick == 0]
    values[pick == 1] = 0
    return [[(int(values[n, a, 0]), int(values[n, a, 1])) for a in range(M.MAX_ANT)]
            for n in range(BUFFER)]


def draw_taps(rng, scale):
    taps = []
    for _ in range(M.MAX_TAPS):
        if rng.integers(0, 40) == 0:
            taps.append((-32768, int(rng.integers(-32768, 32768))))
        else:
            taps.append((int(rng.integers(-scale, scale)), int(rng.integers(-scale, scale))))
    return taps


def draw_noise(rng):
    pick = rng.integers(0, 12)
    if pick == 0:
        return 0
    if pick == 1:
        return int(rng.choice([1, 2, (1 << 32) - 1]))
    return int(rng.integers(1, 1 << int(rng.integers(4, 33)), dtype=np.int64))


def draw_channel(rng, num_ant, num_taps):
    streams = 2 * num_ant
    used = M.taps_used(num_taps)
    h = [[(0, 0)] * M.MAX_TAPS for _ in range(M.MAX_STREAMS)]
    noise = [0] * M.MAX_STREAMS
    for s in range(streams):
        h[s] = draw_taps(rng, int(rng.choice([256, 4096, 32768])))
        noise[s] = draw_noise(rng)
    # Taps at L and above are large so that a selector summing them picks another stream.
    if rng.integers(0, 2) == 0:
        for s in range(streams):
            for k in range(used, M.MAX_TAPS):
                h[s][k] = (int(rng.integers(20000, 32768)) * int(rng.choice([-1, 1])),
                           int(rng.integers(20000, 32768)))
    # Equal energies: a second stream gets the taps of the strongest one, permuted.
    if streams > 1 and rng.integers(0, 4) == 0:
        best, _ = M.choose_stream(h, num_taps, streams)
        other = int(rng.integers(0, streams - 1))
        if other >= best:
            other += 1
        for k in range(used):
            i, q = h[best][k]
            h[other][k] = (q, i) if rng.integers(0, 2) else (i, q)
    return h, noise


def draw_job(rng, index, num_ant, mode, loop_quality):
    job = {}
    if mode == "cycles":
        job["no_burst"] = 1 if index % 8 == 5 else 0
    else:
        job["no_burst"] = 1 if rng.integers(0, 100) < 15 else 0
    job["buffer"] = int(rng.integers(0, 2))
    carriers = (0, 1, 2, 34) if mode == "main" else tuple(range(35))
    job["carrier"] = int(rng.choice(carriers))
    job["frame"] = int(rng.integers(0, 1 << 22))
    job["slot"] = 2 * int(rng.integers(0, 4)) + job["buffer"]
    job["table_bank"] = int(rng.integers(0, 2))
    job["num_taps"] = int(rng.choice([0, 7])) if mode == "cycles" else int(rng.integers(0, 8))
    train_start = LAYOUT[job["table_bank"]][2]

    # Entry 0 phase 0 is window sample offset, the last entry offset + 359.
    used = M.taps_used(job["num_taps"])
    pick = rng.integers(0, 20)
    if pick == 0:
        offset = int(rng.integers(140, 200))
    elif pick < 4:
        offset = int(rng.integers(-40, -1))
    else:
        offset = int(rng.integers(-12, 40))
    job["mid_start"] = 2 * (train_start + M.ZPAD) + offset + 2 * (used - 1)
    job["length"] = WIN_MAX if rng.integers(0, 3) == 0 else int(rng.integers(300, WIN_MAX + 1))
    first = offset
    last = offset + 2 * M.ZLEN - 1
    pick = rng.integers(0, 6)
    if pick == 0:
        job["guard_open"], job["guard_close"] = 0, BUFFER - 1
    elif pick == 1:
        job["guard_open"], job["guard_close"] = 0, job["length"]
    else:
        job["guard_open"] = max(0, first + int(rng.integers(-20, 40)))
        job["guard_close"] = min(BUFFER - 1, max(job["guard_open"], last + int(rng.integers(-40, 20))))
    job["nominal"] = int(rng.integers(30, 50))
    job["half_sample"] = int(rng.integers(0, 2))
    job["timestamp"] = int(rng.integers(0, 1 << 62, dtype=np.int64))
    job["gain"] = int(rng.choice([0, 127])) if rng.integers(0, 8) == 0 else int(rng.integers(0, 128))
    job["clip_count"] = int(rng.integers(0, 512))
    job["power"] = int(rng.integers(0, 1 << 32, dtype=np.int64))
    job["nco_freq"] = int(rng.integers(0, 1 << 32, dtype=np.int64))
    job["ring"] = int(rng.integers(0, 4))
    job["settings_changed"] = int(rng.integers(0, 2))

    job["ambiguous"] = 0 if job["no_burst"] else int(rng.integers(0, 10) == 0)
    job["modulation"] = int(rng.integers(0, 2))
    job["tsc"] = int(rng.integers(0, 8))
    job["timing"] = int(rng.integers(-4000, 4000))
    job["peak_energy"] = int(rng.integers(0, 1 << 40, dtype=np.int64))
    job["region_energy"] = int(rng.integers(0, 1 << 40, dtype=np.int64))

    threshold = 16 * loop_quality
    if rng.integers(0, 3) == 0:
        job["snr_db"] = threshold + int(rng.integers(-2, 3))
    else:
        job["snr_db"] = int(rng.integers(-1500, 4000))
    job["cir_db"] = int(rng.integers(-3000, 3000))
    job["freq_error"] = int(rng.integers(-(1 << 31), 1 << 31, dtype=np.int64))

    job["h"], job["noise"] = draw_channel(rng, num_ant, job["num_taps"])
    job["covariance"] = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                         for _ in range(COV_ENTRIES)]

    return job, draw_window(rng)


# FILES
def job_line(job):
    fields = [
        hexw(job["no_burst"], 1), hexw(job["buffer"], 1), hexw(job["carrier"], 6),
        hexw(job["frame"], 22), hexw(job["slot"], 3), hexw(job["length"], 9),
        hexw(job["nominal"], 9), hexw(job["half_sample"], 1), hexw(job["guard_open"], 9),
        hexw(job["guard_close"], 9), hexw(job["timestamp"], 64), hexw(job["gain"], 7),
        hexw(job["clip_count"], 9), hexw(job["power"], 32), hexw(job["nco_freq"], 32),
        hexw(job["table_bank"], 1), hexw(job["num_taps"], 3), hexw(job["ring"], 2),
        hexw(job["settings_changed"], 1), hexw(job["ambiguous"], 1), hexw(job["modulation"], 1),
        hexw(job["tsc"], 3), hexw(job["mid_start"], 9), hexw(job["timing"], 16),
        hexw(job["peak_energy"], 40), hexw(job["region_energy"], 40), hexw(job["snr_db"], 16),
        hexw(job["cir_db"], 16), hexw(job["freq_error"], 32),
    ]
    return " ".join(fields)


def chan_line(job):
    fields = []
    for s in range(M.MAX_STREAMS):
        for i, q in job["h"][s]:
            fields += [hexw(i, 16), hexw(q, 16)]
    fields += [hexw(n, 32) for n in job["noise"]]
    for i, q in job["covariance"]:
        fields += [hexw(i, 16), hexw(q, 16)]
    return " ".join(fields)


def window_word(samples):
    word = 0
    for a in reversed(range(M.MAX_ANT)):
        i, q = samples[a]
        word = (word << 24) | (signed(q, 12) << 12) | signed(i, 12)
    return format(word, "024x")


def buffer_word(samples):
    word = 0
    for a in reversed(range(M.MAX_ANT)):
        i, q = samples[a] if a < len(samples) else (0, 0)
        word = (word << 32) | (signed(q, 16) << 16) | signed(i, 16)
    return format(word, "032x")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=MODES)
    parser.add_argument("outdir")
    parser.add_argument("--antennas", type=int, default=1)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--loop-quality", type=int, default=24)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    num_ant = args.antennas
    streams = 2 * num_ant

    jobs_text, chan_text, windows_text, load_text, req_text, expect_text = [], [], [], [], [], []
    counts = {"burst": 0, "no_burst": 0, "tie": 0, "zeroed": 0, "zero_noise": 0, "low_quality": 0}
    worst_derot = 0.0
    for index in range(args.count):
        job, window = draw_job(rng, index, num_ant, args.mode, args.loop_quality)
        train_start = LAYOUT[job["table_bank"]][2]
        jobs_text.append(job_line(job))
        chan_text.append(chan_line(job))
        windows_text += [window_word(word) for word in window]

        addresses, image = M.load_burst(job, window, train_start, num_ant)
        for address in range(BUFFER):
            key = (address >> 8, address & 255)
            load_text.append(buffer_word(image[key]) if key in image else "0" * 32)
        req_text += [format(a, "03x") for a in addresses]

        # Every kept sample must also be within a rounding step of the ideal rotation.
        for entry in range(M.ZLEN):
            for phase in range(2):
                w = M.window_sample(job["mid_start"], train_start, job["num_taps"], entry, phase)
                if not M.sample_kept(w, job["length"], job["guard_open"], job["guard_close"]):
                    counts["zeroed"] += 1
                    continue
                for a in range(num_ant):
                    d = image[(phase, entry)][a]
                    ideal = M.ideal_derotate(*window[w][a], w, job["modulation"])
                    worst_derot = max(worst_derot, abs(d[0] - ideal[0]), abs(d[1] - ideal[1]))

        stream, energies = M.choose_stream(job["h"], job["num_taps"], streams)
        best = energies[stream]
        if sum(1 for e in energies if e == best) > 1:
            counts["tie"] += 1
        sigma2 = job["noise"][stream]
        noise_milli = M.noise_db_milli(sigma2, job["gain"])
        lowq = M.low_quality(job["no_burst"], job["snr_db"], args.loop_quality)
        counts["no_burst" if job["no_burst"] else "burst"] += 1
        counts["low_quality"] += lowq
        if not job["no_burst"] and noise_milli is None:
            counts["zero_noise"] += 1
        taps = M.combined_taps(job["h"][stream], job["num_taps"])
        fields = [str(stream), hexw(sigma2, 32), "1" if noise_milli is None else "0",
                  str(0 if noise_milli is None else noise_milli), str(lowq)]
        for i, q in taps:
            fields += [hexw(i, 16), hexw(q, 16)]
        expect_text.append(" ".join(fields))

    # Half a step of rounding and up to one step from the Q1.14 coefficients at full scale
    if worst_derot > 1.5:
        raise SystemExit("derotator model off the ideal rotation by {:.3f} LSB".format(worst_derot))

    (out / "meta.txt").write_text("{} {} {} {}\n".format(
        args.count, num_ant, args.loop_quality, M.NOISE_DB_TOL_MILLI))
    (out / "layout.txt").write_text(" ".join(str(v) for bank in LAYOUT for v in bank) + "\n")
    (out / "jobs.txt").write_text("\n".join(jobs_text) + "\n")
    (out / "chan.txt").write_text("\n".join(chan_text) + "\n")
    (out / "windows.hex").write_text("\n".join(windows_text) + "\n")
    (out / "expect_load.hex").write_text("\n".join(load_text) + "\n")
    (out / "expect_req.hex").write_text("\n".join(req_text) + "\n")
    (out / "expect.txt").write_text("\n".join(expect_text) + "\n")
    print("{} jobs, {} antennas: {} bursts, {} no-burst, {} ties, {} zero-noise, {} low quality, "
          "{} zeroed samples, derotator within {:.3f} LSB of the ideal rotation".format(
              args.count, num_ant, counts["burst"], counts["no_burst"], counts["tie"],
              counts["zero_noise"], counts["low_quality"], counts["zeroed"], worst_derot))


if __name__ == "__main__":
    main()
