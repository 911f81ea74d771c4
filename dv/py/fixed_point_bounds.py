#!/usr/bin/env python3
import argparse
import sys
import time

import numpy as np

INPUT_RATE = 40e6
LO = 1590e6
GPS_IF = 1575.42e6 - LO
GLO_CENTER = 12e6
GLO_STEP = 0.5625e6
GPS_CHIP_RATE = 1.023e6
GLO_CHIP_RATE = 0.511e6
GPS_CODE_LEN = 1023
GLO_CODE_LEN = 511

H_GPS = np.array([-1, -2, 0, 7, 19, 34, 46, 51, 46, 34, 19, 7, 0, -2, -1])
H_GLO = np.array([3, 0, -16, 0, 77, 128, 77, 0, -16, 0, 3])
MIXER_COS_QUARTER = [127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0]
DC_SHIFT = 10
DC_ACC_W = 22
DC_OUT_W = 6
MIXER_OUT_W = 13
FIR_OUT_W = 21
ACC_W = 32
CARRIER_AMPLITUDE = 6
CARRIER_PHASES = 32

# Bounds asserted below
LOSS_BOUND_DB = 1.5          # digital implementation loss against the float chain at 45 dB-Hz
FLOAT_SNR_TOLERANCE_DB = 0.75  # float chain against C/N0 times T, checks the measurement itself
BIAS_BOUND_NS = 0.2          # fixed against float zero, a tenth of the 2 ns noiseless target
PASSBAND_RIPPLE_DB = 0.5     # gain window that defines the passband edge
GPS_PASSBAND = 1.1e6
GLO_PASSBAND = 4.5e6

results = []


def record(name, ok, detail):
    results.append(ok)
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")


def round_half_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


# REFERENCE TABLES
def mixer_table():
    k = np.arange(64)
    return (round_half_away(127 * np.cos(2 * np.pi * k / 64)).astype(np.int64),
            round_half_away(127 * np.sin(2 * np.pi * k / 64)).astype(np.int64))


def carrier_table():
    k = np.arange(CARRIER_PHASES)
    angle = 2 * np.pi * k / CARRIER_PHASES
    return (round_half_away(CARRIER_AMPLITUDE * np.cos(angle)).astype(np.int64),
            round_half_away(CARRIER_AMPLITUDE * np.sin(angle)).astype(np.int64))


# CODES
def lfsr_code(length, stages, feedback, output_taps):
    register = [1] * stages
    chips = []
    for _ in range(length):
        chips.append(np.bitwise_xor.reduce([register[t - 1] for t in output_taps]))
        bit = np.bitwise_xor.reduce([register[t - 1] for t in feedback])
        register = [bit] + register[:-1]
    return np.array(chips, dtype=np.int64)


def gps_code(tap_a, tap_b):
    g1 = lfsr_code(GPS_CODE_LEN, 10, [3, 10], [10])
    g2 = lfsr_code(GPS_CODE_LEN, 10, [2, 3, 6, 8, 9, 10], [tap_a, tap_b])
    return 1 - 2 * (g1 ^ g2)


def glo_code():
    return 1 - 2 * lfsr_code(GLO_CODE_LEN, 9, [5, 9], [7])


# SCENARIOS
class Scenario:
    def __init__(self, name, band, freq, code, chip_rate, doppler):
        self.name = name
        self.band = band
        self.code = code
        self.chip_rate = chip_rate * (1 + doppler / (1575.42e6 if band == "gps" else 1602e6))
        self.freq = freq + doppler
        self.decimation = 4 if band == "gps" else 2
        self.taps = H_GPS if band == "gps" else H_GLO
        self.half = (len(self.taps) - 1) // 2
        self.band_rate = INPUT_RATE / self.decimation
        mixer_freq = GPS_IF if band == "gps" else GLO_CENTER
        self.fcw = int(round(mixer_freq / INPUT_RATE * 2**32)) % 2**32
        signed_fcw = self.fcw - 2**32 if self.fcw >= 2**31 else self.fcw
        self.mixer_freq = signed_fcw * INPUT_RATE / 2**32
        self.residual = self.freq - self.mixer_freq
        self.chip_ns = 1e9 / chip_rate
        self.samples_per_ms = int(self.band_rate / 1000)


