rtl/common/gfbc_fifo.sv
rtl/common/gfbc_ram_sp.sv
rtl/common/gfbc_reset_stage.sv
rtl/reproject/gfbc_reproject_pkg.sv
rtl/reproject/gfbc_reproject_arith_pkg.sv
rtl/reproject/gfbc_reproject_control.sv
rtl/reproject/gfbc_reproject_timing.sv
rtl/reproject/gfbc_reproject_ring.sv
rtl/reproject/gfbc_reproject_mesh.sv
rtl/reproject/gfbc_reproject_reciprocal.sv
rtl/reproject/gfbc_reproject_transform_sequence.sv
rtl/reproject/gfbc_reproject_transform_row.sv
rtl/reproject/gfbc_reproject_transform_quotient.sv
rtl/reproject/gfbc_reproject_transform_store.sv
rtl/reproject/gfbc_reproject_transform.sv
rtl/reproject/gfbc_reproject_coord_line.sv
rtl/reproject/gfbc_reproject_coord_column.sv
rtl/reproject/gfbc_reproject_coord_lane.sv
rtl/reproject/gfbc_reproject_coord_classify.sv
rtl/reproject/gfbc_reproject_coord.sv
rtl/reproject/gfbc_reproject_fetch_window.sv
rtl/reproject/gfbc_reproject_fetch_bank.sv
rtl/reproject/gfbc_reproject_fetch_channel.sv
rtl/reproject/gfbc_reproject_fetch_merge.sv
rtl/reproject/gfbc_reproject_fetch.sv
rtl/reproject/gfbc_reproject_filter_lane.sv
rtl/reproject/gfbc_reproject_filter.sv
rtl/reproject/gfbc_reproject_ports.sv
rtl/reproject/gfbc_reproject.sv
