#!/usr/bin/env python3
"""Check the testbench's resampled samples independently: bilinear with
scipy.ndimage.map_coordinates (order 1), bicubic with a Catmull-Rom filter
written here from the interface specification."""

import argparse
import pathlib
import sys

import numpy as np
from scipy import ndimage

TEST = "pixel_scipy"


def load_planes(frame_dir, buffer):
    width, height, fmt, pitch, chroma_offset, _ = (
        int(v) for v in (frame_dir / "meta.txt").read_text().split())
    lines = (frame_dir / f"buf{buffer}.hex").read_text().split()
    image = b"".join(bytes.fromhex(line)[::-1] for line in lines)
    raw = np.frombuffer(image, dtype=np.uint8)
    if fmt == 1:
        words = raw[: len(raw) // 2 * 2].view("<u2").astype(np.int64) >> 6
        luma = np.stack([words[(r * pitch) // 2:(r * pitch) // 2 + width] for r in range(height)])
        chroma = np.stack([words[(chroma_offset + r * pitch) // 2:
                                 (chroma_offset + r * pitch) // 2 + width]
                           for r in range(height // 2)])
        top = 1023
    else:
        words = raw.astype(np.int64)
        luma = np.stack([words[r * pitch:r * pitch + width] for r in range(height)])
        chroma = np.stack([words[chroma_offset + r * pitch:chroma_offset + r * pitch + width]
                           for r in range(height // 2)])
        top = 255
    return {"L": luma, "B": chroma[:, 0::2], "R": chroma[:, 1::2]}, top


def quantize(raw):
    # 1/64-pixel sampling position of a raw 8-fraction-bit coordinate
    return ((raw + 2) >> 2) / 64.0


def catmull_rom(plane, x, y, top):
    def table(phase):
        t = phase / 64.0
        c = [(-t**3 + 2 * t**2 - t) / 2, (3 * t**3 - 5 * t**2 + 2) / 2,
             (-3 * t**3 + 4 * t**2 + t) / 2, (t**3 - t**2) / 2]
        anchor = 1 if phase < 32 else 2
        w = [0] * 4
        for k in range(4):
            if k != anchor:
                v = 256 * c[k]
                w[k] = int(np.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)
        w[anchor] = 256 - sum(w)
        return w

    px, py = (x + 2) >> 2, (y + 2) >> 2
    x0, y0 = px >> 6, py >> 6
    wx, wy = table(px & 63), table(py & 63)
    h, w = plane.shape
    total = 0
    for r in range(4):
        row = min(max(y0 - 1 + r, 0), h - 1)
        acc = 0
        for k in range(4):
            col = min(max(x0 - 1 + k, 0), w - 1)
            acc += wx[k] * int(plane[row, col])
        total += wy[r] * acc
    return min(max((total + (1 << 15)) >> 16, 0), top)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", type=pathlib.Path)
    parser.add_argument("--frames", type=pathlib.Path, help="frame folder, default from the dump")
    args = parser.parse_args()

    lines = args.dump.read_text().splitlines()
    if not lines or not lines[0].startswith("frames "):
        print(f"{TEST}: 0 passed, 1 failed (dump has no header)")
        return 1
    frame_dir = args.frames or pathlib.Path(lines[0].split(None, 1)[1])
    cache = {}
    records = {}
    bad_lines = 0
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 6 or fields[0] not in "LBR":
            bad_lines += 1
            continue
        key = (fields[0], int(fields[1]))
        records.setdefault(key, []).append([int(v) for v in fields[2:]])

    passed = failed = 0
    for (plane_name, buffer), rows in sorted(records.items()):
        if buffer not in cache:
            cache[buffer] = load_planes(frame_dir, buffer)
        planes, top = cache[buffer]
        plane = planes[plane_name]
        data = np.array(rows, dtype=np.int64)
        coords = np.vstack([quantize(data[:, 1]), quantize(data[:, 0])])
        reference = ndimage.map_coordinates(plane.astype(np.float64), coords, order=1,
                                            mode="nearest")
        reference = np.clip(np.floor(reference + 0.5), 0, top)
        error = np.abs(reference - data[:, 2])
        for index in np.nonzero(error > 1)[0][:10]:
            print(f"{TEST}: bilinear {plane_name}{buffer} at ({data[index, 0]},{data[index, 1]})"
                  f" model {data[index, 2]} scipy {reference[index]}")
        failed += int(np.count_nonzero(error > 1))
        passed += int(np.count_nonzero(error <= 1))
        for x, y, _, bicubic in rows:
            expected = catmull_rom(plane, x, y, top)
            if abs(expected - bicubic) > 1:
                failed += 1
                if failed <= 10:
                    print(f"{TEST}: bicubic {plane_name}{buffer} at ({x},{y}) model {bicubic}"
                          f" check {expected}")
            else:
                passed += 1
    failed += bad_lines
    print(f"{TEST}: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
