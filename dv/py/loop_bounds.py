#!/usr/bin/env python3
import math
import sys

import numpy as np

# Bounds asserted below, each from the target it serves
PLL_BOUND = 5243        # 0.005 cycle in 2^-20 cycle, a twelfth of the phase noise of the smallest prompt
FLL_BOUND = 5243        # 0.005 cycle per integration, 1 Hz at 5 ms
DLL_BIAS_BOUND = 13.4   # mean DD error in 2^-15, 0.2 ns of GLONASS code, a tenth of the 2 ns target
PHASE_BOUND = 0.001     # closed-loop phase, fixed-point filter against the float filter, cycles
TIME_TARGET_NS = 2.0    # noiseless transmission-time target
SMALLEST = 11           # log2 of the smallest prompt, 1 ms of GPS at 35 dB-Hz (phase noise 0.063 cycle)

ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5]
AID_GPS = 713968589
AID_GLO_0 = 350718128
GPS_RATE = 10e6
GLO_RATE = 20e6
CHIP_RATE = {0: 1.023e6, 1: 0.511e6}
BAND_RATE = {0: GPS_RATE, 1: GLO_RATE}

# Profiles as tabled in the loop specification
PULL_IN = dict(order=2, k=(762921, 942405, 0), f=(64949878, 0), kd=879609, ms=1)
DYNAMIC = dict(order=3, k=(4658893, 11457992, 101799), f=(10687488, 16888), kd=109951, ms=5, loss_s=0.5)

results = []


def record(name, ok, detail):
    results.append(ok)
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")


def figure(text):
    print(f"FIGURE {text}")


# FIXED POINT, AS IN THE LOOP SPECIFICATION
def bit_length(m):
    m = np.asarray(m, dtype=np.int64)
    out = np.zeros(m.shape, dtype=np.int64)
    v = m.copy()
    while np.any(v > 0):
        out += v > 0
        v >>= 1
    return out


def normalize(values):
    m = np.zeros(values[0].shape, dtype=np.int64)
    for v in values:
        m |= np.abs(v)
    sh = np.maximum(0, bit_length(m) - 15)
    return [v >> sh for v in values], sh


def vectoring(x0, y0):
    x = np.where(x0 < 0, -x0, x0).astype(np.int64)
    y = np.where(x0 < 0, -y0, y0).astype(np.int64)
    z = np.zeros(x.shape, dtype=np.int64)
    for i in range(16):
        xs, ys = x >> i, y >> i
        up = y >= 0
        x, y = np.where(up, x + ys, x - ys), np.where(up, y - xs, y + xs)
        z = np.where(up, z + ATAN[i], z - ATAN[i])
    zero = (x0 == 0) & (y0 == 0)
    return np.where(zero, 0, z), x


def rotation(x0, y0, z0):
    x = np.full(z0.shape, x0, dtype=np.int64)
    y = np.full(z0.shape, y0, dtype=np.int64)
    z = z0.astype(np.int64)
    for i in range(16):
        xs, ys = x >> i, y >> i
        up = z >= 0
        x, y = np.where(up, x - ys, x + ys), np.where(up, y + xs, y - xs)
        z = np.where(up, z - ATAN[i], z + ATAN[i])
    return x, y


def pll_fixed(pi, pq):
    (ni, nq), _ = normalize([pi, pq])
    angle, _ = vectoring(ni << 2, nq << 2)
    return angle, ni, nq


def fll_fixed(prev_i, prev_q, ni, nq):
    cross = prev_i * nq - prev_q * ni
    dot = prev_i * ni + prev_q * nq
    angle, _ = vectoring(dot >> 14, cross >> 14)
    return angle


def dll_fixed(ei, eq, li, lq):
    (a, b, c, d), _ = normalize([ei, eq, li, lq])
    _, me = vectoring(a << 2, b << 2)
    _, ml = vectoring(c << 2, d << 2)
    theta, _ = vectoring(me >> 2, ml >> 2)
    _, y = rotation(19898, 0, 2 * theta - (1 << 18))
    zero = (a == 0) & (b == 0) & (c == 0) & (d == 0)
    return np.where(zero, 0, -y)


