// Crosspoint cover points

`include "mcq_defs.vh"

module mcq_xpoint_cover (
    input wire                                   clk,
    input wire                                   rst,
    input wire [                `MCQ_MODE_W-1:0] cfg_mode,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_free,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_used,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_size,
    input wire [               `MCQ_CLASS_W-1:0] cmd_class_reg,
    input wire [               `MCQ_CLASS_W-1:0] s_cmd_class,
    input wire                                   free_apply,
    input wire [               `MCQ_WORDS_W-1:0] free_words,
    input wire                                   mark_decide,
    input wire                                   slice_mode,
    input wire                                   cfg_mark_enable,
    input wire [           `MCQ_MARK_THRS_W-1:0] cfg_mark_threshold
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam USED_W = `MCQ_XP_USED_W;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Flag each class in use with less room than a maximum packet
  // Classes outside the row mode have no region, so their zero free space
  // is left out.
  wire [CLASSES-1:0] class_full;

  genvar class_index;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      assign class_full[class_index] = class_free[class_index*USED_W+:USED_W] < `MCQ_MAX_WORDS;
    end
  endgenerate

  wire [CLASSES-1:0] class_in_mode = cfg_mode == `MCQ_MODE_FOUR ? 4'b1111 :
      cfg_mode == `MCQ_MODE_TWO ? 4'b0011 : 4'b0001;

  c_xpoint_full :
  cover property (@(posedge clk) disable iff (rst || !armed) (class_full & class_in_mode) != '0);

  // Follow the congestion decision of each first word
  // H, k and Z are taken as the command arrives, H less the free applied in
  // that cycle, and the decision is made when the command is applied.
  localparam THR_W = `MCQ_MARK_THR_W;

  wire [USED_W-1:0] arrive_used = class_used[s_cmd_class*USED_W+:USED_W];
  wire [USED_W-1:0] arrive_freed =
      free_apply && cmd_class_reg == s_cmd_class ? USED_W'(free_words) : '0;
  wire [THR_W-1:0] arrive_k = cfg_mark_threshold[s_cmd_class*THR_W+:THR_W];
  wire [USED_W-1:0] arrive_z = class_size[s_cmd_class*USED_W+:USED_W];

  logic mark_enable_reg;
  logic [THR_W-1:0] mark_k;
  logic [USED_W-1:0] mark_h;
  logic [31:0] mark_limit;

  always_ff @(posedge clk) begin
    mark_enable_reg <= cfg_mark_enable;
    mark_k          <= arrive_k;
    mark_h          <= arrive_used - arrive_freed;
    mark_limit      <= int'(arrive_k) * int'(arrive_z);
  end

  wire mark_judged = mark_decide && mark_enable_reg;
  wire mark_set = mark_judged && 16 * int'(mark_h) >= mark_limit;

  c_mark_packet :
  cover property (@(posedge clk) disable iff (rst || !armed) mark_set);

  // Marked with 16 H exactly at k Z, above a threshold of 0
  c_mark_exact :
  cover property (@(posedge clk) disable iff (rst || !armed)
      mark_judged && mark_k != '0 && 16 * int'(mark_h) == mark_limit);

  // Not marked with one word less than the least count that marks
  c_mark_one_below :
  cover property (@(posedge clk) disable iff (rst || !armed)
      mark_judged && 16 * int'(mark_h) < mark_limit && 16 * (int'(mark_h) + 1) >= mark_limit);

  // Marked by the leader of a set
  c_mark_gang :
  cover property (@(posedge clk) disable iff (rst || !armed) mark_set && slice_mode);

endmodule

bind mcq_xpoint mcq_xpoint_cover u_mcq_xpoint_cover (
    .clk               (clk),
    .rst               (rst),
    .cfg_mode          (cfg_mode),
    .class_free        (class_free),
    .class_used        (class_used),
    .class_size        (class_size),
    .cmd_class_reg     (cmd_class_reg),
    .s_cmd_class       (s_cmd_class),
    .free_apply        (free_apply),
    .free_words        (free_words),
    .mark_decide       (first_read),
    .slice_mode        (slice_mode),
    .cfg_mark_enable   (cfg_mark_enable),
    .cfg_mark_threshold(cfg_mark_threshold)
);
