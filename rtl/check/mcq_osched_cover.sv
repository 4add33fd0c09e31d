// Output scheduler cover points

`include "mcq_defs.vh"

module mcq_osched_cover (
    input wire                   clk,
    input wire                   rst,
    input wire                   cfg_ct_enable,
    input wire                   cfg_out_enable,
    input wire                   credit_ok,
    input wire                   stuck_reg,
    input wire                   filler_fire,
    input wire                   start,
    input wire                   cand_discard,
    input wire                   cand_complete,
    input wire                   cand_close,
    input wire                   cur_valid_reg,
    input wire                   side_fire,
    input wire [`MCQ_DISC_W-1:0] side_reason,
    input wire                   next_side_fire,
    input wire [`MCQ_DISC_W-1:0] next_side_reason,
    input wire                   cur_fire,
    input wire                   cur_set_reg,
    input wire                   cur_last,
    input wire                   lanes_ok,
    input wire                   share_ok,
    input wire                   gang_leader,
    input wire                   early_store_forward,
    input wire [            3:0] cmd_lane_pad,
    input wire                   cmd_row_gang,
    input wire                   cmd_discard_set
);

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Started reads, before and after the last word is written
  wire start_read = start && !cand_discard;
  wire start_open = start_read && !cand_complete && !cand_close;

  c_cut_through_start :
  cover property (@(posedge clk) disable iff (rst || !armed) start_open && cfg_ct_enable);

  c_store_forward_start :
  cover property (@(posedge clk) disable iff (rst || !armed) start_read && !cfg_ct_enable);

  // Mode changes with a packet in progress
  c_ct_on_under_load :
  cover property (@(posedge clk) disable iff (rst || !armed) $rose(cfg_ct_enable) && cur_valid_reg);

  c_ct_off_under_load :
  cover property (@(posedge clk) disable iff (rst || !armed) $fell(cfg_ct_enable) && cur_valid_reg);

  // Egress credit and the stuck output
  c_egress_credit_zero :
  cover property (@(posedge clk) disable iff (rst || !armed) !credit_ok && cur_valid_reg);

  c_egress_stuck :
  cover property (@(posedge clk) disable iff (rst || !armed) $rose(stuck_reg) && !cfg_out_enable);

  c_stuck_filler :
  cover property (@(posedge clk) disable iff (rst || !armed) filler_fire);

  // Timeout discards from the window head and from a next register
  c_timeout_window_head :
  cover property (@(posedge clk) disable iff (rst || !armed)
      side_fire && side_reason == `MCQ_DISC_TIMEOUT);

  c_timeout_next_register :
  cover property (@(posedge clk) disable iff (rst || !armed)
      next_side_fire && next_side_reason == `MCQ_DISC_TIMEOUT);

  // Input-gang sets in a port column
  c_gang_set_read :
  cover property (@(posedge clk) disable iff (rst || !armed) cur_fire && cur_set_reg && !cur_last);

  c_gang_set_last :
  cover property (@(posedge clk) disable iff (rst || !armed) cur_fire && cur_set_reg && cur_last);

  c_gang_set_discard :
  cover property (@(posedge clk) disable iff (rst || !armed) cmd_discard_set);

  // Output gang beats, lane credit, pads and store-and-forward
  c_gang_share_wait :
  cover property (@(posedge clk) disable iff (rst || !armed) gang_leader && lanes_ok && !share_ok);

  c_gang_lane_only :
  cover property (@(posedge clk) disable iff (rst || !armed) gang_leader && !credit_ok && lanes_ok);

  c_gang_pad_one :
  cover property (@(posedge clk) disable iff (rst || !armed) cmd_lane_pad == 4'b1000);

  c_gang_pad_three :
  cover property (@(posedge clk) disable iff (rst || !armed) cmd_lane_pad == 4'b1110);

  c_gang_input_row :
  cover property (@(posedge clk) disable iff (rst || !armed) gang_leader && cmd_row_gang);

  c_gang_store_forward :
  cover property (@(posedge clk) disable iff (rst || !armed) early_store_forward);

  // Check that a gang never finds its egress stuck
  // A packet of an output gang starts only with credit for its whole share on
  // every lane, so it never waits for credit once it has started.
  a_gang_never_stuck :
  assert property (@(posedge clk) disable iff (rst || !armed) !(gang_leader && $rose(stuck_reg)));

endmodule

// Bind at the scheduler top, which sees the mode and the stages below it
bind mcq_osched mcq_osched_cover u_mcq_osched_cover (
    .clk                (clk),
    .rst                (rst),
    .cfg_ct_enable      (cfg_ct_enable),
    .cfg_out_enable     (cfg_out_enable),
    .credit_ok          (u_cmd.credit_ok),
    .stuck_reg          (u_cmd.stuck_reg),
    .filler_fire        (u_cmd.filler_fire),
    .start              (u_cmd.start),
    .cand_discard       (u_cmd.cand_discard),
    .cand_complete      (u_cmd.cand_complete),
    .cand_close         (u_cmd.cand_close),
    .cur_valid_reg      (u_cmd.cur_valid_reg),
    .side_fire          (u_side.side_fire),
    .side_reason        (u_side.side_reason_code),
    .next_side_fire     (u_side.next_side_fire),
    .next_side_reason   (u_side.next_side_reason),
    .cur_fire           (u_cmd.cur_fire),
    .cur_set_reg        (u_cmd.cur_set_reg),
    .cur_last           (u_cmd.cur_last),
    .lanes_ok           (u_cmd.lanes_ok),
    .share_ok           (u_cmd.share_ok),
    .gang_leader        (gang_leader_reg),
    .early_store_forward((s_push_valid & ~s_push_complete & store_forward_reg) != '0),
    .cmd_lane_pad       (m_cmd_lane_pad),
    .cmd_row_gang       (m_cmd_row_gang),
    .cmd_discard_set    (m_cmd_op == `MCQ_OP_DISCARD && $countones(m_cmd_free_sel) == 4)
);
