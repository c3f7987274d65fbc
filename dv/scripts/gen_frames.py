#!/usr/bin/env python3
"""Render the source frames of a test recipe with ffmpeg and write them as
64-byte memory lines that the testbench loads with $readmemh."""

import argparse
import pathlib
import subprocess
import sys

FORMATS = {"nv12": ("nv12", 1, 0), "p010": ("p010le", 2, 1)}
PATTERNS = ("testsrc2", "mandelbrot", "gradients", "smptehdbars")


def read_recipe(path):
    recipe = {"buffers": "1", "seed": "1", "noise": "0", "pattern": "testsrc2"}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, value = line.split(None, 1)
        recipe[key] = value.strip()
    return recipe


def render(recipe):
    width = int(recipe["width"])
    height = int(recipe["height"])
    buffers = int(recipe["buffers"])
    pix_fmt, bps, _ = FORMATS[recipe["format"]]
    if recipe["pattern"] not in PATTERNS:
        raise SystemExit(f"unknown pattern {recipe['pattern']}")
    if width % 2 or height % 2:
        raise SystemExit("source width and height must be even")

    # Each buffer takes a later frame of the pattern, so the ring holds different images.
    source = f"{recipe['pattern']}=size={width}x{height}:rate=30"
    chain = []
    noise = int(recipe["noise"])
    if noise:
        chain.append(f"noise=alls={noise}:allf=t+u:all_seed={int(recipe['seed'])}")
    chain.append(f"format={pix_fmt}")
    cmd = ["ffmpeg", "-hide_banner", "-loglevel", "error", "-f", "lavfi", "-i", source,
           "-frames:v", str(buffers), "-vf", ",".join(chain), "-f", "rawvideo", "-"]
    raw = subprocess.run(cmd, check=True, capture_output=True).stdout
    frame_bytes = width * height * bps * 3 // 2
    if len(raw) != frame_bytes * buffers:
        raise SystemExit(f"ffmpeg gave {len(raw)} bytes, expected {frame_bytes * buffers}")
    return [raw[k * frame_bytes:(k + 1) * frame_bytes] for k in range(buffers)]


def layout(frame, width, height, bps):
    row_bytes = width * bps
    pitch = (row_bytes + 63) // 64 * 64
    chroma_offset = pitch * height
    image = bytearray(chroma_offset + pitch * height // 2)
    for row in range(height):
        image[row * pitch:row * pitch + row_bytes] = frame[row * row_bytes:(row + 1) * row_bytes]
    chroma = frame[width * height * bps:]
    for row in range(height // 2):
        start = chroma_offset + row * pitch
        image[start:start + row_bytes] = chroma[row * row_bytes:(row + 1) * row_bytes]
    return image, pitch, chroma_offset


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("recipe", type=pathlib.Path)
    parser.add_argument("outdir", type=pathlib.Path)
    args = parser.parse_args()

    recipe = read_recipe(args.recipe)
    width = int(recipe["width"])
    height = int(recipe["height"])
    _, bps, fmt_code = FORMATS[recipe["format"]]
    frames = render(recipe)

    args.outdir.mkdir(parents=True, exist_ok=True)
    for index, frame in enumerate(frames):
        image, pitch, chroma_offset = layout(frame, width, height, bps)
        with open(args.outdir / f"buf{index}.hex", "w") as out:
            for start in range(0, len(image), 64):
                # $readmemh puts the last hex digit in bit 0, so byte 0 goes last
                out.write(image[start:start + 64][::-1].hex() + "\n")
    with open(args.outdir / "meta.txt", "w") as meta:
        meta.write(f"{width} {height} {fmt_code} {pitch} {chroma_offset} {len(frames)}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
