rtl/pkg/cha_pkg.sv
rtl/common/cha_rr_arb.sv
rtl/tracker/cha_tracker_pkg.sv
rtl/tracker/cha_tracker_issue.sv
rtl/tracker/cha_tracker_entry.sv
rtl/tracker/cha_tracker_alloc.sv
rtl/tracker/cha_tracker_lookup.sv
rtl/tracker/cha_tracker_victim.sv
rtl/tracker/cha_tracker_end.sv
rtl/tracker/cha_tracker.sv
dv/sva/cha_tracker_checker.sv
dv/unit/tracker/cha_tracker_tb.sv
