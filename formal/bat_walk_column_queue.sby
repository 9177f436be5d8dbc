[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
timeout 60

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top bat_walk_column_queue -G DEPTH=4 bat_pkg.sv bat_walk_pkg.sv bat_walk_column_queue.sv bat_walk_column_queue_formal.sv
prep -top bat_walk_column_queue

[files]
rtl/bat_pkg.sv
rtl/bat_walk_pkg.sv
rtl/bat_walk_column_queue.sv
formal/bat_walk_column_queue_formal.sv
