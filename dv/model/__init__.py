# Sunangelo-INAV reference model

import sys
from pathlib import Path

_LIB = str(Path(__file__).resolve().parents[1] / "lib")
if _LIB not in sys.path:
    sys.path.append(_LIB)


from .records import Record, QUOTE, TRADE, HALT, RESUME, SNAPSHOT, HEARTBEAT, FLAG_HALTED
from .parser import FrameCheck, FrameOutcome, LaneFilter, LaneTiming
from .hashes import bucket_hash, slice_hash
from .state import Entry, LegConfig, Leg, BasketConfig, Basket, Tables, fx_entry
from .inav import InavModel, Trigger
from .checks import OutputChecker
from .protection import Protection, Word
from .scrub import (ScrubEntry, ScrubTables, in_order, list_fault, pass_bound, recompute, recompute_with_groups,
                    sorted_entries)

__all__ = [
    "Record", "QUOTE", "TRADE", "HALT", "RESUME", "SNAPSHOT", "HEARTBEAT", "FLAG_HALTED",
    "FrameCheck", "FrameOutcome", "LaneFilter", "LaneTiming", "bucket_hash", "slice_hash",
    "Entry", "LegConfig", "Leg", "BasketConfig", "Basket", "Tables", "fx_entry",
    "InavModel", "Trigger", "OutputChecker", "Protection", "Word",
    "ScrubEntry", "ScrubTables", "in_order", "list_fault", "pass_bound", "recompute", "recompute_with_groups",
    "sorted_entries",
]
