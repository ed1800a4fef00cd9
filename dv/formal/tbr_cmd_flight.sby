[tasks]
small
large

[options]
# Both builds at their own sizes (9-bit counts). With the harness's own count
# and the followed record beside it, the design's counts are 1-inductive.
mode prove
depth 2

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_cmd_flight tbr_pkg.sv tbr_cmd_flight.sv tbr_fv_cmd_flight_check.sv tbr_fv_cmd_flight.sv
large: read_slang -D FORMAL --top tbr_fv_cmd_flight tbr_pkg.sv tbr_cmd_flight.sv tbr_fv_cmd_flight_check.sv tbr_fv_cmd_flight.sv
prep -top tbr_fv_cmd_flight

[files]
rtl/tbr_pkg.sv
rtl/tbr_cmd_flight.sv
dv/formal/tbr_fv_cmd_flight_check.sv
dv/formal/tbr_fv_cmd_flight.sv
