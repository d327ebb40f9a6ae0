`verilator_config

// The interfaces carry clock and reset for the checkers that watch them; no logic inside an interface reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/sng_*_if.sv" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sng_*_if.sv" -match "*Signal is not used: 'rst_n'*"

// Shared constants of the package: not every build reads every one
lint_off -rule UNUSEDPARAM -file "*rtl/sng_pkg.sv"

// Bank and row of a basket are bit fields of its number, so each helper reads only its own field
lint_off -rule UNUSEDSIGNAL -file "*rtl/sng_pkg.sv" -match "*Bits of function variable are not used: 'basket'*"

// Without the NAV publisher the NAV stream stays idle, so its ready is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/sng_top.sv" -match "*Signal is not used: 'm_nav_tready'*"

// The basket configuration carries no ECC, so the resolver reads no injection field of a table command
lint_off -rule UNUSEDSIGNAL -file "*rtl/sng_resolver.sv" -match "*Bits of signal are not used: 'host_req'*"
