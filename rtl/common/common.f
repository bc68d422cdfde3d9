rtl/common/gfbc_pkg.sv
rtl/common/gfbc_fifo.sv
rtl/common/gfbc_ram_sp.sv
rtl/common/gfbc_reset_stage.sv
