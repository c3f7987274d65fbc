#!/usr/bin/env python3
"""Check extrapolated orientations with scipy.spatial.transform.Rotation.

The dump holds the gyro samples of each trace (S lines) and extrapolated answers (X lines from
the reference model, D lines from the design) with the two history entries of the interval that
holds the horizon. The expected answer is the orientation at the horizon composed with the
rotation vector of the interval's rate times the span. The tolerance follows the accuracy bullet
of the specification (Orientation, Accuracy): 2^-26 + 2^-29 (2 + k) per component, with k the
span over the interval, taken as four times that in angle, plus the difference between the
first-order step and the exact rotation, at most x^3 for a half angle x. Design answers are
compared through the model's entries, so they also get the orientation limit of the testbench.
The angle between each answer and the orientation integrated here at the answer's time is
reported per trace and span, with no target.
"""

import argparse
import collections
import pathlib
import sys

import numpy as np
from scipy.spatial.transform import Rotation, Slerp

TEST = "extrap_scipy"
ENTRY_LIMIT_DEG = 0.01  # dumped entries against the integration here
DESIGN_LIMIT_DEG = 0.01  # orientation limit of the testbench between design and model
HALF_ANGLE_CLAMP = 2.0**-4


def quat(fields):
    w, x, y, z = (float(v) for v in fields)
    return Rotation.from_quat([x, y, z, w])


def integrate(samples, tick_seconds):
    """History of one trace: stamps and orientations after each sample."""
    stamps, rotations = [], []
    orientation = Rotation.identity()
    prev = None
    for stamp, rate in samples:
        if prev is not None:
            # body rates: the step is applied on the right
            orientation = orientation * Rotation.from_rotvec(rate * (stamp - prev) * tick_seconds)
        stamps.append(stamp)
        rotations.append(orientation)
        prev = stamp
    return np.array(stamps, dtype=np.float64), Rotation.concatenate(rotations)


def at(history, time):
    stamps, rotations = history
    if time < stamps[0] or time > stamps[-1]:
        return None
    index = min(int(np.searchsorted(stamps, time, side="right")), len(stamps) - 1)
    if index == 0:
        return rotations[0]
    pair = Rotation.concatenate([rotations[index - 1], rotations[index]])
    return Slerp(stamps[index - 1:index + 1], pair)([time])[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", type=pathlib.Path, nargs="+")
    args = parser.parse_args()

    passed = failed = 0
    for path in args.dumps:
        if not path.exists():
            print(f"{TEST}: FAIL dump {path} missing")
            failed += 1
            continue
        lines = path.read_text().splitlines()
        header = lines[0].split() if lines else []
        if len(header) != 6 or header[0] != "tick" or header[4] != "limit":
            print(f"{TEST}: FAIL {path} has no header")
            failed += 1
            continue
        tick_seconds = (int(header[1]) & 0x7FFFFFFF) / 2.0**48
        limit = int(header[5])

        samples = collections.defaultdict(list)
        answers = []
        for number, line in enumerate(lines[1:], 2):
            fields = line.split()
            if fields and fields[0] == "S" and len(fields) == 6:
                rate = np.array([int(v) for v in fields[3:6]], dtype=np.float64) / 2.0**20
                samples[fields[1]].append((int(fields[2]), rate))
            elif fields and fields[0] in ("X", "D") and len(fields) == 19:
                answers.append(fields)
            else:
                print(f"{TEST}: FAIL {path}:{number} not parsed")
                failed += 1
        histories = {trace: integrate(s, tick_seconds) for trace, s in samples.items()}

        figures = collections.defaultdict(list)
        worst_margin = collections.defaultdict(float)
        for fields in answers:
            kind, trace = fields[0], fields[1]
            span_ticks, h, t, te, te1 = (int(v) for v in fields[2:7])
            q_e, q_e1, q = quat(fields[7:11]), quat(fields[11:15]), quat(fields[15:19])
            if trace not in histories:
                print(f"{TEST}: FAIL answer of trace {trace} without its samples")
                failed += 1
                continue
            history = histories[trace]

            # The entries belong to the trace.
            for stamp, entry in ((te, q_e), (te1, q_e1)):
                own = at(history, stamp)
                if own is None or np.degrees((own.inv() * entry).magnitude()) > ENTRY_LIMIT_DEG:
                    print(f"{TEST}: FAIL {trace} entry at {stamp} is not the integrated orientation")
                    failed += 1

            if not (te <= h < te1 and t > h):
                print(f"{TEST}: FAIL {trace} answer with horizon {h} outside its interval {te} {te1}")
                failed += 1
                continue
            s = min(t - h, limit)
            k = s / (te1 - te)
            turn = (q_e.inv() * q_e1).as_rotvec()
            half = 0.5 * np.linalg.norm(turn) * k
            if np.max(np.abs(turn)) * k / 2.0 > HALF_ANGLE_CLAMP:
                print(f"{TEST}: FAIL {trace} step from {h} over {s} ticks reaches the clamp")
                failed += 1
                continue
            q_h = Slerp([te, te1], Rotation.concatenate([q_e, q_e1]))([h])[0]
            expected = q_h * Rotation.from_rotvec(turn * k)
            tolerance = 4.0 * (2.0**-26 + 2.0**-29 * (2.0 + k)) + half**3 + 1.0e-12
            if kind == "D":
                tolerance += np.radians(DESIGN_LIMIT_DEG)
            error = (expected.inv() * q).magnitude()
            worst_margin[kind] = max(worst_margin[kind], error / tolerance)
            if error <= tolerance:
                passed += 1
            else:
                failed += 1
                print(f"{TEST}: FAIL {kind} {trace} answer at {t} from {h}: {np.degrees(error):.3e} degree "
                      f"from the rotation-vector step, tolerance {np.degrees(tolerance):.3e}")

            integrated = at(history, t)
            if integrated is not None:
                figures[(kind, trace, span_ticks)].append(np.degrees((integrated.inv() * q).magnitude()))

        for kind in sorted(worst_margin):
            print(f"{TEST}: {path.name} {kind} answers: worst error {worst_margin[kind]:.3f} of the tolerance")
        for (kind, trace, span_ticks), angles in sorted(figures.items()):
            angles = np.array(angles)
            print(f"{TEST}: {path.name} {kind} {trace} span {span_ticks} ticks "
                  f"({span_ticks * tick_seconds * 1e3:.0f} ms): predicted against integrated "
                  f"orientation worst {angles.max():.5f}, rms {np.sqrt(np.mean(angles**2)):.5f}, "
                  f"mean {angles.mean():.5f} degree over {len(angles)} answers")
        if not answers:
            print(f"{TEST}: FAIL {path} holds no answers")
            failed += 1

    print(f"{TEST}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
