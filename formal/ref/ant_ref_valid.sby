[tasks]
valid
valid_abort
valid_cover

[options]
valid: mode bmc
valid: depth 47
valid_abort: mode bmc
valid_abort: depth 40
valid_cover: mode cover
valid_cover: depth 30

[engines]
valid: abc bmc3
valid_abort: abc bmc3
valid_cover: smtbmc yices

[script]
valid: read_slang -I rtl/include --top ant_ref_valid_formal rtl/common/ant_ram_sp.v rtl/common/ant_ram_1r1w.v rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_decompand.v rtl/ref/ant_ref_mirror.v rtl/ref/ant_ref_band_group.v rtl/ref/ant_ref_band.v rtl/ref/ant_ref_fill.v rtl/ref/ant_ref_wr.v rtl/ref/ant_ref_mc.v rtl/ref/ant_ref_rf_group.v rtl/ref/ant_ref_rf.v rtl/ref/ant_ref.v formal/ref/ant_ref_valid_formal.sv
valid_abort: read_slang -DREF_VALID_ABORT -I rtl/include --top ant_ref_valid_formal rtl/common/ant_ram_sp.v rtl/common/ant_ram_1r1w.v rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_decompand.v rtl/ref/ant_ref_mirror.v rtl/ref/ant_ref_band_group.v rtl/ref/ant_ref_band.v rtl/ref/ant_ref_fill.v rtl/ref/ant_ref_wr.v rtl/ref/ant_ref_mc.v rtl/ref/ant_ref_rf_group.v rtl/ref/ant_ref_rf.v rtl/ref/ant_ref.v formal/ref/ant_ref_valid_formal.sv
valid_cover: read_slang -DREF_VALID_COVER -I rtl/include --top ant_ref_valid_formal rtl/common/ant_ram_sp.v rtl/common/ant_ram_1r1w.v rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_decompand.v rtl/ref/ant_ref_mirror.v rtl/ref/ant_ref_band_group.v rtl/ref/ant_ref_band.v rtl/ref/ant_ref_fill.v rtl/ref/ant_ref_wr.v rtl/ref/ant_ref_mc.v rtl/ref/ant_ref_rf_group.v rtl/ref/ant_ref_rf.v rtl/ref/ant_ref.v formal/ref/ant_ref_valid_formal.sv
prep -top ant_ref_valid_formal
cutpoint w:dut.u_wr.wr_rd_data w:dut.band_rd_words0 w:dut.band_rd_words1
valid_abort: cutpoint w:dut.ref_rd_abort
opt_clean
setundef -anyseq

[files]
rtl/include/ant_params.vh rtl/include/ant_params.vh
rtl/include/ant_regs.vh rtl/include/ant_regs.vh
rtl/include/ant_sideband.vh rtl/include/ant_sideband.vh
rtl/include/ant_events.vh rtl/include/ant_events.vh
rtl/include/ant_ref_defs.vh rtl/include/ant_ref_defs.vh
rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp.v
rtl/common/ant_ram_1r1w.v rtl/common/ant_ram_1r1w.v
rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_queue.v
rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_compand.v
rtl/ref/ant_ref_decompand.v rtl/ref/ant_ref_decompand.v
rtl/ref/ant_ref_mirror.v rtl/ref/ant_ref_mirror.v
rtl/ref/ant_ref_band_group.v rtl/ref/ant_ref_band_group.v
rtl/ref/ant_ref_band.v rtl/ref/ant_ref_band.v
rtl/ref/ant_ref_fill.v rtl/ref/ant_ref_fill.v
rtl/ref/ant_ref_wr.v rtl/ref/ant_ref_wr.v
rtl/ref/ant_ref_mc.v rtl/ref/ant_ref_mc.v
rtl/ref/ant_ref_rf_group.v rtl/ref/ant_ref_rf_group.v
rtl/ref/ant_ref_rf.v rtl/ref/ant_ref_rf.v
rtl/ref/ant_ref.v rtl/ref/ant_ref.v
formal/ref/ant_ref_valid_formal.sv formal/ref/ant_ref_valid_formal.sv
