# Signal correspondence merges the matching registers of the two copies
# before PDR, so that the filter arithmetic of the two copies need not be
# compared by the SMT engines. Its candidates must hold in the initial state,
# so every register without reset powers up as zero in both copies.
[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_slang --top bat_filter_miter bat_pkg.sv gold.sv gate.sv bat_filter_miter.sv
prep -top bat_filter_miter
setundef -zero -init

[files]
rtl/bat_pkg.sv
@GOLD@
@GATE@
formal/equiv/bat_filter_miter.sv
