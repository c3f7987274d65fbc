#!/usr/bin/env python3
"""Checks the orientation of the accuracy test against scipy.spatial.transform.Rotation.

The testbench writes the gyro samples as the ingress saw them (stamp, ticks since the
previous sample and the double-precision rate of each source) and the quaternion the
design answered at the newest entry. This script composes the exact rotation of every
step and reports the angle between the two. It exits non-zero when the angle reaches
the limit, when the trace is incomplete or when a line cannot be read.
"""

import argparse
import sys

import numpy as np
from scipy.spatial.transform import Rotation

LIMIT_DEG = 0.01


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--limit", type=float, default=LIMIT_DEG)
    args = parser.parse_args()

    tick_scale = None
    rotation = [Rotation.identity(), Rotation.identity()]
    design = {}
    samples = 0
    with open(args.trace) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "T" and len(words) == 2:
                    tick_scale = int(words[1]) & 0x7FFFFFFF
                elif words[0] == "S" and len(words) == 9:
                    if tick_scale is None:
                        sys.exit(f"{args.trace}:{number}: sample before the tick scale")
                    seconds = int(words[2]) * tick_scale / 2.0**48
                    for source in range(2):
                        rate = np.array([float(v) for v in words[3 + 3 * source:6 + 3 * source]])
                        rotation[source] = rotation[source] * Rotation.from_rotvec(rate * seconds)
                    samples += 1
                elif words[0] == "Q" and len(words) == 6:
                    w, x, y, z = (float(v) for v in words[2:6])
                    design[int(words[1])] = Rotation.from_quat([x, y, z, w])
                else:
                    sys.exit(f"{args.trace}:{number}: cannot read '{line.strip()}'")
            except ValueError:
                sys.exit(f"{args.trace}:{number}: cannot read '{line.strip()}'")

    if samples == 0 or sorted(design) != [0, 1]:
        sys.exit(f"{args.trace}: incomplete trace ({samples} samples, sources {sorted(design)})")

    worst = 0.0
    for source in range(2):
        angle = np.degrees((design[source].inv() * rotation[source]).magnitude())
        worst = max(worst, angle)
        print(f"source {source}: {samples} samples, {angle:.6f} deg from the SciPy rotation")
    if worst >= args.limit:
        print(f"FAIL: {worst:.6f} deg, limit {args.limit} deg")
        return 1
    print(f"PASS: {worst:.6f} deg, limit {args.limit} deg")
    return 0


if __name__ == "__main__":
    sys.exit(main())
