# Symbol table commands through the table window

import random

import pyuvm

from bench import TopTest
from cuckoo import placed_id, response_fields
from ecc_rams import IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECTABLE, ProtectionChecks, command
from model import protection as words
from model.symbols import (OP_DELETE, OP_INSERT, OP_READ, OP_WRITE, SEARCH, SymbolTable, entry_word,
                           place_address)
from regs import SYMBOL, TBL_ECC_ERROR, TBL_ERROR, TBL_IGNORED, TBL_TIMEOUT
from scenario import Universe
from steps import Steps

OP_NAMES = {OP_READ: "read", OP_WRITE: "write", OP_INSERT: "insert", OP_DELETE: "delete"}
PLACE_FIELDS = (1 << 76) | (0xFFF << 77) | (1 << 95)


class SymbolWindowTest(ProtectionChecks, TopTest, Steps):
    """Symbol commands on an empty universe, each checked against the symbol table model."""

    seed = 37

    async def start(self):
        self.universe = Universe(seed=self.seed)
        await self.bring_up(self.universe)
        await self.env.host.write("IRQ_ENABLE", IRQ_ECC_CORRECTED | IRQ_ECC_UNCORRECTABLE)
        self.rng = random.Random(self.seed)
        self.symbols = {index: SymbolTable(index, self.model.protection) for index in range(4)}
        self.mismatches = []

    async def symbol(self, op, address, slice_index, data=0, label=None):
        """Runs one symbol command, compares status and TBL_DATA with the model and returns the response word."""
        label = label or f"{OP_NAMES[op]} at {address:#06x}"
        expected = self.symbols[slice_index].command(op, address, data)
        status, response = await command(self.env.host, SYMBOL, op, address, slice_index, data)
        errors = []
        if status & (TBL_IGNORED | TBL_TIMEOUT):
            errors.append(f"TBL_STATUS {status:#x}")
        if bool(status & TBL_ERROR) != expected.error:
            errors.append(f"ERROR {int(bool(status & TBL_ERROR))}, expected {int(expected.error)}")
        if expected.ecc_error is not None and bool(status & TBL_ECC_ERROR) != expected.ecc_error:
            errors.append(f"ECC_ERROR {int(bool(status & TBL_ECC_ERROR))}, expected {int(expected.ecc_error)}")

        # Compare only the valid bit, the place and bit 95 of an empty place, whose other bits a delete leaves open
        if expected.word is not None:
            mask = (1 << 192) - 1 if expected.word >> 76 & 1 or op != OP_READ else PLACE_FIELDS
            if response & mask != expected.word & mask:
                errors.append(f"TBL_DATA {response:#x}, expected {expected.word:#x}")
        for error in errors:
            self.mismatches.append(f"{label} in slice {slice_index}: {error}")
            self.logger.error(f"{label} in slice {slice_index}: {error}")
        self.say(f"{label} in slice {slice_index}: TBL_STATUS {status:#x}, {len(errors)} wrong")
        return status, response

    def verdict(self, step):
        self.say(f"{step}: {len(self.mismatches)} answers wrong")
        assert not self.mismatches, f"{step}: {len(self.mismatches)} answers wrong, first: {self.mismatches[0]}"


