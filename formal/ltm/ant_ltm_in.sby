[tasks]
geom
tout
progress
cover

[options]
# Small-size proofs: lines of 4 or 8 beats (W of 16 or 32), frames of 2 or 4 lines, timeouts of
# 0 to 7 cycles and 4-word buffer halves. geom and progress are k-induction proofs.
geom: mode prove
geom: depth 3
tout: mode prove
progress: mode prove
progress: depth 6
cover: mode cover
cover: depth 30

[engines]
geom: smtbmc yices
tout: abc pdr
progress: smtbmc yices
cover: smtbmc yices

[script]
geom: read_slang -DLTM_IN_GEOM -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
tout: read_slang -DLTM_IN_TOUT -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
progress: read_slang -DLTM_IN_GEOM -DLTM_IN_PROGRESS -I rtl/include --top ant_ltm_in_formal rtl/common/ant_fifo.v rtl/common/ant_ram_sp.v rtl/ltm/ant_ltm_in_frame.v rtl/ltm/ant_ltm_in_pair.v rtl/ltm/ant_ltm_in.v formal/ltm/ant_ltm_in_formal.sv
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
