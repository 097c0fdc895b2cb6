[tasks]
cap
cap_cover

[options]
cap: mode prove
cap_cover: mode cover
cap_cover: depth 20

[engines]
cap: abc pdr
cap_cover: smtbmc yices

[script]
cap: read_slang -I rtl/include --top ant_tnr_cap_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp_tile.v rtl/common/ant_ram_1r1w.v rtl/common/ant_ram_1r1w_tile.v rtl/tnr/ant_tnr_sigma_index.v rtl/tnr/ant_tnr_delay.v rtl/tnr/ant_tnr_mul.v rtl/tnr/ant_tnr_norm.v rtl/mrg/ant_mrg_recip.v rtl/tnr/ant_tnr_spatial.v rtl/tnr/ant_tnr_tables.v rtl/tnr/ant_tnr_window.v rtl/tnr/ant_tnr_lane.v rtl/tnr/ant_tnr_mc.v rtl/tnr/ant_tnr_out.v rtl/tnr/ant_tnr.v formal/tnr/ant_tnr_cap_formal.sv
cap_cover: read_slang -DTNR_CAP_COVER -I rtl/include --top ant_tnr_cap_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp_tile.v rtl/common/ant_ram_1r1w.v rtl/common/ant_ram_1r1w_tile.v rtl/tnr/ant_tnr_sigma_index.v rtl/tnr/ant_tnr_delay.v rtl/tnr/ant_tnr_mul.v rtl/tnr/ant_tnr_norm.v rtl/mrg/ant_mrg_recip.v rtl/tnr/ant_tnr_spatial.v rtl/tnr/ant_tnr_tables.v rtl/tnr/ant_tnr_window.v rtl/tnr/ant_tnr_lane.v rtl/tnr/ant_tnr_mc.v rtl/tnr/ant_tnr_out.v rtl/tnr/ant_tnr.v formal/tnr/ant_tnr_cap_formal.sv
prep -top ant_tnr_cap_formal
cutpoint w:dut.tnr_bf_ready w:dut.tnr_cur_valid w:dut.tnr_next_valid w:dut.tnr_cur_sb w:dut.tnr_cur_use_ref
cutpoint w:dut.g_lane*.u_lane.tnr_atab_s7
memory_map -formal
opt -fast

[files]
rtl/include/ant_params.vh rtl/include/ant_params.vh
rtl/include/ant_regs.vh rtl/include/ant_regs.vh
rtl/include/ant_sideband.vh rtl/include/ant_sideband.vh
rtl/include/ant_tnr_defs.vh rtl/include/ant_tnr_defs.vh
rtl/include/ant_mrg_recip_table.vh rtl/include/ant_mrg_recip_table.vh
rtl/common/ant_fifo.v rtl/common/ant_fifo.v
rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp.v
rtl/common/ant_ram_sp_tile.v rtl/common/ant_ram_sp_tile.v
rtl/common/ant_ram_1r1w.v rtl/common/ant_ram_1r1w.v
rtl/common/ant_ram_1r1w_tile.v rtl/common/ant_ram_1r1w_tile.v
rtl/tnr/ant_tnr_sigma_index.v rtl/tnr/ant_tnr_sigma_index.v
rtl/tnr/ant_tnr_delay.v rtl/tnr/ant_tnr_delay.v
rtl/tnr/ant_tnr_mul.v rtl/tnr/ant_tnr_mul.v
rtl/tnr/ant_tnr_norm.v rtl/tnr/ant_tnr_norm.v
rtl/mrg/ant_mrg_recip.v rtl/mrg/ant_mrg_recip.v
rtl/tnr/ant_tnr_spatial.v rtl/tnr/ant_tnr_spatial.v
rtl/tnr/ant_tnr_tables.v rtl/tnr/ant_tnr_tables.v
rtl/tnr/ant_tnr_window.v rtl/tnr/ant_tnr_window.v
rtl/tnr/ant_tnr_lane.v rtl/tnr/ant_tnr_lane.v
rtl/tnr/ant_tnr_mc.v rtl/tnr/ant_tnr_mc.v
rtl/tnr/ant_tnr_out.v rtl/tnr/ant_tnr_out.v
rtl/tnr/ant_tnr.v rtl/tnr/ant_tnr.v
formal/tnr/ant_tnr_cap_formal.sv formal/tnr/ant_tnr_cap_formal.sv
