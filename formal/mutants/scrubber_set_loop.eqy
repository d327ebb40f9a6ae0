# Scrubber weight-set loop bound

# Read the mutant with out-of-range indices and a doubled driver as warnings, because it adds a set past the end of
# the weight-set arrays in the shadow build and drives the unbuilt set's read data twice in the lean build
[gold]
read_slang formal/mutants/sng_ram_stub.sv original/sng_pkg.sv original/sng_scrub_pkg.sv original/sng_ctl_if.sv original/sng_fix_if.sv original/sng_leg_read_if.sv original/sng_wset_if.sv original/sng_host_if.sv original/sng_ecc_if.sv original/sng_ecc_ctl_if.sv original/sng_secded_enc.sv original/sng_secded_dec.sv original/sng_table_note_if.sv original/sng_mul_32x33.sv original/sng_scrub_read_if.sv original/sng_scrub_patrol_if.sv original/sng_scrub_swap_if.sv original/sng_scrub_dot_if.sv original/sng_scrub_dot.sv original/sng_scrub_tables.sv original/sng_scrub_patrol.sv original/sng_scrub_sequencer.sv original/sng_scrub_swap.sv original/sng_scrubber.sv formal/mutants/sng_scrubber_builds.sv --top sng_scrubber_builds
tcl formal/mutants/ram_types.tcl
hierarchy -top sng_scrubber_builds
proc
opt -keepdc -noff
wreduce -keepdc
memory -nomap
memory_map
opt_clean

[gate]
read_slang -Wno-index-oob -Wno-multiple-cont-assigns formal/mutants/sng_ram_stub.sv rtl/sng_pkg.sv rtl/sng_scrub_pkg.sv rtl/sng_ctl_if.sv rtl/sng_fix_if.sv rtl/sng_leg_read_if.sv rtl/sng_wset_if.sv rtl/sng_host_if.sv rtl/sng_ecc_if.sv rtl/sng_ecc_ctl_if.sv rtl/sng_secded_enc.sv rtl/sng_secded_dec.sv rtl/sng_table_note_if.sv rtl/sng_mul_32x33.sv rtl/sng_scrub_read_if.sv rtl/sng_scrub_patrol_if.sv rtl/sng_scrub_swap_if.sv rtl/sng_scrub_dot_if.sv rtl/sng_scrub_dot.sv rtl/sng_scrub_tables.sv rtl/sng_scrub_patrol.sv rtl/sng_scrub_sequencer.sv rtl/sng_scrub_swap.sv rtl/sng_scrubber.sv formal/mutants/sng_scrubber_builds.sv --top sng_scrubber_builds
tcl formal/mutants/ram_types.tcl
hierarchy -top sng_scrubber_builds
proc
opt -keepdc -noff
wreduce -keepdc
memory -nomap
memory_map
# Hide the names of the extra set, because in the lean build they alias the nets of set 0
rename -hide w:g_build?0?.u_scrubber.u_tables.g_set?2?.* w:g_build?1?.u_scrubber.u_tables.g_set?1?.*
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
