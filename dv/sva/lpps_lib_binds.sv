// Checker binds for the shared library modules

bind lpps_ram_sp lpps_ram_chk #(
    .DEPTH      (DEPTH),
    .AW         (AW),
    .SINGLE_PORT(1'b1)
) u_ram_chk (
    .clk    (clk),
    .rd_en  (en && !we),
    .rd_addr(addr),
    .wr_en  (en && we),
    .wr_addr(addr)
);

bind lpps_ram_1r1w lpps_ram_chk #(
    .DEPTH      (DEPTH),
    .AW         (AW),
    .SINGLE_PORT(1'b0)
) u_ram_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind lpps_fifo lpps_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CW   (CW)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind lpps_rr_arb lpps_rr_arb_chk #(
    .N (N),
    .IW(IW)
) u_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);

// Every reset register starts asserted. The testbenches hold rst_n low from
// time 0, so this stands for a reset cycle before the first clock edge.
// Without it a random start state lets some units run once on that edge
// before they are reset, and their checkers judge that garbage.
module lpps_reset_reg_start;
  initial lpps_reset_reg.rst_n_reg = 1'b0;
endmodule

bind lpps_reset_reg lpps_reset_reg_start u_start ();
