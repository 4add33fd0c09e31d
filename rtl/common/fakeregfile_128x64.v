// ASAP7 128 x 64 register-file macro model

// The module keeps the name and pins of the PDK cell, so that a netlist with
// the macro simulates against this model. The platform's own Verilog model has
// other pins than its Liberty view and cannot be used.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem       [0:127];
  reg [63:0] rdata_reg;

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read a row, holding the output between reads
  // With one clock on both ports, a read of the row being written returns
  // the old contents.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
