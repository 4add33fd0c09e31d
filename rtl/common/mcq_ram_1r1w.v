// 1R1W RAM

module mcq_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // The array is left for memory inference so that synthesis can map it to
  // the PDK register-file macros. A read of a row written in the same cycle
  // returns the old contents, the rule the macros are used under.
  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  // Write a row
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read a row
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
