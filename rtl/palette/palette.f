rtl/palette/gfbc_block_relay.sv
rtl/palette/gfbc_nearest_centroid.sv
rtl/palette/gfbc_centroid_divider.sv
rtl/palette/gfbc_palette_init.sv
rtl/palette/gfbc_cluster_update.sv
rtl/palette/gfbc_lloyd_stage.sv
rtl/palette/gfbc_palette_result.sv
rtl/palette/gfbc_palette_final.sv
rtl/palette/gfbc_palette_beats.sv
rtl/palette/gfbc_palette.sv
