[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 20
prove: timeout 60
cover: timeout 60
bmc: timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top bat_walk_column_queue -G DEPTH=4 bat_pkg.sv bat_walk_pkg.sv bat_walk_column_queue.sv bat_walk_column_queue_formal.sv
prep -top bat_walk_column_queue

[files]
rtl/bat_pkg.sv
rtl/bat_walk_pkg.sv
rtl/bat_walk_column_queue.sv
formal/bat_walk_column_queue_formal.sv
