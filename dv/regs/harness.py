# Register block harness inputs

from host_port import HostPortChecker

REPLY_NAMES = ("awready", "wready", "arready", "bvalid", "rvalid")


def quiet_sideband(dut):
    """Holds the block in reset with init-done low and every status and event input of the harness at 0."""
    dut.rst_n.value = 0
    dut.init_done.value = 0
    dut.swap_active.value = 0
    dut.scrub_status.value = 0
    dut.note_hold.value = 0
    dut.ecc_report_bits.value = 0
    for name in ("parse_events", "track_events", "slice_events", "out_events", "scrub_events"):
        getattr(dut, name).value = 0


class ResetCheckedPort(HostPortChecker):
    """Host port checker that also wants every ready, bvalid and rvalid low in each cycle in which rst_n is low,
    the first cycle of a reset included (Clock and reset)."""

    def _expect(self, now, name, wanted, why):
        if now["rst_n"] != 1 and name in REPLY_NAMES:
            wanted, why = 0, "rst_n low in this cycle"
        super()._expect(now, name, wanted, why)

    def _step(self, now):
        # Check the response valids of a reset's first cycle, which the shared checker only logs
        if now["rst_n"] != 1 and self.after_reset is False:
            for name in ("bvalid", "rvalid"):
                self._expect(now, name, 0, "rst_n low in this cycle")
        super()._step(now)
