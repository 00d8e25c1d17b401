`verilator_config

// the cache shares the home package, whose slice-only sizes it does not use
lint_off -rule UNUSEDPARAM -file "*rtl/rhn_pkg.sv" -match "*Sf*"
lint_off -rule UNUSEDPARAM -file "*rtl/rhn_pkg.sv" -match "*NumClasses*"

// the bank count is kept beside its index width, which is what the tag RAM uses
lint_off -rule UNUSEDPARAM -file "*rtl/rhn_l2_pkg.sv" -match "*L2TagBanks*"
