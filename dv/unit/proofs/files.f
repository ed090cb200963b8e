rtl/plt_pkg.sv
rtl/plt_ram_1p.sv
rtl/plt_fifo.sv
rtl/plt_buf_walk.sv
rtl/plt_buf.sv
rtl/plt_sort.sv
rtl/plt_match_fetch.sv
rtl/plt_match_write.sv
rtl/plt_match_queue.sv
rtl/plt_match.sv
formal/buf/plt_buf_formal.sv
formal/match/plt_match_formal.sv
