"""Reference model of a slice's symbol table: two-way cuckoo hash with two slots a bucket."""

WAYS = 2
SLOTS = 2
BUCKETS = 1024
BUCKET_W = 10
MAX_MOVES = 32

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
    """Table contents and the host operations, with the victim rule of the specification."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.ways = [[[None] * SLOTS for _ in range(BUCKETS)] for _ in range(WAYS)]

    def homes(self, ident):
        return [bucket_hash(ident, way) for way in range(WAYS)]

    def find(self, ident):
        homes = self.homes(ident)
        for way in range(WAYS):
            for slot in range(SLOTS):
                entry = self.ways[way][homes[way]][slot]
                if entry is not None and entry[0] == ident:
                    return (way, homes[way], slot)
        return None

    def lookup(self, ident):
        loc = self.find(ident)
        if loc is None:
            return None
        way, bucket, slot = loc
        return self.ways[way][bucket][slot][1]

    def read(self, loc):
        way, bucket, slot = loc
        return self.ways[way][bucket][slot]

    def count(self):
        return sum(entry is not None for way in self.ways for bucket in way for entry in bucket)

    def delete(self, ident):
        """Returns (error, loc, old entry)."""
        loc = self.find(ident)
        if loc is None:
            return True, None, None
        way, bucket, slot = loc
        old = self.ways[way][bucket][slot]
        self.ways[way][bucket][slot] = None
        return False, loc, old

    def insert(self, ident, leg):
        """Returns (error, existed, loc, moves)."""
        loc = self.find(ident)
        if loc is not None:
            way, bucket, slot = loc
            self.ways[way][bucket][slot] = (ident, leg)
            return False, True, loc, 0
        homes = self.homes(ident)
        for way in range(WAYS):
            for slot in range(SLOTS):
                if self.ways[way][homes[way]][slot] is None:
                    self.ways[way][homes[way]][slot] = (ident, leg)
                    return False, False, (way, homes[way], slot), 0

        # Walk from way 0; victim k prefers slot bit 1 of k and never takes a place already on the path
        path = []
        way, bucket = 0, homes[0]
        while True:
            if path:
                free = [slot for slot in range(SLOTS) if self.ways[way][bucket][slot] is None]
                if free:
                    target = (way, bucket, free[0])
                    break
                if len(path) == MAX_MOVES:
                    return True, False, None, len(path)
            taken = [(way, bucket, slot) in path for slot in range(SLOTS)]
            if all(taken):
                return True, False, None, len(path)
            slot = (len(path) >> 1) & 1
            if taken[slot]:
                slot ^= 1
            path.append((way, bucket, slot))
            victim = self.ways[way][bucket][slot][0]
            way ^= 1
            bucket = bucket_hash(victim, way)

        # Move from the free end back to the start
        for source in reversed(path):
            self.ways[target[0]][target[1]][target[2]] = self.ways[source[0]][source[1]][source[2]]
            target = source
        self.ways[target[0]][target[1]][target[2]] = (ident, leg)
        return False, False, target, len(path)
