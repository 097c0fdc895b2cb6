+incdir+rtl/include
rtl/common/ant_reset_sync.v
rtl/common/ant_fifo.v
rtl/common/ant_ram_sp.v
rtl/common/ant_ram_sp_tile.v
rtl/ltm/ant_ltm_in.v
rtl/ltm/ant_ltm_in_frame.v
rtl/ltm/ant_ltm_in_pair.v
rtl/ltm/ant_ltm_guide.v
rtl/ltm/ant_ltm_guide_luma.v
rtl/ltm/ant_ltm_guide_log2.v
rtl/ltm/ant_ltm_splat.v
rtl/ltm/ant_ltm_splat_column.v
rtl/ltm/ant_ltm_splat_rows.v
rtl/ltm/ant_ltm_grid.v
rtl/ltm/ant_ltm_grid_frame.v
rtl/ltm/ant_ltm_grid_blur.v
rtl/ltm/ant_ltm_grid_div.v
rtl/ltm/ant_ltm_grid_mem.v
rtl/ltm/ant_ltm_slice.v
rtl/ltm/ant_ltm_slice_quad.v
rtl/ltm/ant_ltm_map.v
rtl/ltm/ant_ltm_map_quad.v
rtl/ltm/ant_ltm_map_exp2.v
rtl/ltm/ant_ltm_csr.v
rtl/ltm/ant_ltm_csr_curve.v
rtl/ltm/ant_ltm_csr_events.v
rtl/ltm/ant_ltm_top.v
