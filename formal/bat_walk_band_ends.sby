[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
prove: timeout 60
cover: timeout 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top bat_walk_band_ends bat_pkg.sv bat_walk_band_ends.sv bat_walk_band_ends_formal.sv
prep -top bat_walk_band_ends

[files]
rtl/bat_pkg.sv
rtl/bat_walk_band_ends.sv
formal/bat_walk_band_ends_formal.sv
