--timescale 1ns/1ps
-f rtl/cha_top.f
-f rtl/cha_rc_top.f
+incdir+dv/tb
+incdir+dv/tb_rc
+incdir+dv/tb_sys
dv/tb/cha_tb_pkg.sv
dv/tb/cha_tb_host.sv
dv/tb/cha_tb_memory.sv
dv/tb/cha_tb_apb.sv
dv/tb_rc/cha_rc_tb_pkg.sv
dv/tb_rc/cha_rc_acc_if.sv
dv/tb_rc/cha_rc_home_if.sv
dv/tb_rc/cha_rc_apb_if.sv
dv/tb_sys/cha_sys_tb_pkg.sv
dv/tb_sys/cha_sys_tb_acc.sv
dv/tb_sys/cha_sys_tb.sv
-f dv/sva/cha_sva.f
-f dv/sva/cha_rc_sva.f