def scenarios():
    prn1 = gps_code(2, 6)
    glo = glo_code()
    return [
        Scenario("GPS PRN 1, +1.25 kHz", "gps", GPS_IF, prn1, GPS_CHIP_RATE, 1250.0),
        Scenario("GLO k=-7, -2.1 kHz", "glo", GLO_CENTER - 7 * GLO_STEP, glo, GLO_CHIP_RATE, -2100.0),
        Scenario("GLO k=+6, +3.3 kHz", "glo", GLO_CENTER + 6 * GLO_STEP, glo, GLO_CHIP_RATE, 3300.0),
    ]


def code_phase(scenario, input_index, offset=0.0):
    return 37.25 + offset + input_index * scenario.chip_rate / INPUT_RATE


def replica(scenario, input_index, offset=0.0):
    chips = np.floor(code_phase(scenario, input_index, offset)).astype(np.int64)
    return scenario.code[chips % len(scenario.code)]


def input_signal(scenario, count, amplitude, noise_sigma, rng):
    m = np.arange(count)
    baseband = replica(scenario, m) * amplitude * np.exp(
        1j * (2 * np.pi * scenario.freq * m / INPUT_RATE + 0.7))
    if noise_sigma > 0:
        baseband = baseband + noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return (np.clip(np.round(baseband.real), -8, 7).astype(np.int64),
            np.clip(np.round(baseband.imag), -8, 7).astype(np.int64))


# FIXED-POINT CHAIN
def dc_removal(x, shift):
    if shift == 0:
        return x.copy(), 0, 0
    acc = 0
    out = np.empty_like(x)
    acc_peak = 0
    values = x.tolist()
    for m, sample in enumerate(values):
        y = sample - (acc >> shift)
        out[m] = y
        acc += y
        if abs(acc) > acc_peak:
            acc_peak = abs(acc)
    return out, acc_peak, int(np.abs(out).max())


def mixer(scenario, yi, yq):
    cos_t, sin_t = mixer_table()
    phase = (np.arange(len(yi), dtype=np.uint64) * np.uint64(scenario.fcw)) % np.uint64(2**32)
    k = (phase >> np.uint64(26)).astype(np.int64)
    return yi * cos_t[k] + yq * sin_t[k], yq * cos_t[k] - yi * sin_t[k]


def decimating_filter(scenario, v):
    full = np.convolve(v, scenario.taps)
    count = (len(v) - scenario.half) // scenario.decimation
    n = np.arange(count)
    return full[scenario.decimation * n + scenario.half]


def requantize(w, shift):
    z = w if shift == 0 else (w + (1 << (shift - 1))) >> shift
    return np.clip(z, -8, 7)


def fixed_front_end(scenario, xi, xq, shift):
    yi, _, _ = dc_removal(xi, DC_SHIFT)
    yq, _, _ = dc_removal(xq, DC_SHIFT)
    vi, vq = mixer(scenario, yi, yq)
    wi = decimating_filter(scenario, vi)
    wq = decimating_filter(scenario, vq)
    return requantize(wi, shift), requantize(wq, shift), wi, wq


def fixed_wipe(scenario, zi, zq):
    cos_t, sin_t = carrier_table()
    rate = int(round(scenario.residual / scenario.band_rate * 2**32))
    start = int(round(0.7 / (2 * np.pi) * 2**32)) % 2**32
    phase = (start + np.arange(len(zi), dtype=np.int64) * rate) % 2**32
    k = phase >> 27
    return zi * cos_t[k] + zq * sin_t[k], zq * cos_t[k] - zi * sin_t[k]


# FLOAT CHAIN
def float_front_end(scenario, xi, xq):
    x = (xi - xi.mean()) + 1j * (xq - xq.mean())
    m = np.arange(len(x))
    v = x * np.exp(-2j * np.pi * scenario.mixer_freq * m / INPUT_RATE)
    spectrum = np.fft.fft(v)
    freqs = np.fft.fftfreq(len(v), 1 / INPUT_RATE)
    spectrum[np.abs(freqs) >= scenario.band_rate / 2] = 0
    filtered = np.fft.ifft(spectrum)
    count = (len(v) - scenario.half) // scenario.decimation
    return filtered[scenario.decimation * np.arange(count)]


def float_wipe(scenario, samples):
    n = np.arange(len(samples))
    return samples * np.exp(-1j * (2 * np.pi * scenario.residual * n / scenario.band_rate + 0.7))


