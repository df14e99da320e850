#!/usr/bin/env python3
# =============================================================================
# expected.py : independent expected records for the directed images
# =============================================================================
"""Reads every NAME.img in the case folder and writes NAME.exp beside it.

The first line of NAME.exp is "W H fg_pixels components". Each further line
is one component, sorted by (y_min, x_min), as decimal fields: area x_min
x_max y_min y_max sum_x sum_y sum_x2 sum_y2 sum_xy span_xpy span_xmy
quad_corner quad_edge quad_diag euler border gray_min gray_max gray_sum.
"""

import argparse
import glob
import os

import numpy as np
from scipy import ndimage

EIGHT = np.ones((3, 3), dtype=int)


def read_image(path):
    with open(path) as f:
        width, height = (int(v) for v in f.readline().split())
        rows = [f.readline().rstrip("\n") for _ in range(height)]
    mask = np.array([[c == "#" for c in row] for row in rows], dtype=bool)
    assert mask.shape == (height, width), path
    return mask


def gray_of(mask):
    # Same gray values as the testbench gives a case image
    ys, xs = np.indices(mask.shape)
    fg_value = 2048 + (xs * 7 + ys * 13) % 2048
    bg_value = (xs * 5 + ys * 3) % 2048
    return np.where(mask, fg_value, bg_value).astype(np.int64)


def bit_quads(mask, labels, count):
    """Q1, Q2, Q3 and QD per label over the padded frame, by window class."""
    padded = np.pad(mask, 1).astype(np.int64)
    lab = np.pad(labels, 1)
    top_left = padded[:-1, :-1]
    top_right = padded[:-1, 1:]
    bottom_left = padded[1:, :-1]
    bottom_right = padded[1:, 1:]
    total = top_left + top_right + bottom_left + bottom_right
    diagonal = (total == 2) & (
        ((top_left == 1) & (bottom_right == 1)) | ((top_right == 1) & (bottom_left == 1))
    )
    # Every foreground pixel of a window has the same label under 8-connectivity
    owner = np.maximum.reduce([lab[:-1, :-1], lab[:-1, 1:], lab[1:, :-1], lab[1:, 1:]])
    quads = np.zeros((count + 1, 4), dtype=np.int64)
    for column, select in enumerate(
        [total == 1, (total == 2) & ~diagonal, total == 3, diagonal]
    ):
        np.add.at(quads[:, column], owner[select], 1)
    return quads[1:]


def records(mask):
    height, width = mask.shape
    labels, count = ndimage.label(mask, structure=EIGHT)
    gray = gray_of(mask)
    quads = bit_quads(mask, labels, count)
    out = []
    for index, box in enumerate(ndimage.find_objects(labels)):
        ys, xs = np.nonzero(labels == index + 1)
        xs = xs.astype(np.int64)
        ys = ys.astype(np.int64)
        values = gray[ys, xs]
        q1, q2, q3, qd = (int(v) for v in quads[index])
        assert (q1 - q3 - 2 * qd) % 4 == 0
        border = int(
            box[1].start == 0 or box[1].stop == width or box[0].start == 0 or box[0].stop == height
        )
        out.append(
            [
                len(xs),
                int(xs.min()),
                int(xs.max()),
                int(ys.min()),
                int(ys.max()),
                int(xs.sum()),
                int(ys.sum()),
                int((xs * xs).sum()),
                int((ys * ys).sum()),
                int((xs * ys).sum()),
                int((xs + ys).max() - (xs + ys).min()),
                int((xs - ys).max() - (xs - ys).min()),
                q1 + q3,
                q2,
                qd,
                (q1 - q3 - 2 * qd) // 4,
                border,
                int(values.min()),
                int(values.max()),
                int(values.sum()),
            ]
        )
    out.sort(key=lambda r: (r[3], r[1]))
    return width, height, int(mask.sum()), out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument(
        "--cases",
        default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases"),
    )
    args = parser.parse_args()
    for path in sorted(glob.glob(os.path.join(args.cases, "*.img"))):
        width, height, fg, recs = records(read_image(path))
        with open(path[:-4] + ".exp", "w") as f:
            f.write("%d %d %d %d\n" % (width, height, fg, len(recs)))
            for rec in recs:
                f.write(" ".join(str(v) for v in rec) + "\n")


if __name__ == "__main__":
    main()
