// Output scheduler command stage checker

`include "mcq_defs.vh"

module mcq_osched_cmd_check #(
    parameter NUM_PORTS = 32
) (
    input wire                          clk,
    input wire                          rst,
    input wire [  `MCQ_EG_CREDIT_W-1:0] credit_reg,
    input wire [3*`MCQ_EG_CREDIT_W-1:0] lane_credit_reg,
    input wire                          s_gang_leader,
    input wire                          read_fire,
    input wire                          cur_valid_reg,
    input wire                          cur_complete_reg,
    input wire                          cur_close,
    input wire [      `MCQ_WORDS_W-1:0] cur_close_words,
    input wire [      `MCQ_WORDS_W-1:0] cur_index_reg,
    input wire                          start,
    input wire                          s_discard_valid,
    input wire                          m_slot_idle,
    input wire [         NUM_PORTS-1:0] cur_sel_reg,
    input wire [      `MCQ_WORDS_W-1:0] cur_words_reg
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  localparam [`MCQ_EG_CREDIT_W-1:0] CREDIT_MAX = `MCQ_EG_FIFO_DEPTH;

  // Egress credit stays in range
  a_credit_max :
  assert property (@(posedge clk) disable iff (rst || !armed) credit_reg <= CREDIT_MAX);

  a_credit_used :
  assert property (@(posedge clk) disable iff (rst || !armed) read_fire |-> credit_reg != '0);

  // A beat of an output gang takes a credit of every lane
  generate
    for (genvar lane = 0; lane < 3; lane++) begin : g_lane
      wire [`MCQ_EG_CREDIT_W-1:0] lane_credit;

      assign lane_credit = lane_credit_reg[lane*`MCQ_EG_CREDIT_W+:`MCQ_EG_CREDIT_W];

      a_lane_credit_max :
      assert property (@(posedge clk) disable iff (rst || !armed) lane_credit <= CREDIT_MAX);

      a_lane_credit_used :
      assert property (@(posedge clk) disable iff (rst || !armed) read_fire |-> lane_credit != '0);

      a_lane_credit_idle :
      assert property (@(posedge clk) disable iff (rst || !armed)
          !s_gang_leader |=> lane_credit == CREDIT_MAX);
    end
  endgenerate

  // A packet that ends short ends after the words already read
  a_close_ahead :
  assert property (@(posedge clk) disable iff (rst || !armed)
      cur_valid_reg && !cur_complete_reg && cur_close |-> cur_close_words > cur_index_reg);

  // A side discard takes an idle slot only
  a_discard_idle :
  assert property (@(posedge clk) disable iff (rst || !armed) s_discard_valid |-> m_slot_idle);

  a_start_busy :
  assert property (@(posedge clk) disable iff (rst || !armed) start |-> !m_slot_idle);

  // The packet in progress names one row and stays inside its length
  a_cur_sel :
  assert property (@(posedge clk) disable iff (rst || !armed) cur_valid_reg |-> $onehot(
      cur_sel_reg
  ));

  a_cur_index :
  assert property (@(posedge clk) disable iff (rst || !armed)
      cur_valid_reg |-> cur_index_reg != '0 && cur_words_reg != '0 &&
      cur_words_reg <= `MCQ_MAX_WORDS && (!cur_complete_reg || cur_index_reg < cur_words_reg));

  c_credit_empty :
  cover property (@(posedge clk) disable iff (rst || !armed) credit_reg == '0);

endmodule

bind mcq_osched_cmd mcq_osched_cmd_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_osched_cmd_check (
    .clk             (clk),
    .rst             (rst),
    .credit_reg      (credit_reg),
    .lane_credit_reg (lane_credit_reg),
    .s_gang_leader   (s_gang_leader),
    .read_fire       (read_fire),
    .cur_valid_reg   (cur_valid_reg),
    .cur_complete_reg(cur_complete_reg),
    .cur_close       (cur_close),
    .cur_close_words (cur_close_words),
    .cur_index_reg   (cur_index_reg),
    .start           (start),
    .s_discard_valid (s_discard_valid),
    .m_slot_idle     (m_slot_idle),
    .cur_sel_reg     (cur_sel_reg),
    .cur_words_reg   (cur_words_reg)
);
