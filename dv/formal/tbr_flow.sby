[tasks]
small build_small bmc
large build_large bmc
cover_small build_small cover

[options]
# The channel holds three REs (CHANNEL in the harness), the fewest at which an RE is
# dispatched while another is in flight. The depths are the proof's bounds.
bmc: mode bmc
cover: mode cover
small: depth 16
large: depth 12
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
build_small: read_slang -D FORMAL -D TBR_BUILD_SMALL --top tbr_fv_flow tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_disp_queue.sv tbr_disp_pool.sv tbr_disp.sv tbr_egr_lane.sv tbr_egr.sv tbr_fv_flow.sv
build_large: read_slang -D FORMAL --top tbr_fv_flow tbr_pkg.sv tbr_fifo.sv tbr_ram_1r1w.sv tbr_disp_queue.sv tbr_disp_pool.sv tbr_disp.sv tbr_egr_lane.sv tbr_egr.sv tbr_fv_flow.sv
prep -top tbr_fv_flow

[files]
rtl/tbr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_ram_1r1w.sv
rtl/tbr_disp_queue.sv
rtl/tbr_disp_pool.sv
rtl/tbr_disp.sv
rtl/tbr_egr_lane.sv
rtl/tbr_egr.sv
dv/formal/tbr_fv_flow.sv
