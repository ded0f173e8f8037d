rtl/pkg/cha_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_ram_1r1w.sv
rtl/data_buffer/cha_data_buffer_bank.sv
rtl/data_buffer/cha_data_buffer.sv
dv/sva/cha_data_buffer_checker.sv
dv/unit/data_buffer/cha_data_buffer_tb.sv
