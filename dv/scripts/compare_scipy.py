#!/usr/bin/env python3
"""Compare warped output images against a double-precision homography sampled by SciPy.

A case folder holds case.json, src_<eye>.rgba and out_<eye>.rgba for eye 0 (left) and 1
(right). The images are row-major RGBA8, R first. The output image is the whole frame
(out_width x out_height); only the rows of the bands listed in case.json are compared, and
where mask_<eye>.u8 exists (one byte per output pixel) only its non-zero pixels.

case.json:
  {"out_width": W, "out_height": H,
   "eyes": [{"a": [9 raw words], "b": [9 raw words], "src_width": w, "src_height": h}, ...],
   "bands": [{"band": b, "q": [w, x, y, z], "t": [x, y, z],
              "planes": [[[nx, ny, nz, rho] for each tile] for each eye]}, ...]}

Register and record values are raw integers as written to the block. The script exits 1 when
any compared pixel differs from SciPy by more than the tolerance, or when the case cannot be
read.
"""

import argparse
import json
import math
import os
import sys
import tempfile

import numpy as np
from scipy import ndimage

EDGE_MARGIN = 1.0 / 32  # coordinate error bound of the specification, in texels
HORIZON_MARGIN = 2.0 ** -20


# DECODING
def decode_matrix(raw, fraction_bits):
    return np.array(raw, dtype=np.float64).reshape(3, 3) / float(1 << fraction_bits)


def rotation(q):
    w, x, y, z = (int(value) for value in q)
    one = 1 << 30
    raw = [[one - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)],
           [2 * (x * y + w * z), one - 2 * (x * x + z * z), 2 * (y * z - w * x)],
           [2 * (x * z - w * y), 2 * (y * z + w * x), one - 2 * (x * x + y * y)]]
    return np.array(raw, dtype=np.float64) / float(one)


def inverse_homography(eye, q, t, record):
    """H = A (R - t n^T rho) B of the decoded inputs, inverted."""
    a = decode_matrix(eye["a"], 16)
    b = decode_matrix(eye["b"], 28)
    translation = np.array(t, dtype=np.float64)
    normal = np.array(record[:3], dtype=np.float64) / 32768.0
    rho = float(record[3]) / float(1 << 40)
    h = a @ (rotation(q) - rho * np.outer(translation, normal)) @ b
    return np.linalg.inv(h)


