// Statistics unit checker

`include "mcq_defs.vh"

module mcq_stats_check #(
    parameter COUNT_W = 6,
    parameter TOTAL_W = 11
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   s_fwd_valid,
    input wire                   m_fwd_ack,
    input wire [    TOTAL_W-1:0] corr_step,
    input wire [    TOTAL_W-1:0] uncorr_step,
    input wire [    TOTAL_W-1:0] credit_viol_step,
    input wire [    COUNT_W-1:0] proto_step,
    input wire [`MCQ_STAT_W-1:0] ecc_corr_reg,
    input wire [`MCQ_STAT_W-1:0] ecc_uncorr_reg,
    input wire [`MCQ_STAT_W-1:0] credit_viol_total_reg,
    input wire [`MCQ_STAT_W-1:0] proto_total_reg,
    input wire [ `MCQ_INT_W-1:0] int_cause,
    input wire [ `MCQ_INT_W-1:0] int_status_reg
);

  localparam STAT_W = `MCQ_STAT_W;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Predict the switch-wide counters one cycle ahead
  logic [4*STAT_W-1:0] expect_reg;

  always_ff @(posedge clk) begin
    expect_reg <= {
      ecc_corr_reg + STAT_W'(corr_step),
      ecc_uncorr_reg + STAT_W'(uncorr_step),
      credit_viol_total_reg + STAT_W'(credit_viol_step),
      proto_total_reg + STAT_W'(proto_step)
    };
  end

  // Every switch-wide increment applied
  a_totals_applied :
  assert property (@(posedge clk) disable iff (rst || !armed)
      expect_reg == {ecc_corr_reg, ecc_uncorr_reg, credit_viol_total_reg, proto_total_reg});

  // Every raised cause reaches the status, a clear in the same cycle too
  a_cause_kept :
  assert property (@(posedge clk) disable iff (rst || !armed)
      int_cause != '0 |=> (int_status_reg & $past(
      int_cause
  )) == $past(
      int_cause
  ));

  // Acknowledge in time for three wait states
  a_ack_bound :
  assert property (@(posedge clk) disable iff (rst || !armed) s_fwd_valid |-> ##[1:4] m_fwd_ack);

  // One request in flight at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (rst || !armed) s_fwd_valid |=> !s_fwd_valid [* 2]);

endmodule

bind mcq_stats mcq_stats_check #(
    .COUNT_W(COUNT_W),
    .TOTAL_W(TOTAL_W)
) u_mcq_stats_check (
    .clk                  (clk),
    .rst                  (rst),
    .s_fwd_valid          (s_fwd_valid),
    .m_fwd_ack            (m_fwd_ack),
    .corr_step            (corr_step),
    .uncorr_step          (uncorr_step),
    .credit_viol_step     (credit_viol_step),
    .proto_step           (proto_step),
    .ecc_corr_reg         (ecc_corr_reg),
    .ecc_uncorr_reg       (ecc_uncorr_reg),
    .credit_viol_total_reg(credit_viol_total_reg),
    .proto_total_reg      (proto_total_reg),
    .int_cause            (int_cause),
    .int_status_reg       (int_status_reg)
);
