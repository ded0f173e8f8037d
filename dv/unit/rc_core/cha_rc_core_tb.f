rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
rtl/rc/cha_rc_core_pkg.sv
rtl/common/cha_rr_arb.sv
rtl/common/cha_ram_1r1w.sv
rtl/common/cha_ram_1rw.sv
rtl/rc/cha_rc_plru.sv
rtl/rc/cha_rc_arrays.sv
rtl/rc/cha_rc_miss_tags.sv
rtl/rc/cha_rc_miss_fill.sv
rtl/rc/cha_rc_miss.sv
rtl/rc/cha_rc_pipe_pick.sv
rtl/rc/cha_rc_pipe.sv
dv/sva/cha_rc_pipe_checker.sv
dv/sva/cha_rc_miss_checker.sv
dv/unit/rc_core/cha_rc_core_tb.sv