def ceil_div(value, divisor):
    return -(-value // divisor)


# EXACT COORDINATES
def band_coordinates(case, eye_index, band_entry):
    """Per output pixel of the band: exact u, v, w and the horizon scale, as flat arrays."""
    eye = case["eyes"][eye_index]
    width, height = case["out_width"], case["out_height"]
    band = band_entry["band"]
    tiles = ceil_div(width, 32)
    records = band_entry["planes"][eye_index]
    if len(records) != tiles:
        raise ValueError(f"band {band} eye {eye_index}: {len(records)} plane records, "
                         f"expected {tiles}")

    rows = range(32 * band, min(32 * band + 32, height))
    ys, xs = np.meshgrid(np.array(rows, dtype=np.float64), np.arange(width, dtype=np.float64),
                         indexing="ij")
    u = np.empty_like(xs)
    v = np.empty_like(xs)
    w = np.empty_like(xs)
    scale = np.empty_like(xs)
    for tx in range(tiles):
        g = inverse_homography(eye, band_entry["q"], band_entry["t"], records[tx])
        cols = slice(32 * tx, min(32 * tx + 32, width))
        x, y = xs[:, cols], ys[:, cols]
        u[:, cols] = g[0, 0] * x + g[0, 1] * y + g[0, 2]
        v[:, cols] = g[1, 0] * x + g[1, 1] * y + g[1, 2]
        w[:, cols] = g[2, 0] * x + g[2, 1] * y + g[2, 2]
        scale[:, cols] = np.abs(g[2, 0] * x) + np.abs(g[2, 1] * y) + np.abs(g[2, 2])
    return list(rows), u, v, w, scale


# COMPARISON
class Result:
    def __init__(self):
        self.compared = 0
        self.excluded_edge = 0
        self.excluded_horizon = 0
        self.max_diff = np.zeros(4, dtype=np.int64)
        self.over = 0
        self.examples = []

    @property
    def excluded(self):
        return self.excluded_edge + self.excluded_horizon


def read_rgba(path, width, height):
    data = np.fromfile(path, dtype=np.uint8)
    if data.size != width * height * 4:
        raise ValueError(f"{path}: {data.size} bytes, expected {width * height * 4}")
    return data.reshape(height, width, 4)


def compare_eye(case, folder, eye_index, tolerance, result):
    eye = case["eyes"][eye_index]
    width, height = case["out_width"], case["out_height"]
    src_width, src_height = eye["src_width"], eye["src_height"]
    source = read_rgba(os.path.join(folder, f"src_{eye_index}.rgba"), src_width, src_height)
    output = read_rgba(os.path.join(folder, f"out_{eye_index}.rgba"), width, height)
    mask_path = os.path.join(folder, f"mask_{eye_index}.u8")
    mask = None
    if os.path.exists(mask_path):
        mask = np.fromfile(mask_path, dtype=np.uint8)
        if mask.size != width * height:
            raise ValueError(f"{mask_path}: {mask.size} bytes, expected {width * height}")
        mask = mask.reshape(height, width) != 0
    channels = [source[:, :, c].astype(np.float64) for c in range(4)]

    for band_entry in case["bands"]:
        rows, u, v, w, scale = band_coordinates(case, eye_index, band_entry)
        valid = np.ones(u.shape, dtype=bool) if mask is None else mask[rows, :]
        front = w > 0
        horizon = np.abs(w) <= HORIZON_MARGIN * scale
        with np.errstate(divide="ignore", invalid="ignore"):
            su = np.where(front, u / np.where(front, w, 1.0), -1e9)
            sv = np.where(front, v / np.where(front, w, 1.0), -1e9)
        near_edge = front & ((np.abs(su) <= EDGE_MARGIN) |
                             (np.abs(su - (src_width - 1)) <= EDGE_MARGIN) |
                             (np.abs(sv) <= EDGE_MARGIN) |
                             (np.abs(sv - (src_height - 1)) <= EDGE_MARGIN))
        excluded_horizon = valid & horizon
        excluded_edge = valid & near_edge & ~horizon
        compared = valid & ~horizon & ~near_edge

        # Pixels behind the camera sample nothing; the rest go through SciPy
        expected = np.zeros(u.shape + (4,), dtype=np.int64)
        coords = np.array([sv[front], su[front]])
        for c in range(4):
            values = ndimage.map_coordinates(channels[c], coords, order=1, mode="constant",
                                             cval=0.0)
            plane = np.zeros(u.shape)
            plane[front] = values
            expected[:, :, c] = np.clip(np.floor(plane + 0.5), 0, 255).astype(np.int64)

        seen = output[rows, :, :].astype(np.int64)
        diff = np.abs(seen - expected)
        diff[~compared] = 0
        result.compared += int(compared.sum())
        result.excluded_edge += int(excluded_edge.sum())
        result.excluded_horizon += int(excluded_horizon.sum())
        result.max_diff = np.maximum(result.max_diff, diff.reshape(-1, 4).max(axis=0))
        bad = np.argwhere(diff.max(axis=2) > tolerance)
        result.over += len(bad)
        for j, x in bad[:max(0, 5 - len(result.examples))]:
            result.examples.append(
                f"eye {eye_index} pixel ({x}, {rows[j]}): output {seen[j, x].tolist()}, "
                f"SciPy {expected[j, x].tolist()} at u {su[j, x]:.4f} v {sv[j, x]:.4f}")


def compare_case(folder, tolerance):
    with open(os.path.join(folder, "case.json"), encoding="utf-8") as file:
        case = json.load(file)
    eyes = [e for e in range(len(case["eyes"]))
            if os.path.exists(os.path.join(folder, f"out_{e}.rgba"))]
    if not eyes:
        raise ValueError(f"{folder}: no out_<eye>.rgba")
    if not case["bands"]:
        raise ValueError(f"{folder}: no bands listed")
    result = Result()
    for eye_index in eyes:
        compare_eye(case, folder, eye_index, tolerance, result)
    if result.compared == 0:
        raise ValueError(f"{folder}: no pixel compared")
    return result


def report(result, tolerance, indent=""):
    print(f"{indent}compared {result.compared} pixels, excluded {result.excluded} "
          f"({result.excluded_edge} within 1/32 texel of an edge, "
          f"{result.excluded_horizon} near w = 0)")
    print(f"{indent}max abs difference R %d G %d B %d A %d"
          % tuple(int(d) for d in result.max_diff))
    for example in result.examples:
        print(f"{indent}  {example}")
    if result.over:
        print(f"{indent}FAIL {result.over} pixels differ by more than {tolerance} LSB")
        return False
    print(f"{indent}PASS every compared pixel within {tolerance} LSB")
    return True


# SELF-TEST
# A case rendered here with the specification's sampling and blend on exact coordinates,
# rounded to 8 fraction bits. It must pass as written and fail when shifted by one pixel.
def triangle(position):
    phase = np.mod(position, 510)
    return np.where(phase < 256, phase, 510 - phase)


def ramp(width, height):
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    image = np.empty((height, width, 4), dtype=np.uint8)
    for c, (sx, sy) in enumerate(((3, 5), (1, 8), (7, 2))):
        image[:, :, c] = triangle(sx * x + sy * y)
    image[:, :, 3] = 255
    return image


def quaternion(yaw, pitch, roll):
    half = [math.radians(angle) / 2 for angle in (yaw, pitch, roll)]
    cy, sy = math.cos(half[0]), math.sin(half[0])
    cp, sp = math.cos(half[1]), math.sin(half[1])
    cr, sr = math.cos(half[2]), math.sin(half[2])
    w1, x1, y1, z1 = cy * cp, cy * sp, sy * cp, -sy * sp
    q = (w1 * cr - z1 * sr, x1 * cr + y1 * sr, y1 * cr - x1 * sr, z1 * cr + w1 * sr)
    return [max(-32768, min(32767, round(value * 32768))) for value in q]


def plane(tilt_x, tilt_y, distance_m):
    n = np.array([math.tan(math.radians(tilt_x)), math.tan(math.radians(tilt_y)), 1.0])
    n /= np.linalg.norm(n)
    return [int(round(c * 32767)) for c in n] + [int(round(2.0 ** 40 / (distance_m * 1e4)))]


def render_reference(case, source, eye_index):
    width, height = case["out_width"], case["out_height"]
    eye = case["eyes"][eye_index]
    src_width, src_height = eye["src_width"], eye["src_height"]
    out = np.zeros((height, width, 4), dtype=np.uint8)
    texels = source.astype(np.int64)
    for band_entry in case["bands"]:
        rows, u, v, w, _ = band_coordinates(case, eye_index, band_entry)
        front = w > 0
        with np.errstate(divide="ignore", invalid="ignore"):
            uq = np.where(front, np.floor(256 * u / np.where(front, w, 1.0) + 0.5), -1)
            vq = np.where(front, np.floor(256 * v / np.where(front, w, 1.0) + 0.5), -1)
        inside = front & (uq >= 0) & (uq <= 256 * (src_width - 1)) & \
            (vq >= 0) & (vq <= 256 * (src_height - 1))
        uq = np.where(inside, uq, 0).astype(np.int64)
        vq = np.where(inside, vq, 0).astype(np.int64)
        x0, fx = uq >> 8, (uq & 255)[:, :, None]
        y0, fy = vq >> 8, (vq & 255)[:, :, None]
        x1 = np.minimum(x0 + 1, src_width - 1)
        y1 = np.minimum(y0 + 1, src_height - 1)
        top = texels[y0, x0] * (256 - fx) + texels[y0, x1] * fx
        bot = texels[y1, x0] * (256 - fx) + texels[y1, x1] * fx
        value = (top * (256 - fy) + bot * fy + (1 << 15)) >> 16
        out[rows, :, :] = np.where(inside[:, :, None], value, 0).astype(np.uint8)
    return out


def selftest():
    fx, cx, cy = 1000.0, 128.0, 48.0
    a = [round(value * 65536) for value in (fx, 0, cx, 0, fx, cy, 0, 0, 1)]
    b = [round(value * 2 ** 28) for value in (1 / fx, 0, -150 / fx, 0, 1 / fx, -60 / fx, 0, 0, 1)]
    case = {"out_width": 256, "out_height": 96,
            "eyes": [{"a": a, "b": b, "src_width": 300, "src_height": 120}],
            "bands": []}
    for band in range(3):
        # Yaw brings the left edge of the eye buffer into view
        records = [plane(4.0 * tx - 16, 5.0 * band - 5, 0.5 + 0.2 * tx) for tx in range(8)]
        case["bands"].append({"band": band, "q": quaternion(-9, 3, 2), "t": [80, -40, 30],
                              "planes": [records]})
    source = ramp(300, 120)
    output = render_reference(case, source, 0)

    checks = []
    with tempfile.TemporaryDirectory() as folder:
        with open(os.path.join(folder, "case.json"), "w", encoding="utf-8") as file:
            json.dump(case, file)
        source.tofile(os.path.join(folder, "src_0.rgba"))
        output.tofile(os.path.join(folder, "out_0.rgba"))
        good = compare_case(folder, 2)
        print("selftest, reference rendering:")
        checks.append(("reference rendering passes", report(good, 2, "  ")))
        checks.append(("the eye-buffer edge is in view and excluded", good.excluded_edge > 0))
        checks.append(("a bilinear blend is exercised", good.compared > 20000))

        np.roll(output, 1, axis=1).tofile(os.path.join(folder, "out_0.rgba"))
        shifted = compare_case(folder, 2)
        print("selftest, output shifted by one pixel:")
        checks.append(("shifted output fails", not report(shifted, 2, "  ")))

        wrong = output.copy()
        wrong[40, 100, 1] ^= 0x04
        wrong.tofile(os.path.join(folder, "out_0.rgba"))
        single = compare_case(folder, 2)
        checks.append(("one pixel off by 4 LSB fails", single.over == 1))

        os.remove(os.path.join(folder, "out_0.rgba"))
        try:
            compare_case(folder, 2)
            checks.append(("a case without output cannot pass", False))
        except ValueError:
            checks.append(("a case without output cannot pass", True))

    failed = [name for name, ok in checks if not ok]
    for name, ok in checks:
        print(("PASS " if ok else "FAIL ") + name)
    print(f"{len(checks) - len(failed)} passed, {len(failed)} failed")
    return not failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", nargs="?", help="case folder")
    parser.add_argument("--tolerance", type=int, default=2, help="LSB per channel")
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args()

    if args.selftest:
        return 0 if selftest() else 1
    if not args.case:
        parser.error("a case folder is needed")
    try:
        result = compare_case(args.case, args.tolerance)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {error}")
        return 1
    return 0 if report(result, args.tolerance) else 1


if __name__ == "__main__":
    sys.exit(main())
