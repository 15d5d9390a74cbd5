#!/usr/bin/env python3
"""Measured loop gain and phase against the loop computed from the plant and the coefficients."""
import argparse
import math
import sys

import numpy as np
from scipy import optimize

CLOCK = 400e6
SAMPLE = CLOCK / 16
E_LSB = 31.25e-6
U_LSB = 2.0**-14
ACC_LSB = 2.0**-12
SWITCH_R = 1e-3

# Delays from the error ADC's conversion start to the middle of the pulses:
# the conversion itself, eadc_valid to the on-time command, and on average
# half of a phase's own period between the command and its pulse centre,
# spread over the interleaved phases.
ADC_LATENCY = 8
CHAIN_LATENCY = 22
PULSE_CENTRE = 8

# Agreement with theory near crossover. The injection of LID_AMP at reset
# (5 mV) gives e a few hundred error LSB at these frequencies, so the
# routine itself is good to well under 0.1 dB and 0.1 degree; the limits
# cover what the linear model leaves out: the per-phase sampling of the
# command at the period start (up to one phase period, 167 ns on the small
# board, 2.8 degrees at 46 kHz), quantisation of the error to 0.5 mV and of
# the on-time to the delay line's grid, and the plant's DCR and switch drops
# at load.
GAIN_LIMIT_DB = 1.0
PHASE_LIMIT_DEG = 5.0

# name, phases, inductance, dcr, capacitance, esr (the harness boards)
BOARDS = {
    "small0": (6, 150e-9, 0.5e-3, 1.5e-3, 0.05e-3),
    "large0": (12, 120e-9, 0.3e-3, 6.0e-3, 0.03e-3),
    "large1": (4, 150e-9, 0.5e-3, 3.0e-3, 0.03e-3),
}


def read_line(path, name):
    with open(path) as fh:
        for line in fh:
            fields = line.split()
            if fields and not fields[0].startswith("#") and fields[0] == name:
                return fields[1:]
    raise SystemExit(f"no coefficients for {name} in {path}")


def read_coefficients(path, rail, dcm=False):
    """Gains in volts of command per volt of error; the discontinuous set
    shares the bank's derivative pole."""
    fields = read_line(path, rail)
    kp, ki, kd, pole = (int(x) for x in fields[:4])
    if dcm:
        kp, ki, kd = (int(x) for x in read_line(path, rail + ".dcm")[:3])
    scale = ACC_LSB * U_LSB / E_LSB
    return kp * scale, ki * scale, kd * scale, pole / 2.0**17


def dcm_plant(s, rail, period, point):
    """Command to output in discontinuous conduction, averaged over a period.

    A phase delivers I = t^2 (Vin - V)(Vin + VF) / (2 L T (V + VF)) at
    on-time t, and feed-forward makes t = u T / Vin. Linearised at the
    operating point, the phases feed the output impedance with N dI/dt per
    unit of on-time, and the output's own voltage takes N dI/dV back out,
    which sets the single pole that replaces the LC pair of continuous
    conduction. The load is a current sink and adds nothing.
    """
    phases, inductance, dcr, cap, esr = BOARDS[rail]
    vin, vout, vf, load = point
    t_period = period / CLOCK
    current = load / phases
    t_on = math.sqrt(2 * inductance * t_period * current * (vout + vf) / ((vin - vout) * (vin + vf)))
    di_dt = 2 * current / t_on
    di_dv = -current * (1 / (vin - vout) + 1 / (vout + vf))
    z_out = esr + 1 / (s * cap)
    return (t_period / vin) * phases * di_dt * z_out / (1 - phases * di_dv * z_out)


def theory(f, rail, coef, period, filter_length, point=None):
    phases, inductance, dcr, cap, esr = BOARDS[rail]
    kp, ki, kd, pole = coef
    s = 2j * np.pi * f
    z = np.exp(s / SAMPLE)
    comp = kp + ki / (1 - 1 / z) + kd * (1 - 1 / z) / (1 - pole / z)
    average = sum(z ** -k for k in range(filter_length)) / filter_length
    hold = (1 - np.exp(-s / SAMPLE)) / (s / SAMPLE)
    delay = (ADC_LATENCY + CHAIN_LATENCY + period / phases + PULSE_CENTRE) / CLOCK
    if point is None:
        z_series = (dcr + SWITCH_R + s * inductance) / phases
        z_out = esr + 1 / (s * cap)
        plant = z_out / (z_out + z_series)
    else:
        plant = dcm_plant(s, rail, period, point)
    return comp * average * hold * np.exp(-s * delay) * plant


