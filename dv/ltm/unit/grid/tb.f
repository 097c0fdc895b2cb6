+incdir+rtl/include
rtl/common/ant_ram_sp.v
rtl/common/ant_ram_sp_tile.v
rtl/ltm/ant_ltm_grid_frame.v
rtl/ltm/ant_ltm_grid_blur.v
rtl/ltm/ant_ltm_grid_div.v
rtl/ltm/ant_ltm_grid_mem.v
rtl/ltm/ant_ltm_grid.v
dv/ltm/checkers/ant_ltm_grid_checker.sv
dv/ltm/unit/grid/tb_ltm_grid.sv
