[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_fifo_order -G DataWidth=2 -f rtl/common/common.f formal_fifo_order.sv
prep -top formal_fifo_order

[files]
rtl
dv/formal/formal_fifo_order.sv
