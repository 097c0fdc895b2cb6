-Irtl/include
-Irtl/common
rtl/common/ant_ram_sp.v
rtl/ing/ant_ing_balance.v
rtl/ing/ant_ing_timer.v
rtl/ing/ant_ing_gather.v
rtl/ing/ant_ing_port.v
rtl/ing/ant_ing_pool.v
rtl/ing/ant_ing_align.v
rtl/ing/ant_ing.v
dv/checkers/ant_ing_checker.sv
dv/unit/ing/ant_ing_tb.sv
