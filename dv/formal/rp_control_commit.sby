[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_rp_control_commit -f rtl/reproject/reproject_syn.f formal_rp_pkg.sv formal_rp_control_commit.sv
prep -top formal_rp_control_commit

[files]
rtl
dv/formal/formal_rp_pkg.sv
dv/formal/formal_rp_control_commit.sv
