// Async FIFO checker

module mcq_async_fifo_check (
    input wire wr_clk,
    input wire wr_rst,
    input wire wr_en,
    input wire wr_full,
    input wire rd_clk,
    input wire rd_rst,
    input wire rd_en,
    input wire rd_empty
);

  // Arm the checks after the first reset
  wire armed_0;

  mcq_check_arm u_arm_0 (
      .clk  (wr_clk),
      .rst  (wr_rst),
      .armed(armed_0)
  );

  wire armed_1;

  mcq_check_arm u_arm_1 (
      .clk  (rd_clk),
      .rst  (rd_rst),
      .armed(armed_1)
  );


  // No write when full
  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !armed_0) wr_en |-> !wr_full);

  // No read when empty
  a_no_read_empty :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !armed_1) rd_en |-> !rd_empty);

  c_full :
  cover property (@(posedge wr_clk) disable iff (wr_rst || !armed_0) wr_full);

endmodule

bind mcq_async_fifo mcq_async_fifo_check u_mcq_async_fifo_check (
    .wr_clk  (wr_clk),
    .wr_rst  (wr_rst),
    .wr_en   (wr_en),
    .wr_full (wr_full),
    .rd_clk  (rd_clk),
    .rd_rst  (rd_rst),
    .rd_en   (rd_en),
    .rd_empty(rd_empty)
);