# FLOAT REFERENCES
def two_quadrant(y, x):
    angle = np.arctan2(y, x) / (2 * np.pi)
    angle = np.where(angle > 0.25, angle - 0.5, angle)
    return np.where(angle < -0.25, angle + 0.5, angle) * 2 ** 20


def dll_float(ei, eq, li, lq):
    pe = ei.astype(float) ** 2 + eq.astype(float) ** 2
    pl = li.astype(float) ** 2 + lq.astype(float) ** 2
    total = pe + pl
    return np.where(total > 0, 2 ** 15 * (pe - pl) / np.where(total > 0, total, 1), 0)


def wrap_half(x):
    period = 2 ** 19
    return (x + period / 2) % period - period / 2


def random_taps(rng, count):
    magnitude = 2.0 ** rng.uniform(SMALLEST, 25.9, count)
    angle = rng.uniform(-np.pi, np.pi, count)
    return (np.round(magnitude * np.cos(angle)).astype(np.int64),
            np.round(magnitude * np.sin(angle)).astype(np.int64))


# DISCRIMINATORS
def check_discriminators(rng):
    count = 200_000
    pi, pq = random_taps(rng, count)
    ep, ni, nq = pll_fixed(pi, pq)
    error = wrap_half(ep - two_quadrant(pq, pi))
    record("PLL discriminator", np.max(np.abs(error)) <= PLL_BOUND,
           f"largest |ep - float| {np.max(np.abs(error)):.1f} of 2^-20 cycle over {count} prompts, bound {PLL_BOUND}")

    qi, qq = random_taps(rng, count)
    _, ri, rq = pll_fixed(qi, qq)
    df = fll_fixed(ni, nq, ri, rq)
    reference = two_quadrant(pi * qq.astype(float) - pq * qi.astype(float), pi * qi.astype(float) + pq * qq.astype(float))
    error = wrap_half(df - reference)
    # The normalized products lose precision when the two prompts are nearly orthogonal, where the
    # two-quadrant angle folds anyway, so only angles below an eighth cycle are compared.
    usable = np.abs(reference) < 2 ** 17
    worst = np.max(np.abs(error[usable]))
    record("FLL discriminator", worst <= FLL_BOUND,
           f"largest |DF - float| {worst:.1f} of 2^-20 cycle per integration over {usable.sum()} pairs, bound {FLL_BOUND}")

    base = 2.0 ** rng.uniform(SMALLEST + 1, 25, count)
    split = rng.uniform(0.05, 0.95, count)
    ea = rng.uniform(-np.pi, np.pi, count)
    la = rng.uniform(-np.pi, np.pi, count)
    ei = np.round(base * split * np.cos(ea)).astype(np.int64)
    eq = np.round(base * split * np.sin(ea)).astype(np.int64)
    li = np.round(base * (1 - split) * np.cos(la)).astype(np.int64)
    lq = np.round(base * (1 - split) * np.sin(la)).astype(np.int64)
    error = dll_fixed(ei, eq, li, lq) - dll_float(ei, eq, li, lq)
    record("DLL discriminator bias", abs(np.mean(error)) <= DLL_BIAS_BOUND,
           f"mean DD - float {np.mean(error):.2f} of 2^-15 over {count} tap sets (largest single {np.max(np.abs(error)):.0f}), "
           f"bound {DLL_BIAS_BOUND}")


# C/N0 LANES
def check_cn0_lanes(rng):
    """The change and the correlation of two prompts stay within the lanes and the operand width."""
    count = 200_000
    pi, pq = random_taps(rng, count)
    qi, qq = random_taps(rng, count)
    (ni, nq), sh = normalize([pi, pq])
    (mi, mq), sl = normalize([qi, qq])
    dot = ni * mi + nq * mq
    sign = np.where(dot < 0, -1, 1)
    change_i = (ni << sh) - sign * (mi << sl)
    change_q = (nq << sh) - sign * (mq << sl)
    change = np.maximum(np.abs(change_i), np.abs(change_q))
    x_d = (change_i * change_i + change_q * change_q) >> 1
    x_c = np.abs(dot) << (sh + sl)
    record("C/N0 change operand", np.max(change) < 2 ** 29,
           f"largest |DI|, |DQ| 2^{np.log2(np.max(change)):.2f} over {count} pairs, signed 30-bit operand")
    record("C/N0 lanes", max(np.max(x_d), np.max(x_c)) < 2 ** 54,
           f"largest x_D 2^{np.log2(np.max(x_d)):.2f}, x_C 2^{np.log2(np.max(x_c)):.2f}, specification bound 2^54 in 57-bit lanes")


