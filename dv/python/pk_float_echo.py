import argparse
import math
import os
import sys
from multiprocessing import Pool

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pk_channels as pc  # noqa: E402
import pk_float_model as fm  # noqa: E402

TAPS = 96
ECHO_DB = 9.0  # echo power over the far-end signal at the ADC, as in ec_converge
SIGMA = 0.002
TX_OFFSET = 8  # cycles from the transmit strobe to the sample grid, as the BFM sees it
MU_GRID = 16
FORMS = ("fxs", "fxb", "fx", "path", "fixed")


# CUBIC LAGRANGE WEIGHTS ON x[m-1 .. m+2]

def cubic(mu):
    return np.array([-mu * (mu - 1) * (mu - 2) / 6.0,
                     (mu + 1) * (mu - 1) * (mu - 2) / 2.0,
                     -(mu + 1) * mu * (mu - 2) / 2.0,
                     (mu + 1) * mu * (mu - 1) / 6.0])


# CHANNEL PIECES

def echo_response(channel, samples):
    # One unit transmit symbol, sampled at offsets 16 r - TX_OFFSET cycles, through the high-pass
    last = len(channel.echo_table) - 1
    out = np.zeros(samples)
    for r in range(samples):
        offset = 16 * r - TX_OFFSET
        if offset < 0:
            continue
        if offset < last:
            out[r] = channel.echo_table[offset]
        else:
            out[r] = sum(a * math.exp(-(offset - last) / (pc.POINTS * tau))
                         for a, tau in channel.echo_terms)
    return pc.high_pass_sequence(channel.hp_hz, out)


def far_samples(channel, levels, count, theta, ppm):
    # Far-end symbol s leaves at theta + s / (1 + ppm) symbols of local time, sample m is at m / 2
    span = (len(channel.far_table) - 1) // pc.POINTS
    scale = 1.0 + ppm * 1e-6
    m = np.arange(count)
    newest = np.floor((m / 2.0 - theta) * scale).astype(np.int64)
    out = np.zeros(count)
    for lag in range(span + 1):
        s = newest - lag
        ok = (s >= 0) & (s < len(levels))
        t = (m / 2.0 - theta - s / scale) * pc.POINTS
        base = np.floor(t).astype(np.int64)
        val = pc.response_at(channel.far_table, channel.far_terms, base, t - base)
        out[ok] += levels[s[ok]] * val[ok]
    # Exponential tails beyond the table, one recursion per term
    for amp, tau in channel.far_terms:
        decay = math.exp(-0.5 / tau)
        state = 0.0
        s_next = 0
        tail = np.zeros(count)
        for i in range(count):
            state *= decay
            while s_next < len(levels) and (i / 2.0 - theta - s_next / scale) >= span + 1:
                age = i / 2.0 - theta - s_next / scale - span
                state += levels[s_next] * amp * math.exp(-age / tau)
                s_next += 1
            tail[i] = state
        out += tail
    return pc.high_pass_sequence(channel.hp_hz, out)


def interpolated_response(channel, mu):
    # Far-end response at the interpolants when the ADC samples sit mu before the far grid
    base = fm.symbol_response(channel, 1.0 - mu)
    w = cubic(mu)
    out = np.zeros(len(base))
    for i in range(4):
        shift = i - 2
        if shift >= 0:
            out[:len(base) - shift] += w[i] * base[shift:]
        else:
            out[-shift:] += w[i] * base[:len(base) + shift]
    return out


def equalizer(channel, mu, gain, cursor, delay, poles):
    problem = fm.Problem.__new__(fm.Problem)
    problem.channel = channel
    problem.phase = mu
    problem.gain = gain
    problem.response = interpolated_response(channel, mu)
    rows = gain * fm.channel_matrix(problem.response).T
    rows[np.abs(rows) < 1e-60] = 0.0
    problem.rows = np.ascontiguousarray(rows)
    problem.covariance = problem.rows.T @ problem.rows
    problem.section_cache = {}
    problem.set_sigma(SIGMA)
    if delay is None:
        delay, _ = problem.best_delay(cursor, poles)
    w, mse, _, _ = problem.solve(delay, poles)
    return w, mse, delay


