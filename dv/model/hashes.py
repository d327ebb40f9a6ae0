# Cuckoo and slice hashes

HASH_MASK = (
    0x16fb68039b8b425a, 0xf450609e890f6f48, 0x4a3d391c1852180f, 0x630c5b09ffdde052,
    0x4b38a5a68e7a84d2, 0x9048a33f39f5dc3a, 0x9b0046545a8c9e96, 0x03fa615be475825f,
    0x29c96baf9a5fae06, 0x0630377b8acfaeec, 0x4ef87c1dba566121, 0x3c2df864ff2e055e,
    0xf78b9d1d2dfe7221, 0xbda356c3f932e395, 0x8c15160f794d6908, 0x41301459cac816ea,
    0x2b5bf36d3aa28a1e, 0x12bd1df17c540fdf, 0x1fc2f20f3f66b062, 0xf790e520b92a8dae,
    0xe483703f8c41f01f, 0x3a3c12ea3bcb15dc, 0xcbb359f7edafa618, 0x06c0293921643149,
    0x40651d7c0aa8b9b9, 0x11d827977f8e6667, 0x0debcba7329a6925, 0xee5112e0a98b4abe,
)

BUCKET_BITS = 10
SLICE_HASH_BITS = 8


def _parity(value: int) -> int:
    return bin(value).count("1") & 1


def bucket_hash(instrument: int, way: int) -> int:
    return sum(_parity(instrument & HASH_MASK[way * BUCKET_BITS + i]) << i for i in range(BUCKET_BITS))


def slice_hash(instrument: int, seed: int) -> int:
    keyed = (instrument ^ seed) & ((1 << 64) - 1)
    return sum(_parity(keyed & HASH_MASK[2 * BUCKET_BITS + i]) << i for i in range(SLICE_HASH_BITS))
