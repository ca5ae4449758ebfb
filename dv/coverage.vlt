`verilator_config
// The covergroups of emb_cov.svh stay on, and its line points are not in the report.
coverage_off -file "dv/tests/*"
coverage_off -file "dv/sva/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/tb/*.sv"
