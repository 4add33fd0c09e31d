// 1R1W RAM checker

module mcq_ram_1r1w_check #(
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire [ WIDTH-1:0] rd_data,
    input wire [ WIDTH-1:0] stored_word
);

  wire collision;

  assign collision = wr_en && rd_en && wr_addr == rd_addr;

  // Known addresses on every enable
  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

  // Capture the stored row at every read
  // The row is copied into a register here so that the assertion samples one
  // word rather than the whole array on every cycle. The RAM has no reset,
  // so the flag starts at zero, which only this simulation checker relies on.
  /* verilator lint_off PROCASSINIT */
  logic             expect_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [WIDTH-1:0] expected_reg;

  always_ff @(posedge clk) begin
    expect_reg <= rd_en;
    if (rd_en) begin
      expected_reg <= stored_word;
    end
  end

  // Every read returns the row as stored before this cycle's write
  a_old_data :
  assert property (@(posedge clk) expect_reg |-> rd_data == expected_reg);

  c_collision :
  cover property (@(posedge clk) collision);

endmodule

// Bind to the storage
// The macro build keeps its rows inside the macro models, so the checker is
// bound to every macro there, and the wrapper ties both macro clocks to its
// one clock.
`ifdef MCQ_RAM_MACROS
bind fakeregfile_128x64 mcq_ram_1r1w_check #(
    .WIDTH (64),
    .ADDR_W(7)
) u_mcq_ram_1r1w_check (
    .clk        (rclk),
    .wr_en      (wen_in),
    .wr_addr    (waddr_in),
    .rd_en      (ren_in),
    .rd_addr    (raddr_in),
    .rd_data    (rdata_out),
    .stored_word(mem[raddr_in])
);
`else
bind mcq_ram_1r1w mcq_ram_1r1w_check #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_mcq_ram_1r1w_check (
    .clk        (clk),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .rd_en      (rd_en),
    .rd_addr    (rd_addr),
    .rd_data    (rd_data),
    .stored_word(mem[rd_addr])
);
`endif
