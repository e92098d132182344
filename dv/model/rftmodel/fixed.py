"""Two's complement helpers shared by the bit-exact units."""


def wrap(value, width):
    """Keep the low width bits of value and read them as signed."""
    mask = (1 << width) - 1
    value &= mask
    if value >> (width - 1):
        value -= 1 << width
    return value


def wrap_unsigned(value, width):
    return value & ((1 << width) - 1)


def sat(value, width):
    """Clamp to the signed range of width bits."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def sat_unsigned(value, width):
    return max(0, min((1 << width) - 1, value))


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def sfield(word, lsb, width):
    return wrap(field(word, lsb, width), width)


def shift_round(value, shift):
    """Arithmetic right shift with round half up (add half, then floor)."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def shift_floor(value, shift):
    if shift <= 0:
        return value << -shift
    return value >> shift
