[tasks]
prove
reach

[options]
timeout 300
prove: mode bmc
prove: depth 14
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D ECC_GAP_REQUESTS --top sng_venue_pipe_formal sng_pkg.sv sng_frame_ctl_pkg.sv sng_venue_pipe.sv sng_ab_tracker_chk.sv sng_venue_pipe_formal.sv
prep -top sng_venue_pipe_formal

[files]
../rtl/sng_pkg.sv
../rtl/sng_frame_ctl_pkg.sv
../rtl/sng_venue_pipe.sv
../rtl/assert/sng_ab_tracker_chk.sv
sng_venue_pipe_formal.sv
