rtl/tbr_pkg.sv
rtl/tbr_srch_pkg.sv
rtl/tbr_irc_pkg.sv
rtl/tbr_qr_pkg.sv
rtl/tbr_rot_pkg.sv
rtl/tbr_llr_pkg.sv
rtl/tbr_fifo.sv
rtl/tbr_ram_1r1w.sv
rtl/tbr_cmd_flight.sv
rtl/tbr_cmd.sv
rtl/tbr_ing.sv
rtl/tbr_ing_out.sv
rtl/tbr_irc.sv
rtl/tbr_irc_apply.sv
rtl/tbr_irc_apply_row.sv
rtl/tbr_irc_buffer.sv
rtl/tbr_irc_factor.sv
rtl/tbr_irc_lane.sv
rtl/tbr_irc_lane_half.sv
rtl/tbr_irc_scale.sv
rtl/tbr_irc_scale_entry.sv
rtl/tbr_irc_scale_root.sv
rtl/tbr_irc_step.sv
rtl/tbr_qr.sv
rtl/tbr_qr_cordic.sv
rtl/tbr_qr_out.sv
rtl/tbr_qr_pivot.sv
rtl/tbr_qr_rsqrt.sv
rtl/tbr_qr_scale.sv
rtl/tbr_qr_step.sv
rtl/tbr_rot.sv
rtl/tbr_rot_row.sv
rtl/tbr_disp.sv
rtl/tbr_disp_pool.sv
rtl/tbr_disp_queue.sv
rtl/tbr_srch.sv
rtl/tbr_srch_expand.sv
rtl/tbr_list.sv
rtl/tbr_list_level.sv
rtl/tbr_llr.sv
rtl/tbr_llr_bit.sv
rtl/tbr_llr_leaf.sv
rtl/tbr_egr.sv
rtl/tbr_egr_lane.sv
rtl/tbr_top.sv
