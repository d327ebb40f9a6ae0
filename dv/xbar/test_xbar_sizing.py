"""Sizing model against the design, at whatever pool the bench builds."""

import os
import random

import cocotb

from xbar_bench import XbarBench, dut_parameter
from xbar_model import BANKS, PORTS, saturated_throughput

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WARMUP = 300
CYCLES = 2000
AGREEMENT = 0.015


@cocotb.test()
async def test_model_agreement(dut):
    """Saturated throughput of the built pool agrees with the sizing model."""
    bench = XbarBench(dut, SEED + 1)
    await bench.start()
    rng = random.Random(SEED + 13)
    bench.source = lambda port: rng.randrange(BANKS)
    await bench.run(WARMUP)
    start = bench.delivered
    await bench.run(CYCLES)
    measured = (bench.delivered - start) / (PORTS * CYCLES)
    shared = dut_parameter(dut, "SHARED")
    cap = dut_parameter(dut, "CAP")
    predicted = sum(saturated_throughput(shared, cap, cycles=CYCLES, seed=s) for s in (1, 2, 3)) / 3
    dut._log.info("pool %d, cap %d: measured %.4f, model %.4f", shared, cap, measured, predicted)
    await bench.drain()
    assert abs(measured - predicted) <= AGREEMENT, f"model {predicted:.4f} and design {measured:.4f} disagree"
