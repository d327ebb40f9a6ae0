# Table words, messages and views

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))

import ecc  # noqa: E402
import formats  # noqa: E402
from formats import KIND_ETF, KIND_FX, KIND_NEVER, KIND_NORMAL  # noqa: E402


def test_list_entry_bits():
    word = formats.list_entry_word({"group": 5, "basket": 0x3A5, "weight": -2, "critical": 1, "kind": KIND_FX})
    assert word & 3 == KIND_FX and word >> 2 & 1 == 1
    assert word >> 3 & 0xFFFFFFFF == 0xFFFFFFFE
    assert word >> 35 & 0x3FF == 0x3A5 and word >> 45 == 5
    assert formats.LIST_ENTRY_BITS == 48 and ecc.code_width(formats.LIST_ENTRY_BITS) == 55
    assert formats.decode_list_entry(word)["weight"] == -2


def test_list_row_word_places_entry_one_above_entry_zero():
    first = formats.list_entry_word({"basket": 1, "weight": 7})
    second = formats.list_entry_word({"basket": 2, "weight": 9, "group": 3})
    row = formats.list_row_word(first, second)
    assert row & ((1 << 48) - 1) == first and row >> 48 == second
    assert formats.list_row_entries(row) == (first, second)
    assert formats.list_row_word(first) == first


def test_refusal_rule():
    def row(kind, group, second=0):
        return formats.list_row_word(formats.list_entry_word({"kind": kind, "group": group}), second)

    assert formats.list_word_legal(row(KIND_NORMAL, 0)) and formats.list_word_legal(row(KIND_NORMAL, 7))
    assert formats.list_word_legal(row(KIND_ETF, 0)) and not formats.list_word_legal(row(KIND_ETF, 1))
    assert formats.list_word_legal(row(KIND_FX, 1)) and not formats.list_word_legal(row(KIND_FX, 0))
    assert not formats.list_word_legal(row(KIND_NEVER, 3))
    assert not formats.list_word_legal(row(KIND_NORMAL, 0, formats.list_entry_word({"kind": KIND_FX})))
    for bits in range(0, 1 << 12, 37):
        assert formats.list_word_legal(formats.legal_list_row(bits * 0x9E3779B97F4A7C15 >> 3))


def test_scrub_words():
    word = formats.scrub_entry_word({"group": 7, "slice": 2, "leg": 2559, "weight": 5, "critical": 1,
                                     "kind": KIND_ETF})
    assert word & 3 == KIND_ETF and word >> 2 & 1 and word >> 3 & 0xFFFFFFFF == 5
    assert word >> 35 & 0xFFF == 2559 and word >> 47 & 3 == 2 and word >> 49 == 7
    assert formats.SCRUB_ENTRY_BITS == 52 and ecc.code_width(52) == 59
    basket = formats.scrub_basket_word(-1, 40959, 10240)
    assert basket & 0x3FFF == 10240 and basket >> 14 & 0xFFFF == 40959 and basket >> 30 == (1 << 64) - 1
    assert formats.SCRUB_BASKET_BITS == 94 and ecc.code_width(94) == 102
    assert formats.decode_scrub_basket(basket) == {"cash": -1, "first": 40959, "count": 10240}


def test_nav_message():
    value = formats.encode_nav(1023, 5, (1 << 48) - 1, -3 * formats.RATE_ONE, 1 << 109)
    assert value >> 378 == 0 and value >> 368 & 0x3FF == 1023 and value >> 352 & 0xFFFF == 5
    assert value >> 304 & ((1 << 48) - 1) == (1 << 48) - 1 and value >> 256 & ((1 << 48) - 1) == 0
    message = formats.decode_nav(value, 12)
    assert (message.v_bid, message.v_ask, message.cycle) == (-300_000_000, 1 << 109, 12)
    assert formats.NAV_BITS == 384


def test_basket_views():
    assert formats.basket_address(1023, 3, 7) == 1023 | 3 << 10 | 7 << 12
    zero = formats.ACC_ZERO
    view = formats.decode_group_views(zero | zero << 80, 5 | ((1 << 80) - 1) << 80,
                                      (-7 & 0xFFFFFFFF) << 128 | 108_345_000 << 160)
    assert view.value_bid == 0 and view.value_ask == 4
    assert (view.rate_bid, view.rate_ask) == (-7, 108_345_000)
