`verilator_config

// Every module includes the shared localparam files and uses only some of their names.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// Testbench models update their queues and counters at once inside clocked blocks, which is
// how a model keeps one consistent state between its tasks and its clocked process.
lint_off -rule BLKSEQ -file "*dv/tb/*.sv"

// Testbench settings carry a default in their declaration and are changed by the test.
lint_off -rule PROCASSINIT -file "*dv/tb/*.sv"

// The checkers sample the reset in their properties and clear their counters with it
// asynchronously, both as the block does.
lint_off -rule SYNCASYNCNET -file "*dv/tb/rb_tb.sv"