# CORRELATION
def block_correlations(scenario, wiped, offset=0.0):
    per = scenario.samples_per_ms
    blocks = len(wiped) // per
    n = np.arange(blocks * per)
    signs = replica(scenario, scenario.decimation * n, offset)
    return (wiped[:blocks * per] * signs).reshape(blocks, per).sum(axis=1)


def noise_variance(scenario, wiped):
    per = scenario.samples_per_ms
    blocks = len(wiped) // per
    n = np.arange(per)
    signs = replica(scenario, scenario.decimation * n)
    reference = np.conj(np.fft.fft(signs))
    powers = []
    for b in range(blocks):
        lags = np.fft.ifft(np.fft.fft(wiped[b * per:(b + 1) * per]) * reference)
        powers.append(np.mean(np.abs(lags)**2))
    return float(np.mean(powers))


def requant_shift(scenario, noise_sigma):
    """Shift that brings the filtered noise near 3 LSB rms, the usual 4-bit loading."""
    rms = noise_sigma * 127 * np.sqrt(np.sum(scenario.taps.astype(float)**2))
    return int(round(np.log2(rms / 3.0)))


def correlation_loss(scenario, duration_ms, rng):
    cn0 = 45.0
    noise_sigma = 3.0
    amplitude = noise_sigma * np.sqrt(2 * 10**(cn0 / 10) / INPUT_RATE)
    count = int(duration_ms * 1e-3 * INPUT_RATE) + 64
    noise_rng_state = rng.bit_generator.state
    xi, xq = input_signal(scenario, count, amplitude, noise_sigma, rng)
    rng.bit_generator.state = noise_rng_state
    ni, nq = input_signal(scenario, count, 0.0, noise_sigma, rng)
    shift = requant_shift(scenario, noise_sigma)

    snr = {}
    for chain in ("float", "fixed"):
        if chain == "float":
            signal_wiped = float_wipe(scenario, float_front_end(scenario, xi, xq))
            noise_wiped = float_wipe(scenario, float_front_end(scenario, ni, nq))
        else:
            zi, zq, _, _ = fixed_front_end(scenario, xi, xq, shift)
            signal_wiped = complex_of(fixed_wipe(scenario, zi, zq))
            zi, zq, _, _ = fixed_front_end(scenario, ni, nq, shift)
            noise_wiped = complex_of(fixed_wipe(scenario, zi, zq))
        prompt = block_correlations(scenario, signal_wiped)
        snr[chain] = np.abs(prompt.mean())**2 / noise_variance(scenario, noise_wiped)
    ideal = 10 * np.log10(10**(cn0 / 10) * 1e-3)
    return 10 * np.log10(snr["float"]), 10 * np.log10(snr["fixed"]), ideal, shift


def complex_of(pair):
    return pair[0] + 1j * pair[1]


# CODE PEAK BIAS
def discriminator_zero(scenario, wiped, spacing):
    offsets = np.linspace(-0.03, 0.03, 7)
    values = []
    for tau in offsets:
        early = np.abs(block_correlations(scenario, wiped, tau + spacing).sum())**2
        late = np.abs(block_correlations(scenario, wiped, tau - spacing).sum())**2
        values.append((early - late) / (early + late))
    slope, intercept = np.polyfit(offsets, values, 1)
    return -intercept / slope


def peak_bias(scenario, duration_ms, spacings):
    count = int(duration_ms * 1e-3 * INPUT_RATE) + 64
    xi, xq = input_signal(scenario, count, 5.0, 0.0, None)
    _, _, wi, wq = fixed_front_end(scenario, xi, xq, 0)
    shift = int(np.ceil(np.log2(max(np.abs(wi).max(), np.abs(wq).max()) / 7.0)))
    zi, zq = requantize(wi, shift), requantize(wq, shift)
    fixed = complex_of(fixed_wipe(scenario, zi, zq))
    ideal = float_wipe(scenario, float_front_end(scenario, xi, xq))
    return [(spacing, discriminator_zero(scenario, fixed, spacing) * scenario.chip_ns,
             discriminator_zero(scenario, ideal, spacing) * scenario.chip_ns) for spacing in spacings]


