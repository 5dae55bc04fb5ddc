"""Iterative CORDIC"""
from .engine import sat, to_signed

ROT = 0
VEC = 1
LIN = 2
MODE_NAMES = {"CORDIC_ROT": ROT, "CORDIC_VEC": VEC, "CORDIC_LIN": LIN}

ITERATIONS = 22
GAIN_K = 10188014
QUARTER = 1 << 22
ATAN = (
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215, 2608,
    1304, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1,
)
X_W = 38
Z_W = 26


def _gain(value):
    return sat((value * GAIN_K + (1 << 27)) >> 28, 32)


def _leading_one(value):
    return value.bit_length() - 1


def _check(x_reg, y_reg, z_reg):
    limit = 1 << (X_W - 1)
    if not (-limit <= x_reg < limit and -limit <= y_reg < limit):
        raise OverflowError("CORDIC x or y out of its register range")
    if not -(1 << (Z_W - 1)) <= z_reg < (1 << (Z_W - 1)):
        raise OverflowError("CORDIC z out of its register range")


def rotate(x, y, z):
    angle = to_signed(z, 20)
    if angle >= 1 << 18:
        x_reg, y_reg, z_reg = -16 * y, 16 * x, 16 * angle - QUARTER
    elif angle < -(1 << 18):
        x_reg, y_reg, z_reg = 16 * y, -16 * x, 16 * angle + QUARTER
    else:
        x_reg, y_reg, z_reg = 16 * x, 16 * y, 16 * angle

    for i in range(ITERATIONS):
        d = 1 if z_reg >= 0 else -1
        x_reg, y_reg, z_reg = (x_reg - d * (y_reg >> i), y_reg + d * (x_reg >> i),
                               z_reg - d * ATAN[i])
        _check(x_reg, y_reg, z_reg)
    return _gain(x_reg), _gain(y_reg), 0


def vector(x, y):
    if x >= 0:
        x_reg, y_reg, z_reg = 16 * x, 16 * y, 0
    elif y >= 0:
        x_reg, y_reg, z_reg = 16 * y, -16 * x, QUARTER
    else:
        x_reg, y_reg, z_reg = -16 * y, 16 * x, -QUARTER

    for i in range(ITERATIONS):
        d = 1 if y_reg < 0 else -1
        x_reg, y_reg, z_reg = (x_reg - d * (y_reg >> i), y_reg + d * (x_reg >> i),
                               z_reg - d * ATAN[i])
        _check(x_reg, y_reg, z_reg)
    angle = to_signed((z_reg + 8) >> 4, 20)
    return _gain(x_reg), 0, angle


def divide(x, y):
    if y == 0:
        return 0, 0, 0
    if x <= 0:
        return 0, 0, (1 << 31) - 1 if y > 0 else -(1 << 31)

    shift_x = 31 - _leading_one(x)
    shift_y = 30 - (_leading_one(y) if y > 0 else _leading_one(~y))
    x_reg = x << shift_x
    y_reg = y << shift_y
    z_reg = 0
    for i in range(ITERATIONS):
        d = 1 if y_reg < 0 else -1
        y_reg += d * (x_reg >> i)
        z_reg -= d * (1 << (24 - i))
        _check(x_reg, y_reg, z_reg)

    k = shift_x - shift_y - 4
    if k >= 0:
        quotient = z_reg << k
    else:
        quotient = (z_reg + (1 << (-k - 1))) >> -k
    return 0, 0, sat(quotient, 32)


def cordic(mode, x, y, z):
    """One operation on signed Q12.20 operands. Returns signed (x, y, z)."""
    if isinstance(mode, str):
        mode = MODE_NAMES[mode]
    x, y, z = (to_signed(v, 32) for v in (x, y, z))
    if mode == ROT:
        return rotate(x, y, z)
    if mode == VEC:
        return vector(x, y)
    if mode == LIN:
        return divide(x, y)
    raise ValueError(f"bad CORDIC mode {mode}")
