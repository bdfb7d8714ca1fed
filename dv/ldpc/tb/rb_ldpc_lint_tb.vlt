`verilator_config

// The testbench models keep one consistent state between their tasks and their clocked
// processes, so they update counters and queues at once inside clocked blocks.
lint_off -rule BLKSEQ -file "*dv/ldpc/tb/*.sv"

// Testbench settings carry a default in their declaration and are changed by plusargs or the case.
lint_off -rule PROCASSINIT -file "*dv/ldpc/tb/*.sv"

// The LDPC testbenches take only the parsing and random helpers of the demodulator's testbench
// package.
lint_off -rule UNUSEDPARAM -file "*dv/tb/rb_tb_pkg.sv"

// The bound checkers sample the reset in their properties, and so do the sink and the
// testbench in their clocked checks, while the design takes the same net as its asynchronous
// reset.
lint_off -rule SYNCASYNCNET -file "*dv/ldpc/tb/rb_ldpc_tb.sv"
lint_off -rule SYNCASYNCNET -file "*dv/ldpc/tb/rb_ldpc_core_tb.sv"
