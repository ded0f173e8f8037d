rtl/pkg/cha_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_rr_arb.sv
rtl/common/cha_onehot_mux.sv
rtl/common/cha_ram_1r1w.sv
rtl/ingress/cha_ingress_region_port.sv
rtl/ingress/cha_ingress.sv
rtl/tracker/cha_tracker_pkg.sv
rtl/tracker/cha_tracker_issue.sv
rtl/tracker/cha_tracker_entry.sv
rtl/tracker/cha_tracker_alloc.sv
rtl/tracker/cha_tracker_lookup.sv
rtl/tracker/cha_tracker_victim.sv
rtl/tracker/cha_tracker_end.sv
rtl/tracker/cha_tracker.sv
rtl/snoop_filter/cha_sf_plru.sv
rtl/snoop_filter/cha_sf_decide.sv
rtl/snoop_filter/cha_sf_victims.sv
rtl/snoop_filter/cha_snoop_filter.sv
rtl/snoop_engine/cha_snoop_engine.sv
rtl/mem_if/cha_mem_read_queue.sv
rtl/mem_if/cha_mem_wb_buffer.sv
rtl/mem_if/cha_mem_if.sv
rtl/data_buffer/cha_data_buffer_bank.sv
rtl/data_buffer/cha_data_buffer.sv
rtl/data_buffer/cha_response.sv
rtl/region_ctrl/cha_region_ctrl.sv
rtl/region_ctrl/cha_sf_walk.sv
rtl/region_ctrl/cha_error_log.sv
rtl/region_ctrl/cha_regs.sv
rtl/top/cha_top.sv
