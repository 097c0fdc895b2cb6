[tasks]
count
giveup
stop
cover

[options]
count: mode prove
giveup: mode prove
stop: mode bmc
stop: depth 16
count: depth 24
giveup: depth 24
cover: mode cover
cover: depth 16

[engines]
count: smtbmc yices
giveup: smtbmc --keep-going yices
stop: abc bmc3
cover: smtbmc yices

[script]
count: read_slang -DREF_COUNT -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
giveup: read_slang -DREF_GIVEUP -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
stop: read_slang -DREF_STOP -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
cover: read_slang -DREF_COVER -I rtl/include --top ant_ref_fill_formal rtl/ref/ant_ref_queue.v rtl/ref/ant_ref_fill.v formal/ref/ant_ref_fill_formal.sv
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
