[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top bat_homography_miter bat_pkg.sv bat_hom_seq_pkg.sv bat_mul.sv gold.sv gate.sv bat_homography_miter.sv
prep -top bat_homography_miter

[files]
rtl/bat_pkg.sv
rtl/bat_hom_seq_pkg.sv
rtl/bat_mul.sv
@GOLD@
@GATE@
formal/equiv/bat_homography_miter.sv
