rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
rtl/rc/cha_rc_core_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_rr_arb.sv
rtl/common/cha_onehot_mux.sv
rtl/common/cha_ram_1r1w.sv
rtl/common/cha_ram_1rw.sv
rtl/common/cha_sync.sv
rtl/common/cha_reset_sync.sv
rtl/rc/cha_rc_async_fifo.sv
rtl/rc/cha_rc_rsp_buffer.sv
rtl/rc/cha_rc_cdc.sv
rtl/rc/cha_rc_plru.sv
rtl/rc/cha_rc_arrays.sv
rtl/rc/cha_rc_miss_tags.sv
rtl/rc/cha_rc_miss_fill.sv
rtl/rc/cha_rc_miss.sv
rtl/rc/cha_rc_pipe_pick.sv
rtl/rc/cha_rc_pipe.sv
rtl/rc/cha_rc_wb.sv
rtl/rc/cha_rc_home_port.sv
rtl/rc/cha_rc_home.sv
rtl/rc/cha_rc_error_log.sv
rtl/rc/cha_rc_regs.sv
rtl/rc/cha_rc_top.sv
