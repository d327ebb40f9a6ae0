[tasks]
prove
reach

[options]
timeout 300
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top sng_frame_ctl_formal sng_pkg.sv sng_frame_ctl_pkg.sv sng_ctl_if.sv sng_drain_if.sv sng_ecc_if.sv sng_ecc_ctl_if.sv sng_secded_enc.sv sng_secded_dec.sv sng_pulse_if.sv sng_stream_if.sv sng_track_if.sv sng_frame_ctl.sv sng_frame_ctl_chk.sv sng_frame_ctl_formal.sv
prep -top sng_frame_ctl_formal

[files]
../rtl/sng_pkg.sv
../rtl/sng_frame_ctl_pkg.sv
../rtl/sng_ctl_if.sv
../rtl/sng_drain_if.sv
../rtl/sng_ecc_if.sv
../rtl/sng_ecc_ctl_if.sv
../rtl/sng_secded_enc.sv
../rtl/sng_secded_dec.sv
../rtl/sng_pulse_if.sv
../rtl/sng_stream_if.sv
../rtl/sng_track_if.sv
../rtl/sng_frame_ctl.sv
../rtl/assert/sng_frame_ctl_chk.sv
sng_frame_ctl_formal.sv
