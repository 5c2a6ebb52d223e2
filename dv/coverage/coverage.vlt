`verilator_config
// Only rtl/ is counted, so the benches and the checkers bound into the design
// get no line or branch points. Their covergroups and cover properties stay.
coverage_off -file "dv/*"
