[tasks]
credit
credit_cover

[options]
credit: mode prove
credit: depth 4
credit_cover: mode cover
credit_cover: depth 40

[engines]
credit: smtbmc yices
credit_cover: smtbmc yices

[script]
credit: read_slang -I rtl/include --top ant_ltm_map_fifo_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp_tile.v rtl/ltm/ant_ltm_map_exp2.v rtl/ltm/ant_ltm_map_quad.v rtl/ltm/ant_ltm_map.v formal/ltm/ant_ltm_map_fifo_formal.sv
credit_cover: read_slang -DLTM_MAP_FIFO_COVER -I rtl/include --top ant_ltm_map_fifo_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp_tile.v rtl/ltm/ant_ltm_map_exp2.v rtl/ltm/ant_ltm_map_quad.v rtl/ltm/ant_ltm_map.v formal/ltm/ant_ltm_map_fifo_formal.sv
prep -top ant_ltm_map_fifo_formal
cutpoint w:dut.map_ram_rdata w:dut.map_push_data
memory_map -formal
opt -fast

[files]
rtl/include/ant_ltm_defs.vh rtl/include/ant_ltm_defs.vh
rtl/include/ant_ltm_regs.vh rtl/include/ant_ltm_regs.vh
rtl/include/ant_ltm_exp2_table.vh rtl/include/ant_ltm_exp2_table.vh
rtl/common/ant_fifo.v rtl/common/ant_fifo.v
rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp.v
rtl/common/ant_ram_sp_tile.v rtl/common/ant_ram_sp_tile.v
rtl/ltm/ant_ltm_map_exp2.v rtl/ltm/ant_ltm_map_exp2.v
rtl/ltm/ant_ltm_map_quad.v rtl/ltm/ant_ltm_map_quad.v
rtl/ltm/ant_ltm_map.v rtl/ltm/ant_ltm_map.v
formal/ltm/ant_ltm_map_fifo_formal.sv formal/ltm/ant_ltm_map_fifo_formal.sv
