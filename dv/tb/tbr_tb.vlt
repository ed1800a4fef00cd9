`verilator_config
// The monitor keeps its scoreboard state in blocking assignments inside its
// clocked process, and drives the DUT only through nonblocking ones.
lint_off -rule BLKSEQ -file "*dv/tb/tbr_tb.sv"
// Testbench variables start from a declared value and are then driven by
// procedures, as testbench state normally is.
lint_off -rule PROCASSINIT -file "*dv/tb/tbr_tb.sv"
// DPI and task outputs are often taken only in part, or only to complete a
// call, and the stimulus error codes are kept as one complete list.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tbr_t*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/tbr_tb.sv"
// The tbr_llr port checker is bound from the testbench file, because the
// testbench build compiles that file alone.
lint_off -rule DECLFILENAME -file "*dv/tb/tbr_tb.sv"
