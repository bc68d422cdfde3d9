[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_rp_ring_buffer -f rtl/reproject/reproject_syn.f formal_rp_pkg.sv formal_rp_ring_buffer.sv
prep -top formal_rp_ring_buffer

[files]
rtl
dv/formal/formal_rp_pkg.sv
dv/formal/formal_rp_ring_buffer.sv
