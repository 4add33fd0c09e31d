// Configuration cover points

`include "mcq_defs.vh"

module mcq_cfg_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                       clk,
    input wire                       rst,
    input wire [`MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire                       s_apb_pready,
    input wire                       s_apb_pslverr,
    input wire [      NUM_PORTS-1:0] commit_error_reg
);

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Refused commit writes
  wire refused = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_pslverr;

  logic [NUM_PORTS-1:0] error_reg;

  always_ff @(posedge clk) begin
    error_reg <= commit_error_reg;
  end

  // A row commit whose shadow fails the checks
  c_commit_refused_row :
  cover property (@(posedge clk) disable iff (rst || !armed) (commit_error_reg & ~error_reg) != '0);

  // A commit or drain command naming no port, and a column commit with a zero quantum
  c_commit_refused_index :
  cover property (@(posedge clk) disable iff (rst || !armed)
      refused && (s_apb_paddr == `MCQ_REG_ROW_COMMIT || s_apb_paddr == `MCQ_REG_DRAIN_CTRL));

  c_commit_refused_column :
  cover property (@(posedge clk) disable iff (rst || !armed)
      refused && s_apb_paddr == `MCQ_REG_COL_COMMIT);

endmodule

bind mcq_cfg mcq_cfg_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_cfg_cover (
    .clk             (clk),
    .rst             (rst),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .commit_error_reg(commit_error_reg)
);
