// Pipelined sum of event counts

module mcq_stats_sum #(
    parameter COUNT = 32,
    parameter IN_W  = 1,
    parameter OUT_W = 6,
    parameter GROUP = 8
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [COUNT*IN_W-1:0] s_values,
    output wire [     OUT_W-1:0] m_sum
);

  localparam GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam PADDED = GROUPS * GROUP;

  // Pad the inputs to whole groups
  wire [PADDED*IN_W-1:0] padded;

  generate
    if (PADDED > COUNT) begin : g_pad
      assign padded = {{(PADDED - COUNT) * IN_W{1'b0}}, s_values};
    end else begin : g_full
      assign padded = s_values;
    end
  endgenerate

  // Add each group in the first stage
  reg [GROUPS*OUT_W-1:0] group_sum_reg;
  reg [GROUPS*OUT_W-1:0] group_sum;

  integer group;
  integer member;

  always @* begin
    group_sum = {GROUPS * OUT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        group_sum[group*OUT_W+:OUT_W] = group_sum[group*OUT_W+:OUT_W] +
            {{OUT_W - IN_W{1'b0}}, padded[(group*GROUP+member)*IN_W+:IN_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_sum_reg <= {GROUPS * OUT_W{1'b0}};
    end else begin
      group_sum_reg <= group_sum;
    end
  end

  // Add the groups in the second stage
  reg [OUT_W-1:0] sum_reg;
  reg [OUT_W-1:0] sum;

  integer total_group;

  always @* begin
    sum = {OUT_W{1'b0}};
    for (total_group = 0; total_group < GROUPS; total_group = total_group + 1) begin
      sum = sum + group_sum_reg[total_group*OUT_W+:OUT_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sum_reg <= {OUT_W{1'b0}};
    end else begin
      sum_reg <= sum;
    end
  end

  assign m_sum = sum_reg;

endmodule
