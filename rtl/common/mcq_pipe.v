// Register pipeline

module mcq_pipe #(
    parameter WIDTH  = 1,
    parameter STAGES = 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_data
);

  // Chain the stages from the input
  wire [ STAGES:0] stage_valid;
  wire [WIDTH-1:0] stage_data  [0:STAGES];

  genvar stage;

  assign stage_valid[0] = s_valid;
  assign stage_data[0]  = s_data;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      reg             valid_reg;
      reg [WIDTH-1:0] data_reg;

      // Reset the valid bit only
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= stage_valid[stage];
        end
      end

      always @(posedge clk) begin
        data_reg <= stage_data[stage];
      end

      assign stage_valid[stage+1] = valid_reg;
      assign stage_data[stage+1]  = data_reg;
    end
  endgenerate

  assign m_valid = stage_valid[STAGES];
  assign m_data  = stage_data[STAGES];

endmodule
