`verilator_config
// Only the design carries line and branch points. The cover points of the checkers are kept.
coverage_off -file "dv/*"
