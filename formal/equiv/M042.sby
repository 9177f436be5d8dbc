# Signal correspondence merges the matching registers of the two copies
# before PDR, because bitwuzla did not prove the two multiplier copies equal
# within ten minutes. Its candidates must hold in the initial state, so every
# register without reset powers up as zero in both copies.
[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_slang --top bat_seq_miter bat_pkg.sv bat_mul.sv bat_fifo.sv gold.sv gate.sv bat_seq_miter.sv
prep -top bat_seq_miter
setundef -zero -init

[files]
rtl/bat_pkg.sv
rtl/bat_mul.sv
rtl/bat_fifo.sv
@GOLD@
@GATE@
formal/equiv/bat_seq_miter.sv
