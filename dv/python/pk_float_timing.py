import argparse
import ast
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pk_channels as pc  # noqa: E402

TAPS = 32
DFE_TAPS = 16
TWO_LEVEL = 5.0
RMAX = 1.0 - 2.0 ** -12
PPM_SET = (-200.0, -100.0, 0.0, 100.0, 200.0)


class Plan:
    # Loop shifts as in the registers: a step of 2^-KP sample per interpolant per LU^2.
    def __init__(self, **kw):
        self.cursor = 8
        self.acq_kp, self.acq_ki = 10, 19
        self.trk_kp, self.trk_ki = 12, 25
        self.acq_len = 4096  # decisions in the acquisition gear from the release, None for through SYNC
        self.anchor = "reference"  # "reference", "centroid" or None
        self.anchor_shift = 4
        self.hold = 4.0  # loop held until the MSE falls below this, LU^2, 0 for never
        self.gate = 0.5  # update skipped when |e| is above this, LU, 0 for never
        self.agc = 2048  # decisions before BLIND, nothing adapts
        self.blind = 6000  # BLIND and SYNC, FFE alone on two-level decisions
        self.train = 65536
        # Gear tables of the cold start, counted from TRAIN: FFE 14, 13, 13, 16 and DFE 14, 11,
        # 12, 15 with gears ending at 64, 4,160 and 65,600 decisions. BLIND runs in gear 0.
        self.gear_ends = (64, 4160, 65600)
        self.ffe_gears = (14, 13, 13, 16)
        self.dfe_gears = (14, 11, 12, 15)
        self.gain_shift = 14
        self.pole_shift = 20
        self.loop_delay = 2  # symbols from a decision to the first interpolant its update reaches
        self.slip_gap = 64
        self.noise_db = 34.0
        self.start = "cold"  # "cold" for 0.375, 0.75, 0.375 around the cursor, "single" for one tap
        self.hold_taps = False  # c_K and b1 held
        self.dfe_off = False  # the whole DFE held at zero
        for key, value in kw.items():
            if not hasattr(self, key):
                raise KeyError(key)
            setattr(self, key, value)


# CHANNEL AT THE ADC

def far_pulse(channel, t):
    # Response to one symbol at t = 0, t in symbols, as the channel BFM evaluates it
    x = np.asarray(t, dtype=float) * pc.POINTS
    base = np.floor(x)
    out = pc.response_at(channel.far_table, channel.far_terms, base.astype(np.int64), x - base)
    out[x < 0] = 0.0
    return out


def adc_samples(channel, levels, samples, phase, ppm, rng, noise_db):
    # Sample n at (n + phase) / 2 far-end symbols, stretched by the offset, in LU of the peak.
    # The transformer high-pass and the echo are left out.
    t = (np.arange(samples) + phase) * 0.5 * (1.0 + ppm * 1e-6)
    last = (len(channel.far_table) - 1) / pc.POINTS
    newest = np.floor(t).astype(np.int64)
    x = np.zeros(samples)
    for i in range(int(math.ceil(last)) + 2):
        m = newest - i
        d = t - m
        use = (m >= 0) & (m < len(levels)) & (d < last)
        x[use] += levels[m[use]] * far_pulse(channel, d[use])

    # tails past the table, one recursion over the symbols per term
    m0 = np.floor(t - last).astype(np.int64)
    use = (m0 >= 0) & (m0 < len(levels))
    for amp, tau in channel.far_terms:
        r = math.exp(-1.0 / tau)
        acc = np.zeros(len(levels))
        state = 0.0
        for m in range(len(levels)):
            state = levels[m] + r * state
            acc[m] = state
        x[use] += amp * np.exp(-(t[use] - m0[use] - last) / tau) * acc[m0[use]]

    x /= float(np.max(far_pulse(channel, np.arange(0.0, 8.0, 1.0 / 64.0))))
    sigma = math.sqrt(np.mean(x * x)) * 10.0 ** (-noise_db / 20.0)
    return x + sigma * rng.standard_normal(samples)


