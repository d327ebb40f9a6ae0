[tasks]
prove
reach

[options]
timeout 900
prove: mode bmc
prove: depth 16
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top sng_leg_state_formal sng_pkg.sv sng_stream_if.sv sng_pulse_if.sv sng_ctl_if.sv sng_drain_if.sv sng_ecc_if.sv sng_ecc_ctl_if.sv sng_secded_enc.sv sng_secded_dec.sv sng_host_if.sv sng_leg_read_if.sv sng_ram_1rw.sv sng_ram_1r1w.sv sng_leg_state_pkg.sv sng_spec_buffer.sv sng_leg_filter.sv sng_stale_scanner.sv sng_leg_walk_queue.sv sng_leg_issue.sv sng_leg_forward.sv sng_leg_pipe.sv sng_leg_walk_build.sv sng_leg_state.sv sng_leg_state_chk.sv sng_leg_state_formal.sv
prep -top sng_leg_state_formal

[files]
../rtl/sng_pkg.sv
../rtl/sng_stream_if.sv
../rtl/sng_pulse_if.sv
../rtl/sng_ctl_if.sv
../rtl/sng_drain_if.sv
../rtl/sng_ecc_if.sv
../rtl/sng_ecc_ctl_if.sv
../rtl/sng_secded_enc.sv
../rtl/sng_secded_dec.sv
../rtl/sng_host_if.sv
../rtl/sng_leg_read_if.sv
../rtl/sng_ram_1rw.sv
../rtl/sng_ram_1r1w.sv
../rtl/sng_leg_state_pkg.sv
../rtl/sng_spec_buffer.sv
../rtl/sng_leg_filter.sv
../rtl/sng_stale_scanner.sv
../rtl/sng_leg_walk_queue.sv
../rtl/sng_leg_issue.sv
../rtl/sng_leg_forward.sv
../rtl/sng_leg_pipe.sv
../rtl/sng_leg_walk_build.sv
../rtl/sng_leg_state.sv
../rtl/assert/sng_leg_state_chk.sv
sng_leg_state_formal.sv