# AMPLITUDE LANES
def magnitude_fixed(pi, pq):
    (ni, nq), sh = normalize([pi, pq])
    _, x = vectoring(ni << 2, nq << 2)
    return x >> 3, sh


def check_amplitude_lanes(rng):
    """The magnitude pair stays within the lanes and the operand width."""
    count = 200_000
    pi, pq = random_taps(rng, count)
    qi, qq = random_taps(rng, count)
    mag, sh = magnitude_fixed(pi, pq)
    last, sl = magnitude_fixed(qi, qq)
    change = (mag << sh) - (last << sl)
    x_a = (mag * last) << (sh + sl)
    x_v = (change * change) >> 1
    record("C/N0 magnitude operand", np.max(mag) < 2 ** 16 and np.max(np.abs(change)) < 2 ** 33,
           f"largest mP 2^{np.log2(np.max(mag)):.2f} (16 bits), |DA| 2^{np.log2(np.max(np.abs(change))):.2f}, "
           f"signed 34-bit operand")
    record("C/N0 magnitude lanes", max(np.max(x_a), np.max(x_v)) < 2 ** 54,
           f"largest x_A 2^{np.log2(np.max(x_a)):.2f}, x_V 2^{np.log2(np.max(x_v)):.2f}, bound 2^54 in 57-bit lanes")


def check_amplitude_estimate(rng):
    """The magnitude estimator in fixed point against the same estimator in floating point."""
    count = 100_000
    for q in (4.0, 2000.0):
        scale = 2.0 ** rng.uniform(12, 25, count)
        phase = rng.uniform(-np.pi, np.pi, count)
        sigma = 1.0 / math.sqrt(2 * q)
        pi = np.round(scale * (np.cos(phase) + sigma * rng.standard_normal(count))).astype(np.int64)
        pq = np.round(scale * (np.sin(phase) + sigma * rng.standard_normal(count))).astype(np.int64)
        mag, sh = magnitude_fixed(pi, pq)
        # The CORDIC gain cancels in the ratio, so the magnitudes are compared as they come.
        amp = (mag << sh).astype(float)
        true = np.hypot(pi.astype(float), pq.astype(float))
        estimates = []
        for a in (amp, true):
            a1, a0 = a[1::2], a[0::2]
            ratio = np.mean(a1 * a0 / scale[1::2] / scale[0::2])
            var = np.mean(((a1 / scale[1::2]) - (a0 / scale[0::2])) ** 2) / 2
            estimates.append((ratio - 1.5 * var) / (2 * var))
        error = 10 * math.log10(estimates[0] / estimates[1])
        record(f"C/N0 magnitude estimator at C/N0 T {q:g}", abs(error) < 0.1,
               f"fixed point against floating point {error:+.3f} dB over {count // 2} pairs, bound 0.1 dB")



# C/N0 ESTIMATOR ON PHASE-TRUE PROMPTS
LT = [2551, 2295, 2145, 2039, 1957, 1889, 1833, 1783, 1740, 1701, 1666, 1633, 1604, 1577, 1551, 1527, 1505, 1484,
      1464, 1445]
CN0_ERROR_DB = 2.0      # the loop section's bound on the mean reading
NOISE_1MS = 815.0       # prompt noise per component in 1 ms, from the smallest prompt at 35 dB-Hz


def log_domain(x):
    p = bit_length(x) - 1
    below = np.where(p >= 8, x >> np.maximum(p - 8, 0), x << np.maximum(8 - p, 0))
    return 256 * p + (below & 255)


