# Leg pipeline basis code select

# The wider select is cut back to the width of the basis code when it is assigned, so both sides must match
[gold]
read_slang -Wno-range-oob original/sng_pkg.sv original/sng_leg_state_pkg.sv original/sng_secded_enc.sv original/sng_secded_dec.sv original/sng_leg_filter.sv original/sng_leg_forward.sv original/sng_leg_pipe.sv --top sng_leg_pipe
hierarchy -top sng_leg_pipe
flatten
proc
opt -keepdc -noff
wreduce -keepdc
opt_clean

[gate]
read_slang -Wno-range-oob rtl/sng_pkg.sv rtl/sng_leg_state_pkg.sv rtl/sng_secded_enc.sv rtl/sng_secded_dec.sv rtl/sng_leg_filter.sv rtl/sng_leg_forward.sv rtl/sng_leg_pipe.sv --top sng_leg_pipe
hierarchy -top sng_leg_pipe
flatten
proc
opt -keepdc -noff
wreduce -keepdc
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
