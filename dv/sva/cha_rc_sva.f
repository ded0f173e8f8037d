dv/sva/cha_rc_top_checker.sv
