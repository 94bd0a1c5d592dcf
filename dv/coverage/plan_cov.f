dv/coverage/cbr_host_plan_cov.sv
dv/coverage/cbr_record_plan_cov.sv
dv/coverage/cbr_top_plan_cov.sv
dv/coverage/cbr_refresh_plan_cov.sv
dv/coverage/cbr_bch_plan_cov.sv
