#!/usr/bin/env python3
"""Loop profile coefficients from noise bandwidths and integration time, and the loop's constant tables."""

import argparse
import math

import numpy as np

SAMPLES_PER_MS = 10000  # GPS band samples, the filter's rate unit
BETA_THIRD = 1.04
BETA_SECOND = 0.625
BETA_FIRST = 0.25
DLL_INTEGRAL = 1024


def pll_third(rho):
    q = 3 - 3 * rho
    c2 = 2 * (3 * rho * rho + 3 * rho * q)
    c1 = -2 * (rho ** 3 + 3 * rho * rho * q)
    c0 = 2 * rho ** 3 * q
    k1 = (c2 + c0 - c1 - 8) / 8
    return k1, 2 * k1 - c0, c1 + 2 + 4 * k1


def pll_second(rho):
    q = 2 - 2 * rho
    k2 = rho * rho + 2 * rho * q - 1 - rho * rho * q
    return (k2 + 2 * rho * rho * q) / 2, k2, 0.0


def fll_second(rho):
    matrix = np.array([[(rho + 1) * (rho - 1), rho * (rho + 1)], [2 * rho, 2 * rho + 1]])
    rhs = np.array([-2 * rho * rho * (rho - 1) ** 2, -(8 * rho ** 3 - 12 * rho * rho + 4 * rho)])
    return tuple(float(v) for v in np.linalg.solve(matrix, rhs))


def fll_first(rho):
    """First-order FLL under the second-order PLL, with A left at zero."""
    return 2 * rho * rho * (1 - rho) / (1 + rho), 0.0


def closed_loop_poly(kappa, phi):
    k1, k2, k3 = kappa
    f1, f2 = phi
    z = np.poly1d([1, 0])
    zm1 = np.poly1d([1, -1])
    dd = z * z
    nd = np.poly1d([1, -1, k1])
    inner = (k2 * dd + f1 * nd) * zm1 + z * (k3 * dd + f2 * nd)
    u_num = z * inner
    u_den = dd * zm1 * zm1
    return 2 * z ** 3 * zm1 * u_den + u_num * (z + 1) * z + 2 * k1 * z * z * u_den


def dll_poly(kappa_dll):
    """Code loop with the two-integration delay and the integrator at 2^-10 of the DLL term."""
    z = np.poly1d([1, 0])
    zm1 = np.poly1d([1, -1])
    return z * z * zm1 * zm1 + kappa_dll * zm1 + (kappa_dll / DLL_INTEGRAL) * z


def profile(pll_order, pll_bn, fll_bn, dll_bn, int_len, spacing, lock_db, loss_ms):
    t = int_len * 1e-3
    n = SAMPLES_PER_MS * int_len
    if pll_order == 3:
        kappa = pll_third(math.exp(-pll_bn * t / BETA_THIRD))
    else:
        kappa = pll_second(math.exp(-pll_bn * t / BETA_SECOND))
    # The FLL is one order below the PLL.
    if fll_bn <= 0:
        phi = (0.0, 0.0)
    elif pll_order == 3:
        phi = fll_second(math.exp(-fll_bn * t / BETA_SECOND))
    else:
        phi = fll_first(math.exp(-fll_bn * t / BETA_FIRST))
    offset = (spacing if spacing else 8) / 8
    kappa_dll = 4 * dll_bn * t
    regs = {
        "pll_k1": round(kappa[0] * 2 ** 24),
        "pll_k2": round(kappa[1] * 2 ** 44 / n),
        # A is kept per ms, so its gains carry one more 1/int_len.
        "pll_k3": round(kappa[2] * 2 ** 44 / (n * int_len)),
        "fll_k1": round(phi[0] * 2 ** 44 / n),
        "fll_k2": round(phi[1] * 2 ** 44 / (n * int_len)),
        "dll_k": round(kappa_dll * (1 - offset) / 2 * 2 ** 41 / n),
        "lock_threshold": round(lock_db * 256),
        "loss_time": loss_ms,
    }
    roots = np.roots(closed_loop_poly(kappa, phi).c)
    if kappa[2] == 0 and phi[1] == 0:
        # A never moves, so its root at 1 is not excited
        roots = np.delete(roots, np.argmin(abs(roots - 1)))
    radius = max(abs(roots))
    dll_radius = max(abs(np.roots(dll_poly(kappa_dll).c)))
    return kappa, phi, regs, radius, dll_radius


def tables():
    aid = [round(2 ** 40 / 1540)]
    for k in range(-8, 8):
        aid.append(round(2 ** 40 * 0.511 / (1602 + 0.5625 * k)))
    atan = [round(2 ** 20 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(16)]
    gain = 1.0
    for i in range(16):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    log_len = [round(256 * math.log2(1000 / length)) for length in range(1, 21)]
    return aid, atan, round(2 ** 15 / gain), log_len


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tables", action="store_true", help="print the constant tables")
    args = parser.parse_args()
    if args.tables:
        aid, atan, xk, log_len = tables()
        print("aid (GPS, then GLONASS k = -8 to 7):", aid)
        print("atan:", atan)
        print("rotation input:", xk)
        print("log2(1000/len) x 256:", log_len)
        return
    examples = [
        ("pull-in", 2, 15.0, 10.0, 4.0, 1, 4, 26.0, 100),
        ("dynamic", 3, 30.0, 2.0, 0.5, 5, 4, 26.0, 500),
        ("aided", 3, 5.0, 0.0, 0.5, 10, 4, 26.0, 500),
    ]
    for name, order, pll_bn, fll_bn, dll_bn, int_len, spacing, lock_db, loss_ms in examples:
        kappa, phi, regs, radius, dll_radius = profile(order, pll_bn, fll_bn, dll_bn, int_len, spacing,
                                           lock_db, loss_ms)
        print(f"{name}: order {order}, Bn {pll_bn}/{fll_bn}/{dll_bn} Hz, {int_len} ms, spacing {spacing}")
        print("  kappa", [f"{v:.6g}" for v in kappa], "phi", [f"{v:.6g}" for v in phi])
        print("  registers", regs)
        print(f"  largest closed-loop root {radius:.4f}, code loop {dll_radius:.5f}")


if __name__ == "__main__":
    main()
