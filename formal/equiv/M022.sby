[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top bat_sub_queue_miter bat_pkg.sv gold.sv gate.sv bat_sub_queue_miter.sv
prep -top bat_sub_queue_miter

[files]
rtl/bat_pkg.sv
@GOLD@
@GATE@
formal/equiv/bat_sub_queue_miter.sv
