"""Reference model of a slice's symbol table: two-way cuckoo hash with two slots a bucket."""

import ecc

WAYS = 2
SLOTS = 2
BUCKETS = 1024
BUCKET_W = 10
MAX_MOVES = 32
PLACE_BITS = ecc.SYMBOL_PLACE
CODE_BITS = ecc.code_width(PLACE_BITS)
VALID_BIT = 76
ID_MASK = (1 << 64) - 1
LEG_MASK = (1 << 12) - 1

# What a place or a lookup can read besides an entry
BAD = "bad"
LOST = "lost"

# Parity masks of the cuckoo hashes: bit i of way w is the parity of the ID under mask w * 10 + i
HASH_MASK = [
    0x16FB68039B8B425A, 0xF450609E890F6F48, 0x4A3D391C1852180F, 0x630C5B09FFDDE052,
    0x4B38A5A68E7A84D2, 0x9048A33F39F5DC3A, 0x9B0046545A8C9E96, 0x03FA615BE475825F,
    0x29C96BAF9A5FAE06, 0x0630377B8ACFAEEC, 0x4EF87C1DBA566121, 0x3C2DF864FF2E055E,
    0xF78B9D1D2DFE7221, 0xBDA356C3F932E395, 0x8C15160F794D6908, 0x41301459CAC816EA,
    0x2B5BF36D3AA28A1E, 0x12BD1DF17C540FDF, 0x1FC2F20F3F66B062, 0xF790E520B92A8DAE,
]


def bucket_hash(ident, way):
    value = 0
    for bit in range(BUCKET_W):
        value |= (bin(ident & HASH_MASK[way * BUCKET_W + bit]).count("1") & 1) << bit
    return value


class HashSolver:
    """Finds IDs with chosen buckets in both ways (the hashes are linear over GF(2))."""

    def __init__(self, rng):
        self.rng = rng
        rows = [(HASH_MASK[i], i) for i in range(WAYS * BUCKET_W)]
        self.pivots = []
        for mask, index in rows:
            combo = 1 << index
            for pivot_bit, pivot_mask, pivot_combo in self.pivots:
                if mask >> pivot_bit & 1:
                    mask ^= pivot_mask
                    combo ^= pivot_combo
            assert mask, "hash masks are not independent"
            self.pivots.append((mask.bit_length() - 1, mask, combo))

    def solve(self, bucket0, bucket1):
        target = bucket0 | (bucket1 << BUCKET_W)
        while True:
            ident = self.rng.getrandbits(64)
            # Fix the pivot bits from the last pivot to the first so each row ends with the wanted parity
            for bit, mask, combo in reversed(self.pivots):
                want = bin(target & combo).count("1") & 1
                have = bin(ident & mask).count("1") & 1
                if want != have:
                    ident ^= 1 << bit
            if bucket_hash(ident, 0) == bucket0 and bucket_hash(ident, 1) == bucket1 and ident:
                return ident


