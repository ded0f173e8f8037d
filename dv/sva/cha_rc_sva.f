dv/sva/cha_rc_cdc_checker.sv
dv/sva/cha_rc_regs_checker.sv
dv/sva/cha_rc_pipe_checker.sv
dv/sva/cha_rc_miss_checker.sv
dv/sva/cha_rc_wb_checker.sv
dv/sva/cha_rc_home_checker.sv
dv/sva/cha_rc_top_checker.sv
dv/sva/cha_rc_proof_checker.sv
