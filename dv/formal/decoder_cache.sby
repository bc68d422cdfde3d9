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
read_slang -D FORMAL --top formal_decoder_cache -f rtl/common/common.f -f rtl/decoder/decoder.f formal_decoder_pkg.sv formal_decoder_cache.sv
prep -top formal_decoder_cache

[files]
rtl
dv/formal/formal_decoder_pkg.sv
dv/formal/formal_decoder_cache.sv
