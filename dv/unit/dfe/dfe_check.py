#!/usr/bin/env python3
"""Check a front-end testbench log against a model written from the front-end section."""

import math
import sys

DONE_DELAY = 9
GPS_H = [-1, -2, 0, 7, 19, 34, 46, 51, 46, 34, 19, 7, 0, -2, -1]
GLO_H = [3, 0, -16, 0, 77, 128, 77, 0, -16, 0, 3]


def rnd(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


COS = [rnd(127 * math.cos(2 * math.pi * k / 64)) for k in range(64)]
SIN = [rnd(127 * math.sin(2 * math.pi * k / 64)) for k in range(64)]
QUARTER = [127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0]


def dc_remove(xs, shift):
    acc, out = 0, []
    for x in xs:
        if shift == 0:
            out.append(x)
            acc = 0
        else:
            y = x - (acc >> shift)
            acc += y
            out.append(y)
    return out


def mix(yi, yq, fcw):
    phase, vi, vq = 0, [], []
    for a, b in zip(yi, yq):
        k = phase >> 26
        vi.append(a * COS[k] + b * SIN[k])
        vq.append(b * COS[k] - a * SIN[k])
        phase = (phase + fcw) % (1 << 32)
    return vi, vq


def requant(w, shift):
    z = w if shift == 0 else (w + (1 << (shift - 1))) >> shift
    return max(-8, min(7, z))


def band(vi, vq, taps, decim, shift):
    half = (len(taps) - 1) // 2
    out = []
    n = 0
    while decim * n + half < len(vi):
        centre = decim * n
        acc = [0, 0]
        for j in range(-half, half + 1):
            m = centre - j
            if m >= 0:
                acc[0] += taps[j + half] * vi[m]
                acc[1] += taps[j + half] * vq[m]
        out.append((requant(acc[0], shift), requant(acc[1], shift)))
        n += 1
    return out


def main():
    lines = open(sys.argv[1]).read().split("\n")
    cfg = None
    inputs, dones, buses, rounds, agc = [], [], [], [], []
    manual = None
    for line in lines:
        f = line.split()
        if not f:
            continue
        if f[0] == "CFG":
            cfg = [int(v) for v in f[1:]]
        elif f[0] == "IN":
            inputs.append((int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "DONE":
            dones.append((f[1], int(f[2]), int(f[3])))
        elif f[0] == "BUS":
            buses.append((f[1],) + tuple(int(v) for v in f[2:]))
        elif f[0] == "ROUND":
            rounds.append(int(f[1]))
        elif f[0] == "AGC":
            agc.append(tuple(int(v) for v in f[1:]))
        elif f[0] == "MANUAL":
            manual = int(f[1])
    if cfg is None or not inputs or manual is None:
        print("FAIL: log incomplete")
        return 1
    (dc_shift, gps_fcw, glo_fcw, gps_shift, glo_shift, gain_min, gain_max, window, target,
     deadband, gain_manual, _) = cfg
    last_cycle = inputs[-1][0]
    errors = 0

    def fail(message):
        nonlocal errors
        errors += 1
        if errors < 20:
            print("MISMATCH", message)

    # table symmetry as written in the section
    for k in range(17):
        if COS[k] != QUARTER[k] or SIN[k] != QUARTER[16 - k]:
            fail(f"table entry {k}")

    cycles = [c for c, _, _ in inputs]
    yi = dc_remove([v for _, v, _ in inputs], dc_shift)
    yq = dc_remove([v for _, _, v in inputs], dc_shift)
    if max(map(abs, yi + yq)) > 16:
        fail("DC output outside [-16, 16]")
    samples = {}
    for name, fcw, taps, decim, shift in (("GPS", gps_fcw, GPS_H, 4, gps_shift),
                                         ("GLO", glo_fcw, GLO_H, 2, glo_shift)):
        vi, vq = mix(yi, yq, fcw)
        samples[name] = band(vi, vq, taps, decim, shift)

    # done pulses
    expected = []
    for name, per, extra in (("GPS", 256, 259), ("GLO", 128, 131)):
        b = 0
        while per * b + extra < len(inputs):
            c = cycles[per * b + extra] + DONE_DELAY
            if c <= last_cycle:
                expected.append((name, c, b % 65536))
            b += 1
    if sorted(expected) != sorted(dones):
        fail(f"done pulses: {len(expected)} expected, {len(dones)} seen, "
             f"first difference {sorted(set(expected) ^ set(dones))[:3]}")

    # replay
    done_at = {name: [(c, b) for n, c, b in dones if n == name] for name in ("GPS", "GLO")}
    seen = 0
    bus_cycles = {name: set() for name in ("GPS", "GLO")}
    for name, cycle, block, pair, i0, q0, i1, q1 in buses:
        bus_cycles[name].add(cycle)
        start = max(r for r in rounds if r <= cycle)
        newest = [b for c, b in done_at[name] if c <= start]
        if not newest or block != newest[-1]:
            fail(f"{name} bus at {cycle} carries block {block}")
            continue
        if pair != (cycle - start) % 64 or (cycle - start) % 64 >= 32:
            fail(f"{name} bus at {cycle} carries pair {pair}")
            continue
        ref = samples[name]
        if (ref[64 * block + 2 * pair], ref[64 * block + 2 * pair + 1]) != ((i0, q0), (i1, q1)):
            fail(f"{name} block {block} pair {pair}: {(i0, q0, i1, q1)} against "
                 f"{ref[64 * block + 2 * pair]} {ref[64 * block + 2 * pair + 1]}")
        seen += 1
    for name in ("GPS", "GLO"):
        for start in rounds:
            if not [b for c, b in done_at[name] if c <= start]:
                continue
            for phase in range(4):
                for c in range(32):
                    cyc = start + 64 * phase + c
                    if cyc <= last_cycle and cyc not in bus_cycles[name]:
                        fail(f"{name} bus idle at {cyc}")

    # AGC
    length = 1 << (8 + window)
    gain, hist = 0, [0, 0, 0, 0]
    events = [(1, 0, 0, 0, 0, 0)]
    for k in range(len(inputs) // length):
        counts = [0, 0, 0, 0]
        for _, i, q in inputs[k * length:(k + 1) * length]:
            for v in (i, q):
                mag = abs(v)
                counts[3 if mag >= 6 else mag >> 1] += 1
        end = cycles[(k + 1) * length - 1]
        if end + 3 >= manual:
            break
        top = counts[3]
        step = -1 if top > target + deadband else (1 if top + deadband < target else 0)
        new_gain = min(max(gain + step, gain_min), gain_max)
        events.append((end + 2, gain) + tuple(counts))
        if new_gain != gain:
            events.append((end + 3, new_gain) + tuple(counts))
        gain = new_gain
    seen_agc = [e for e in agc if e[0] < events[-1][0] + 1]
    dedup = []
    for e in events:
        if dedup and dedup[-1][1:] == e[1:]:
            continue
        dedup.append(e)
    if seen_agc != dedup:
        fail(f"AGC events differ: first expected {dedup[:4]}, seen {seen_agc[:4]}")
    final = agc[-1]
    if final[1] != gain_manual:
        fail(f"manual gain {final[1]}, expected {gain_manual}")

    print(f"{len(inputs)} inputs, {len(dones)} done pulses, {seen} bus cycles, "
          f"{len(dedup)} AGC events, {errors} mismatches")
    return 1 if errors or seen == 0 or len(dedup) < 3 else 0


if __name__ == "__main__":
    sys.exit(main())
