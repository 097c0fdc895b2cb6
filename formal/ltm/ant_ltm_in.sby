[tasks]
geom
geom_bmc
tout
progress
cover

[options]
geom: mode prove
geom_bmc: mode bmc
geom_bmc: depth 96
tout: mode prove
progress: mode prove
cover: mode cover
cover: depth 30

[engines]
geom: abc pdr
geom_bmc: abc bmc3
tout: abc pdr
progress: abc pdr
cover: smtbmc yices

[script]
geom: read_slang -DLTM_IN_GEOM -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
geom_bmc: read_slang -DLTM_IN_GEOM -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
tout: read_slang -DLTM_IN_TOUT -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
progress: read_slang -DLTM_IN_PROGRESS -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
cover: read_slang -DLTM_IN_COVER -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
prep -top ant_ltm_in_formal
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ant_ltm_defs.vh rtl/include/ant_ltm_defs.vh
rtl/include/ant_ltm_regs.vh rtl/include/ant_ltm_regs.vh
rtl/common/ant_fifo.v rtl/common/ant_fifo.v
rtl/common/ant_ram_sp.v rtl/common/ant_ram_sp.v
rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_frame.v
rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in_pair.v
rtl/ltm/ant_ltm_in.v rtl/ltm/ant_ltm_in.v
formal/ltm/ant_ltm_in_formal.sv formal/ltm/ant_ltm_in_formal.sv
