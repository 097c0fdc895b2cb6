[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
multiclock off

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -I rtl/include -I rtl/common --top ant_ing_formal rtl/common/ant_ram_sp.v rtl/ing/ant_ing_port.v rtl/ing/ant_ing_pool.v rtl/ing/ant_ing_align.v rtl/ing/ant_ing.v formal/ing/ant_ing_formal.sv
prep -top ant_ing_formal
async2sync
dffunmap

[files]
rtl/include/ant_params.vh ../../rtl/include/ant_params.vh
rtl/include/ant_sideband.vh ../../rtl/include/ant_sideband.vh
rtl/include/ant_regs.vh ../../rtl/include/ant_regs.vh
rtl/include/ant_events.vh ../../rtl/include/ant_events.vh
rtl/include/ant_ing_defs.vh ../../rtl/include/ant_ing_defs.vh
rtl/common/ant_ram_sp.v ../../rtl/common/ant_ram_sp.v
rtl/ing/ant_ing_port.v ../../rtl/ing/ant_ing_port.v
rtl/ing/ant_ing_pool.v ../../rtl/ing/ant_ing_pool.v
rtl/ing/ant_ing_align.v ../../rtl/ing/ant_ing_align.v
rtl/ing/ant_ing.v ../../rtl/ing/ant_ing.v
formal/ing/ant_ing_formal.sv ../../formal/ing/ant_ing_formal.sv