# FILTER RESPONSE
def response_db(taps, freqs):
    centre = np.arange(len(taps)) - (len(taps) - 1) / 2
    gain = np.array([np.sum(taps * np.cos(2 * np.pi * f / INPUT_RATE * centre)) for f in freqs])
    return 20 * np.log10(np.maximum(np.abs(gain), 1e-12) / taps.sum())


def passband_checks():
    freqs = np.linspace(0, 20e6, 8001)
    for name, taps, required, stop_from, stop_spec, droop_spec in (
            ("GPS", H_GPS, GPS_PASSBAND, 8.9e6, 45.0, 0.36),
            ("GLO", H_GLO, GLO_PASSBAND, 15.5e6, 54.0, 0.02)):
        gain = response_db(taps, freqs)
        outside = np.nonzero(np.abs(gain) > PASSBAND_RIPPLE_DB)[0]
        edge = freqs[outside[0]] if len(outside) else freqs[-1]
        passband = gain[freqs <= required]
        ripple = passband.max() - passband.min()
        deviation = np.abs(passband).max()
        stop = -gain[freqs >= stop_from].max()
        record(f"{name} filter linear phase", np.array_equal(taps, taps[::-1]) and len(taps) % 2 == 1,
               f"{len(taps)} symmetric taps, sum {taps.sum()}")
        record(f"{name} passband", edge >= required,
               f"gain within {PASSBAND_RIPPLE_DB} dB up to {edge / 1e6:.3f} MHz (need {required / 1e6} MHz), "
               f"ripple {ripple:.3f} dB up to {required / 1e6} MHz")
        record(f"{name} passband deviation as specified", deviation <= droop_spec + 0.005,
               f"largest deviation from the DC gain {deviation:.3f} dB up to {required / 1e6} MHz, "
               f"specification {droop_spec} dB")
        record(f"{name} alias band rejection as specified", stop >= stop_spec,
               f"{stop:.1f} dB from {stop_from / 1e6} MHz to 20 MHz, specification {stop_spec} dB")


