# Gap trigger inhibit

from dataclasses import dataclass

SCAN_INTERVAL = 16
LEGS_PER_SLICE = 2560
SWEEP_CYCLES = SCAN_INTERVAL * LEGS_PER_SLICE

# The sweep's end still has to reach the resolver, and a slice that serves a host command may
# give the scanner its visit a little late, so the latest end carries this allowance.
RELEASE_MARGIN = 1024

HELD, OPEN, UNKNOWN = "held", "open", "unknown"


@dataclass
class Gap:
    """One declared gap: the cycles between which the block declared it, and the scanner stalls after it."""
    declared_low: int
    declared_high: int
    stall: int = 0

    @property
    def held_until(self):
        """Last cycle at which the inhibit must still hold.

        A sweep begun after the gap visits its first leg one cycle after it at the earliest, and
        its 2,560 visits are at least 16 cycles apart.
        """
        return self.declared_low + 1 + (LEGS_PER_SLICE - 1) * SCAN_INTERVAL

    def released_by(self, revisit):
        """First cycle at which the inhibit may no longer hold.

        From the declaration the sweep in progress and one whole sweep remain, each longer only by
        the cycles in which the scanner waited on a full walk queue and by the revisits of legs it
        skipped for the speculation buffer.
        """
        return self.declared_high + 2 * SWEEP_CYCLES + self.stall + revisit + RELEASE_MARGIN


class GapInhibit:
    """Window in which the inhibit of the declared gaps ends, from the scanners' visiting rule.

    The scanners' phase is not pinned by the ports, so the end is known only to lie between
    held_until() and released_by(). A busy period (from the first frame after a quiet point to
    the next quiet point) may stall a scanner for every one of its cycles, and while it lasts the
    latest end is not known.
    """

    def __init__(self):
        self.gaps = []
        self.busy_since = None
        self.revisit_legs = 0

    @property
    def revisit(self):
        return self.revisit_legs * SCAN_INTERVAL

    def declare(self, low, high):
        self.gaps.append(Gap(low, high))

    def busy(self, cycle):
        if self.busy_since is None:
            self.busy_since = cycle

    def quiet(self, cycle):
        if self.busy_since is None:
            return
        for gap in self.gaps:
            start = max(self.busy_since, gap.declared_high)
            if start < gap.released_by(self.revisit):
                gap.stall += max(0, cycle - start)
        self.busy_since = None

    def held_until(self):
        return max((gap.held_until for gap in self.gaps), default=None)

    def released_by(self):
        """Cycle from which no gap holds the inhibit, or None while a busy period leaves it open."""
        if not self.gaps:
            return None
        ends = [gap.released_by(self.revisit) for gap in self.gaps]
        if self.busy_since is not None and any(self.busy_since < end for end in ends):
            return None
        return max(ends)

    def state(self, cycle):
        if not self.gaps:
            return OPEN
        if any(gap.declared_high <= cycle <= gap.held_until for gap in self.gaps):
            return HELD
        end = self.released_by()
        if end is not None and cycle >= end:
            return OPEN
        return UNKNOWN
