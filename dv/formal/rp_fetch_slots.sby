[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_rp_fetch_slots -f rtl/reproject/reproject_syn.f formal_rp_pkg.sv formal_rp_fetch_slots.sv
prep -top formal_rp_fetch_slots
cutpoint w:u_channel.u_window.*_o
opt_clean

[files]
rtl
dv/formal/formal_rp_pkg.sv
dv/formal/formal_rp_fetch_slots.sv
