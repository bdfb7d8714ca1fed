`verilator_config

// Every pool module includes the shared localparam files and uses only some of their names.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The bound APB checker samples the port reset in its properties and clears its clock count with
// it asynchronously. In the design the port reset feeds only the reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/rb_ldpc.v" -match "*'rst_n'*"
