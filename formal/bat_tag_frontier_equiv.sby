[tasks]
prove
wide

[options]
mode prove
depth 2
prove: timeout 60
wide: timeout 120

[engines]
smtbmc yices

[script]
prove: read_slang --top bat_tag_frontier -G WINDOW=16 bat_pkg.sv bat_tag_frontier.sv bat_tag_frontier_ref.sv bat_tag_frontier_equiv.sv
wide: read_slang --top bat_tag_frontier -G WINDOW=256 bat_pkg.sv bat_tag_frontier.sv bat_tag_frontier_ref.sv bat_tag_frontier_equiv.sv
prep -top bat_tag_frontier

[files]
rtl/bat_pkg.sv
rtl/bat_tag_frontier.sv
formal/bat_tag_frontier_ref.sv
formal/bat_tag_frontier_equiv.sv
