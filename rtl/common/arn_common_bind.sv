// =============================================================================
// arn_common_bind.sv : checker binds for the common wrappers
// =============================================================================

bind arn_async_fifo arn_async_fifo_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_async_fifo_checker (
  .wr_clk        (wr_clk),
  .wr_rst_n      (wr_rst_n),
  .wr_valid      (wr_valid),
  .wr_ready      (wr_ready),
  .wr_free       (wr_free),
  .wr_in_reset   (wr_in_reset),
  .wr_hold_q     (wr_hold_q),
  .wr_request_q  (wr_request_q),
  .wr_clear_q    (wr_clear_q),
  .wr_ptr_q      (wr_ptr_q),
  .wr_ptr_gray_q (wr_ptr_gray_q),
  .rd_clk        (rd_clk),
  .rd_rst_n      (rd_rst_n),
  .rd_valid      (rd_valid),
  .rd_ready      (rd_ready),
  .rd_data       (rd_data),
  .rd_level      (rd_level),
  .rd_in_reset   (rd_in_reset),
  .rd_hold       (rd_hold),
  .rd_clear_q    (rd_clear_q),
  .rd_ptr_q      (rd_ptr_q),
  .rd_ptr_gray_q (rd_ptr_gray_q)
);

bind arn_fifo arn_fifo_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH),
  .LW    (LW)
) u_fifo_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .wr_valid (wr_valid),
  .wr_ready (wr_ready),
  .rd_valid (rd_valid),
  .rd_ready (rd_ready),
  .rd_data  (rd_data),
  .level    (level)
);
