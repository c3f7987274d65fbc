#!/usr/bin/env python3
"""Check the reference model's lens offsets with scipy.interpolate.RegularGridInterpolator and
report how far each 33x17 table departs from the radial lens model it was built from."""

import argparse
import pathlib
import sys

import numpy as np
from scipy.interpolate import RegularGridInterpolator

TEST = "lens_scipy"
COLS, ROWS = 33, 17

# Both sides interpolate in double precision at the same position. The grid coordinate is
# formed in two ways, (x + 0.5) kx in the model and a / kx - 0.5 here, which differ by a few
# units in the last place of a coordinate below 33, about 1e-14 of a cell. Times a step of at
# most 2048 pixels between neighbours, and with the sums of four products of entries up to 1024
# pixels, that is below 1e-10 pixel, so 1e-9 pixel per pixel of the largest entry is ample and
# still far below the 1/256 pixel of a raw coordinate.
TOLERANCE_PER_PIXEL = 1e-9

# Dense grid for the departure from the lens model, in source pixels.
DENSE_STEP = 2


class Table:
    def __init__(self, fields):
        self.name = fields[1]
        self.width, self.height, self.scale_x, self.scale_y = (int(v) for v in fields[2:6])
        self.focal, self.cx, self.cy, self.k1, self.k2 = (float(v) for v in fields[6:11])
        self.dx = np.full(COLS * ROWS, np.nan)
        self.dy = np.full(COLS * ROWS, np.nan)
        self.points = []

    def interpolator(self):
        kx = self.scale_x / 2.0**24
        ky = self.scale_y / 2.0**24
        xs = np.arange(COLS) / kx - 0.5
        ys = np.arange(ROWS) / ky - 0.5
        values = np.stack([self.dx.reshape(ROWS, COLS).T, self.dy.reshape(ROWS, COLS).T],
                          axis=-1) / 32.0
        grid = RegularGridInterpolator((xs, ys), values, method="linear")
        # Outside the grid the specification takes the nearest edge point.
        return lambda x, y: grid(np.stack([np.clip(x, xs[0], xs[-1]),
                                           np.clip(y, ys[0], ys[-1])], axis=-1))

    def radial(self, x, y):
        nx = (x - self.cx) / self.focal
        ny = (y - self.cy) / self.focal
        r2 = nx * nx + ny * ny
        gain = self.k1 * r2 + self.k2 * r2 * r2
        return self.focal * nx * gain, self.focal * ny * gain


def read_dump(path):
    tables = []
    bad = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            if fields[0] == "table" and len(fields) == 11:
                tables.append(Table(fields))
            elif fields[0] == "T" and len(fields) == 4 and tables:
                index = int(fields[1])
                tables[-1].dx[index] = int(fields[2])
                tables[-1].dy[index] = int(fields[3])
            elif fields[0] == "P" and len(fields) == 5 and tables:
                tables[-1].points.append([float(v) for v in fields[1:5]])
            else:
                raise ValueError(line)
        except (ValueError, IndexError):
            print(f"{TEST}: line {number} not understood: {line!r}")
            bad += 1
    return tables, bad


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", type=pathlib.Path)
    args = parser.parse_args()

    if not args.dump.exists():
        print(f"{TEST}: 0 passed, 1 failed (no dump {args.dump})")
        return 1
    tables, failed = read_dump(args.dump)
    passed = 0
    if not tables:
        failed += 1
        print(f"{TEST}: the dump holds no table")
    for table in tables:
        if np.isnan(table.dx).any() or not table.points:
            failed += 1
            print(f"{TEST}: {table.name} is missing grid points or positions")
            continue
        points = np.array(table.points)
        limit = TOLERANCE_PER_PIXEL * (1.0 + np.abs(np.concatenate([table.dx, table.dy])).max() / 32.0)
        expected = table.interpolator()(points[:, 0], points[:, 1])
        error = np.abs(expected - points[:, 2:4]).max(axis=1)
        bad = np.flatnonzero(error > limit)
        passed += len(points) - len(bad)
        failed += len(bad)
        for k in bad[:10]:
            print(f"{TEST}: {table.name} at ({points[k, 0]:.4f}, {points[k, 1]:.4f}) model "
                  f"({points[k, 2]:.9f}, {points[k, 3]:.9f}), SciPy ({expected[k, 0]:.9f}, "
                  f"{expected[k, 1]:.9f})")
        print(f"{TEST}: {table.name} {len(points)} positions, worst difference {error.max():.3e} "
              f"pixel (limit {limit:.1e})")

        # Departure of the table from its lens model over the source, a figure with no target.
        x, y = np.meshgrid(np.arange(0, table.width, DENSE_STEP, dtype=np.float64),
                           np.arange(0, table.height, DENSE_STEP, dtype=np.float64))
        x = x.ravel()
        y = y.ravel()
        lens_x, lens_y = table.radial(x, y)
        grid = table.interpolator()(x, y)
        distance = np.hypot(grid[:, 0] - lens_x, grid[:, 1] - lens_y)
        corner = np.hypot(*table.radial(np.array([0.0]), np.array([0.0])))[0]
        print(f"{TEST}: {table.name} ({table.width}x{table.height}, k1 {table.k1:g}, k2 "
              f"{table.k2:g}, {corner:.1f} pixel at the corner): table against the lens model "
              f"worst {distance.max():.3f} pixel, RMS {np.sqrt(np.mean(distance**2)):.3f} pixel "
              f"over {len(x)} positions")
    print(f"{TEST}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
