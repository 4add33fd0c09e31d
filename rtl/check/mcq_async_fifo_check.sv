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

  // Hold the checks off until a first reset has been seen
  // The synchronized resets are unknown for their first few cycles, so a
  // check is armed only after its reset has been high for four cycles in a
  // row. The flags start at zero because this checker only runs in
  // simulation.
  /* verilator lint_off PROCASSINIT */
  logic armed_0_reg = 1'b0;
  logic [3:0] reset_seen_0_reg = 4'b0;
  logic armed_1_reg = 1'b0;
  logic [3:0] reset_seen_1_reg = 4'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge wr_clk) begin
    reset_seen_0_reg <= {reset_seen_0_reg[2:0], wr_rst};
    if (&reset_seen_0_reg) begin
      armed_0_reg <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    reset_seen_1_reg <= {reset_seen_1_reg[2:0], rd_rst};
    if (&reset_seen_1_reg) begin
      armed_1_reg <= 1'b1;
    end
  end


  // No write when full
  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !armed_0_reg) wr_en |-> !wr_full);

  // No read when empty
  a_no_read_empty :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !armed_1_reg) rd_en |-> !rd_empty);

  c_full :
  cover property (@(posedge wr_clk) disable iff (wr_rst || !armed_0_reg) wr_full);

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
