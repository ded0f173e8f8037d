rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_fifo.sv
rtl/rc/cha_rc_home_port.sv
dv/sva/cha_rc_home_checker.sv
dv/unit/rc_home/cha_rc_home_port_tb.sv
