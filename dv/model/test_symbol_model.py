# Symbol table model self-checks

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from cuckoo import CuckooTable, placed_id, response_fields  # noqa: E402
from model import protection as words  # noqa: E402
from model.inav import Counters  # noqa: E402
from model.protection import SYMBOL, Protection  # noqa: E402
from model.symbols import (OP_DELETE, OP_INSERT, OP_READ, OP_WRITE, SEARCH, SymbolTable, entry_word,  # noqa: E402
                           place_address)


def table(slice_index=0):
    counters = Counters()
    return SymbolTable(slice_index, Protection(counters)), counters


def uncorrectable(counters):
    return counters.bounds(("ecc", SYMBOL, "UNCORRECTABLE"))


def test_placement_matches_the_cuckoo_helper():
    rng = random.Random(3)
    symbols, _ = table()
    helper = CuckooTable()
    idents = [placed_id(rng, 0, 0, way0=rng.choice((5, 6)), way1=rng.choice((9, 10))) for _ in range(10)]
    idents += [rng.getrandbits(64) for _ in range(200)]
    for index, ident in enumerate(idents):
        expected = helper.insert(ident)
        answer = symbols.command(OP_INSERT, 0, entry_word(ident, index, valid=False))
        if expected is None:
            assert answer.error
            continue
        fields = response_fields(answer.word)
        assert (fields["place"], fields["moves"]) == expected, f"insert {index}"
        assert not answer.error and answer.ecc_error is False
    for place, ident in helper.held.items():
        answer = symbols.command(OP_READ, place_address(*place))
        assert response_fields(answer.word)["ident"] == ident


def test_bits_14_to_12_are_ignored():
    symbols, _ = table()
    ident = random.Random(4).getrandbits(64)
    first = symbols.command(OP_INSERT, 0, entry_word(ident, 7))
    address = first.word >> 77 & 0xFFF
    for k in range(1, 8):
        assert symbols.command(OP_READ, SEARCH | k << 12, ident) == symbols.command(OP_READ, SEARCH, ident)
        assert symbols.command(OP_READ, address | k << 12) == symbols.command(OP_READ, address)
    assert symbols.command(OP_WRITE, SEARCH | 3 << 12, entry_word(ident, 1)).error
    assert not symbols.command(OP_WRITE, address | 5 << 12, entry_word(ident, 9)).error
    assert symbols.command(OP_READ, address).word & ((1 << 77) - 1) == entry_word(ident, 9)


def test_bad_place_ends_every_reader_with_ecc_error():
    rng = random.Random(5)
    symbols, counters = table(2)
    first, second, third = (placed_id(rng, 0, 0, way0=40, way1=41) for _ in range(3))
    symbols.command(OP_INSERT, 0, entry_word(first, 1))
    symbols.command(OP_INSERT, 0, entry_word(second, 2))
    bad = (0, 40, 0)
    symbols.protection.arm(0, 3, 40)
    symbols.command(OP_WRITE, place_address(*bad), entry_word(first, 1))
    assert symbols.bad(bad) and uncorrectable(counters) == (0, 0)

    search = symbols.command(OP_READ, SEARCH, first)
    assert (search.error, search.ecc_error) == (True, True) and uncorrectable(counters) == (1, 1)
    delete = symbols.command(OP_DELETE, 0, first)
    assert (delete.error, delete.ecc_error) == (True, True) and uncorrectable(counters) == (2, 2)
    insert = symbols.command(OP_INSERT, 0, entry_word(third, 3))
    assert (insert.error, insert.ecc_error) == (False, True) and uncorrectable(counters) == (3, 3)
    assert response_fields(insert.word)["place"] == (1, 41, 0)
    read = symbols.command(OP_READ, place_address(*bad))
    assert (read.error, read.ecc_error) == (False, True) and uncorrectable(counters) == (4, 4)
    assert read.word & ((1 << 77) - 1) == entry_word(first, 1) ^ 1 << 3 ^ 1 << 40
    assert symbols.protection.uncorrectable_log == words.symbol_place(2, *bad).log
    assert not symbols.protection.uncorrectable, "the symbol table never sets ECC_STATUS"


def test_walk_passes_over_a_bad_place():
    rng = random.Random(6)
    symbols, _ = table()
    idents = [placed_id(rng, 0, 0, way0=70, way1=way1) for way1 in (71, 72, 71, 71)]
    for index, ident in enumerate(idents):
        symbols.command(OP_INSERT, 0, entry_word(ident, index))
    symbols.protection.arm(0, 1, 2)
    symbols.command(OP_WRITE, place_address(0, 70, 0), entry_word(idents[0], 0))

    # The walk skips the bad slot 0 and moves the ID of slot 1 to its free way 1 bucket
    newcomer = placed_id(rng, 0, 0, way0=70, way1=71)
    answer = symbols.command(OP_INSERT, 0, entry_word(newcomer, 9))
    assert not answer.error and answer.ecc_error is True
    fields = response_fields(answer.word)
    assert (fields["place"], fields["moves"]) == ((0, 70, 1), 1)
    assert symbols.find(idents[1]) == (1, 72, 0)
    assert symbols.find(newcomer) == (0, 70, 1)
