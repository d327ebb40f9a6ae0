rtl/sng_pkg.sv
rtl/sng_stream_if.sv
rtl/sng_pulse_if.sv
rtl/sng_ctl_if.sv
rtl/sng_drain_if.sv
rtl/sng_host_if.sv
rtl/sng_bg_if.sv
rtl/sng_leg_read_if.sv
rtl/sng_wset_if.sv
rtl/sng_ram_1rw.sv
rtl/sng_ram_1r1w.sv
rtl/sng_top.sv
