// Crosspoint cover points

`include "mcq_defs.vh"

module mcq_xpoint_cover (
    input wire                                   clk,
    input wire                                   rst,
    input wire [                `MCQ_MODE_W-1:0] cfg_mode,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_free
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

  wire [CLASSES-1:0] class_used = cfg_mode == `MCQ_MODE_FOUR ? 4'b1111 :
      cfg_mode == `MCQ_MODE_TWO ? 4'b0011 : 4'b0001;

  c_xpoint_full :
  cover property (@(posedge clk) disable iff (rst || !armed) (class_full & class_used) != '0);

endmodule

bind mcq_xpoint mcq_xpoint_cover u_mcq_xpoint_cover (
    .clk       (clk),
    .rst       (rst),
    .cfg_mode  (cfg_mode),
    .class_free(class_free)
);
