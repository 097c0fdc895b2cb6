-Irtl/include
rtl/common/ant_fifo.v
rtl/common/ant_ram_sp.v
rtl/common/ant_ram_sp_tile.v
rtl/ltm/ant_ltm_in_frame.v
rtl/ltm/ant_ltm_in_pair.v
rtl/ltm/ant_ltm_in.v
dv/ltm/checkers/ant_ltm_in_checker.sv
dv/ltm/unit/in/ant_ltm_in_tb.sv
