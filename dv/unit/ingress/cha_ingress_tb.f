rtl/pkg/cha_pkg.sv
dv/unit/cha_unit_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_rr_arb.sv
rtl/common/cha_onehot_mux.sv
rtl/ingress/cha_ingress_region_port.sv
rtl/ingress/cha_ingress.sv
dv/sva/cha_ingress_checker.sv
dv/unit/ingress/cha_ingress_tb.sv