def cubic(x, b, mu):
    w = (-mu * (mu - 1.0) * (mu - 2.0) / 6.0, (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
         -(mu + 1.0) * mu * (mu - 2.0) / 2.0, (mu + 1.0) * mu * (mu - 1.0) / 6.0)
    return sum(w[i] * (x[b - 1 + i] if 0 <= b - 1 + i < len(x) else 0.0) for i in range(4))


def centroid(c):
    e = c * c
    return float(np.sum(np.arange(TAPS) * e) / max(np.sum(e), 1e-30))


def sync_lag(decisions, levels, k):
    # Stand-in for SYNC: the delay at which the two-level decisions match the far end best
    window = np.sign(decisions[k - 511:k + 1])
    best, lag = -1.0, 0
    for d in range(64):
        if k - 511 - d < 0:
            break
        score = abs(float(np.mean(window * np.sign(levels[k - 511 - d:k + 1 - d]))))
        if score > best:
            best, lag = score, d
    return lag


# LINK FROM A COLD START

def run(channel, ppm, phase, symbols, plan, seed=1, trace=0):
    rng = np.random.default_rng(seed)
    train_len = plan.agc + plan.blind + plan.train + 64
    data = rng.integers(0, 8, symbols + 64) * 2.0 - 7.0
    prbs = np.where(rng.integers(0, 2, symbols + 64) > 0, TWO_LEVEL, -TWO_LEVEL)
    levels = np.where(np.arange(symbols + 64) < train_len, prbs, data)
    x = adc_samples(channel, levels, 2 * symbols + 40, phase, ppm, rng, plan.noise_db)

    # equalizer: one cursor tap, tails on the line's poles scaled by 0.98
    K = plan.cursor
    c = np.zeros(TAPS)
    if plan.start == "cold":
        c[K - 1:K + 2] = (0.375, 0.75, 0.375)
    else:
        c[K] = 1.0
    power = np.ones(len(channel.far_terms))
    hpower = np.ones(len(channel.far_terms))
    mse = 64.0
    b = np.zeros(DFE_TAPS)
    poles = np.minimum(np.array([math.exp(-1.0 / tau) for _, tau in channel.far_terms]) * 0.98,
                       RMAX)
    gains = np.zeros(len(poles))
    state = np.zeros(len(poles))
    sens = np.zeros(len(poles))
    weights = np.arange(TAPS) - K
    hist = np.zeros(DFE_TAPS + 2)

    # NCO and loop
    v = np.zeros(2 * symbols + 8)
    instant = np.zeros(2 * symbols + 8)  # far-end time of each interpolant, in symbols
    nco = {"mu": 0.0, "base": 0, "age": plan.slip_gap, "slips": 0}
    integ = 0.0
    pending = [0.0] * plan.loop_delay
    delta = 0.0
    z_prev = d_prev = ref_prev = 0.0
    lag = None
    release = None

    out = {name: np.zeros(symbols) for name in ("error", "centroid", "integ", "offset")}
    decisions = np.zeros(symbols)

    def place(n):
        v[n] = cubic(x, nco["base"], nco["mu"])
        instant[n] = (nco["base"] + nco["mu"] + phase) * 0.5 * (1.0 + ppm * 1e-6)
        p = nco["mu"] + delta
        advance = 1
        if p >= 1.0 or p < 0.0:
            if nco["age"] >= plan.slip_gap:
                advance = 2 if p >= 1.0 else 0
                p += 1.0 - advance
            else:
                p = 1.0 - 1e-12 if p >= 1.0 else 0.0
        nco["age"] = 0 if advance != 1 else nco["age"] + 1
        nco["slips"] += advance != 1
        nco["mu"] = p
        nco["base"] += advance

    for n in range(2 * plan.loop_delay):
        place(n)

    for k in range(symbols):
        place(2 * (k + plan.loop_delay))
        place(2 * (k + plan.loop_delay) + 1)
        idx = 2 * k + 1 - np.arange(TAPS)
        taps = np.where(idx >= 0, v[np.maximum(idx, 0)], 0.0)
        fb = hist[1:DFE_TAPS + 1]
        state = poles * state + hist[DFE_TAPS + 1]
        z = float(c @ taps) - float(b @ fb) - float(gains @ state)

        # decision or reference
        if k < plan.agc + plan.blind:
            mode = "blind"
            d = TWO_LEVEL if z >= 0 else -TWO_LEVEL
        elif k - lag < train_len:
            mode = "train"
            d = levels[k - lag]
        else:
            mode = "data"
            d = float(np.clip(2.0 * np.floor(z / 2.0) + 1.0, -7.0, 7.0))
        decisions[k] = d
        if lag is None and k == plan.agc + plan.blind - 1:
            lag = sync_lag(decisions, levels, k)
        e = z - d

        # adaptation
        # Tail steps are normalised by the running power of each section, because the raw step
        # diverges on the long tails of the worst lines.
        power += (state * state - power) * 2.0 ** -8
        h = gains * sens
        hpower += (h * h - hpower) * 2.0 ** -8
        keep_c, keep_b = c[K], b[0]
        gear = int(np.searchsorted(plan.gear_ends, max(k - plan.agc - plan.blind, 0), "right"))
        if mode == "blind" and k >= plan.agc:
            c -= 2.0 ** -plan.ffe_gears[0] * e * taps
        elif mode != "blind":
            c -= 2.0 ** -plan.ffe_gears[gear] * e * taps
            if not plan.dfe_off:
                b += 2.0 ** (1 - plan.dfe_gears[gear]) * e * fb
            gains += 2.0 ** -plan.gain_shift * e * state / np.maximum(power, 1.0)
            poles = np.clip(poles + 2.0 ** -plan.pole_shift * e * h / np.maximum(hpower, 1.0),
                            -RMAX, RMAX)
        if plan.hold_taps:
            c[K], b[0] = keep_c, keep_b
        sens = state + poles * sens

        # timing loop
        ref = taps[K]
        theta = z * d_prev - z_prev * d
        if plan.anchor == "reference":
            theta += 2.0 ** -plan.anchor_shift * (ref * d_prev - ref_prev * d)
        elif plan.anchor == "centroid":
            theta -= 2.0 ** -plan.anchor_shift * float(weights @ (c * c))
        if release is None and (not plan.hold or mse < plan.hold):
            release = k
        if release is None or (plan.gate and abs(e) > plan.gate):
            theta = 0.0
        if plan.acq_len is None:
            acquire = k < plan.agc + plan.blind
        else:
            acquire = release is None or k < release + plan.acq_len
        kp, ki = (plan.acq_kp, plan.acq_ki) if acquire else (plan.trk_kp, plan.trk_ki)
        integ = float(np.clip(integ + theta * 2.0 ** -ki, -400e-6, 400e-6))
        mse += (e * e - mse) * 2.0 ** -8
        pending.append(float(np.clip(integ + theta * 2.0 ** -kp, -2.0 ** -8, 2.0 ** -8)))
        delta = pending.pop(0)
        z_prev, d_prev, ref_prev = z, d, ref
        hist = np.roll(hist, 1)
        hist[1] = d

        out["error"][k] = e
        out["centroid"][k] = centroid(c)
        out["integ"][k] = -integ * 1e6
        out["offset"][k] = instant[2 * k + 1 - K] - k
        if trace and (k + 1) % trace == 0:
            window = out["error"][k + 1 - trace:k + 1]
            print("  %7d %-5s MSE %.4f integrator %7.1f ppm centroid %6.3f c_K %.3f offset %7.3f "
                  "slips %d" % (k + 1, mode, float(np.mean(window * window)), out["integ"][k],
                                out["centroid"][k], c[K], out["offset"][k], nco["slips"]))
    out["slips"] = nco["slips"]
    out["release"] = release
    out["c"] = c
    return out


def settle(integs, target, tolerance):
    outside = np.nonzero(np.abs(integs - target) > tolerance)[0]
    return 0 if len(outside) == 0 else int(outside[-1]) + 1


def acquisition(channel, plan, symbols, phase):
    sync = plan.agc + plan.blind
    after = sync + plan.train
    print("ppm   integrator at AGC end, SYNC end, within 20 ppm from, last 10,000; MSE; "
          "cursor offset at SYNC end, after TRAIN (symbols); centroid after TRAIN")
    for ppm in PPM_SET:
        r = run(channel, ppm, phase, symbols, plan, seed=3)
        i, off, cent, e = r["integ"], r["offset"], r["centroid"], r["error"]
        print("%+4.0f  %7.1f %7.1f %6d %7.1f..%7.1f  %.4f  %.3f %.3f..%.3f  %.3f..%.3f" % (
            ppm, i[plan.agc - 1], i[sync - 1], settle(i, ppm, 20.0), i[-10000:].min(),
            i[-10000:].max(), float(np.mean(e[-10000:] ** 2)), off[sync - 1], off[after:].min(),
            off[after:].max(), cent[after:].min(), cent[after:].max()))


def table_row(job):
    name, noise_db, ppm, symbols, phase, fields = job
    plan = Plan(**dict(fields, noise_db=noise_db))
    channel = pc.read_channel(os.path.join(pc.CASES, "channels", name + ".txt"))
    r = run(channel, ppm, phase, symbols, plan, seed=3)
    sync = plan.agc + plan.blind
    after = sync + plan.train
    i, off, e = r["integ"], r["offset"], r["error"]
    late = i[symbols // 2:]
    return ("%-5s %4.0f %+5.0f %8.1f %8s %8d %7.1f..%6.1f %7.3f %7.3f %6.3f %5d" % (
        name, noise_db, ppm, i[sync - 1], "-" if r["release"] is None else str(r["release"]),
        settle(i, ppm, 20.0), late.min(), late.max(), float(np.mean(e[after - 2000:after] ** 2)),
        float(np.mean(e[-10000:] ** 2)), off[after:].max() - off[after:].min(), r["slips"]))


def table(plan_fields, channels, symbols, phase):
    # One cold start per channel and offset, three at a time
    import multiprocessing
    jobs = [(name, noise_db, ppm, symbols, phase, plan_fields)
            for name, noise_db in channels for ppm in (-200.0, 0.0, 200.0)]
    print("line  SNR    ppm  I at SYNC  release  I in 20 ppm from  I over the second half  "
          "MSE end of TRAIN  MSE last 10,000  cursor span after TRAIN  slips")
    with multiprocessing.Pool(3) as pool:
        for row in pool.imap(table_row, jobs):
            print(row, flush=True)


def long_run(channel, plan, symbols, phase):
    after = plan.agc + plan.blind + plan.train
    r = run(channel, 200.0, phase, symbols, plan, seed=7)
    e, i, off, cent = r["error"], r["integ"], r["offset"], r["centroid"]
    worst = max(float(np.mean(e[j:j + 10000] ** 2)) for j in range(after, symbols, 10000))
    print("+200 ppm, %d symbols, %d slips: after TRAIN the cursor offset stays in %.3f..%.3f "
          "symbols, the centroid in %.3f..%.3f taps, the integrator in %.1f..%.1f ppm, worst "
          "MSE over 10,000 symbols %.4f" % (symbols, r["slips"], off[after:].min(),
                                             off[after:].max(), cent[after:].min(),
                                             cent[after:].max(), i[after:].min(), i[after:].max(),
                                             worst))


def fixed_phase(channel, plan, symbols):
    # Loop off: FFE centroid of a cold start trained at fixed sampling phases
    plan.acq_kp = plan.acq_ki = plan.trk_kp = plan.trk_ki = 60
    plan.anchor = None
    plan.hold = plan.gate = 0.0
    for phase in (0.0, 0.5, 1.0, 1.5):
        r = run(channel, 0.0, phase, symbols, plan, seed=3)
        print("phase %.2f sample: centroid %.3f taps, MSE %.4f" % (
            phase, r["centroid"][-1], float(np.mean(r["error"][-3000:] ** 2))))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Float64 timing loop from a cold start")
    parser.add_argument("--channel", default="ch04")
    parser.add_argument("--symbols", type=int, default=60000)
    parser.add_argument("--phase", type=float, default=0.45, help="far-end phase, samples")
    parser.add_argument("--long", action="store_true", help="one run at +200 ppm")
    parser.add_argument("--fixed-phase", action="store_true", help="centroid against phase")
    parser.add_argument("--trace", type=float, default=None, help="one run at this ppm, traced")
    parser.add_argument("--table", nargs="*", default=None,
                        help="lines and input SNR, name:dB, each at -200, 0 and +200 ppm")
    parser.add_argument("--set", nargs="*", default=[], help="plan fields, name=value")
    args = parser.parse_args(argv)
    fields = {}
    for item in args.set:
        key, value = item.split("=", 1)
        fields[key] = ast.literal_eval(value)
    plan = Plan(**fields)
    if args.table is not None:
        lines = [(item.split(":")[0], float(item.split(":")[1])) for item in args.table]
        table(fields, lines, args.symbols, args.phase)
        return 0
    channel = pc.read_channel(os.path.join(pc.CASES, "channels", args.channel + ".txt"))
    if args.trace is not None:
        run(channel, args.trace, args.phase, args.symbols, plan, seed=3, trace=1000)
    elif args.long:
        long_run(channel, plan, args.symbols, args.phase)
    elif args.fixed_phase:
        fixed_phase(channel, plan, args.symbols)
    else:
        acquisition(channel, plan, args.symbols, args.phase)
    return 0


if __name__ == "__main__":
    sys.exit(main())
