[tasks]
prove_32 prove width_32 default
prove_48 prove width_48 default
prove_52 prove width_52 default
prove_77 prove width_77 default
prove_94 prove width_94 default
prove_103 prove width_103 default
prove_166 prove width_166 default
reach_32 reach width_32 default
reach_48 reach width_48 default
reach_52 reach width_52 default
reach_77 reach width_77 default
reach_94 reach width_94 default
reach_103 reach width_103 default
reach_166 reach width_166 default
trace_32 trace width_32
trace_48 trace width_48
trace_52 trace width_52
trace_77 trace width_77
trace_94 trace width_94
trace_103 trace width_103
trace_166 trace width_166

[options]
timeout 60
prove: mode prove
reach: mode cover
trace: mode bmc
depth 1

[engines]
# Collapse the combinational miter to BDDs, which proves every assertion in seconds where SAT took
# minutes. A failing assertion can end as UNKNOWN with no trace, so run the trace task of its width for one.
prove: abc collapse; strash; pdr
reach: smtbmc yices
trace: smtbmc bitwuzla

[script]
width_32: read_slang --top sng_secded_formal -G DATA_W=32 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_48: read_slang --top sng_secded_formal -G DATA_W=48 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_52: read_slang --top sng_secded_formal -G DATA_W=52 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_77: read_slang --top sng_secded_formal -G DATA_W=77 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_94: read_slang --top sng_secded_formal -G DATA_W=94 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_103: read_slang --top sng_secded_formal -G DATA_W=103 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
width_166: read_slang --top sng_secded_formal -G DATA_W=166 sng_pkg.sv sng_secded_enc.sv sng_secded_dec.sv sng_secded_formal.sv
prep -top sng_secded_formal

[files]
../rtl/sng_pkg.sv
../rtl/sng_secded_enc.sv
../rtl/sng_secded_dec.sv
sng_secded_formal.sv
