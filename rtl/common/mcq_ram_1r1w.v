// 1R1W RAM

module mcq_ram_1r1w #(
    parameter WIDTH  = 64,
    // The macros fix the depth at 128 rows and leave DEPTH unused
    /* verilator lint_off UNUSEDPARAM */
    parameter DEPTH  = 128,
    /* verilator lint_on UNUSEDPARAM */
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

`ifdef MCQ_RAM_MACROS

  // Slices of ASAP7 128 x 64 register files
  // Synthesis defines MCQ_RAM_MACROS and then every instance must be 128
  // rows deep. The last slice is padded, and its spare bits are written with
  // zeros and never read.
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam PADDED_W = SLICES * SLICE_W;

  wire [PADDED_W-1:0] wr_data_padded;
  wire [PADDED_W-1:0] rd_data_padded;

  assign wr_data_padded[WIDTH-1:0] = wr_data;

  genvar slice;
  generate

    // Pad the last slice
    if (PADDED_W > WIDTH) begin : g_pad
      wire [PADDED_W-WIDTH-1:0] unused_rd_data;

      assign wr_data_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      assign unused_rd_data = rd_data_padded[PADDED_W-1:WIDTH];
    end

    // Instantiate the macros
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data_padded[slice*SLICE_W+:SLICE_W]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data_padded[slice*SLICE_W+:SLICE_W]),
          .wmask_in ({SLICE_W{1'b1}})
      );
    end
  endgenerate

  assign rd_data = rd_data_padded[WIDTH-1:0];

`elsif MCQ_RAM_KEEP_W

  // Reduced array for the formal proofs
  // Only the low MCQ_RAM_KEEP_W bits of a row and the first MCQ_RAM_KEEP_ROWS
  // rows are stored, and the other bits read as zero. A proof harness that
  // defines these keeps its regions and its data inside the stored part, so
  // the dropped address and data bits are never needed.
  localparam KEEP_W = WIDTH < `MCQ_RAM_KEEP_W ? WIDTH : `MCQ_RAM_KEEP_W;
  localparam KEEP_ADDR_W = $clog2(`MCQ_RAM_KEEP_ROWS);

  reg [KEEP_W-1:0] mem         [0:`MCQ_RAM_KEEP_ROWS-1];
  reg [KEEP_W-1:0] rd_data_reg;

  // Write a row
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr[KEEP_ADDR_W-1:0]] <= wr_data[KEEP_W-1:0];
    end
  end

  // Read a row
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr[KEEP_ADDR_W-1:0]];
    end
  end

  generate
    if (KEEP_W < WIDTH) begin : g_cut
      assign rd_data = {{(WIDTH - KEEP_W) {1'b0}}, rd_data_reg};
    end else begin : g_whole
      assign rd_data = rd_data_reg;
    end
  endgenerate

  wire unused_cut;

  assign unused_cut = &{1'b0, wr_addr, rd_addr, wr_data};

`else

  // The array is left for memory inference. A read of a row written in the
  // same cycle returns the old contents, the rule the macros are used under.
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

`endif

endmodule
