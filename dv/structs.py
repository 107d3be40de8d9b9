"""Packed struct words of the unit testbenches, as (name, width) field lists, first field highest."""


def pack(fields, values):
    """Packed struct word from a mapping of field values."""
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    """Field values of a packed struct word."""
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values