# ONE RUN

def run(args):
    (name, form, mu0, ppm, symbols, blind, train, switch, gears, floor, extra, seed, cursor) = args
    channel = pc.read_channel(os.path.join(pc.CASES, "channels", name + ".txt"))
    rng = np.random.default_rng(seed)
    samples = 2 * symbols + 8

    # Far end and local transmitter
    far_syms = np.array(pc.far_symbols(seed, train, symbols + 200))
    far_lev = 2.0 * far_syms - 7.0
    tx_lev = 2.0 * rng.integers(0, 8, symbols + 200) - 7.0
    theta = mu0 / 2.0
    far = far_samples(channel, far_lev, samples, theta, ppm)
    er = echo_response(channel, 2 * TAPS + 400)
    truth = np.vstack([er[2:2 + 2 * TAPS:2], er[1:1 + 2 * TAPS:2]])
    far_power = float(np.mean(far[2000:] ** 2))
    up = np.zeros(samples)
    up[0::2] = tx_lev[:(samples + 1) // 2]
    echo = np.convolve(up, er)[:samples]
    # Symbol i reaches even samples through er[2 + 2 j] with i = m / 2 - 1 - j, as the truth says
    echo_scale = math.sqrt(10 ** (ECHO_DB / 10.0) * far_power / float(np.mean(echo[2000:] ** 2)))
    echo *= echo_scale
    truth *= echo_scale
    x = far + echo + rng.normal(0.0, SIGMA, samples)
    echo_only = echo.copy()
    x = np.clip(np.floor(x * 2048.0 + 0.5), -2048, 2047) / 2048.0

    # Equalizer banks over the fraction grid, with one delay and the channel's starting poles
    poles = fm.start_poles(channel)
    gain = fm.agc_gain(fm.symbol_response(channel, 0.0), SIGMA)
    if cursor is None:
        cursor = int(open(os.path.join(pc.CASES, "channels", "index.txt")).read().split(
            name + " ")[1].split()[12])
    banks = []
    delay = None
    for g in range(MU_GRID):
        w, mse, delay = equalizer(channel, g / MU_GRID, gain, cursor, delay, poles)
        banks.append(w)
    c_all = np.array([b[:32] for b in banks])
    b_all_dfe = np.array([b[32:48] for b in banks])
    g_all = np.array([b[48:51] for b in banks])
    p1, p2, a1, a2 = poles

    # Interpolant grid of the far end, genie timing
    interps = 2 * symbols + 4
    n_all = np.arange(interps)
    t_all = 2.0 * theta + n_all / (1.0 + ppm * 1e-6)
    b_all = np.floor(t_all).astype(np.int64)
    mu_all = t_all - b_all
    w_all = cubic(mu_all).T
    v = np.zeros(interps)
    v_res = np.zeros(interps)
    v_echo = np.zeros(interps)
    u_res = np.zeros(samples)
    u_echo = gain * echo_only
    filt = np.zeros((2, symbols + 200))  # transmit levels through the even and odd FFE taps
    filt_done = 0
    c_now = c_all[0]
    res_power = 0.0
    echo_power = 0.0

    # Receiver state
    h = np.zeros((2, TAPS))
    u = np.zeros(samples)
    pending = []
    ref_hist = np.zeros(40)
    tail = np.zeros(4)
    report = []
    raw_count = 0
    err_count = 0
    e_power = 0.0
    k = 0
    n_done = 0
    sh_raw = gears["raw"]
    sh_err = gears["err"]

    def history(i):
        seg = np.zeros(TAPS)
        if i >= 0:
            part = tx_lev[max(i - TAPS + 1, 0):i + 1][::-1]
            seg[:len(part)] = part
        return seg

    def newest_symbol(mm):
        return (16 * mm - 2 - 7) // 32

    for m in range(samples):
        while pending and pending[0][0] <= m:
            h += pending.pop(0)[1]
        p = m & 1
        seg = history(newest_symbol(m))
        est = float(h[p] @ seg)
        r = x[m] - est
        u[m] = gain * r
        u_res[m] = gain * (echo_only[m] - est)

        # Filtered transmit levels, formed as each symbol enters with the bank then in use
        while filt_done <= newest_symbol(m) and filt_done < len(filt[0]):
            i = filt_done
            for even in range(2):
                taps = np.floor(c_now[even::2] * 16.0) / 16.0
                lev = np.array([tx_lev[i - l] if i - l >= 0 else 0.0 for l in range(16)])
                filt[even, i] = float(taps @ lev)
            filt_done += 1
        if k < switch:
            shift = sh_raw[0] if raw_count < 1024 else sh_raw[1] if raw_count < 4096 else sh_raw[2]
            if r != 0.0:
                h[p] += 2.0 ** -(shift + 8) * math.copysign(1.0, r) * seg
            raw_count += 1

        # Interpolants whose newest sample is in
        while n_done < interps and b_all[n_done] + 2 <= m:
            idx = b_all[n_done] - 1 + np.arange(4)
            ok = idx >= 0
            v[n_done] = float(w_all[n_done][ok] @ u[idx[ok]])
            v_res[n_done] = float(w_all[n_done][ok] @ u_res[idx[ok]])
            v_echo[n_done] = float(w_all[n_done][ok] @ u_echo[idx[ok]])
            n_done += 1

        while k < symbols and 2 * k + 1 < n_done:
            n_k = 2 * k + 1
            n_c = n_k - cursor
            g = int(round(mu_all[max(n_c, 0)] * MU_GRID)) % MU_GRID
            c = c_all[g]
            lo = n_k - 31
            window = v[max(lo, 0):n_k + 1][::-1]
            y = float(c[:len(window)] @ window)
            c_now = c
            y_res = float(c[:len(window)] @ v_res[max(lo, 0):n_k + 1][::-1])
            y_echo = float(c[:len(window)] @ v_echo[max(lo, 0):n_k + 1][::-1])
            res_power += 0.002 * (y_res * y_res - res_power)
            echo_power += 0.002 * (y_echo * y_echo - echo_power)

            fed = ref_hist[16]
            tail = np.array([p1 * tail[0] + fed, p2 * tail[1] + fed,
                             -a1 * tail[2] - a2 * tail[3] + fed, tail[2]])
            z = y - float(b_all_dfe[g] @ ref_hist[:16]) - float(g_all[g] @ tail[:3])
            s_idx = k - delay
            if s_idx < blind:
                ref = 5.0 if z >= 0.0 else -5.0
            elif s_idx < train:
                ref = far_lev[s_idx] if s_idx >= 0 else 0.0
            else:
                ref = 2.0 * min(7, max(0, math.floor((z + 8.0) / 2.0))) - 7.0
            e = z - ref
            e_power += 0.01 * (e * e - e_power)
            ref_hist = np.r_[ref, ref_hist[:-1]]

            if k >= switch and n_c >= 1:
                shift = sh_err[0] if err_count < 1024 else sh_err[1] if err_count < 8192 \
                    else sh_err[2]
                step = 2.0 ** -(shift + 8) * (math.copysign(1.0, e) if e != 0.0 else 0.0)
                grad = np.zeros((2, TAPS))
                m_c = int(b_all[n_c])
                if form in ("fxs", "fxb"):
                    m_near = int(b_all[n_c])
                    if form == "fxs" and mu_all[n_c] >= 0.5:
                        m_near += 1
                    top = m_near + cursor
                    for pp in range(2):
                        even = (top - pp) % 2
                        i_top = (top - even - 1) // 2
                        seg = np.zeros(TAPS)
                        lo_i = i_top - TAPS + 1
                        part = filt[even, max(lo_i, 0):i_top + 1][::-1] if i_top >= 0 else []
                        seg[:len(part)] = np.sign(part)
                        grad[pp] = seg
                elif form == "fx":
                    for j in range(32):
                        n = n_k - j
                        if n < 0:
                            continue
                        mm = int(b_all[n]) + (1 if mu_all[n] >= 0.5 else 0)
                        grad[mm & 1] += c[j] / 7.0 * history(newest_symbol(mm))
                else:
                    for mm in (m_c, m_c + 1):
                        if form == "fixed":
                            weight = 1.0 if mm == m_c else c[cursor - 1]
                        else:
                            weight = 0.0
                            for j in range(max(0, cursor - 2), min(32, cursor + 3)):
                                i = mm - int(b_all[n_k - j]) + 1
                                if 0 <= i < 4:
                                    weight += c[j] * w_all[n_k - j][i]
                            if abs(weight) < floor:
                                weight = 0.0
                        if weight != 0.0:
                            grad[mm & 1] += math.copysign(1.0, weight) * history(newest_symbol(mm))
                pending.append((int(b_all[n_k]) + 3 + extra, step * grad))
                err_count += 1
            k += 1

        if m % 2000 == 1999:
            mis = 10 * math.log10(float(np.sum((h - truth) ** 2)) / float(np.sum(truth ** 2)))
            report.append((k, mis, 10 * math.log10(max(e_power, 1e-12) / pc.LEVEL_POWER),
                           10 * math.log10(max(res_power, 1e-30) / max(echo_power, 1e-30))))
    return name, form, mu0, ppm, report, delay, cursor


def main(argv=None):
    parser = argparse.ArgumentParser(description="Float64 run of the echo canceller under "
                                     "double talk from the first symbol.")
    parser.add_argument("--channels", default="ch33,ch17,ch27")
    parser.add_argument("--forms", default="fxs", help="comma list of " + ", ".join(FORMS))
    parser.add_argument("--symbols", type=int, default=30000)
    parser.add_argument("--blind", type=int, default=3000)
    parser.add_argument("--train", type=int, default=20000)
    parser.add_argument("--switch", type=int, default=2048)
    parser.add_argument("--raw", default="6,8,10", help="residual gear shifts")
    parser.add_argument("--err", default="8,10,12", help="symbol-error gear shifts")
    parser.add_argument("--floor", type=float, default=0.125, help="path weight floor")
    parser.add_argument("--extra", type=int, default=0, help="added update delay, samples")
    parser.add_argument("--mu", default="0,0.2,0.4,0.6,0.8,0.95")
    parser.add_argument("--ppm", default="0")
    parser.add_argument("--cursor", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=171)
    args = parser.parse_args(argv)
    for form in args.forms.split(","):
        if form not in FORMS:
            parser.error("unknown form " + form)
    gears = {"raw": [int(v) for v in args.raw.split(",")],
             "err": [int(v) for v in args.err.split(",")]}
    jobs = []
    for name in args.channels.split(","):
        for form in args.forms.split(","):
            for ppm in [float(v) for v in args.ppm.split(",")]:
                mus = [float(v) for v in args.mu.split(",")] if ppm == 0.0 else [0.0]
                for mu in mus:
                    jobs.append((name, form, mu, ppm, args.symbols, args.blind, args.train, args.switch,
                                 gears, args.floor, args.extra, args.seed, args.cursor))
    with Pool(args.jobs) as pool:
        for name, form, mu, ppm, report, delay, cursor in pool.imap(run, jobs):
            final = report[-1][1]
            trace = " ".join("%.1f" % r[3] for r in report[::4])
            print("%s K=%d D=%d %-5s mu=%.2f ppm=%+4.0f coef %.1f dB slicer %.1f dB mse %.1f dB"
                  " | %s" % (name, cursor, delay, form, mu, ppm, final, report[-1][3],
                             report[-1][2], trace), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
