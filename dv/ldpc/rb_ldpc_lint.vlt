`verilator_config

// Every pool module includes the shared localparam files and uses only some of their names.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

