rtl/pkg/cha_pkg.sv
rtl/rc/cha_rc_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_sync.sv
rtl/common/cha_reset_sync.sv
rtl/common/cha_fifo.sv
rtl/common/cha_ram_1r1w.sv
rtl/rc/cha_rc_async_fifo.sv
rtl/rc/cha_rc_rsp_buffer.sv
rtl/rc/cha_rc_cdc.sv
dv/unit/rc_cdc/cha_rc_cdc_tb.sv
dv/unit/rc_cdc/cha_rc_cdc_race_tb.sv
dv/sva/cha_rc_cdc_checker.sv
