[tasks]
prove low
reach low
top_prove top
top_reach top

[options]
timeout 300
prove: mode bmc
prove: depth 18
reach: mode cover
reach: depth 18
# Sequence numbers at the top of their range cost about three times as much per step, so that task runs shallower
top_prove: mode bmc
top_prove: depth 12
top_reach: mode cover
top_reach: depth 12

[engines]
smtbmc bitwuzla

[script]
low: read_slang -D FORMAL --top sng_venue_pipe_formal sng_pkg.sv sng_frame_ctl_pkg.sv sng_venue_pipe.sv sng_ab_tracker_chk.sv sng_venue_pipe_formal.sv
top: read_slang -D FORMAL -D PROOF_TOP --top sng_venue_pipe_formal sng_pkg.sv sng_frame_ctl_pkg.sv sng_venue_pipe.sv sng_ab_tracker_chk.sv sng_venue_pipe_formal.sv
prep -top sng_venue_pipe_formal

[files]
../rtl/sng_pkg.sv
../rtl/sng_frame_ctl_pkg.sv
../rtl/sng_venue_pipe.sv
../rtl/assert/sng_ab_tracker_chk.sv
sng_venue_pipe_formal.sv
