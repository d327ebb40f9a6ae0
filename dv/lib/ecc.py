# SECDED code of the protected memories, written from the interface specification (Memory protection)

from formats import LIST_ENTRY_BITS, SCRUB_BASKET_BITS, SCRUB_ENTRY_BITS

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"

# Data widths of the protected words, by memory code
LIST_ENTRY = LIST_ENTRY_BITS
LEG_STATE = 166
LEG_CONFIG = 103
LEG_BASIS = 32
SYMBOL_PLACE = 77
SCRUB_ENTRY = SCRUB_ENTRY_BITS
SCRUB_BASKET = SCRUB_BASKET_BITS


def check_bits(data_width):
    r = 1
    while (1 << r) < data_width + r + 1:
        r += 1
    return r


def code_width(data_width):
    return data_width + check_bits(data_width) + 1


def _data_positions(data_width):
    positions = []
    position = 3
    while len(positions) < data_width:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def _syndrome(data, check, data_width):
    r = check_bits(data_width)
    syndrome = check
    for index, position in enumerate(_data_positions(data_width)):
        if (data >> index) & 1:
            syndrome ^= position & ((1 << r) - 1)
    return syndrome


def encode(data, data_width):
    """The stored code word of a data word: data, then check bits, then the overall parity bit."""
    data &= (1 << data_width) - 1
    r = check_bits(data_width)
    check = _syndrome(data, 0, data_width)
    word = data | (check << data_width)
    parity = bin(word).count("1") & 1
    return word | (parity << (data_width + r))


def decode(word, data_width):
    """(data, status) of a stored code word; the data is corrected where the error is correctable."""
    r = check_bits(data_width)
    width = data_width + r + 1
    word &= (1 << width) - 1
    data = word & ((1 << data_width) - 1)
    check = (word >> data_width) & ((1 << r) - 1)
    syndrome = _syndrome(data, check, data_width)
    parity = bin(word).count("1") & 1
    if not parity:
        return data, (CLEAN if syndrome == 0 else UNCORRECTABLE)
    if syndrome > data_width + r:
        return data, UNCORRECTABLE
    positions = _data_positions(data_width)
    if syndrome in positions:
        data ^= 1 << positions.index(syndrome)
    return data, CORRECTED


def flip(word, *bits):
    for bit in bits:
        word ^= 1 << bit
    return word
