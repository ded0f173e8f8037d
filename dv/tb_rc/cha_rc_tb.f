--timescale 1ns/1ps
-f rtl/cha_rc_top.f
+incdir+dv/tb_rc
dv/tb_rc/cha_rc_tb_pkg.sv
dv/tb_rc/cha_rc_acc_if.sv
dv/tb_rc/cha_rc_home_if.sv
dv/tb_rc/cha_rc_apb_if.sv
dv/tb_rc/cha_rc_tb_probe.sv
dv/tb_rc/cha_rc_tb.sv
