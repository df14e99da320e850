#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : writes the directed test images
# =============================================================================
"""Each image is a text file: a line "W H", then H lines of '.' and '#'."""

import os

HERE = os.path.dirname(os.path.abspath(__file__))


def blank(w, h):
    return [["."] * w for _ in range(h)]


def put(img, x, y):
    if 0 <= y < len(img) and 0 <= x < len(img[0]):
        img[y][x] = "#"


def rect(img, x0, y0, x1, y1):
    for y in range(y0, y1 + 1):
        for x in range(x0, x1 + 1):
            put(img, x, y)


def smoke():
    img = blank(16, 8)
    rect(img, 1, 1, 3, 2)
    rect(img, 6, 0, 6, 4)
    for i in range(4):
        put(img, 9 + i, 3 + i)
    rect(img, 12, 0, 15, 1)
    put(img, 0, 7)
    return img


def u_shape():
    img = blank(24, 20)
    rect(img, 2, 0, 4, 15)
    rect(img, 17, 0, 19, 15)
    rect(img, 2, 16, 19, 17)
    rect(img, 9, 3, 12, 8)
    return img


def both_sides():
    # The middle blob starts later than both outer bars, and row 5 meets it
    # between them.
    img = blank(20, 8)
    rect(img, 1, 0, 2, 4)
    rect(img, 15, 0, 16, 4)
    rect(img, 8, 2, 9, 4)
    rect(img, 1, 5, 16, 5)
    return img


def diag_chains():
    img = blank(33, 16)
    for i in range(16):
        put(img, i, i)
        put(img, 31 - i, i)
    for i in range(8):
        put(img, 20 + (i % 2), 4 + i)
    for i in range(10):
        put(img, 3 + 2 * i, 15 - (i % 2))
    return img


def rings():
    img = blank(40, 16)
    rect(img, 1, 1, 5, 5)
    rect(img, 2, 2, 4, 4)
    for y in range(2, 5):
        for x in range(2, 5):
            img[y][x] = "."
    # figure eight with two holes
    rect(img, 8, 1, 14, 5)
    img[2][9] = img[3][9] = img[2][10] = "."
    img[3][12] = img[3][13] = "."
    # ring inside a ring
    rect(img, 17, 0, 29, 12)
    rect(img, 18, 1, 28, 11)
    for y in range(1, 12):
        for x in range(18, 29):
            img[y][x] = "."
    rect(img, 20, 3, 26, 9)
    for y in range(4, 9):
        for x in range(21, 26):
            img[y][x] = "."
    put(img, 23, 6)
    # diagonal ring, 8-connected around a 4-connected hole
    for x, y in [(34, 1), (35, 2), (36, 3), (35, 4), (34, 5), (33, 4), (32, 3), (33, 2)]:
        put(img, x, y)
    return img


def inverted_t():
    img = blank(150, 10)
    rect(img, 10, 0, 10, 7)
    rect(img, 100, 2, 101, 7)
    rect(img, 2, 8, 147, 8)
    rect(img, 60, 0, 60, 3)
    return img


def three_bars():
    img = blank(12, 8)
    for x in (1, 5, 9):
        rect(img, x, 0, x, 4)
    rect(img, 1, 5, 9, 5)
    rect(img, 3, 7, 4, 7)
    return img


def square_empty():
    img = blank(8, 6)
    rect(img, 2, 1, 3, 2)
    rect(img, 5, 4, 6, 5)
    return img


def odd_width_13():
    img = blank(13, 6)
    rect(img, 11, 0, 12, 2)
    rect(img, 0, 3, 12, 3)
    put(img, 12, 5)
    put(img, 8, 5)
    return img


def odd_width_1():
    img = blank(1, 9)
    for y in (0, 1, 3, 6, 7, 8):
        put(img, 0, y)
    return img


def odd_width_7():
    img = blank(7, 7)
    for y in range(7):
        for x in range(7):
            if (x + y) % 2 == 0:
                put(img, x, y)
    return img


def comb_bar():
    # Teeth on one row joined by a bar, then a staircase of chained merges
    img = blank(40, 12)
    for x in range(0, 40, 2):
        rect(img, x, 0, x, 3)
    rect(img, 0, 4, 39, 4)
    for i in range(8):
        rect(img, 4 * i, 6 + (i % 3), 4 * i + 2, 6 + (i % 3))
    for x in range(0, 40, 3):
        put(img, x, 10)
    rect(img, 0, 11, 39, 11)
    return img


def limg_f2():
    # IDs 0 and 2 are the arms of one U, ID 1 is a blob between them that
    # completes first, and ID 3 is a speck for the area filter.
    img = blank(20, 10)
    rect(img, 1, 0, 1, 6)
    rect(img, 10, 0, 10, 6)
    rect(img, 1, 7, 10, 7)
    rect(img, 5, 0, 6, 1)
    put(img, 15, 2)
    rect(img, 14, 5, 15, 6)
    put(img, 18, 9)
    return img


def limg_f2_late():
    # The arms start on rows 0 and 3 and the blob on row 1, and a speck on
    # row 0 takes ID 1.
    img = blank(24, 12)
    rect(img, 1, 0, 1, 8)
    rect(img, 12, 3, 12, 8)
    rect(img, 1, 9, 12, 9)
    rect(img, 5, 1, 7, 2)
    put(img, 20, 0)
    put(img, 21, 5)
    rect(img, 16, 7, 18, 10)
    return img


CASES = {
    "smoke": smoke,
    "u_shape": u_shape,
    "both_sides": both_sides,
    "diag_chains": diag_chains,
    "rings": rings,
    "inverted_t": inverted_t,
    "three_bars": three_bars,
    "square_empty": square_empty,
    "odd_width_13": odd_width_13,
    "odd_width_1": odd_width_1,
    "odd_width_7": odd_width_7,
    "comb_bar": comb_bar,
    "limg_f2": limg_f2,
    "limg_f2_late": limg_f2_late,
}


def main():
    for name, make in CASES.items():
        img = make()
        with open(os.path.join(HERE, name + ".img"), "w") as f:
            f.write("%d %d\n" % (len(img[0]), len(img)))
            for row in img:
                f.write("".join(row) + "\n")


if __name__ == "__main__":
    main()
