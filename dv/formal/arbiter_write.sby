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
read_slang -D FORMAL --top formal_arbiter_write -f rtl/common/common.f -f rtl/arbiter/arbiter.f formal_arbiter_pkg.sv formal_arbiter_env.sv formal_arbiter_write.sv
prep -top formal_arbiter_write

[files]
rtl
dv/formal/formal_arbiter_pkg.sv
dv/formal/formal_arbiter_env.sv
dv/formal/formal_arbiter_write.sv
