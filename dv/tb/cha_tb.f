--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/cha_tb_pkg.sv
dv/tb/cha_tb_host.sv
dv/tb/cha_tb_region.sv
dv/tb/cha_tb_memory.sv
dv/tb/cha_tb_apb.sv
dv/tb/cha_tb_monitor.sv
dv/tb/cha_tb.sv
