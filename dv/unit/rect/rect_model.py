"""Rectifier sampling model, written from the interface specification."""

import math

ONE = 16384
SPAN_BACK = 62


def span_floor(reach, height):
    """First usable source row of an output row, limited to 0 .. H."""
    return min(max(reach - SPAN_BACK, 0), height)


def limit(u, v, floor, width, height):
    """Clamp rules of the Rectification section.

    Returns the limited (U, V) and the clamp flag. A floor past the last row
    flags every sample and samples the last row.
    """
    clamp = False
    if u < 0 or u > (width - 1) * ONE:
        clamp = True
        u = min(max(u, 0), (width - 1) * ONE)
    if v < 0 or v > (height - 1) * ONE:
        clamp = True
        v = min(max(v, 0), (height - 1) * ONE)
    if v // ONE < floor:
        clamp = True
        v = min(floor, height - 1) * ONE
    return u, v, clamp


def sample_exact(pixel, u, v, floor, width, height):
    """Integer sample with one rounding, as the specification writes it.

    pixel(col, row) returns a 12-bit source pixel. A term of zero weight
    reads no pixel.
    """
    u, v, clamp = limit(u, v, floor, width, height)
    u0, fu = divmod(u, ONE)
    v0, fv = divmod(v, ONE)
    terms = (
        ((ONE - fu) * (ONE - fv), u0, v0),
        (fu * (ONE - fv), u0 + 1, v0),
        ((ONE - fu) * fv, u0, v0 + 1),
        (fu * fv, u0 + 1, v0 + 1),
    )
    total = sum(weight * pixel(col, row) for weight, col, row in terms if weight)
    return (total + (1 << 27)) >> 28, clamp


def sample_float(pixel, u, v, floor, width, height):
    """Bilinear sample in floating point, unrounded."""
    u, v, clamp = limit(u, v, floor, width, height)
    x = u / ONE
    y = v / ONE
    x0 = math.floor(x)
    y0 = math.floor(y)
    a = x - x0
    b = y - y0
    value = 0.0
    for weight, col, row in (
        ((1 - a) * (1 - b), x0, y0),
        (a * (1 - b), x0 + 1, y0),
        ((1 - a) * b, x0, y0 + 1),
        (a * b, x0 + 1, y0 + 1),
    ):
        if weight > 0.0:
            value += weight * float(pixel(col, row))
    return value, clamp
