rtl/pkg/cha_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_ram_1r1w.sv
rtl/snoop_engine/cha_snoop_engine.sv
dv/sva/cha_snoop_engine_checker.sv
dv/unit/snoop_engine/cha_snoop_engine_tb.sv
