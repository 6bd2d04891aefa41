`verilator_config
// Line and branch coverage is reported for rtl/ only, so the testbench code carries no
// line or branch counters. Covergroups are not affected.
coverage_off -file "*dv/*"
