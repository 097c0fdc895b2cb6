[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 20
bmc: mode bmc
bmc: depth 40

[engines]
smtbmc yices

[script]
read_slang --extern-modules=false -I . ant_ref_queue.v ant_ref_fill.v ant_ref_fill_formal.sv --top ant_ref_fill_formal
prep -top ant_ref_fill_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/include/ant_params.vh
../../rtl/include/ant_regs.vh
../../rtl/include/ant_ref_defs.vh
../../rtl/ref/ant_ref_queue.v
../../rtl/ref/ant_ref_fill.v
ant_ref_fill_formal.sv