class SymbolTable:
    """Stored code words of the table and the host operations, with the victim rule of the specification.

    A place reads as None when empty, BAD when its word has an uncorrectable error, or (ID, leg). A search, delete
    or insert reports an ECC error when a bucket that it reads holds a BAD place: both home buckets, and every
    bucket that an insert's walk reads.
    """

    def __init__(self):
        self.clear()

    def clear(self):
        self.words = [[[0] * SLOTS for _ in range(BUCKETS)] for _ in range(WAYS)]

    @property
    def ways(self):
        return [[[self.read((way, bucket, slot)) for slot in range(SLOTS)] for bucket in range(BUCKETS)]
                for way in range(WAYS)]

    def homes(self, ident):
        return [bucket_hash(ident, way) for way in range(WAYS)]

    def status(self, loc):
        way, bucket, slot = loc
        return ecc.decode(self.words[way][bucket][slot], PLACE_BITS)[1]

    def read(self, loc):
        way, bucket, slot = loc
        data, status = ecc.decode(self.words[way][bucket][slot], PLACE_BITS)
        if status == ecc.UNCORRECTABLE:
            return BAD
        if not (data >> VALID_BIT) & 1:
            return None
        return (data & ID_MASK, (data >> 64) & LEG_MASK)

    def stored_data(self, loc):
        way, bucket, slot = loc
        return self.words[way][bucket][slot] & ((1 << PLACE_BITS) - 1)

    def write_place(self, loc, data, flips=()):
        """Writes a whole row as the engine does: the place's new word, the other slot as read and corrected."""
        way, bucket, slot = loc
        other = slot ^ 1
        kept, status = ecc.decode(self.words[way][bucket][other], PLACE_BITS)
        if status == ecc.CORRECTED:
            self.words[way][bucket][other] = ecc.encode(kept, PLACE_BITS)
        self.words[way][bucket][slot] = ecc.flip(ecc.encode(data, PLACE_BITS),
                                                 *[bit for bit in flips if bit < CODE_BITS])

    def plant(self, loc, *bits):
        way, bucket, slot = loc
        self.words[way][bucket][slot] = ecc.flip(self.words[way][bucket][slot], *bits)

    def repair_row(self, way, bucket):
        """A patrol write-back: every correctable word of the row takes its corrected value."""
        for slot in range(SLOTS):
            data, status = ecc.decode(self.words[way][bucket][slot], PLACE_BITS)
            if status == ecc.CORRECTED:
                self.words[way][bucket][slot] = ecc.encode(data, PLACE_BITS)

    def places(self, ident):
        homes = self.homes(ident)
        return [(way, homes[way], slot) for way in range(WAYS) for slot in range(SLOTS)]

    def bucket_bad(self, way, bucket):
        return any(self.read((way, bucket, slot)) is BAD for slot in range(SLOTS))

    def home_bad(self, ident):
        return any(self.bucket_bad(way, bucket) for way, bucket in enumerate(self.homes(ident)))

    def find(self, ident):
        for loc in self.places(ident):
            entry = self.read(loc)
            if entry is not None and entry is not BAD and entry[0] == ident:
                return loc
        return None

    def lookup(self, ident):
        """The leg, None for a miss, or LOST for a record that finds no match beside a bad place."""
        loc = self.find(ident)
        if loc is None:
            return LOST if any(self.read(place) is BAD for place in self.places(ident)) else None
        return self.read(loc)[1]

    def count(self):
        return sum(entry is not None and entry is not BAD
                   for way in self.ways for bucket in way for entry in bucket)

    def search(self, ident):
        """Returns (error, loc, ECC error)."""
        loc = self.find(ident)
        return loc is None, loc, self.home_bad(ident)

    def delete(self, ident, flips=()):
        """Returns (error, loc, old entry, ECC error)."""
        ecc_error = self.home_bad(ident)
        loc = self.find(ident)
        if loc is None:
            return True, None, None, ecc_error
        old = self.read(loc)
        self.write_place(loc, 0, flips)
        return False, loc, old, ecc_error

    def write(self, loc, data, flips=()):
        self.write_place(loc, data, flips)

    def insert(self, ident, leg, flips=()):
        """Returns (error, existed, loc, moves, ECC error)."""
        ecc_error = self.home_bad(ident)
        loc = self.find(ident)
        if loc is not None:
            self.write_place(loc, pack_entry((ident, leg)), flips)
            return False, True, loc, 0, ecc_error
        for loc in self.places(ident):
            if self.read(loc) is None:
                self.write_place(loc, pack_entry((ident, leg)), flips)
                return False, False, loc, 0, ecc_error

        # Walk from way 0; victim k prefers slot bit 1 of k and never takes a place already on the path or a bad one
        homes = self.homes(ident)
        path = []
        way, bucket = 0, homes[0]
        while True:
            ecc_error = ecc_error or self.bucket_bad(way, bucket)
            if path:
                free = [slot for slot in range(SLOTS) if self.read((way, bucket, slot)) is None]
                if free:
                    target = (way, bucket, free[0])
                    break
                if len(path) == MAX_MOVES:
                    return True, False, None, len(path), ecc_error
            taken = [(way, bucket, slot) in path or self.read((way, bucket, slot)) is BAD for slot in range(SLOTS)]
            if all(taken):
                return True, False, None, len(path), ecc_error
            slot = (len(path) >> 1) & 1
            if taken[slot]:
                slot ^= 1
            path.append((way, bucket, slot))
            victim = self.read((way, bucket, slot))[0]
            way ^= 1
            bucket = bucket_hash(victim, way)

        # Move from the free end back to the start
        for source in reversed(path):
            self.write_place(target, pack_entry(self.read(source)))
            target = source
        self.write_place(target, pack_entry((ident, leg)), flips)
        return False, False, target, len(path), ecc_error


def pack_entry(entry):
    """Data word of a place: valid, leg, ID."""
    if entry is None:
        return 0
    ident, leg = entry
    return (1 << VALID_BIT) | (leg << 64) | ident
