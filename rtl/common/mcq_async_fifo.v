// Asynchronous FIFO

module mcq_async_fifo #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    output wire [ ADDR_W:0] wr_count,
    input  wire             rd_clk,
    input  wire             rd_rst,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty,
    output wire [ ADDR_W:0] rd_count
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  // Convert between binary and Gray code
  function automatic [PTR_W-1:0] bin_to_gray;
    input [PTR_W-1:0] bin;
    begin
      bin_to_gray = bin ^ (bin >> 1);
    end
  endfunction

  function automatic [PTR_W-1:0] gray_to_bin;
    input [PTR_W-1:0] gray;
    integer bit_index;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        gray_to_bin[bit_index] = gray_to_bin[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  reg  [PTR_W-1:0] wr_bin_reg;
  reg  [PTR_W-1:0] wr_gray_reg;
  wire [PTR_W-1:0] wr_bin_next;
  wire [PTR_W-1:0] rd_gray_wr_sync;
  wire             wr_push;
  reg  [PTR_W-1:0] rd_bin_reg;
  reg  [PTR_W-1:0] rd_gray_reg;
  wire [PTR_W-1:0] rd_bin_next;
  wire [PTR_W-1:0] wr_gray_rd_sync;
  wire             rd_pop;

  // Advance the write pointer

  assign wr_push     = wr_en && !wr_full;
  assign wr_bin_next = wr_bin_reg + {{ADDR_W{1'b0}}, wr_push};

  always @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_bin_reg  <= {PTR_W{1'b0}};
      wr_gray_reg <= {PTR_W{1'b0}};
    end else begin
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= bin_to_gray(wr_bin_next);
    end
  end

  mcq_sync2 #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  (rd_gray_reg),
      .q  (rd_gray_wr_sync)
  );

  // Flag full when the pointers differ in the top two bits only
  assign wr_full  = wr_gray_reg == {~rd_gray_wr_sync[PTR_W-1:PTR_W-2], rd_gray_wr_sync[PTR_W-3:0]};
  assign wr_count = wr_bin_reg - gray_to_bin(rd_gray_wr_sync);

  // Store entries
  // Entries are separate registers rather than an array so that synthesis
  // keeps them as flops instead of inferring a memory.
  wire    [DEPTH*WIDTH-1:0] entries_flat;
  reg     [      WIDTH-1:0] rd_data_mux;
  integer                   read_index;

  genvar entry;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      reg [WIDTH-1:0] data_reg;

      always @(posedge wr_clk) begin
        if (wr_push && wr_bin_reg[ADDR_W-1:0] == entry) begin
          data_reg <= wr_data;
        end
      end

      assign entries_flat[entry*WIDTH+:WIDTH] = data_reg;
    end
  endgenerate

  // Advance the read pointer
  assign rd_pop      = rd_en && !rd_empty;
  assign rd_bin_next = rd_bin_reg + {{ADDR_W{1'b0}}, rd_pop};

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_bin_reg  <= {PTR_W{1'b0}};
      rd_gray_reg <= {PTR_W{1'b0}};
    end else begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= bin_to_gray(rd_bin_next);
    end
  end

  mcq_sync2 #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  (wr_gray_reg),
      .q  (wr_gray_rd_sync)
  );

  assign rd_empty = rd_gray_reg == wr_gray_rd_sync;
  assign rd_count = gray_to_bin(wr_gray_rd_sync) - rd_bin_reg;

  // Select the head entry
  // The mux compares the pointer against each entry index to avoid a
  // scaled part-select.
  always @* begin
    rd_data_mux = {WIDTH{1'b0}};
    for (read_index = 0; read_index < DEPTH; read_index = read_index + 1) begin
      if (rd_bin_reg[ADDR_W-1:0] == read_index[ADDR_W-1:0]) begin
        rd_data_mux = entries_flat[read_index*WIDTH+:WIDTH];
      end
    end
  end

  assign rd_data = rd_data_mux;

endmodule
