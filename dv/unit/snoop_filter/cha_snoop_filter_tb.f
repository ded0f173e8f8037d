rtl/pkg/cha_pkg.sv
rtl/common/cha_fifo.sv
rtl/common/cha_ram_1r1w.sv
rtl/snoop_filter/cha_sf_plru.sv
rtl/snoop_filter/cha_sf_decide.sv
rtl/snoop_filter/cha_sf_victims.sv
rtl/snoop_filter/cha_snoop_filter.sv
dv/sva/cha_snoop_filter_checker.sv
dv/unit/snoop_filter/cha_snoop_filter_tb.sv
