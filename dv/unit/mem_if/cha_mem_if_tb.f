rtl/pkg/cha_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_ram_1r1w.sv
rtl/mem_if/cha_mem_read_queue.sv
rtl/mem_if/cha_mem_wb_buffer.sv
rtl/mem_if/cha_mem_if.sv
dv/sva/cha_mem_if_checker.sv
dv/unit/mem_if/cha_mem_if_tb_pkg.sv
dv/unit/mem_if/cha_mem_if_tb_axi_mem.sv
dv/unit/mem_if/cha_mem_if_tb.sv
