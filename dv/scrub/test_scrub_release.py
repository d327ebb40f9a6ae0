"""Scrubber tests of a slot released while a swap check waits for its bank."""

import cocotb

from scrub_model import RELEASE_DELAY, unpack_counts
from test_scrub import POPULATED, log, mark_speculative, setup, slot_answers, swap_with_releases


@cocotb.test()
async def test_swap_release_check_waiting(dut):
    """A release whose restart comes before the bank takes the waiting check clears its count, one later does not."""
    bench = await setup(dut, 25)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Read two legs of each of two baskets under their own slot
    world = bench.world
    plan = {1: (6, True), 3: (7, False)}
    for number, (slot, _) in plan.items():
        etf = [entry.key for entry in world.sets[1][number].entries if entry.etf]
        mark_speculative(bench, [bench.own_keys[number]] + etf, slot)

    # Release the slot two cycles after the check is offered, and take it at the restart or one cycle after
    holds = {number: (1 << slot, RELEASE_DELAY + int(cleared)) for number, (slot, cleared) in plan.items()}
    answered = await swap_with_releases(bench, holds)
    for number, (slot, cleared) in plan.items():
        fix, answers = answered[number]
        released = bench.env.releases[slot][0]
        reads = len(slot_answers(answers, slot))
        sent = unpack_counts(fix["slot_count"])[slot]
        expected = 0 if cleared else reads
        log(dut, f"basket {number}: slot {slot} released in cycle {released}, check taken in cycle "
                 f"{fix['cycle']} with count {sent} of {reads} reads")
        assert reads, f"basket {number}: no read of slot {slot}"
        assert sent == expected, f"basket {number}: slot {slot} count {sent}, expected {expected}"
    bench.check_rows(range(POPULATED), "after the swap with waiting checks")