# WIDTH AND OVERFLOW CHECKS
def width_checks(rng):
    cos_t, sin_t = mixer_table()
    record("mixer table matches the listed quarter", list(cos_t[:17]) == MIXER_COS_QUARTER
           and np.array_equal(sin_t[:17], cos_t[16::-1]),
           f"cos_t(0..16) = {[int(value) for value in cos_t[:17]]}")

    limit = 2**(DC_OUT_W - 1)
    worst_y = 0
    worst_acc = 0
    patterns = {
        "random": rng.integers(-8, 8, 20000),
        "square 7/-8": np.where((np.arange(20000) // 37) % 2 == 0, 7, -8),
        "step -8 to 7": np.where(np.arange(20000) < 10000, -8, 7),
    }
    for shift in range(1, 16):
        for pattern in patterns.values():
            _, acc_peak, y_peak = dc_removal(pattern, shift)
            worst_y = max(worst_y, y_peak)
            worst_acc = max(worst_acc, acc_peak)
    record("DC removal output and accumulator widths, fixed shift", worst_y <= 16
           and worst_acc < 2**(DC_ACC_W - 1),
           f"max |y| {worst_y} (stated 16, {DC_OUT_W}-bit limit {limit}), "
           f"max |acc| {worst_acc} ({DC_ACC_W}-bit limit {2**(DC_ACC_W - 1)})")

    # A shift change restarts the estimate: y = x and acc = 0 on the first strobe with the new shift.
    worst_after = 0
    for first, second in ((15, 1), (1, 15), (4, 9), (12, 2)):
        acc = 0
        previous = 0
        samples = [7] * 200000 + [-8, 7] * 5000
        shifts = [first] * 200000 + [second] * 10000
        for sample, shift in zip(samples, shifts):
            if shift == 0 or shift != previous:
                y = sample
                acc = 0
            else:
                y = sample - (acc >> shift)
                acc += y
            previous = shift
            worst_after = max(worst_after, abs(y))
    record("DC removal output width across shift changes", worst_after <= 16,
           f"max |y| {worst_after} over changes 15 to 1, 1 to 15, 4 to 9 and 12 to 2")

    y = np.arange(-16, 17)
    yi, yq, k = np.meshgrid(y, y, np.arange(64), indexing="ij")
    vi = yi * cos_t[k] + yq * sin_t[k]
    vq = yq * cos_t[k] - yi * sin_t[k]
    v_peak = int(max(np.abs(vi).max(), np.abs(vq).max()))
    record("mixer output width", v_peak < 2**(MIXER_OUT_W - 1),
           f"max |v| {v_peak}, {MIXER_OUT_W}-bit limit {2**(MIXER_OUT_W - 1)}")
    for name, taps in (("GPS", H_GPS), ("GLO", H_GLO)):
        w_peak = v_peak * int(np.abs(taps).sum())
        record(f"{name} filter output width", w_peak < 2**(FIR_OUT_W - 1),
               f"max |w| {w_peak}, {FIR_OUT_W}-bit limit {2**(FIR_OUT_W - 1)}")

    cos_c, sin_c = carrier_table()
    iq = np.arange(-8, 8)
    ii, qq, kk = np.meshgrid(iq, iq, np.arange(CARRIER_PHASES), indexing="ij")
    rotated = np.maximum(np.abs(ii * cos_c[kk] + qq * sin_c[kk]), np.abs(qq * cos_c[kk] - ii * sin_c[kk]))
    peak = int(rotated.max())
    samples = int(20e-3 * 20e6)
    record("correlator rotated sample bound", peak <= 96,
           f"max |I'|, |Q'| {peak} over every sample and phase, stated 96")
    record("32-bit totals over 20 ms at full scale", samples * peak < 2**(ACC_W - 1),
           f"{samples} samples x {peak} = {samples * peak}, limit {2**(ACC_W - 1)}")

    # strong GLONASS signal at 20 ms that saturates the requantizer
    scenario = scenarios()[1]
    count = int(20e-3 * INPUT_RATE) + 64
    xi, xq = input_signal(scenario, count, 7.0, 0.0, None)
    zi, zq, wi, wq = fixed_front_end(scenario, xi, xq, 8)
    wiped_i, wiped_q = fixed_wipe(scenario, zi, zq)
    signs = replica(scenario, 2 * np.arange(len(zi)))
    totals = [int(np.abs(np.cumsum(signs * part)).max()) for part in (wiped_i, wiped_q)]
    saturated = float(np.mean(np.abs(zi) >= 7))
    record("20 ms full-scale GLONASS totals", max(totals) < 2**(ACC_W - 1),
           f"largest running total {max(totals)} over {len(zi)} samples "
           f"({saturated:.0%} of samples at full scale), max |w| {int(np.abs(wi).max())}")


def main():
    parser = argparse.ArgumentParser(description="Float against fixed-point bounds of the front end and correlator.")
    parser.add_argument("--duration-ms", type=int, default=40, help="length of each 45 dB-Hz run")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    start = time.time()
    rng = np.random.default_rng(args.seed)

    print("TABLES AND WIDTHS")
    width_checks(rng)

    print("FILTERS")
    passband_checks()

    print(f"CORRELATION LOSS AT 45 dB-Hz, {args.duration_ms} ms, 1 ms coherent")
    for scenario in scenarios():
        float_db, fixed_db, ideal_db, shift = correlation_loss(scenario, args.duration_ms, rng)
        loss = float_db - fixed_db
        record(f"{scenario.name} float chain SNR", abs(float_db - ideal_db) <= FLOAT_SNR_TOLERANCE_DB,
               f"{float_db:.2f} dB, C/N0 T {ideal_db:.2f} dB")
        record(f"{scenario.name} fixed-point loss", loss <= LOSS_BOUND_DB,
               f"{loss:.2f} dB (float {float_db:.2f} dB, fixed {fixed_db:.2f} dB, requantizer shift {shift}), "
               f"bound {LOSS_BOUND_DB} dB")

    print("CODE PEAK BIAS, noiseless, 10 ms")
    for scenario in scenarios():
        for spacing, fixed_ns, ideal_ns in peak_bias(scenario, 10, (0.5, 0.125)):
            record(f"{scenario.name} E-L zero, spacing {spacing} chip",
                   abs(fixed_ns - ideal_ns) <= BIAS_BOUND_NS,
                   f"fixed minus float {fixed_ns - ideal_ns:+.4f} ns (fixed {fixed_ns:+.4f} ns, "
                   f"float {ideal_ns:+.4f} ns), bound {BIAS_BOUND_NS} ns")

    passed = sum(results)
    failed = len(results) - passed
    print(f"runtime {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
