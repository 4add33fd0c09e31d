// Output scheduler side discard checker

`include "mcq_defs.vh"

module mcq_osched_side_check #(
    parameter NUM_PORTS = 32
) (
    input wire                                           clk,
    input wire                                           rst,
    input wire                                           next_side_fire,
    input wire [                       `MCQ_CLASSES-1:0] next_side_grant,
    input wire [                       `MCQ_CLASSES-1:0] s_next_timeout_hit,
    input wire                                           side_fire,
    input wire                                           side_ok,
    input wire                                           side_valid_reg,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] side_grant_reg,
    input wire [                          NUM_PORTS-1:0] side_sel_reg,
    input wire [                       `MCQ_CLASS_W-1:0] side_class_reg,
    input wire [                       `MCQ_WORDS_W-1:0] side_words_reg,
    input wire                                           side_mark_reg,
    input wire                                           side_errored_reg,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_valid,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_stored,
    input wire [`MCQ_CLASSES*NUM_PORTS*`MCQ_WORDS_W-1:0] s_head_words,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_mark,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_errored,
    input wire [                       `MCQ_CLASSES-1:0] s_next_valid,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_next_sel,
    input wire                                           s_cur_valid,
    input wire [                       `MCQ_CLASS_W-1:0] s_cur_class,
    input wire [                          NUM_PORTS-1:0] s_cur_sel,
    input wire [                          NUM_PORTS-1:0] s_cmd_sel,
    input wire [                       `MCQ_CLASS_W-1:0] s_cmd_class,
    input wire [                          NUM_PORTS-1:0] s_cmd_prev_sel,
    input wire [                       `MCQ_CLASS_W-1:0] s_cmd_prev_class,
    input wire                                           s_slot_idle,
    input wire [             `MCQ_CLASSES*NUM_PORTS-1:0] side_free
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam WORDS_W = `MCQ_WORDS_W;

  // The registered pick names one head, and only while it is valid
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(
      side_grant_reg
  ) && side_valid_reg == (side_grant_reg != '0));

  // A pick that still applies but finds no slot is kept
  a_pick_kept :
  assert property (@(posedge clk) disable iff (rst || !armed)
      side_ok && !side_fire |=> side_valid_reg && $stable(
      side_grant_reg
  ) && $stable(
      side_words_reg
  ));

  // Discards take idle slots, next registers first
  a_fire_idle :
  assert property (@(posedge clk) disable iff (rst || !armed)
      (side_fire || next_side_fire) |-> s_slot_idle);

  a_fire_alone :
  assert property (@(posedge clk) disable iff (rst || !armed) !(side_fire && next_side_fire));

  a_next_grant :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(next_side_grant));

  // A fired pick is still the complete head it was picked as, and no packet
  // of its crosspoint and class is held, in progress or in flight
  genvar class_index;
  genvar row;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      for (row = 0; row < N; row = row + 1) begin : g_row
        localparam INDEX = class_index * N + row;

        a_fire_head :
        assert property (@(posedge clk) disable iff (rst || !armed)
            side_fire && side_grant_reg[INDEX] |->
            s_head_valid[INDEX] && s_head_stored[INDEX] &&
            side_words_reg == s_head_words[INDEX*WORDS_W+:WORDS_W] &&
            side_mark_reg == s_head_mark[INDEX] && side_errored_reg == s_head_errored[INDEX] &&
            side_sel_reg == (N'(1) << row) && side_class_reg == class_index);

        // A pick that its rules still allow names the complete head it took
        a_pick_head :
        assert property (@(posedge clk) disable iff (rst || !armed)
            side_grant_reg[INDEX] && side_free[INDEX] |->
            s_head_valid[INDEX] && s_head_stored[INDEX] &&
            side_words_reg == s_head_words[INDEX*WORDS_W+:WORDS_W] &&
            side_mark_reg == s_head_mark[INDEX] && side_sel_reg == (N'(1) << row) &&
            side_class_reg == class_index);

        a_fire_order :
        assert property (@(posedge clk) disable iff (rst || !armed)
            side_fire && side_grant_reg[INDEX] |->
            s_next_valid[class_index] && !s_next_sel[INDEX] &&
            !(s_cur_valid && s_cur_class == class_index && s_cur_sel[row]) &&
            !(s_cmd_class == class_index && s_cmd_sel[row]) &&
            !(s_cmd_prev_class == class_index && s_cmd_prev_sel[row]));
      end
    end
  endgenerate

  c_next_timeout :
  cover property (@(posedge clk) disable iff (rst || !armed)
      next_side_fire && (next_side_grant & s_next_timeout_hit) != '0);

  c_side_kept :
  cover property (@(posedge clk) disable iff (rst || !armed) side_ok && !side_fire);

endmodule

bind mcq_osched_side mcq_osched_side_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_osched_side_check (
    .clk               (clk),
    .rst               (rst),
    .next_side_fire    (next_side_fire),
    .next_side_grant   (next_side_grant),
    .s_next_timeout_hit(s_next_timeout_hit),
    .side_fire         (side_fire),
    .side_ok           (side_ok),
    .side_valid_reg    (side_valid_reg),
    .side_grant_reg    (side_grant_reg),
    .side_sel_reg      (side_sel_reg),
    .side_class_reg    (side_class_reg),
    .side_words_reg    (side_words_reg),
    .side_mark_reg     (side_mark_reg),
    .side_errored_reg  (side_errored_reg),
    .s_head_valid      (s_head_valid),
    .s_head_stored     (s_head_stored),
    .s_head_words      (s_head_words),
    .s_head_mark       (s_head_mark),
    .s_head_errored    (s_head_errored),
    .s_next_valid      (s_next_valid),
    .s_next_sel        (s_next_sel),
    .s_cur_valid       (s_cur_valid),
    .s_cur_class       (s_cur_class),
    .s_cur_sel         (s_cur_sel),
    .s_cmd_sel         (s_cmd_sel),
    .s_cmd_class       (s_cmd_class),
    .s_cmd_prev_sel    (s_cmd_prev_sel),
    .s_cmd_prev_class  (s_cmd_prev_class),
    .s_slot_idle       (s_slot_idle),
    .side_free         (side_free)
);
