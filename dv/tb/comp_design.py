#!/usr/bin/env python3
"""Compensator coefficients for the harness plants (writes dv/tests/cases/comp_coefficients.txt)."""
import argparse
import math

import numpy as np
from scipy import optimize, signal

CLOCK = 400e6
SAMPLE = CLOCK / 16
E_LSB = 31.25e-6
U_LSB = 2.0**-14
ACC_LSB = 2.0**-12
POLE_MAX = 1 - 2**-6
HF_GAIN_MAX = 8.0
KV_MAX = 400e3
ZETA_MIN = 0.35
# The closed-loop runs showed a slow one-code wander at 1.0 to 1.2 V with the
# full integrator gain, so the integrator is halved after the search.
KI_DERATE = 0.5

# name, phases, inductance, dcr, capacitance, esr, period in cycles
RAILS = [
    ("small0", 6, 150e-9, 0.5e-3, 1.5e-3, 0.05e-3, 400),
    ("large0", 12, 120e-9, 0.3e-3, 6.0e-3, 0.03e-3, 400),
    ("large1", 4, 150e-9, 0.5e-3, 3.0e-3, 0.03e-3, 400),
    ("core_small", 6, 150e-9, 0.5e-3, 8.0e-3, 0.03e-3, 400),
    ("core_large", 12, 120e-9, 0.3e-3, 40.0e-3, 0.01e-3, 400),
]
SWITCH_R = 1e-3
ADC_LATENCY = 8       # cycles, conversion start to delivery
CHAIN_LATENCY = 22    # eadc_valid to on-time command
FILTER_LENGTH = 16    # lvr_ff command filter at its reset length


def plant(f, phases, inductance, dcr, cap, esr):
    s = 2j * math.pi * f
    z_series = (dcr + SWITCH_R + s * inductance) / phases
    z_out = esr + 1 / (s * cap)
    return z_out / (z_out + z_series)


def command_filter(z):
    # Mean of the last FILTER_LENGTH commands
    return sum(z ** -k for k in range(FILTER_LENGTH)) / FILTER_LENGTH


def loop(f, coef, rail):
    _, phases, inductance, dcr, cap, esr, period = rail
    kp, ki, kd, pole = coef
    z = np.exp(2j * math.pi * f / SAMPLE)
    c = (kp + ki / (1 - 1 / z) + kd * (1 - 1 / z) / (1 - pole / z)) * command_filter(z)
    delay = (ADC_LATENCY + CHAIN_LATENCY + period / phases + 8) / CLOCK
    s = 2j * math.pi * f
    zoh = (1 - np.exp(-s / SAMPLE)) / (s / SAMPLE)
    return c * zoh * np.exp(-s * delay) * plant(f, phases, inductance, dcr, cap, esr)


def margins(coef_vv, rail):
    f = np.logspace(2, math.log10(SAMPLE / 2 * 0.98), 4000)
    l = loop(f, coef_vv, rail)
    mag = np.abs(l)
    phase = np.unwrap(np.angle(l))
    cross = np.where((mag[:-1] >= 1) & (mag[1:] < 1))[0]
    if len(cross) == 0:
        return 0.0, -180.0, 0.0
    k = cross[-1]
    fc = f[k]
    pm = 180 + math.degrees(phase[k])
    # gain margin at the last -180 crossing above fc
    gm = 60.0
    below = np.where((phase[:-1] > -math.pi) & (phase[1:] <= -math.pi))[0]
    for j in below:
        if f[j] > fc:
            gm = -20 * math.log10(mag[j])
            break
    return fc, pm, gm


def closed_loop_poles(coef_vv, rail):
    """Poles of the sampled loop: ZOH plant, whole-sample delay, compensator."""
    _, phases, inductance, dcr, cap, esr, period = rail
    r_series = (dcr + SWITCH_R) / phases
    l_eq = inductance / phases
    a = np.array([[-(r_series + esr) / l_eq, -1 / l_eq], [1 / cap, 0.0]])
    b = np.array([[1 / l_eq], [0.0]])
    c = np.array([[esr, 1.0]])
    ad, bd, cd, dd, _ = signal.cont2discrete((a, b, c, np.zeros((1, 1))), 1 / SAMPLE, method="zoh")
    num, den = signal.ss2tf(ad, bd, cd, dd)
    num = np.trim_zeros(num[0], "f")
    num = np.pad(num, (len(den) - len(num), 0))
    delay = int(round((ADC_LATENCY + CHAIN_LATENCY + period / phases + 8) / 16))
    kp, ki, kd, pole = coef_vv
    a1 = np.array([1.0, -1.0])
    a2 = np.array([1.0, -pole])
    c_den = np.convolve(a1, a2)
    c_num = kp * c_den + ki * np.pad(a2, (0, 1)) + kd * np.convolve(a1, a1)
    c_num = np.convolve(c_num, np.ones(FILTER_LENGTH) / FILTER_LENGTH)
    loop_num = np.concatenate([np.zeros(delay), np.convolve(c_num, num)])
    loop_den = np.convolve(c_den, den)
    n = max(len(loop_num), len(loop_den))
    char = np.pad(loop_den, (0, n - len(loop_den))) + np.pad(loop_num, (0, n - len(loop_num)))
    return np.roots(char)


