[tasks]
wdog

[options]
wdog: mode prove
wdog: depth 4

[engines]
wdog: smtbmc yices

[script]
wdog: read_slang -I rtl/include --top ant_ref_wr_formal rtl/common/ant_ram_1r1w.v rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_wr.v formal/ref/ant_ref_wr_formal.sv
prep -top ant_ref_wr_formal
cutpoint w:dut.wr_rd_data
opt_clean
setundef -anyseq

[files]
rtl/include/ant_params.vh rtl/include/ant_params.vh
rtl/include/ant_regs.vh rtl/include/ant_regs.vh
rtl/include/ant_sideband.vh rtl/include/ant_sideband.vh
rtl/include/ant_ref_defs.vh rtl/include/ant_ref_defs.vh
rtl/common/ant_ram_1r1w.v rtl/common/ant_ram_1r1w.v
rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_queue.v
rtl/ref/ant_ref_compand.v rtl/ref/ant_ref_compand.v
rtl/ref/ant_ref_wr.v rtl/ref/ant_ref_wr.v
formal/ref/ant_ref_wr_formal.sv formal/ref/ant_ref_wr_formal.sv