@pyuvm.test()
class SymbolAddressHighBitsTest(SymbolWindowTest):
    """Every symbol command answers as with TBL_CMD ADDR bits 14:12 clear."""

    async def scenario(self):
        await self.start()
        slice_index = 0

        # Answers with bits 14:12 clear
        ident = self.rng.getrandbits(64)
        _, inserted = await self.symbol(OP_INSERT, 0, slice_index, entry_word(ident, 0x123, valid=False))
        place = response_fields(inserted)["place"]
        address = place_address(*place)
        _, found = await self.symbol(OP_READ, SEARCH, slice_index, ident)
        _, read = await self.symbol(OP_READ, address, slice_index)

        # Search and read with bits 14:12 set
        for k in range(1, 8):
            _, got = await self.symbol(OP_READ, SEARCH | k << 12, slice_index, ident)
            if got != found:
                self.mismatches.append(f"search with bits 14:12 = {k}: {got:#x}, with them clear {found:#x}")
            _, got = await self.symbol(OP_READ, address | k << 12, slice_index)
            if got != read:
                self.mismatches.append(f"read of place {address:#x} with bits 14:12 = {k}: {got:#x}, "
                                       f"with them clear {read:#x}")

        # Insert, write and delete with bits 14:12 set, one new ID for each k
        for k in range(1, 8):
            high = k << 12
            other = self.rng.getrandbits(64)
            _, word = await self.symbol(OP_INSERT, high, slice_index, entry_word(other, 0x200 + k, valid=False))
            spot = place_address(*response_fields(word)["place"])
            await self.symbol(OP_INSERT, high, slice_index, entry_word(other, 0x300 + k, valid=False),
                              label=f"insert again at {high:#06x}")
            await self.symbol(OP_WRITE, spot | high, slice_index, entry_word(other, 0x400 + k))
            await self.symbol(OP_READ, spot, slice_index)
            await self.symbol(OP_WRITE, SEARCH | high, slice_index, entry_word(other, 0x500 + k))
            await self.symbol(OP_DELETE, high, slice_index, other)
            await self.symbol(OP_READ, SEARCH | high, slice_index, other, label=f"search of the deleted ID at "
                                                                                  f"{SEARCH | high:#06x}")
            await self.symbol(OP_READ, spot | high, slice_index)

        # The first ID is still found
        await self.symbol(OP_READ, SEARCH, slice_index, ident)
        await self.symbol(OP_DELETE, 7 << 12, slice_index, ident)
        await self.expect_ecc("end of the commands")
        self.verdict("symbol commands with bits 14:12 set")


@pyuvm.test()
class SymbolUncorrectableStatusTest(SymbolWindowTest):
    """Every search, delete, insert and read that meets a place with two flipped bits ends with ECC_ERROR."""

    flipped = (5, 60)

    async def scenario(self):
        await self.start()
        slice_index = 1
        ways = self.rng.randrange(1024), self.rng.randrange(1024)
        first, second, third = (placed_id(self.rng, 0, 0, way0=ways[0], way1=ways[1]) for _ in range(3))
        self.say(f"IDs {first:#x}, {second:#x} and {third:#x} share way 0 bucket {ways[0]} and way 1 bucket "
                 f"{ways[1]}")

        # Fill way 0
        for ident, leg, slot in ((first, 11, 0), (second, 12, 1)):
            _, word = await self.symbol(OP_INSERT, 0, slice_index, entry_word(ident, leg, valid=False))
            assert response_fields(word)["place"] == (0, ways[0], slot), f"insert of {ident:#x} answered {word:#x}"

        # Rewrite the first place with two bits flipped
        bad = place_address(0, ways[0], 0)
        assert words.classify(self.flipped, words.SYMBOL) == words.UNCORRECTABLE
        await self.inject(SYMBOL, *self.flipped)
        await self.symbol(OP_WRITE, bad, slice_index, entry_word(first, 11), label="symbol write with injection")
        assert await self.injection_used(), "ECC_INJECT still armed after the symbol write"
        await self.expect_ecc("after the spoiling write")

        # Each command reads the bad place once
        steps = (("search of the first ID", OP_READ, first), ("delete of the first ID", OP_DELETE, first),
                 ("insert of the third ID", OP_INSERT, entry_word(third, 13, valid=False)),
                 ("read of the bad place", OP_READ, None), ("search of the second ID", OP_READ, second))
        for step, op, data in steps:
            address = bad if data is None else (SEARCH if op == OP_READ else 0)
            await self.symbol(op, address, slice_index, data or 0, label=step)
            try:
                await self.expect_ecc(f"after the {step}")
            except AssertionError as error:
                self.mismatches.append(str(error))

        # Repair the place, and find the first ID there again
        await self.symbol(OP_WRITE, bad, slice_index, entry_word(first, 11), label="repairing symbol write")
        await self.symbol(OP_READ, bad, slice_index, label="read of the repaired place")
        await self.symbol(OP_READ, SEARCH, slice_index, first, label="search of the first ID after the repair")
        await self.symbol(OP_READ, SEARCH, slice_index, third, label="search of the third ID")
        await self.expect_ecc("after the repair")
        self.verdict("symbol commands over a bad place")