def min_damping(coef_vv, rail):
    """Smallest damping ratio of the closed-loop poles below a megahertz."""
    worst = 1.0
    for z in closed_loop_poles(coef_vv, rail):
        if abs(z) < 1e-9:
            continue
        s = np.log(z) * SAMPLE
        wn = abs(s)
        if abs(z) >= 1.0:
            return -1.0
        if wn < 1.0 or wn / (2 * math.pi) > 1e6:
            continue
        worst = min(worst, -s.real / wn)
    return worst


def design(rail, target_fc):
    # The integrator gain sets the ramp error of soft-start, so we push it up
    # as far as the margins allow.
    def cost(x):
        kp, ki, kd, a = np.exp(x)
        pole = min(POLE_MAX, 1 - a)
        fc, pm, gm = margins([kp, ki, kd, pole], rail)
        zeta = min_damping([kp, ki, kd, pole], rail)
        # High-frequency gain turns one ADC code into a duty kick, so keep it low.
        hf_gain = kp + 2 * kd / (1 + pole)
        return (math.log(max(fc, 1.0) / target_fc)) ** 2 * 3 + max(0, 50 - pm) ** 2 * 0.1 \
            + max(0, 10 - gm) ** 2 * 0.1 + max(0, hf_gain - HF_GAIN_MAX) ** 2 \
            + max(0, ZETA_MIN - zeta) ** 2 * 400 - 0.2 * math.log(min(ki * SAMPLE, KV_MAX))
    best = None
    for kp0 in (0.5, 2, 6):
        for kd0 in (2, 8, 30):
            x0 = np.log([kp0, 5e-3, kd0, 0.2])
            r = optimize.minimize(cost, x0, method="Nelder-Mead",
                                  options={"maxiter": 3000, "xatol": 1e-4, "fatol": 1e-8})
            if best is None or r.fun < best.fun:
                best = r
    kp, ki, kd, a = np.exp(best.x)
    return [kp, ki * KI_DERATE, kd, min(POLE_MAX, 1 - a)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/comp_coefficients.txt")
    parser.add_argument("--fc", type=float, default=40e3)
    parser.add_argument("--rails", nargs="*", help="design only these rails and keep the file's other rows")
    args = parser.parse_args()
    scale = ACC_LSB * U_LSB / E_LSB
    lines = ["# Generated by dv/tb/comp_design.py; do not edit.",
             "# rail kp ki kd pole(Q0.17) crossover_hz phase_margin_deg gain_margin_db velocity_gain_per_s min_damping"]
    # The optimizer's result moves a little between SciPy releases, so a
    # partial run keeps the rows that the tests were tuned with.
    kept = {}
    if args.rails:
        with open(args.out) as fh:
            for text in fh:
                if text.strip() and not text.startswith("#"):
                    kept[text.split()[0]] = text.rstrip("\n")
    for rail in RAILS:
        if args.rails and rail[0] not in args.rails:
            if rail[0] in kept:
                lines.append(kept[rail[0]])
            continue
        vv = design(rail, args.fc)
        regs = [int(round(vv[0] / scale)), int(round(vv[1] / scale)),
                int(round(vv[2] / scale)), int(round(vv[3] * 2**17))]
        back = [regs[0] * scale, regs[1] * scale, regs[2] * scale, regs[3] / 2**17]
        fc, pm, gm = margins(back, rail)
        zeta = min_damping(back, rail)
        lines.append(f"{rail[0]} {regs[0]} {regs[1]} {regs[2]} {regs[3]} "
                     f"{fc:.0f} {pm:.1f} {gm:.1f} {back[1] * SAMPLE:.0f} {zeta:.3f}")
        print(lines[-1])
    with open(args.out, "w") as fh:
        fh.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
