# Register block harness inputs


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

