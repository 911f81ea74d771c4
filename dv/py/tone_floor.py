#!/usr/bin/env python3
import argparse
import sys

import numpy as np

INPUT_RATE = 40e6
AGC_WINDOW = 256      # strobes of an AGC window at agc_window 0
SEGMENT = 4096        # PSD segment
HARMONICS = 41        # highest order searched for quantization lines
GPS_TAPS = np.array([-1, -2, 0, 7, 19, 34, 46, 51, 46, 34, 19, 7, 0, -2, -1]) / 257
GLO_TAPS = np.array([3, 0, -16, 0, 77, 128, 77, 0, -16, 0, 3]) / 256


# DUMP OF A TOP-LEVEL RUN
def read_dump(path):
    sats = []
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "sat":
                sats.append((fields[1], float(fields[5]), float(fields[4])))
            elif fields[0] in ("mixer", "notch"):
                continue
            else:
                rows.append([int(value) for value in fields])
    data = np.array(rows, dtype=np.int64)
    return sats, data[:, 0] + 1j * data[:, 1], data[:, 2] + 1j * data[:, 3]


def fold(freq_hz):
    return (freq_hz + INPUT_RATE / 2) % INPUT_RATE - INPUT_RATE / 2


def tone_frequency(x):
    """Peak of a long FFT, refined by a parabola through the log magnitudes."""
    count = 1 << int(np.floor(np.log2(len(x))))
    spectrum = np.abs(np.fft.fft(x[:count] * np.hanning(count)))
    k = int(np.argmax(spectrum))
    left, mid, right = np.log(spectrum[[k - 1, k, (k + 1) % count]])
    offset = 0.5 * (left - right) / (left - 2 * mid + right)
    return fold((k + offset) * INPUT_RATE / count)


def block_fit(tone_input, reference, freq_hz):
    """Fits each AGC window of the tone antenna as a tone plus a multiple of the reference antenna,
    which took the same noise and satellites at its own gain. The residual is then the quantization
    error of the tone antenna, and the multiple of the reference its thermal noise and signal."""
    m = np.arange(len(tone_input))
    carrier = np.exp(2j * np.pi * freq_hz * m / INPUT_RATE)
    error = np.zeros(len(tone_input), dtype=complex)
    thermal = np.zeros(len(tone_input), dtype=complex)
    amplitude = []
    for start in range(0, len(tone_input) - AGC_WINDOW + 1, AGC_WINDOW):
        part = slice(start, start + AGC_WINDOW)
        basis = np.stack([carrier[part], reference[part]], axis=1)
        coef, *_ = np.linalg.lstsq(basis, tone_input[part], rcond=None)
        thermal[part] = coef[1] * reference[part]
        error[part] = tone_input[part] - basis @ coef
        amplitude.append(abs(coef[0]))
    return error, thermal, np.array(amplitude)


# SPECTRA
def psd(x):
    """Power per bin of SEGMENT-point Hann segments, averaged, centered, summing to the mean power."""
    window = np.hanning(SEGMENT)
    count = len(x) // SEGMENT
    segments = x[:count * SEGMENT].reshape(count, SEGMENT) * window
    power = np.mean(np.abs(np.fft.fft(segments, axis=1))**2, axis=0) / np.sum(window**2) / SEGMENT
    return np.fft.fftshift(np.fft.fftfreq(SEGMENT, 1 / INPUT_RATE)), np.fft.fftshift(power)


def band_weight(freqs, sats):
    """Code spectrum of the band's satellites through the band's decimating filter."""
    weight = np.zeros(len(freqs))
    for band, freq_hz, chip_rate in sats:
        taps = GPS_TAPS if band == "gps" else GLO_TAPS
        centre = -14.58e6 if band == "gps" else 12.0e6
        offset = fold(freqs - centre)
        response = np.abs(np.exp(-2j * np.pi * np.outer(offset / INPUT_RATE, np.arange(len(taps)))) @ taps)**2
        weight += np.sinc(fold(freqs - freq_hz) / chip_rate)**2 * response
    return weight / weight.sum()


def floor_loss(error, thermal, sats):
    """C/N0 loss of a code correlator from the error spectrum added to the thermal one, weighted by
    the code spectrum of the band."""
    freqs, error_psd = psd(error)
    _, thermal_psd = psd(thermal)
    weight = band_weight(freqs, sats)
    return 10 * np.log10(1 + np.sum(weight * error_psd) / np.sum(weight * thermal_psd)), freqs, error_psd, thermal_psd


def lines(error, freq_hz, record):
    """Power of the quantization error at each harmonic of the tone against that of one bin of the
    error's own floor over the record."""
    m = np.arange(len(error))
    floor = np.mean(np.abs(error)**2) / len(error)
    found = []
    seen = set()
    for order in sorted(range(-HARMONICS, HARMONICS + 1), key=abs):
        freq = fold(order * freq_hz)
        if order in (0, 1) or round(freq / 1e3) in seen:
            continue
        seen.add(round(freq / 1e3))
        power = abs(np.mean(error * np.exp(-2j * np.pi * freq * m / INPUT_RATE)))**2
        found.append((order, freq, power, 10 * np.log10(power / floor)))
    found.sort(key=lambda item: -item[2])
    return found[:record]


