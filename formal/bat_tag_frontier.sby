[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 30
timeout 60

[engines]
smtbmc yices

[script]
read_slang --top bat_tag_frontier -G WINDOW=16 bat_pkg.sv bat_tag_frontier.sv bat_tag_frontier_formal.sv
prep -top bat_tag_frontier

[files]
rtl/bat_pkg.sv
rtl/bat_tag_frontier.sv
formal/bat_tag_frontier_formal.sv
