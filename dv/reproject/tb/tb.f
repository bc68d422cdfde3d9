dv/reproject/tb/tb_rp_pkg.sv
dv/reproject/tb/tb_rp_video_source.sv
dv/reproject/tb/tb_rp_apb_master.sv
dv/reproject/tb/tb_rp_output_checker.sv
dv/reproject/tb/tb_reproject.sv
dv/reproject/tb/tb_rp_cover.sv
