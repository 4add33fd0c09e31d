// Statistics cover points

`include "mcq_defs.vh"

module mcq_stats_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                             clk,
    input wire                             rst,
    input wire [            NUM_PORTS-1:0] s_evt_protocol,
    input wire [            NUM_PORTS-1:0] s_evt_disabled,
    input wire [            NUM_PORTS-1:0] s_evt_marked,
    input wire [            NUM_PORTS-1:0] s_evt_link_loss,
    input wire [            NUM_PORTS-1:0] s_evt_length,
    input wire [  NUM_PORTS*NUM_PORTS-1:0] s_evt_credit_viol,
    input wire [  NUM_PORTS*NUM_PORTS-1:0] s_evt_desc_corr,
    input wire [  NUM_PORTS*NUM_PORTS-1:0] s_evt_desc_uncorr,
    input wire [            NUM_PORTS-1:0] s_evt_data_corr,
    input wire [            NUM_PORTS-1:0] s_evt_data_uncorr,
    input wire [            NUM_PORTS-1:0] s_evt_discard,
    input wire [NUM_PORTS*`MCQ_DISC_W-1:0] s_evt_discard_reason,
    input wire [            NUM_PORTS-1:0] s_evt_out_poisoned,
    input wire [ `MCQ_INJECT_TARGET_W-1:0] cfg_inject_target,
    input wire [            NUM_PORTS-1:0] s_inject_done,
    input wire [            NUM_PORTS-1:0] s_evt_congested,
    input wire [            NUM_PORTS-1:0] congested_reg,
    input wire                             request_read,
    input wire                             sel_port,
    input wire [      `MCQ_APB_ADDR_W-9:0] read_port,
    input wire [                      7:0] field_offset
);

  localparam REASONS = 5;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Gather the output discards by reason
  logic [REASONS-1:0] reason_seen;
  integer port;

  always_comb begin
    reason_seen = '0;
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      if (s_evt_discard[port]) begin
        reason_seen = reason_seen |
            (REASONS'(1) << s_evt_discard_reason[port*`MCQ_DISC_W+:`MCQ_DISC_W]);
      end
    end
  end

  // Input drops by reason
  c_drop_protocol :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_protocol);

  c_drop_disabled :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_disabled);

  c_drop_marked :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_marked);

  c_drop_link_loss :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_link_loss);

  c_drop_length :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_length);

  c_drop_credit_viol :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_credit_viol);

  // Output discards by reason
  c_discard_marked :
  cover property (@(posedge clk) disable iff (rst || !armed) reason_seen[`MCQ_DISC_MARKED]);

  c_discard_errored :
  cover property (@(posedge clk) disable iff (rst || !armed) reason_seen[`MCQ_DISC_ERRORED]);

  c_discard_disabled :
  cover property (@(posedge clk) disable iff (rst || !armed) reason_seen[`MCQ_DISC_DISABLED]);

  c_discard_drain :
  cover property (@(posedge clk) disable iff (rst || !armed) reason_seen[`MCQ_DISC_DRAIN]);

  c_discard_timeout :
  cover property (@(posedge clk) disable iff (rst || !armed) reason_seen[`MCQ_DISC_TIMEOUT]);

  c_out_poisoned :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_out_poisoned);

  // Error injection by target, and the events it raises
  c_inject_data :
  cover property (@(posedge clk) disable iff (rst || !armed)
      |s_inject_done && cfg_inject_target == `MCQ_INJECT_DATA);

  c_inject_side :
  cover property (@(posedge clk) disable iff (rst || !armed)
      |s_inject_done && cfg_inject_target == `MCQ_INJECT_SIDE);

  c_inject_desc :
  cover property (@(posedge clk) disable iff (rst || !armed)
      |s_inject_done && cfg_inject_target == `MCQ_INJECT_DESC);

  c_ecc_data_corrected :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_data_corr);

  c_ecc_data_uncorrected :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_data_uncorr);

  c_ecc_desc_corrected :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_desc_corr);

  c_ecc_desc_uncorrected :
  cover property (@(posedge clk) disable iff (rst || !armed) |s_evt_desc_uncorr);

  // Marked packets on every column at once
  c_congested_all :
  cover property (@(posedge clk) disable iff (rst || !armed) &s_evt_congested);

  // A marked packet counted in the cycle its counter is read
  localparam [15:0] CONGESTED_OFFSET = `MCQ_REG_STAT_OUT_CONGESTED;

  logic   congested_read;
  integer column;

  always_comb begin
    congested_read = 1'b0;
    for (column = 0; column < NUM_PORTS; column = column + 1) begin
      if (read_port == column[`MCQ_APB_ADDR_W-9:0] && congested_reg[column]) begin
        congested_read = request_read && sel_port && field_offset == CONGESTED_OFFSET[7:0];
      end
    end
  end

  c_congested_read :
  cover property (@(posedge clk) disable iff (rst || !armed) congested_read);

endmodule

bind mcq_stats mcq_stats_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_stats_cover (
    .clk                 (clk),
    .rst                 (rst),
    .s_evt_protocol      (s_evt_protocol),
    .s_evt_disabled      (s_evt_disabled),
    .s_evt_marked        (s_evt_marked),
    .s_evt_link_loss     (s_evt_link_loss),
    .s_evt_length        (s_evt_length),
    .s_evt_credit_viol   (s_evt_credit_viol),
    .s_evt_desc_corr     (s_evt_desc_corr),
    .s_evt_desc_uncorr   (s_evt_desc_uncorr),
    .s_evt_data_corr     (s_evt_data_corr),
    .s_evt_data_uncorr   (s_evt_data_uncorr),
    .s_evt_discard       (s_evt_discard),
    .s_evt_discard_reason(s_evt_discard_reason),
    .s_evt_out_poisoned  (s_evt_out_poisoned),
    .cfg_inject_target   (cfg_inject_target),
    .s_inject_done       (s_inject_done),
    .s_evt_congested     (s_evt_congested),
    .congested_reg       (congested_reg),
    .request_read        (request_read),
    .sel_port            (sel_port),
    .read_port           (read_port),
    .field_offset        (field_offset)
);
