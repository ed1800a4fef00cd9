[tasks]
small
large

[options]
# Both builds at their own sizes (8-entry queues, 32-bit counters and 9-bit
# record counts). The induction closes at depth 15 and not at 14, because of
# the push wait.
mode prove
depth 15

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_cmd tbr_pkg.sv tbr_cmd_flight.sv tbr_cmd.sv tbr_fv_cmd_check.sv tbr_fv_cmd_count.sv tbr_fv_cmd_flight_check.sv tbr_fv_cmd.sv
large: read_slang -D FORMAL --top tbr_fv_cmd tbr_pkg.sv tbr_cmd_flight.sv tbr_cmd.sv tbr_fv_cmd_check.sv tbr_fv_cmd_count.sv tbr_fv_cmd_flight_check.sv tbr_fv_cmd.sv
prep -top tbr_fv_cmd

[files]
rtl/tbr_pkg.sv
rtl/tbr_cmd_flight.sv
rtl/tbr_cmd.sv
dv/formal/tbr_fv_cmd_check.sv
dv/formal/tbr_fv_cmd_count.sv
dv/formal/tbr_fv_cmd_flight_check.sv
dv/formal/tbr_fv_cmd.sv
