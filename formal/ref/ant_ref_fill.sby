[tasks]
count
giveup

[options]
mode prove
depth 24

[engines]
count: smtbmc yices
giveup: smtbmc --keep-going yices

[script]
count: read_slang -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
giveup: read_slang -DREF_GIVEUP -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
prep -top ant_ref_fill_formal
memory_map -formal
opt -fast

[files]
rtl/include/ant_params.vh rtl/include/ant_params.vh
rtl/include/ant_regs.vh rtl/include/ant_regs.vh
rtl/include/ant_ref_defs.vh rtl/include/ant_ref_defs.vh
rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_queue.v
rtl/ref/ant_ref_fill.v rtl/ref/ant_ref_fill.v
formal/ref/ant_ref_fill_formal.sv formal/ref/ant_ref_fill_formal.sv
