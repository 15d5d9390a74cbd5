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
]
# Full load of each rail, for the light-load points of the discontinuous set
FULL_LOAD = {"small0": 150.0, "large0": 600.0, "large1": 160.0}
DCM_VIN = 12.0
DCM_VOUT = 0.75
DCM_LOADS = (0.01, 0.02, 0.05)
# Freewheel drop: the body diode, and synchronous diode emulation
DCM_VF = (0.6, 0.0)
PM_MIN = 45.0
SWITCH_R = 1e-3
ADC_LATENCY = 8       # cycles, conversion start to delivery
CHAIN_LATENCY = 22    # eadc_valid to on-time command
FILTER_LENGTH = 16    # lvr_ff command filter at its reset length


def plant(f, phases, inductance, dcr, cap, esr):
    s = 2j * math.pi * f
    z_series = (dcr + SWITCH_R + s * inductance) / phases
    z_out = esr + 1 / (s * cap)
    return z_out / (z_out + z_series)


def dcm_point(rail, load, vf):
    """Operating point of a rail in discontinuous conduction: command u in
    volts (u = Vin t_on / T), its small-signal gains and the load resistance."""
    name, phases, inductance, _, _, _, period = rail
    t = period / CLOCK
    current = load * FULL_LOAD[name]
    per_phase = current / phases
    t_on = math.sqrt(2 * inductance * per_phase * t * (DCM_VOUT + vf) /
                     ((DCM_VIN + vf) * (DCM_VIN - DCM_VOUT)))
    u = DCM_VIN * t_on / t
    g_u = 2 * current / u
    g_v = -current * (1 / (DCM_VIN - DCM_VOUT) + 1 / (DCM_VOUT + vf))
    t_off = t_on * (DCM_VIN - DCM_VOUT) / (DCM_VOUT + vf)
    return u, g_u, g_v, DCM_VOUT / current, t_off


def plant_dcm(f, rail, load, vf):
    """Averaged model of the stage in discontinuous conduction: the phases
    deliver a current set by the command and the output, and the inductor
    current's own settling gives a pole near 2 / t_off."""
    _, _, _, _, cap, esr, _ = rail
    _, g_u, g_v, r_load, t_off = dcm_point(rail, load, vf)
    s = 2j * math.pi * f
    y_out = 1 / (esr + 1 / (s * cap)) + 1 / r_load - g_v
    return g_u / y_out / (1 + s * t_off / 2)


def command_filter(z):
    # Mean of the last FILTER_LENGTH commands
    return sum(z ** -k for k in range(FILTER_LENGTH)) / FILTER_LENGTH


def loop(f, coef, rail, dcm=None):
    _, phases, inductance, dcr, cap, esr, period = rail
    kp, ki, kd, pole = coef
    z = np.exp(2j * math.pi * f / SAMPLE)
    c = (kp + ki / (1 - 1 / z) + kd * (1 - 1 / z) / (1 - pole / z)) * command_filter(z)
    delay = (ADC_LATENCY + CHAIN_LATENCY + period / phases + 8) / CLOCK
    s = 2j * math.pi * f
    zoh = (1 - np.exp(-s / SAMPLE)) / (s / SAMPLE)
    if dcm is None:
        stage = plant(f, phases, inductance, dcr, cap, esr)
    else:
        stage = plant_dcm(f, rail, *dcm)
    return c * zoh * np.exp(-s * delay) * stage


def margins(coef_vv, rail, dcm=None):
    # the discontinuous plant's pole sits at tens of hertz, so its scan starts lower
    f = np.logspace(2 if dcm is None else 1, math.log10(SAMPLE / 2 * 0.98), 4000)
    l = loop(f, coef_vv, rail, dcm)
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


def dcm_points():
    return [(load, vf) for vf in DCM_VF for load in DCM_LOADS]


