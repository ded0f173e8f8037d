rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_onehot_mux.sv
rtl/rc/cha_rc_error_log.sv
rtl/rc/cha_rc_regs.sv
dv/unit/rc_regs/cha_rc_regs_tb.sv
dv/sva/cha_rc_regs_checker.sv
