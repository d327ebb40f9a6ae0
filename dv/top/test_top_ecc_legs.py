# Top-level tests, ECC on the leg state and configuration

import pyuvm

from model.protection import LEG_CONFIG, LEG_STATE
from regs import LEG_CONFIG as LEG_CONFIG_TABLE, LEG_STATE as LEG_STATE_TABLE, OP_WRITE, TBL_ECC_ERROR
from scrubbing import LEG_STATE_WRITE_ALL, leg_state_word
from test_top_ecc import LegWordTest


@pyuvm.test()
class LegStateTest(LegWordTest):
    memory = LEG_STATE
    table = LEG_STATE_TABLE

    async def rewrite(self):
        """A reference write, which reads the stored word and writes it back with the new reference."""
        slice_index, leg = self.key("L")
        reference = self.universe.instruments["L"].reference
        self.model.protection.read(*self.target())
        await self.env.host.write_reference(slice_index, leg, reference)
        self.model.protection.write(self.table, self.target())

        # The scanner can read the spoilt word before the record does
        self.model.counters.maybe(("ecc", LEG_STATE, "CORRECTED"))

    async def rewrite_clean(self):
        """A bad word refuses a reference write, so the whole word is written from the model's leg."""
        slice_index, leg = self.key("L")
        state = self.model.tables.legs[(slice_index, leg)]
        status, _ = await self.env.host.table(LEG_STATE_TABLE, OP_WRITE, leg, slice_index,
                                              self.universe.instruments["L"].reference << 96 | 1 << 161,
                                              expect_error=True)
        assert status & TBL_ECC_ERROR, f"reference write to a bad word: status {status:#x}"
        self.model.protection.read(*self.target())
        word = leg_state_word(state.bid, state.ask, state.reference, state.has_price, state.reference_valid,
                              state.fresh, state.halted, state.gap_stamp, last=state.last)
        await self.env.host.table(LEG_STATE_TABLE, OP_WRITE, leg, slice_index, word | LEG_STATE_WRITE_ALL)
        self.model.protection.write(self.table, self.target())


@pyuvm.test()
class LegConfigTest(LegWordTest):
    memory = LEG_CONFIG
    table = LEG_CONFIG_TABLE

    async def rewrite(self):
        slice_index, leg = self.key("L")
        rows = self.model.list_rows
        pointers = [(rows[(slice_index, leg, s)], len(self.universe.lists[s]["L"])) for s in (0, 1)]
        config = self.model.tables.legs[(slice_index, leg)].config
        await self.env.host.write_leg_config(slice_index, leg, config, pointers)
        self.model.protection.write(self.table, self.target())
        self.model.counters.maybe(("ecc", LEG_CONFIG, "CORRECTED"))
