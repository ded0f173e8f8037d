rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_rr_arb.sv
rtl/common/cha_onehot_mux.sv
rtl/common/cha_ram_1r1w.sv
rtl/rc/cha_rc_wb.sv
rtl/rc/cha_rc_home_port.sv
rtl/rc/cha_rc_home.sv
