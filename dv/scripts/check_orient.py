#!/usr/bin/env python3
"""Integrate the testbench's gyro samples with scipy.spatial.transform.Rotation
and compare with the orientations of the reference model."""

import argparse
import pathlib
import sys

import numpy as np
from scipy.spatial.transform import Rotation

TEST = "orient_scipy"
LIMIT_DEG = 0.01
# Source 1 is mounted with a quarter turn about the optical axis (rows of the mounting matrix).
MOUNT = [np.eye(3), np.array([[0.0, -1.0, 0.0], [1.0, 0.0, 0.0], [0.0, 0.0, 1.0]])]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", type=pathlib.Path)
    args = parser.parse_args()

    lines = args.dump.read_text().splitlines()
    header = lines[0].split()
    if len(header) != 4 or header[0] != "tick":
        print(f"{TEST}: 0 passed, 1 failed (dump has no header)")
        return 1
    tick_seconds = (int(header[1]) & 0x7FFFFFFF) / 2.0**48

    orientation = [Rotation.identity(), Rotation.identity()]
    prev_stamp = None
    sample = -1
    passed = failed = 0
    worst = 0.0
    for line in lines[1:]:
        fields = line.split()
        if fields[0] == "S":
            stamp = int(fields[1])
            rate = np.array([int(v) for v in fields[2:5]], dtype=np.float64) / 2.0**20
            sample += 1
            if prev_stamp is not None:
                dt = (stamp - prev_stamp) * tick_seconds
                for s in range(2):
                    # body rates: the step is applied on the right
                    step = Rotation.from_rotvec(MOUNT[s] @ rate * dt)
                    orientation[s] = orientation[s] * step
            prev_stamp = stamp
        elif fields[0] == "Q":
            index, source = int(fields[1]), int(fields[2])
            if index != sample:
                print(f"{TEST}: orientation of sample {index} out of order")
                failed += 1
                continue
            w, x, y, z = (float(v) for v in fields[3:7])
            model = Rotation.from_quat([x, y, z, w])
            error = np.degrees((orientation[source].inv() * model).magnitude())
            worst = max(worst, error)
            if error <= LIMIT_DEG:
                passed += 1
            else:
                failed += 1
                print(f"{TEST}: sample {index} source {source} differs by {error:.6f} degree")
        else:
            failed += 1
    print(f"{TEST}: worst difference {worst:.3e} degree after {sample + 1} samples")
    print(f"{TEST}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
