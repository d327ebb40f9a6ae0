# Host port protocol checker

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

RESPONSE_DELAY = 2
OKAY, SLVERR = 0, 2
REPLIES = ("awready", "wready", "arready", "bvalid", "rvalid")


def sample(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


class HostPortChecker:
    """Checks the AXI4-Lite slave of the register block cycle by cycle.

    Every ready and response valid is predicted from the handshakes seen so far, as the Host port section gives
    them, and compared with the port. Each of them must be low in every cycle with rst_n low, from the first cycle
    of a reset (Clock and reset), and no handshake is counted in such a cycle. The master's side is held to the AXI
    rules as well, so a bench that breaks them is caught. Handshakes are kept with their cycle numbers for the tests
    to inspect.
    """

    def __init__(self, dut, now=None, prefix="s_axil", log=None, limit=20, fatal=False):
        self.dut = dut
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.port = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awaddr", "awprot", "awvalid", "awready", "wdata", "wstrb", "wvalid", "wready", "bresp", "bvalid",
            "bready", "araddr", "arprot", "arvalid", "arready", "rdata", "rresp", "rvalid", "rready")}
        self.log = log or dut._log
        self.limit = limit
        self.now = now
        self.fatal = fatal
        self.errors = []
        self.cycle = 0
        self.task = None

        # Handshakes: (cycle, fields)
        self.aw = []
        self.w = []
        self.ar = []
        self.b = []
        self.r = []
        self.writes = []                # [later handshake cycle, address, data, strobe, response cycle, bresp]
        self.reads = []                 # [handshake cycle, address, response cycle, rdata, rresp]
        self.resets = []                # cycles with rst_n low
        self.discarded = []             # (cycle, channel) of handshakes while rst_n was low
        self._clear()
        self.after_reset = None         # unknown until a cycle with rst_n low is seen
        self.previous = None

    def _clear(self):
        self.aw_held = None
        self.w_held = None
        self.b_due = None
        self.r_due = None
        self.ar_busy = False

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task:
            self.task.cancel()
            self.task = None

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) <= self.limit:
            self.log.error("host port: %s", self.errors[-1])
        if self.fatal:
            raise AssertionError(f"host port: {self.errors[-1]}")

    def check(self):
        assert not self.errors, f"{len(self.errors)} host port errors, first: {self.errors[0]}"

    def summary(self):
        return (f"{len(self.writes)} writes, {len(self.b)} write responses, {len(self.reads)} reads, "
                f"{len(self.r)} read responses, {len(self.discarded)} handshakes discarded in reset")

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.cycle = self.now() if self.now else self.cycle + 1
            now = {name: sample(handle) for name, handle in self.port.items()}
            now["rst_n"] = sample(self.rst_n)
            self._step(now)
            self.previous = now

    def _expect(self, now, name, wanted, why):
        if now[name] != wanted:
            self.error(f"{name} is {now[name]}, expected {wanted} ({why})")

    def _step(self, now):
        previous = self.previous
        in_reset = now["rst_n"] != 1

        # Check the outputs of this cycle
        if now["rst_n"] == 0:
            for name in REPLIES:
                self._expect(now, name, 0, "rst_n low in this cycle")
        elif in_reset:
            if self.after_reset is not None:
                self.error(f"rst_n is {now['rst_n']}, neither 0 nor 1")
        elif self.after_reset:
            for name in REPLIES:
                self._expect(now, name, 0, "the cycle after a cycle with rst_n low")
        elif self.after_reset is not None:
            self._expect(now, "awready", int(self.aw_held is None), "address channel " +
                         ("free" if self.aw_held is None else "holding a write"))
            self._expect(now, "wready", int(self.w_held is None), "data channel " +
                         ("free" if self.w_held is None else "holding a write"))
            self._expect(now, "arready", int(not self.ar_busy), "read channel " +
                         ("busy" if self.ar_busy else "free"))
            self._expect(now, "bvalid", int(self.b_due is not None and self.cycle >= self.b_due),
                         f"response due in cycle {self.b_due}")
            self._expect(now, "rvalid", int(self.r_due is not None and self.cycle >= self.r_due),
                         f"read data due in cycle {self.r_due}")
            self._stable(previous, now)

        # Master side, outside reset
        if previous and previous["rst_n"] == 1 and not in_reset:
            for channel, fields in (("aw", ("awaddr", "awprot")), ("w", ("wdata", "wstrb")),
                                    ("ar", ("araddr", "arprot"))):
                if previous[f"{channel}valid"] == 1 and previous[f"{channel}ready"] != 1:
                    if now[f"{channel}valid"] != 1:
                        self.error(f"{channel}valid dropped before {channel}ready")
                    for field in fields:
                        if now[field] != previous[field]:
                            self.error(f"{field} changed while {channel}valid waited for {channel}ready")

        # Take this cycle's handshakes
        hand = {channel: now[f"{channel}valid"] == 1 and now[f"{channel}ready"] == 1
                for channel in ("aw", "w", "ar", "b", "r")}
        if in_reset:
            if self.after_reset is not None:
                self.discarded += [(self.cycle, channel) for channel, taken in hand.items() if taken]
                self.resets.append(self.cycle)
            self._clear()
            self.after_reset = True
            return
        if self.after_reset is None:
            return
        self.after_reset = False
        if hand["aw"]:
            self.aw_held = self.cycle
            self.aw.append((self.cycle, now["awaddr"]))
        if hand["w"]:
            self.w_held = self.cycle
            self.w.append((self.cycle, now["wdata"], now["wstrb"]))
        if (hand["aw"] or hand["w"]) and self.aw_held is not None and self.w_held is not None:
            self.b_due = self.cycle + RESPONSE_DELAY
            self.writes.append([self.cycle, self.aw[-1][1], self.w[-1][1], self.w[-1][2], None, None])
        if hand["b"]:
            self.b.append((self.cycle, now["bresp"]))
            if self.b_due is not None:
                self.writes[-1][4:] = [self.cycle, now["bresp"]]
            self.aw_held = self.w_held = self.b_due = None
        if hand["ar"]:
            self.ar_busy = True
            self.r_due = self.cycle + RESPONSE_DELAY
            self.reads.append([self.cycle, now["araddr"], None, None, None])
            self.ar.append((self.cycle, now["araddr"]))
        if hand["r"]:
            self.r.append((self.cycle, now["rdata"], now["rresp"]))
            if self.r_due is not None:
                self.reads[-1][2:] = [self.cycle, now["rdata"], now["rresp"]]
            self.ar_busy = False
            self.r_due = None

    def _stable(self, previous, now):
        """A response not yet taken stays, unchanged, until it is."""
        if previous["bvalid"] == 1 and previous["bready"] != 1 and now["bvalid"] == 1:
            if now["bresp"] != previous["bresp"]:
                self.error(f"bresp changed from {previous['bresp']} to {now['bresp']} before it was taken")
        if previous["rvalid"] == 1 and previous["rready"] != 1 and now["rvalid"] == 1:
            for name in ("rdata", "rresp"):
                if now[name] != previous[name]:
                    self.error(f"{name} changed from {previous[name]} to {now[name]} before it was taken")
