# Top-level tests on the synthesized netlist

import sys
from pathlib import Path

from cocotb.regression import Test, TestGenerator

# Put the top-level bench first on the path, because dv/lib has a register module of the same name
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

import test_top  # noqa: E402

# Take over every test of the quick set, so the runner's filter picks one by name
tests = {name: value for name, value in vars(test_top).items() if isinstance(value, (Test, TestGenerator))}
globals().update(tests)
print(f"test_top_gate: {len(tests)} tests of the quick set taken over")