def design_dcm(rail, target_fc, pole):
    """Discontinuous set: the same derivative pole as the continuous set, and
    the worst phase margin over the light-load points kept at PM_MIN or more."""
    points = dcm_points()

    def cost(x):
        kp, ki, kd = np.exp(x)
        total = 0.0
        for load, vf in points:
            fc, pm, gm = margins([kp, ki, kd, pole], rail, (load, vf))
            weight = 3 if (load, vf) == (0.02, 0.0) else 0.3
            total += weight * (math.log(max(fc, 1.0) / target_fc)) ** 2 + max(0, PM_MIN + 5 - pm) ** 2 * 0.1 \
                + max(0, 10 - gm) ** 2 * 0.1
        return total - 0.05 * math.log(ki * SAMPLE)
    best = None
    for kp0 in (2, 10, 40):
        for kd0 in (1, 10):
            x0 = np.log([kp0, 2e-2, kd0])
            r = optimize.minimize(cost, x0, method="Nelder-Mead",
                                  options={"maxiter": 2000, "xatol": 1e-4, "fatol": 1e-8})
            if best is None or r.fun < best.fun:
                best = r
    kp, ki, kd = np.exp(best.x)
    return [kp, ki, kd]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/comp_coefficients.txt")
    parser.add_argument("--fc", type=float, default=40e3)
    parser.add_argument("--fc-dcm", type=float, default=10e3)
    parser.add_argument("--keep-continuous", action="store_true",
                        help="take the continuous sets from the existing output file and design only the "
                             "discontinuous ones")
    args = parser.parse_args()
    kept = {}
    if args.keep_continuous:
        with open(args.out) as fh:
            for line in fh:
                fields = line.split()
                if fields and not line.startswith("#") and "." not in fields[0]:
                    kept[fields[0]] = [int(v) for v in fields[1:5]]
    scale = ACC_LSB * U_LSB / E_LSB
    lines = ["# Generated by dv/tb/comp_design.py; do not edit.",
             "# rail kp ki kd pole(Q0.17) crossover_hz phase_margin_deg gain_margin_db velocity_gain_per_s min_damping",
             "# rail.dcm kp_dcm ki_dcm kd_dcm, then crossover, phase and gain margin at each light-load point"]
    failed = []
    for rail in RAILS:
        if rail[0] in kept:
            regs = kept[rail[0]]
        else:
            vv = design(rail, args.fc)
            regs = [int(round(vv[0] / scale)), int(round(vv[1] / scale)),
                    int(round(vv[2] / scale)), int(round(vv[3] * 2**17))]
        back = [regs[0] * scale, regs[1] * scale, regs[2] * scale, regs[3] / 2**17]
        fc, pm, gm = margins(back, rail)
        zeta = min_damping(back, rail)
        lines.append(f"{rail[0]} {regs[0]} {regs[1]} {regs[2]} {regs[3]} "
                     f"{fc:.0f} {pm:.1f} {gm:.1f} {back[1] * SAMPLE:.0f} {zeta:.3f}")
        print(lines[-1])
        if pm < PM_MIN:
            failed.append(f"{rail[0]} continuous phase margin {pm:.1f} deg")

        # Discontinuous set, with the continuous set's pole
        dcm = design_dcm(rail, args.fc_dcm, back[3])
        dregs = [int(round(k / scale)) for k in dcm]
        dback = [k * scale for k in dregs] + [back[3]]
        figures = []
        for load, vf in dcm_points():
            fc, pm, gm = margins(dback, rail, (load, vf))
            kind = "body" if vf > 0 else "sync"
            figures.append(f"{kind}{load * 100:.0f}%:fc={fc:.0f},pm={pm:.1f},gm={gm:.1f}")
            if pm < PM_MIN:
                failed.append(f"{rail[0]} discontinuous {kind} {load * 100:.0f}% phase margin {pm:.1f} deg")
            # the continuous set at the same point, for comparison
            _, cpm, _ = margins(back, rail, (load, vf))
            print(f"  {rail[0]} {kind} load {load * 100:.0f}%: discontinuous set fc {fc:.0f} Hz pm {pm:.1f} deg "
                  f"gm {gm:.1f} dB; continuous set pm {cpm:.1f} deg")
        lines.append(f"{rail[0]}.dcm {dregs[0]} {dregs[1]} {dregs[2]} " + " ".join(figures))
        print(lines[-1])
    with open(args.out, "w") as fh:
        fh.write("\n".join(lines) + "\n")
    if failed:
        print("phase margin below %.0f deg: %s" % (PM_MIN, "; ".join(failed)))
        raise SystemExit(1)


if __name__ == "__main__":
    main()
