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
read_slang -D FORMAL --top formal_rp_fetch_order -f rtl/reproject/reproject_syn.f formal_rp_fetch_order.sv
prep -top formal_rp_fetch_order

[files]
rtl
dv/formal/formal_rp_fetch_order.sv
