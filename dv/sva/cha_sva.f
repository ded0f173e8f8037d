dv/sva/cha_data_buffer_checker.sv
dv/sva/cha_ingress_checker.sv
dv/sva/cha_mem_if_checker.sv
dv/sva/cha_region_ctrl_checker.sv
dv/sva/cha_regs_checker.sv
dv/sva/cha_response_checker.sv
dv/sva/cha_sf_walk_checker.sv
dv/sva/cha_snoop_engine_checker.sv
dv/sva/cha_snoop_filter_checker.sv
dv/sva/cha_top_checker.sv
dv/sva/cha_tracker_checker.sv
dv/sva/cha_victim_wait_checker.sv
dv/sva/cha_invariant_checker.sv
dv/sva/cha_proof_checker.sv
dv/sva/cha_coverage.sv
