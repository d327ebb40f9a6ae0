# Instrument IDs placed in chosen cuckoo buckets

from model.hashes import BUCKET_BITS, HASH_MASK, SLICE_HASH_BITS, bucket_hash


def _parity(value):
    return bin(value).count("1") & 1


def solve(rng, equations):
    """A random 64-bit x with parity(x & mask) == value for every (mask, value) pair."""
    rows = []
    for mask, value in equations:
        for row_mask, row_value, pivot in rows:
            if mask >> pivot & 1:
                mask ^= row_mask
                value ^= row_value
        if mask == 0:
            if value:
                raise ValueError("the bucket and slice constraints contradict each other")
            continue
        rows.append((mask, value, mask.bit_length() - 1))

    # Each row holds no pivot of an earlier row, so fix the pivots from the last row back
    x = rng.getrandbits(64)
    for mask, value, pivot in reversed(rows):
        if _parity(x & mask) != value:
            x ^= 1 << pivot
    return x


def placed_id(rng, slice_hash_value, seed, way0=None, way1=None):
    """An ID whose slice hash and, where given, way 0 and way 1 buckets take the given values."""
    equations = []
    for way, bucket in ((0, way0), (1, way1)):
        if bucket is not None:
            equations += [(HASH_MASK[way * BUCKET_BITS + i], bucket >> i & 1) for i in range(BUCKET_BITS)]
    for i in range(SLICE_HASH_BITS):
        mask = HASH_MASK[2 * BUCKET_BITS + i]
        equations.append((mask, (slice_hash_value >> i & 1) ^ _parity(seed & mask)))
    return solve(rng, equations)


class CuckooTable:
    """One slice's symbol table as the specification places IDs: places are (way, bucket, slot)."""

    def __init__(self):
        self.held = {}                  # place -> ID
        self.place_of = {}              # ID -> place

    def _put(self, ident, place):
        self.held[place] = ident
        self.place_of[ident] = place

    def _free(self, way, bucket):
        for slot in (0, 1):
            if (way, bucket, slot) not in self.held:
                return (way, bucket, slot)
        return None

    def insert(self, ident):
        """Returns (place, moves), or None for a failed insert."""
        if ident in self.place_of:
            return self.place_of[ident], 0
        for way in (0, 1):
            place = self._free(way, bucket_hash(ident, way))
            if place:
                self._put(ident, place)
                return place, 0

        # Walk the victims until a bucket has a free slot
        path = []
        way, bucket = 0, bucket_hash(ident, 0)
        for step in range(32):
            place = (way, bucket, step >> 1 & 1)
            if place in path:
                place = (way, bucket, place[2] ^ 1)
                if place in path:
                    return None
            path.append(place)
            victim = self.held[place]
            way, bucket = way ^ 1, bucket_hash(victim, way ^ 1)
            end = self._free(way, bucket)
            if end:
                break
        else:
            return None

        # Move each victim one step, starting at the free end
        for index in range(len(path) - 1, -1, -1):
            target = end if index == len(path) - 1 else path[index + 1]
            self._put(self.held[path[index]], target)
        self._put(ident, path[0])
        return path[0], len(path)

    def delete(self, ident):
        place = self.place_of.pop(ident)
        del self.held[place]
        return place


def response_fields(word):
    """Fields of a symbol table response word."""
    return {
        "ident": word & ((1 << 64) - 1),
        "leg": word >> 64 & 0xFFF,
        "valid": word >> 76 & 1,
        "place": (word >> 88 & 1, word >> 78 & 0x3FF, word >> 77 & 1),
        "moves": word >> 89 & 0x3F,
        "present": word >> 95 & 1,
    }
