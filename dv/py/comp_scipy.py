#!/usr/bin/env python3
"""Compare lvr_comp output records with a double-precision model of C(z)."""
import argparse
import pathlib
import sys

POLE_LIMIT = 0x1F800
POLE_ONE = 1 << 17
ACC_FRAC = 12
TOLERANCE = 1.0
MIN_SEGMENTS = 8


def result(name, ok, text=""):
    print(f"RESULT {name} {'PASS' if ok else 'FAIL'}{(' ' + text) if text and not ok else ''}")


def read_trace(path):
    segments = {}
    order = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "S" and len(fields) == 7:
            seg = int(fields[1])
            segments[seg] = {
                "kp": int(fields[2]),
                "ki": int(fields[3]),
                "kd": int(fields[4]),
                "pole": int(fields[5]),
                "linear": fields[6] == "1",
                "e": [],
                "u": [],
            }
            order.append(seg)
        elif fields[0] == "X" and len(fields) == 4 and int(fields[1]) in segments:
            segments[int(fields[1])]["e"].append(int(fields[2]))
            segments[int(fields[1])]["u"].append(int(fields[3]))
        else:
            raise ValueError(f"line {number} not understood: {line}")
    return [segments[s] for s in order]


def model(seg, signal, np):
    # Parallel form, with the derivative branch started from e[-1] = e[0]
    e = np.asarray(seg["e"], dtype=np.float64)
    p = seg["pole"] / POLE_ONE
    proportional = seg["kp"] * e
    integral = signal.lfilter([seg["ki"]], [1.0, -1.0], e)
    b = [seg["kd"], -seg["kd"]]
    a = [1.0, -p]
    zi = signal.lfiltic(b, a, y=[0.0], x=[e[0]])
    derivative, _ = signal.lfilter(b, a, e, zi=zi)
    return (proportional + integral + derivative) / (1 << ACC_FRAC)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--trace", required=True)
    args = parser.parse_args()
    name = f"comp_{args.build}_scipy"

    try:
        import numpy as np
        from scipy import signal
    except ImportError as exc:
        result(name, False, f"cannot import {exc.name}")
        return 1

    try:
        segments = read_trace(args.trace)
    except (OSError, ValueError) as exc:
        result(name, False, f"trace unreadable: {exc}")
        return 1

    worst = 0.0
    worst_at = None
    checked = 0
    at_limit = 0
    samples = 0
    skipped = 0
    for index, seg in enumerate(segments):
        if not seg["linear"] or len(seg["e"]) < 2:
            skipped += 1
            continue
        expected = model(seg, signal, np)
        deviation = np.abs(np.asarray(seg["u"], dtype=np.float64) - expected)
        peak = float(deviation.max())
        print(f"  {name}: segment {index} pole=0x{seg['pole']:05X} kp={seg['kp']} ki={seg['ki']} "
              f"kd={seg['kd']} samples={len(seg['e'])} worst={peak:.4f} LSB")
        if peak > worst:
            worst = peak
            worst_at = (index, int(deviation.argmax()))
        checked += 1
        samples += len(seg["e"])
        if seg["pole"] == POLE_LIMIT:
            at_limit += 1

    print(f"  {name}: segments={checked} skipped_saturated={skipped} samples={samples} "
          f"pole_limit_segments={at_limit} worst_deviation={worst:.4f} LSB at {worst_at}")
    if checked < MIN_SEGMENTS:
        result(name, False, f"only {checked} unsaturated segments")
        return 1
    if at_limit == 0:
        result(name, False, "no unsaturated segment with the pole at its limit")
        return 1
    if worst > TOLERANCE:
        result(name, False, f"worst deviation {worst:.4f} LSB exceeds {TOLERANCE}")
        return 1
    result(name, True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
