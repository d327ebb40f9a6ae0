# Top-level tests, long ECC runs

import pyuvm

from test_top_ecc import ScrubBasketCase
from test_top_ecc_stress import EccStressTest


@pyuvm.test()
class ScrubBasketTest(ScrubBasketCase):
    """A basket word with one and two flipped bits, found by a patrol round over both sets' lists first."""


@pyuvm.test()
class EccStressSeed2Test(EccStressTest):
    seed = 2


@pyuvm.test()
class EccStressSeed3Test(EccStressTest):
    seed = 3
