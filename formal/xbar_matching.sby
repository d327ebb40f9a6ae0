[tasks]
matching
matching8
wait

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
matching: read_slang --top sng_xbar_formal -G INPUTS=4 -G OUTPUTS=4 -G CHECK_WAIT=0 sng_ppe.sv sng_islip_sched.sv sng_xbar_formal.sv
matching8: read_slang --top sng_xbar_formal -G INPUTS=8 -G OUTPUTS=8 -G CHECK_WAIT=0 sng_ppe.sv sng_islip_sched.sv sng_xbar_formal.sv
wait: read_slang --top sng_xbar_formal -G INPUTS=4 -G OUTPUTS=4 -G CHECK_WAIT=1 -G WAIT_BOUND=27 sng_ppe.sv sng_islip_sched.sv sng_xbar_formal.sv
prep -top sng_xbar_formal

[files]
../rtl/sng_ppe.sv
../rtl/sng_islip_sched.sv
sng_xbar_formal.sv
