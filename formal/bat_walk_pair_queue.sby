[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
prove: timeout 180
cover: timeout 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bat_walk_pair_queue -G TAG_BITS=2 -G COORD_BITS=3 -G FADE_BITS=4 -G DEPTH=4 bat_walk_pair_queue.sv bat_walk_pair_queue_formal.sv
prep -top bat_walk_pair_queue

[files]
rtl/bat_walk_pair_queue.sv
formal/bat_walk_pair_queue_formal.sv