# TOP-LEVEL INPUT
def analyse(path, target_share, first):
    sats, tone_input, reference = read_dump(path)
    freq_hz = tone_frequency(tone_input[first:])
    error, thermal, amplitude = block_fit(tone_input, reference, freq_hz)
    error, thermal = error[first:], thermal[first:]
    settled = tone_input[first:]
    rails = np.concatenate([settled.real, settled.imag])
    share = np.mean(np.abs(rails) >= 6)
    thermal_sigma = np.sqrt(np.mean(np.abs(thermal)**2) / 2)
    error_power = np.mean(np.abs(error)**2) / 2
    loss, freqs, error_psd, thermal_psd = floor_loss(error, thermal, sats)
    band = band_weight(freqs, sats) > 0.2 * band_weight(freqs, sats).max()
    steps = amplitude[first // AGC_WINDOW:]
    changes = np.sum(np.abs(np.diff(20 * np.log10(steps))) > 0.25)
    print(f"TONE {sats[0][0]} {freq_hz / 1e6:.4f} MHz, amplitude {np.mean(steps):.2f} LSB "
          f"({np.min(steps):.2f} to {np.max(steps):.2f} over the AGC windows, a gain step between {changes} "
          f"of {len(steps) - 1} pairs of windows)")
    print(f"LOADING top-bin share {100 * share:.1f} % against the AGC target of {100 * target_share:.1f} %, "
          f"{100 * np.mean(rails <= -8):.2f} % of rails at -8 and {100 * np.mean(rails >= 7):.2f} % at 7")
    print(f"NOISE thermal {thermal_sigma:.3f} LSB rms a rail, quantization error {error_power:.4f} LSB^2 a rail "
          f"(uniform 0.0833), {10 * np.log10(error_power / thermal_sigma**2):+.1f} dB against the thermal noise")
    print(f"FLOOR rise in the band {10 * np.log10(np.sum((error_psd + thermal_psd)[band]) / np.sum(thermal_psd[band])):.2f} dB, "
          f"outside it {10 * np.log10(np.sum((error_psd + thermal_psd)[~band]) / np.sum(thermal_psd[~band])):.2f} dB")
    for order, freq, power, above in lines(error, freq_hz, 8):
        inside = abs(fold(freq - sats[0][1])) < 1.1e6 if sats[0][0] == "gps" else abs(fold(freq - 12e6)) < 4.5e6
        print(f"LINE order {order:+d} at {freq / 1e6:+.3f} MHz: {10 * np.log10(power + 1e-30):.1f} dB LSB^2, "
              f"{above:.1f} dB above one floor bin{' (in the band)' if inside else ''}")
    print(f"LOSS {loss:.3f} dB from the floor rise alone, weighted by the code spectrum")
    return 0


# LOADING SWEEP
def sweep(band, tone_offset, duration_ms, seed):
    """Quantization floor loss of the testbench's quantizer against the tone's amplitude at a tone
    20 dB above the noise, with the top-bin share that an AGC target would then have to hold."""
    rng = np.random.default_rng(seed)
    count = int(duration_ms * 1e-3 * INPUT_RATE)
    centre = -14.58e6 if band == "gps" else 12.0e6
    freq_hz = centre + tone_offset
    sats = [(band, centre, 1.023e6 if band == "gps" else 0.511e6)]
    m = np.arange(count)
    noise = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    tone = np.sqrt(200.0) * np.exp(2j * np.pi * (freq_hz * m / INPUT_RATE + 0.37))
    for amplitude in np.arange(3.0, 9.01, 0.5):
        scale = amplitude / np.sqrt(200.0)
        x = (noise + tone) * scale
        quantized = (np.clip(np.floor(x.real + 0.5), -8, 7) + 1j * np.clip(np.floor(x.imag + 0.5), -8, 7))
        rails = np.concatenate([quantized.real, quantized.imag])
        share = np.mean(np.abs(rails) >= 6)
        basis = np.stack([noise * scale, tone * scale], axis=1)
        coef, *_ = np.linalg.lstsq(basis, quantized - x, rcond=None)
        error = quantized - x - basis @ coef
        loss, *_ = floor_loss(error, noise * scale * abs(1 + coef[0]), sats)
        print(f"SWEEP amplitude {amplitude:.1f} LSB, noise {scale:.3f} LSB rms, top-bin share {100 * share:5.1f} % "
              f"(AGC_TARGET {int(round(512 * share))} of 512), floor loss {loss:.2f} dB")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Quantization floor of a 4-bit input with a strong tone.")
    parser.add_argument("--input", help="tone and reference input written by a top-level tone test")
    parser.add_argument("--target-share", type=float, default=0.1, help="top-bin share the AGC was set to")
    parser.add_argument("--first", type=int, default=20000, help="first input sample analysed")
    parser.add_argument("--sweep", choices=("gps", "glo"), help="sweep the tone's loading in one band")
    parser.add_argument("--tone-offset", type=float, default=0.35e6, help="tone above the band centre, Hz")
    parser.add_argument("--duration-ms", type=float, default=4.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.input:
        return analyse(args.input, args.target_share, args.first)
    if args.sweep:
        return sweep(args.sweep, args.tone_offset, args.duration_ms, args.seed)
    parser.error("give --input or --sweep")
    return 2


if __name__ == "__main__":
    sys.exit(main())