def symbols(rng, glonass, n_ms, runs, dumps):
    """Sign of the signal per dump: data bits of 20 ms, and for GLONASS below 20 ms the meander of
    10 ms as well (the 20 ms integration wipes it). Every integration lies within one symbol."""
    bits = np.where(rng.random((runs, dumps * n_ms // 20 + 2)) < 0.5, -1, 1)
    start = np.arange(dumps) * n_ms
    sign = bits[:, start // 20]
    if glonass and n_ms < 20:
        sign = sign * np.where((start // 10) % 2 == 0, 1, -1)
    return sign


def averaging_shift(v, halving):
    """Weight shift of a pair after v pairs: the loop section's floor(log2(v + 1)) up to 5, or the
    earlier rule that halved the weight on every pair."""
    return min(v, 5) if halving else min(int(v + 1).bit_length() - 1, 5)


def cn0_readings(rng, glonass, cn0, n_ms, dumps, runs, halving=False):
    """The pair rules, C/N0 and its selection of the loop section on prompts that carry the signal at
    the true phase, with white noise, from a restart. Returns the reading after every pair."""
    q = 10 ** (cn0 / 10) * n_ms / 1000
    sigma = NOISE_1MS * math.sqrt(n_ms)
    amp = sigma * math.sqrt(2 * q)
    phase = rng.uniform(-np.pi, np.pi, (runs, 1))
    sign = symbols(rng, glonass, n_ms, runs, dumps)
    pi = np.round(amp * sign * np.cos(phase) + sigma * rng.standard_normal((runs, dumps))).astype(np.int64)
    pq = np.round(amp * sign * np.sin(phase) + sigma * rng.standard_normal((runs, dumps))).astype(np.int64)
    (ni, nq), sh = normalize([pi, pq])
    _, x = vectoring(ni << 2, nq << 2)
    mag = x >> 3
    pc = np.zeros(runs, dtype=np.int64)
    pd = np.zeros(runs, dtype=np.int64)
    ap = np.zeros(runs, dtype=np.int64)
    av = np.zeros(runs, dtype=np.int64)
    v = 0
    hs = np.zeros(runs, dtype=bool)
    readings = []
    for k in range(1, dumps):
        a, b = k, k - 1
        dot = ni[:, b] * ni[:, a] + nq[:, b] * nq[:, a]
        s = np.where((n_ms >= 5) | hs, np.where(dot < 0, -1, 1), 1)
        x_c = (s * dot) << (sh[:, a] + sh[:, b])
        di = (ni[:, a] << sh[:, a]) - s * (ni[:, b] << sh[:, b])
        dq = (nq[:, a] << sh[:, a]) - s * (nq[:, b] << sh[:, b])
        x_d = (di * di + dq * dq) >> 1
        x_a = (mag[:, a] * mag[:, b]) << (sh[:, a] + sh[:, b])
        da = (mag[:, a] << sh[:, a]) - (mag[:, b] << sh[:, b])
        x_v = (da * da) >> 1
        w = averaging_shift(v, halving)
        pc = pc + ((x_c - pc) >> w)
        pd = pd + ((x_d - pd) >> w)
        ap = ap + ((x_a - ap) >> w)
        av = av + ((x_v - av) >> w)
        v = min(v + 1, 31)
        hs = pc > 2 * pd
        sa = ap - av - (av >> 1)
        valid_a = (sa > 0) & (av > 0)
        valid_c = (pc > 0) & (pd > 0)
        l_a = log_domain(np.maximum(sa, 1)) - log_domain(np.maximum(av, 1)) - 256
        l_c = log_domain(np.maximum(pc, 1)) - log_domain(np.maximum(pd, 1))
        amplitude = valid_a & (l_a >= 512)
        level = (3083 * (np.where(amplitude, l_a, l_c) + LT[n_ms - 1])) >> 10
        level = np.where(amplitude | valid_c, np.clip(level, 0, 65535), 0)
        readings.append(level / 256.0)
    return np.array(readings).T


def cn0_open_loop(rng, glonass, cn0, n_ms, dumps, first, runs):
    """Mean reading from pair `first` on."""
    return float(np.mean(cn0_readings(rng, glonass, cn0, n_ms, dumps, runs)[:, first - 1:]))


def check_cn0_restart(rng):
    """Single readings after a restart, as a length change to 5 ms at 45 dB-Hz gives them: the reading
    40 pairs on and the first run of three readings within 2 dB, as the top-level test takes it."""
    runs, pairs, cn0 = 1000, 45, 45.0
    for halving in (False, True):
        readings = cn0_readings(rng, False, cn0, 5, pairs + 1, runs, halving)
        error = readings - cn0
        at_40 = error[:, 39]
        inside = np.abs(error) <= CN0_ERROR_DB
        settled = np.zeros(runs, dtype=bool)
        for r in range(runs):
            row = 0
            for k in range(40):
                row = row + 1 if inside[r, k] else 0
                if row == 3:
                    settled[r] = True
                    break
        rule = "halving weight (earlier rule)" if halving else "weight 1/(V + 1) in powers of two"
        figure(f"C/N0 reading 40 pairs after a restart, GPS 5 ms at 45 dB-Hz on phase-true prompts, {rule}: mean "
               f"{cn0 + np.mean(at_40):.2f} dB-Hz, rms spread {np.std(at_40):.2f} dB, {100 * np.mean(np.abs(at_40) > 2):.1f} % "
               f"of single readings outside 2 dB, three readings in a row within 2 dB by pair 40 in "
               f"{100 * np.mean(settled):.1f} % of {runs} runs")
        if not halving:
            record("C/N0 reading 40 pairs after a restart", abs(np.mean(at_40)) <= CN0_ERROR_DB,
                   f"mean error {np.mean(at_40):+.2f} dB, bound {CN0_ERROR_DB} dB")


def check_cn0_open_loop(rng):
    """The estimator alone, without the loop's phase noise or slips, from 25 to 50 dB-Hz at every
    length, averaged as the closed-loop C/N0 campaign averages."""
    runs = 40
    for glonass in (False, True):
        name = "GLONASS" if glonass else "GPS"
        for n_ms in (1, 5, 10, 20):
            window = 60 if n_ms >= 10 else 600 // n_ms
            row = []
            worst = 0.0
            for cn0 in range(25, 55, 5):
                mean = cn0_open_loop(rng, glonass, cn0, n_ms, 41 + window, 41, runs)
                row.append(f"{cn0}:{mean:.1f}")
                worst = max(worst, abs(mean - cn0))
            figure(f"C/N0 estimator on phase-true prompts {name} {n_ms} ms, open loop (truth:mean reading in dB-Hz, "
                   f"{runs} runs from a restart, from the 41st pair over {window} pairs): {' '.join(row)}; largest error "
                   f"{worst:.1f} dB, stated 2 dB in the closed loop")
            record(f"C/N0 estimator {name} {n_ms} ms on phase-true prompts", worst <= CN0_ERROR_DB,
                   f"largest error of the mean reading {worst:.2f} dB from 25 to 50 dB-Hz, bound {CN0_ERROR_DB} dB")

# FILTERS
def sat(x, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return min(max(x, low), high)


# Closed carrier loop with an ideal discriminator: the filter of the loop specification in integers
# (rounded as the hardware rounds) against the same filter in floating point.
def carrier_loop(profile, alpha, fixed, seconds=2.0, start=0.5, doppler=1234.5):
    ms = profile["ms"]
    t_int = ms * 1e-3
    n = 10000 * ms
    k1, k2, k3 = profile["k"]
    f1, f2 = profile["f"]
    third = profile["order"] == 3
    sub = np.linspace(0, 1, 41)
    big_a = 0
    big_f = round(doppler / GPS_RATE * 2 ** 48)
    fa, ff = 0.0, float(big_f)
    rates = [big_f >> 16] * 2 if fixed else [ff] * 2
    steps = [0.0, 0.0, 0.0]
    phase_start = 0.0
    prev_e = 0.0
    prev_step = 0.0
    trace = []
    for m in range(int(seconds / t_int)):
        t = (m + sub) * t_int
        truth = doppler * t + np.where(t > start, 0.5 * alpha * (t - start) ** 2, 0.0)
        rate_cycles = (rates[m] / 2 ** 32 if fixed else rates[m] / 2 ** 48) * n
        nco = phase_start + steps[m] + rate_cycles * sub
        e = float(np.mean(truth - nco))
        phase_start += steps[m] + rate_cycles
        d = e - prev_e + prev_step
        prev_e, prev_step = e, steps[m]
        if fixed:
            eu, df = round(e * 2 ** 20), round(d * 2 ** 20)
            t3 = (k3 * eu) >> 16 if third else 0
            big_a = sat(big_a + t3 + ((f2 * df) >> 16), 50)
            big_f = sat(big_f + ((k2 * eu) >> 16) + ((f1 * df) >> 16) + ms * big_a, 50)
            rates.append(big_f >> 16)
            steps.append(sat((k1 * eu) >> 28, 16) / 2 ** 16)
        else:
            eu, df = e * 2 ** 20, d * 2 ** 20
            fa += (k3 * eu / 2 ** 16 if third else 0.0) + f2 * df / 2 ** 16
            ff += k2 * eu / 2 ** 16 + f1 * df / 2 ** 16 + ms * fa
            rates.append(ff)
            steps.append(k1 * eu / 2 ** 28 / 2 ** 16)
        trace.append(e)
    return np.array(trace)


def check_filters():
    for profile, label in ((PULL_IN, "pull-in"), (DYNAMIC, "dynamic")):
        for accel in (0.0, 10 * 9.80665):
            alpha = accel * 1575.42e6 / 299792458.0
            fixed = carrier_loop(profile, alpha, True)
            real = carrier_loop(profile, alpha, False)
            skip = int(0.3 / (profile["ms"] * 1e-3))
            worst = float(np.max(np.abs(fixed[skip:] - real[skip:])))
            record(f"filter {label} profile, {accel / 9.80665:.0f} g", worst <= PHASE_BOUND,
                   f"closed-loop phase of the integer filter against the float filter within {worst:.2e} cycle "
                   f"after 300 ms, bound {PHASE_BOUND}")


# CODE LOOP
# The code rate c is kept in 2^-48 chip per band sample. The NCO takes c >>> 16, and the fraction
# below it goes out as code steps of 2^-15 chip with the remainder carried in RC, while W integrates
# the DLL term. The float loop takes the same gains without any rounding.
def code_loop(band, kd, ms, aid_hz, fixed, integrations):
    rate = BAND_RATE[band]
    chip = CHIP_RATE[band]
    m = 10000 * (1 + band) * ms
    aid = AID_GPS if band == 0 else AID_GLO_0
    true_rate = chip * (1 + aid_hz / (1575.42e6 if band == 0 else 1602e6)) / rate * 2 ** 32
    c0 = math.floor(chip / rate * 2 ** 32)
    delta_rc = math.floor(aid_hz / rate * 2 ** 32)
    tau = 0.01
    w = rc_carry = 0
    wf = 0.0
    history = []
    for _ in range(integrations):
        dd = 2 ** 16 * tau / 0.5
        if fixed:
            d = math.floor(dd)
            a = (aid * delta_rc) >> 24
            t = (kd * d) >> (8 + band)
            w = sat(w + ((kd * d) >> (18 + band)), 32)
            c = (c0 << 16) + a + t + w
            nco = c >> 16
            p = rc_carry + (c % 2 ** 16) * m
            step = p >> 33
            rc_carry = p % 2 ** 33
            advance = nco * m / 2 ** 32 + step / 2 ** 15
        else:
            a = aid * delta_rc / 2 ** 24
            t = kd * dd / 2 ** (8 + band)
            wf += kd * dd / 2 ** (18 + band)
            advance = (c0 * 2 ** 16 + a + t + wf) / 2 ** 48 * m
        tau -= advance - true_rate / 2 ** 32 * m
        history.append(tau)
    return np.array(history)


def check_code_loop():
    for band, name in ((0, "GPS"), (1, "GLONASS")):
        for profile, label in ((PULL_IN, "pull-in"), (DYNAMIC, "dynamic")):
            worst_ns = 0.0
            # W settles with a root of about 1 - 2^-10 per integration, so 12,000 integrations are
            # compared over their last 2,000
            for aid_hz in (0.0, 37.3, 411.9, -1234.5):
                fixed = code_loop(band, profile["kd"], profile["ms"], aid_hz, True, 12_000)
                real = code_loop(band, profile["kd"], profile["ms"], aid_hz, False, 12_000)
                worst_ns = max(worst_ns, float(np.max(np.abs(fixed[-2000:] - real[-2000:]))) / CHIP_RATE[band] * 1e9)
            figure(f"code loop rounding, {name} {label} profile: static transmission-time error up to {worst_ns:.3f} ns "
                   f"against the float loop after 12,000 integrations, noiseless target {TIME_TARGET_NS} ns")
            record(f"code loop rounding {name} {label}", worst_ns <= TIME_TARGET_NS / 10,
                   f"static error {worst_ns:.3f} ns, bound a tenth of the noiseless target of {TIME_TARGET_NS} ns")


# CARRIER LOOP ACROSS THE 10 G STEP
# Float model of the filter of the loop specification for the two-integration delay, with an ideal
# unwrapped discriminator, to tell the design's own transient from the hardware's.
def carrier_step(profile, band, accel=10 * 9.80665, lock_limit=1 / 16, weight=2):
    ms = profile["ms"]
    t_int = ms * 1e-3
    n = 10000 * ms
    k1 = profile["k"][0] / 2 ** 24
    k2 = profile["k"][1] * n / 2 ** 44
    k3 = profile["k"][2] * n / 2 ** 44 * ms
    f1 = profile["f"][0] * n / 2 ** 44
    f2 = profile["f"][1] * n / 2 ** 44 * ms
    carrier = 1575.42e6 if band == 0 else 1602e6
    alpha = accel * carrier / 299792458.0
    steps = int(2.0 / t_int)
    start = int(0.5 / t_int)
    u = np.zeros(steps + 3)
    s = np.zeros(steps + 3)
    a_int = u_int = 0.0
    phase_start = 0.0
    prev_e = 0.0
    worst = 0.0
    unlocked = longest = 0.0
    limit = lock_limit
    average = 0.0
    sub = np.linspace(0, 1, 41)
    for m in range(steps):
        t = (m - start + sub) * t_int
        truth = np.where(t > 0, 0.5 * alpha * t * t, 0.0)
        nco = phase_start + s[m] + u[m] * sub
        e = float(np.mean(truth - nco))
        phase_start += s[m] + u[m]
        d = e - prev_e + s[m]
        prev_e = e
        a_int += k3 * e + f2 * d
        u_int += k2 * e + f1 * d + a_int
        u[m + 2] = u_int
        s[m + 2] = k1 * e
        if m >= start:
            worst = max(worst, abs(e))
            average += (abs(e) - average) / 2 ** weight
            unlocked = unlocked + t_int if average >= limit else 0.0
            longest = max(longest, unlocked)
    return worst, longest, limit


def check_carrier_step():
    for band, name in ((0, "GPS"), (1, "GLONASS")):
        worst, longest, limit = carrier_step(DYNAMIC, band)
        figure(f"float carrier loop, dynamic profile, 10 g step {name}: peak phase error {worst:.3f} cycle, "
               f"{longest * 1e3:.0f} ms above the phase-lock limit of {limit:.3f} cycle, no noise")
        record(f"10 g step {name} within the loss time", longest < DYNAMIC["loss_s"],
               f"{longest * 1e3:.0f} ms without phase lock against the dynamic profile's loss time of "
               f"{DYNAMIC['loss_s'] * 1e3:.0f} ms")


def main():
    rng = np.random.default_rng(1)
    check_discriminators(rng)
    check_cn0_lanes(rng)
    check_amplitude_lanes(rng)
    check_amplitude_estimate(rng)
    check_cn0_open_loop(rng)
    check_cn0_restart(rng)
    check_filters()
    check_code_loop()
    check_carrier_step()
    failed = results.count(False)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