def crossover(fn, lo, hi):
    """Highest frequency where |L| falls through 1, in log frequency.

    The output filter's resonance lifts the gain above 1 again below the
    crossover, so we scan for the last falling crossing first.
    """
    g = lambda x: np.log(np.abs(fn(math.exp(x))))
    grid = np.linspace(math.log(lo), math.log(hi), 2000)
    values = np.array([g(x) for x in grid])
    falls = np.where((values[:-1] >= 0) & (values[1:] < 0))[0]
    k = falls[-1]
    return math.exp(optimize.brentq(g, grid[k], grid[k + 1]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rail", required=True, choices=sorted(BOARDS))
    parser.add_argument("--coef", default="dv/tests/cases/comp_coefficients.txt")
    parser.add_argument("--period", type=int, default=400)
    parser.add_argument("--filter", type=int, default=16)
    parser.add_argument("--points", help="lines of: frequency_hz gain phase_deg")
    parser.add_argument("--dcm", action="store_true",
                        help="discontinuous conduction with the rail's discontinuous gain set")
    parser.add_argument("--vin", type=float, default=12.0)
    parser.add_argument("--vout", type=float, default=0.75)
    parser.add_argument("--vf", type=float, default=0.6, help="freewheel drop, 0 for synchronous diode emulation")
    parser.add_argument("--load", type=float, default=0.0, help="rail load current, A")
    parser.add_argument("--predict", action="store_true", help="print the theory's crossover and margin only")
    args = parser.parse_args()

    coef = read_coefficients(args.coef, args.rail, args.dcm)
    point = (args.vin, args.vout, args.vf, args.load) if args.dcm else None
    fn = lambda x: theory(np.array([x]), args.rail, coef, args.period, args.filter, point)[0]
    if args.predict:
        fc_model = crossover(fn, 100.0, SAMPLE / 4)
        print(f"PREDICT theory_hz {fc_model:.0f} theory_deg {180 + math.degrees(np.angle(fn(fc_model))):.1f}")
        return 0
    if not args.points:
        print("FAIL no measured points")
        return 1
    points = np.loadtxt(args.points, ndmin=2)
    if points.shape[0] < 2:
        print("FAIL fewer than two measured points")
        return 1
    f, gain, phase = points[:, 0], points[:, 1], points[:, 2]
    if not np.all(np.isfinite(gain) & (gain > 0)):
        print("FAIL a measured point has no gain (the measurement did not run)")
        return 1
    model = theory(f, args.rail, coef, args.period, args.filter, point)
    ok = True
    for k in range(len(f)):
        dg = 20 * math.log10(gain[k]) - 20 * math.log10(abs(model[k]))
        dp = (phase[k] - math.degrees(np.angle(model[k])) + 180) % 360 - 180
        good = abs(dg) <= GAIN_LIMIT_DB and abs(dp) <= PHASE_LIMIT_DEG
        ok &= good
        print(f"POINT f_hz {f[k]:.1f} gain_db {20 * math.log10(gain[k]):.3f} "
              f"theory_db {20 * math.log10(abs(model[k])):.3f} error_db {dg:.3f} limit_db {GAIN_LIMIT_DB} "
              f"phase_deg {phase[k]:.2f} theory_deg {math.degrees(np.angle(model[k])):.2f} "
              f"error_deg {dp:.2f} limit_deg {PHASE_LIMIT_DEG} {'ok' if good else 'off'}")

    # crossover and phase margin, theory and measured (interpolated in log f)
    fc_model = crossover(fn, 100.0 if args.dcm else 1e3, SAMPLE / 4)
    pm_model = 180 + math.degrees(np.angle(fn(fc_model)))
    order = np.argsort(f)
    lf, lg = np.log(f[order]), np.log(gain[order])
    ph = np.unwrap(np.radians(phase[order]))
    above = np.where((lg[:-1] >= 0) & (lg[1:] < 0))[0]
    if len(above) == 0:
        print(f"FAIL measured points do not bracket crossover (theory {fc_model:.0f} Hz)")
        return 1
    k = above[-1]
    t = lg[k] / (lg[k] - lg[k + 1])
    fc = math.exp(lf[k] + t * (lf[k + 1] - lf[k]))
    pm = 180 + math.degrees(ph[k] + t * (ph[k + 1] - ph[k]))
    pm = (pm + 180) % 360 - 180
    print(f"CROSSOVER measured_hz {fc:.0f} theory_hz {fc_model:.0f} "
          f"phase_margin_deg {pm:.1f} theory_deg {pm_model:.1f}")
    print("PASS" if ok else "FAIL a point is outside the limits")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
