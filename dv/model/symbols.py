# Symbol table commands of one slice

from dataclasses import dataclass
from typing import Optional

from . import protection as words
from .hashes import bucket_hash

TABLE_SYMBOL = 0
OP_READ, OP_WRITE, OP_INSERT, OP_DELETE = range(4)
SEARCH = 1 << 15
IGNORED = 0x7 << 12
ID_MASK = (1 << 64) - 1
ENTRY_MASK = (1 << 77) - 1
VALID = 1 << 76
MAX_MOVES = 32


def entry_word(ident, leg, valid=True):
    return (ident & ID_MASK) | ((leg & 0xFFF) << 64) | (VALID if valid else 0)


def place_address(way, bucket, slot):
    return (way << 11) | (bucket << 1) | slot


def place_of_address(address):
    return address >> 11 & 1, address >> 1 & 0x3FF, address & 1


@dataclass(frozen=True)
class SymbolAnswer:
    """TBL_DATA and TBL_STATUS after a symbol command.

    word is None where TBL_DATA keeps what it held (a write) or where the specification gives no response word
    (a search or delete of an absent ID). ecc_error is None where the specification leaves it open.
    """
    word: Optional[int]
    error: bool
    ecc_error: Optional[bool]


class SymbolTable:
    """The places of one slice's symbol table and the table window's symbol commands on them.

    Bad words are those that the protection model holds as uncorrectable. Each command reads the places it
    compares through the protection model, which counts and logs what it finds.
    """

    def __init__(self, slice_index, protection):
        self.slice = slice_index
        self.protection = protection
        self.data = {}                  # (way, bucket, slot) -> bits 76:0, absent when all zero

    # Places
    def word(self, place):
        return words.symbol_place(self.slice, *place)

    def bad(self, place):
        return self.protection.state(self.word(place)) == words.UNCORRECTABLE

    def held(self, place):
        return self.bad(place) or bool(self.data.get(place, 0) & VALID)

    def ident_at(self, place):
        return self.data.get(place, 0) & ID_MASK

    def bucket_places(self, way, bucket):
        return [(way, bucket, slot) for slot in (0, 1)]

    def places_of(self, ident):
        return [place for way in (0, 1) for place in self.bucket_places(way, bucket_hash(ident, way))]

    def find(self, ident):
        """The clean place that holds the ID, or None; a bad place never matches."""
        for place in self.places_of(ident):
            if not self.bad(place) and self.data.get(place, 0) & VALID and self.ident_at(place) == ident:
                return place
        return None

    def _read(self, places):
        """Reads places in one table read; True when one of them was uncorrectable."""
        states = self.protection.read(*(self.word(place) for place in places))
        return words.UNCORRECTABLE in states.values()

    def _store(self, place, entry, injected):
        """Writes a whole place and writes the other place of its bucket back corrected."""
        if entry:
            self.data[place] = entry
        else:
            self.data.pop(place, None)
        word = self.word(place)
        if injected:
            self.protection.write(TABLE_SYMBOL, (word,))
        else:
            self.protection.repair(word)
        other = (place[0], place[1], place[2] ^ 1)
        if self.protection.state(self.word(other)) == words.CORRECTED:
            self.protection.repair(self.word(other))

    @staticmethod
    def response(entry, place, moves=0, present=False):
        return entry | (place_address(*place) << 77) | (moves << 89) | (int(present) << 95)

    # Commands
    def command(self, op, address, data=0):
        """A symbol command of the table window: op, TBL_CMD ADDR and the TBL_DATA word."""
        address &= 0xFFFF & ~IGNORED
        if op == OP_READ:
            if address & SEARCH:
                return self.search(data & ID_MASK)
            return self.read_place(place_of_address(address & 0xFFF))
        if op == OP_WRITE:
            if address & SEARCH:
                self.protection.refused(TABLE_SYMBOL)
                return SymbolAnswer(None, True, False)
            return self.write_place(place_of_address(address & 0xFFF), data & ENTRY_MASK)
        if op == OP_INSERT:
            return self.insert(data & ID_MASK, data >> 64 & 0xFFF)
        return self.delete(data & ID_MASK)

    def read_place(self, place):
        word = self.word(place)
        bad = self._read([place])
        entry = self.data.get(place, 0)
        if bad:
            entry = words.stored_data(entry, self.protection.flips[word], word.memory)
        return SymbolAnswer(self.response(entry, place), False, bad)

    def write_place(self, place, entry):
        # Whether a write counts a bad word of the row it rewrites is not given, so allow either
        other = (place[0], place[1], place[2] ^ 1)
        row = [place, other]
        unknown = [self.word(p) for p in row if self.protection.state(self.word(p)) != words.CLEAN]
        for word in unknown:
            self.protection.counters.maybe(("ecc", word.memory, "CORRECTED" if self.protection.state(word) ==
                                            words.CORRECTED else "UNCORRECTABLE"))
        self._store(place, entry, injected=True)
        return SymbolAnswer(None, False, None if unknown else False)

    def search(self, ident):
        bad = self._read(self.places_of(ident))
        place = self.find(ident)
        if place is None:
            return SymbolAnswer(None, True, bad)
        return SymbolAnswer(self.response(self.data[place], place, present=True), False, bad)

    def delete(self, ident):
        bad = self._read(self.places_of(ident))
        place = self.find(ident)
        if place is None:
            self.protection.refused(TABLE_SYMBOL)
            return SymbolAnswer(None, True, bad)
        entry = self.data[place]
        self._store(place, 0, injected=True)
        return SymbolAnswer(self.response(entry, place, present=True), False, bad)

    def insert(self, ident, leg):
        entry = entry_word(ident, leg)
        bad = self._read(self.places_of(ident))

        # Present already: the ID moves to the new leg index in its place
        place = self.find(ident)
        if place is not None:
            self._store(place, entry, injected=True)
            return SymbolAnswer(self.response(entry, place, present=True), False, bad)

        # First free place of the two buckets
        for candidate in self.places_of(ident):
            if not self.held(candidate):
                self._store(candidate, entry, injected=True)
                return SymbolAnswer(self.response(entry, candidate), False, bad)

        # Walk a path of victims; a bad place is passed over as a place already on the path
        path = []
        way, bucket = 0, bucket_hash(ident, 0)
        end = None
        for step in range(MAX_MOVES):
            candidate = (way, bucket, step >> 1 & 1)
            if candidate in path or self.bad(candidate):
                candidate = (way, bucket, candidate[2] ^ 1)
                if candidate in path or self.bad(candidate):
                    return self._failed(len(path), bad)
            path.append(candidate)
            way = way ^ 1
            bucket = bucket_hash(self.ident_at(candidate), way)
            bad = self._read(self.bucket_places(way, bucket)) or bad
            end = next((p for p in self.bucket_places(way, bucket) if not self.held(p)), None)
            if end is not None:
                break
        if end is None:
            return self._failed(len(path), bad)

        # Move each victim one step, starting at the free end. Each move reads its row again, and whether that
        # read counts a word it found before is not given.
        targets = path[1:] + [end]
        for place in targets + [path[0]]:
            for word in (self.word((place[0], place[1], slot)) for slot in (0, 1)):
                state = self.protection.state(word)
                if state != words.CLEAN:
                    self.protection.counters.maybe(("ecc", word.memory, "CORRECTED" if state == words.CORRECTED
                                                    else "UNCORRECTABLE"))
        for source, target in reversed(list(zip(path, targets))):
            self._store(target, self.data[source], injected=False)
        self._store(path[0], entry, injected=True)
        return SymbolAnswer(self.response(entry, path[0], moves=len(path)), False, bad)

    def _failed(self, moves, bad):
        self.protection.refused(TABLE_SYMBOL)
        self.protection.counters.add(("slice", self.slice, "INSERT_FAIL"))
        return SymbolAnswer(moves << 89, True, bad)
