rtl/pd_pkg.sv
rtl/pd_chk_pkg.sv
rtl/pd_drop_queue.sv
rtl/pd_lane_prep.sv
rtl/pd_bank_table.sv
rtl/pd_rank_table.sv
rtl/pd_cross_table.sv
rtl/pd_refresh_track.sv
rtl/pd_raa_track.sv
rtl/pd_bank_tracker.sv
rtl/pd_rule_eval.sv
rtl/pd_margin_lanes.sv
rtl/pd_timing_checker.sv
rtl/pd_margin_min.sv
rtl/pd_checker.sv
