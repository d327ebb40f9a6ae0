"""Scrubber tests of a slot released while a swap check waits for its bank."""

import cocotb

from scrub_model import RELEASE_DELAY, unpack_counts
from test_scrub import POPULATED, log, mark_speculative, setup, slot_answers, swap_with_releases


@cocotb.test()
async def test_swap_release_check_waiting(dut):
    """A release while a swap check waits for its bank leaves the offered word as it is, so the check carries the
    count latched when it was formed, and the bank drops that count."""
    bench = await setup(dut, 25)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Read two legs of each of two baskets under their own slot
    world = bench.world
    plan = {1: (6, 1), 3: (7, 0)}
    for number, (slot, _) in plan.items():
        etf = [entry.key for entry in world.sets[1][number].entries if entry.etf]
        mark_speculative(bench, [bench.own_keys[number]] + etf, slot)

    # Release the slot two cycles after the check is offered, and take it at the restart or one cycle after
    holds = {number: (1 << slot, RELEASE_DELAY + late) for number, (slot, late) in plan.items()}
    answered = await swap_with_releases(bench, holds)
    for number, (slot, _) in plan.items():
        fix, answers = answered[number]
        released = bench.env.releases[slot][0]
        reads = len(slot_answers(answers, slot))
        sent = unpack_counts(fix["slot_count"])[slot]
        row = bench.env.rows[number]
        log(dut, f"basket {number}: slot {slot} released in cycle {released}, check offered in cycle "
                 f"{fix['offered']} and taken in cycle {fix['cycle']} with count {sent} of {reads} reads, "
                 f"bank count {row.slot_counts[slot]}")
        assert reads, f"basket {number}: no read of slot {slot}"
        assert fix["offered"] < released and released + RELEASE_DELAY <= fix["cycle"], \
            f"basket {number}: the restart did not fall while the check waited"
        assert sent == reads, f"basket {number}: slot {slot} count {sent}, expected {reads}"
        assert row.slot_counts[slot] == 0 and not row.slot_mask >> slot & 1, \
            f"basket {number}: the bank kept slot {slot}"
    bench.check_rows(range(POPULATED), "after the swap with waiting checks")
