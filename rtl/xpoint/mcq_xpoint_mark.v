// Crosspoint congestion mark

`include "mcq_defs.vh"

module mcq_xpoint_mark (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   cfg_enable,
    input  wire [           `MCQ_MARK_THRS_W-1:0] cfg_threshold,
    input  wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_size,
    input  wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_used,
    input  wire                                   write_valid,
    input  wire [               `MCQ_CLASS_W-1:0] write_class,
    input  wire [               `MCQ_CLASS_W-1:0] s_cmd_class,
    input  wire [               `MCQ_CLASS_W-1:0] cmd_class,
    input  wire                                   decide,
    output wire                                   marked
);

  localparam USED_W = `MCQ_XP_USED_W;
  localparam THR_W = `MCQ_MARK_THR_W;
  localparam PRODUCT_W = THR_W + USED_W;
  localparam SIXTEENTH = 4;
  localparam LIMIT_W = PRODUCT_W - SIXTEENTH;
  localparam [PRODUCT_W-1:0] ROUND_UP = (1 << SIXTEENTH) - 1;
  localparam [PRODUCT_W-1:0] ONE_WORD = 1 << SIXTEENTH;

  wire    [    THR_W-1:0] threshold;
  wire    [   USED_W-1:0] size;
  reg     [PRODUCT_W-1:0] product;
  wire                    write_here;
  wire    [PRODUCT_W-1:0] rounded;
  wire    [  LIMIT_W-1:0] limit_next;
  reg     [  LIMIT_W-1:0] limit_reg;
  wire    [   USED_W-1:0] used;
  reg                     marked_reg;

  integer                 bit_index;

  // Select the threshold and region of the command's class
  assign threshold = cfg_threshold[s_cmd_class*THR_W+:THR_W];
  assign size = class_size[s_cmd_class*USED_W+:USED_W];

  // Multiply by shifted adds
  always @(*) begin
    product = {PRODUCT_W{1'b0}};
    for (bit_index = 0; bit_index < THR_W; bit_index = bit_index + 1) begin
      if (threshold[bit_index]) begin
        product = product + ({{THR_W{1'b0}}, size} << bit_index);
      end
    end
  end

  // Allow for a word written as the command arrives
  // H counts the words written before the command arrives, less the words
  // of every earlier command. The count that the compare sees one cycle
  // later is exactly that, plus a word of the class written in the arrival
  // cycle, so the limit is raised by one word for such a write.
  assign write_here = write_valid && write_class == s_cmd_class;

  // Keep the limit in whole words
  // 16 H >= k Z holds exactly when H reaches k Z / 16 rounded up, so the
  // compare needs no low bits. A disabled column loads all ones, which no
  // 8-bit count reaches, because the limit is one bit wider.
  assign rounded = product + ROUND_UP + (write_here ? ONE_WORD : {PRODUCT_W{1'b0}});
  assign limit_next = cfg_enable ? rounded[PRODUCT_W-1:SIXTEENTH] : {LIMIT_W{1'b1}};

  // Compare with the count as the read command is applied
  assign used = class_used[cmd_class*USED_W+:USED_W];

  always @(posedge clk) begin
    if (rst) begin
      limit_reg  <= {LIMIT_W{1'b1}};
      marked_reg <= 1'b0;
    end else begin
      limit_reg  <= limit_next;
      marked_reg <= decide && {{(LIMIT_W - USED_W) {1'b0}}, used} >= limit_reg;
    end
  end

  // The low bits of the rounded product are not needed
  wire [SIXTEENTH-1:0] unused_rounded;

  assign unused_rounded = rounded[SIXTEENTH-1:0];
  assign marked = marked_reg;

endmodule
