rtl/pkg/cha_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_fifo.sv
rtl/region_ctrl/cha_region_ctrl.sv
rtl/region_ctrl/cha_sf_walk.sv
dv/sva/cha_region_ctrl_checker.sv
dv/sva/cha_sf_walk_checker.sv
dv/unit/region_ctrl/cha_region_ctrl_tb.sv
