[tasks]
geom
geom_wide
data
slots
tout
cover

[options]
geom: mode prove
geom_wide: mode prove
data: mode prove
data: depth 2
slots: mode prove
slots: depth 4
tout: mode prove
cover: mode cover
cover: depth 40

[engines]
geom: abc pdr
geom_wide: abc pdr
data: smtbmc bitwuzla
slots: smtbmc bitwuzla
tout: abc pdr
cover: smtbmc yices

[script]
geom: read_slang -DING_GEOM -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
geom_wide: read_slang -DING_GEOM -DING_WIDE -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
data: read_slang -DING_DATA -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
slots: read_slang -DING_SLOTS -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
cover: read_slang -DING_COVER -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
tout: read_slang -DING_TOUT -I rtl/include --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
prep -top ant_ing_formal
geom: cutpoint w:dut.u_align.line_ok w:dut.u_align.pool_rd_data w:dut.ing_fault w:dut.pool_valid w:dut.pool_exp w:dut.pool_line w:dut.pool_done w:dut.pool_hold w:dut.pool_count w:dut.pool_tags
geom_wide: cutpoint w:dut.u_align.line_ok w:dut.u_align.pool_rd_data w:dut.ing_fault w:dut.pool_valid w:dut.pool_exp w:dut.pool_line w:dut.pool_done w:dut.pool_hold w:dut.pool_count w:dut.pool_tags
slots: cutpoint w:dut.u_port.u_timer.line_timer_q w:dut.u_port.u_timer.frame_timer_q w:dut.u_port.u_timer.period_last_q w:dut.u_port.u_timer.late_from_q w:dut.u_align.pool_rd_data
data: cutpoint w:dut.u_align.pool_rd_data
cover: cutpoint w:dut.u_align.pool_rd_data
tout: cutpoint w:dut.u_align.line_ok w:dut.u_align.pool_rd_data w:dut.ing_fault w:dut.pool_valid w:dut.pool_exp w:dut.pool_line w:dut.pool_done w:dut.pool_hold w:dut.pool_count w:dut.pool_tags w:dut.u_port.u_timer.line_timer_q w:dut.u_port.u_timer.period_last_q w:dut.u_port.u_timer.late_from_q w:dut.u_port.u_timer.lto_last_q w:dut.u_port.u_timer.real_q w:dut.u_port.u_timer.period_ok_q w:dut.u_port.owing
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ant_params.vh rtl/include/ant_params.vh
rtl/include/ant_sideband.vh rtl/include/ant_sideband.vh
rtl/include/ant_regs.vh rtl/include/ant_regs.vh
rtl/include/ant_events.vh rtl/include/ant_events.vh
rtl/include/ant_ing_defs.vh rtl/include/ant_ing_defs.vh
rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp.v
rtl/ing/ant_ing_balance.v rtl/ing/ant_ing_balance.v
rtl/ing/ant_ing_timer.v rtl/ing/ant_ing_timer.v
rtl/ing/ant_ing_gather.v rtl/ing/ant_ing_gather.v
rtl/ing/ant_ing_port.v rtl/ing/ant_ing_port.v
rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_pool.v
rtl/ing/ant_ing_align.v rtl/ing/ant_ing_align.v
rtl/ing/ant_ing.v rtl/ing/ant_ing.v
formal/ing/ant_ing_formal.sv formal/ing/ant_ing_formal.sv
