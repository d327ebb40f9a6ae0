[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
read_slang --top sng_xbar_pool_formal -G INPUTS=2 -G BANKS=2 -G SHARED=3 -G CAP=3 -G DATA_W=2 sng_ram_1r1w.sv sng_xbar_pool.sv sng_xbar_pool_formal.sv
prep -top sng_xbar_pool_formal

[files]
../rtl/sng_ram_1r1w.sv
../rtl/sng_xbar_pool.sv
sng_xbar_pool_formal.sv
