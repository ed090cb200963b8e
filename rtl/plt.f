rtl/plt_pkg.sv
rtl/plt_reg_pkg.sv
rtl/plt_sync.sv
rtl/plt_rst_sync.sv
rtl/plt_ram_1p.sv
rtl/plt_fifo.sv
rtl/plt_secded_enc.sv
rtl/plt_secded_dec.sv
rtl/plt_gf256.sv
rtl/plt_timebase.sv
rtl/plt_cap.sv
rtl/plt_buf_walk.sv
rtl/plt_buf.sv
rtl/plt_sort.sv
rtl/plt_match_fetch.sv
rtl/plt_match_write.sv
rtl/plt_match_queue.sv
rtl/plt_match.sv
rtl/plt_rs_enc.sv
rtl/plt_frame.sv
rtl/plt_mask_bank.sv
rtl/plt_mask_sweep.sv
rtl/plt_census.sv
rtl/plt_mask.sv
rtl/plt_fastor.sv
rtl/plt_coinc.sv
rtl/plt_trig.sv
rtl/plt_tmr_vote.sv
rtl/plt_tmr_reg.sv
rtl/plt_counters.sv
rtl/plt_ctl.sv
rtl/plt_top.sv
