rtl/pkg/cha_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_onehot_mux.sv
rtl/region_ctrl/cha_error_log.sv
rtl/region_ctrl/cha_regs.sv
dv/unit/regs/cha_regs_tb.sv
dv/sva/cha_regs_checker.sv
