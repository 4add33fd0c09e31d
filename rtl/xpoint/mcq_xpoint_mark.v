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
    input  wire [               `MCQ_CLASS_W-1:0] cmd_class,
    input  wire                                   decide,
    output wire                                   marked
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam THR_W = `MCQ_MARK_THR_W;
  localparam PRODUCT_W = THR_W + USED_W;
  localparam SIXTEENTH = 4;
  localparam LIMIT_W = PRODUCT_W - SIXTEENTH;
  localparam [PRODUCT_W-1:0] ROUND_UP = (1 << SIXTEENTH) - 1;

  reg  [CLASSES*LIMIT_W-1:0] limit_reg;
  reg                        write_seen_reg;
  reg  [        CLASS_W-1:0] write_class_reg;
  wire                       write_here;
  wire [        LIMIT_W-1:0] limit;
  wire [          LIMIT_W:0] need;
  wire [         USED_W-1:0] used;
  reg                        marked_reg;

  genvar class_index;

  // Keep one limit per class in whole words
  // 16 H >= T Z holds exactly when H reaches T Z / 16 rounded up, so the
  // compare needs no low bits. The limits follow the settings in every
  // cycle, which change only at a commit or a row apply, so the command's
  // class only selects a register. A disabled column loads all ones, which no
  // 8-bit count reaches, because the limit is one bit wider.
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_limit
      wire [THR_W-1:0] threshold = cfg_threshold[class_index*THR_W+:THR_W];
      wire [USED_W-1:0] size = class_size[class_index*USED_W+:USED_W];
      reg [PRODUCT_W-1:0] product;
      wire [PRODUCT_W-1:0] rounded;

      integer bit_index;

      // Multiply by shifted adds
      always @(*) begin
        product = {PRODUCT_W{1'b0}};
        for (bit_index = 0; bit_index < THR_W; bit_index = bit_index + 1) begin
          if (threshold[bit_index]) begin
            product = product + ({{THR_W{1'b0}}, size} << bit_index);
          end
        end
      end

      assign rounded = product + ROUND_UP;

      always @(posedge clk) begin
        if (rst) begin
          limit_reg[class_index*LIMIT_W+:LIMIT_W] <= {LIMIT_W{1'b1}};
        end else begin
          limit_reg[class_index*LIMIT_W+:LIMIT_W] <= cfg_enable ? rounded[PRODUCT_W-1:SIXTEENTH] :
              {LIMIT_W{1'b1}};
        end
      end

      // The low bits of the rounded product are not needed
      wire [SIXTEENTH-1:0] unused_rounded;

      assign unused_rounded = rounded[SIXTEENTH-1:0];
    end
  endgenerate

  // Remember a word written as the command arrives
  // H counts the words written before the command arrives, less the words
  // of every earlier command. The count that the compare sees one cycle
  // later is exactly that, plus a word of the class written in the arrival
  // cycle, so such a word raises the need by one.
  always @(posedge clk) begin
    if (rst) begin
      write_seen_reg  <= 1'b0;
      write_class_reg <= {CLASS_W{1'b0}};
    end else begin
      write_seen_reg  <= write_valid;
      write_class_reg <= write_class;
    end
  end

  assign write_here = write_seen_reg && write_class_reg == cmd_class;

  // Compare with the count as the read command is applied
  assign limit = limit_reg[cmd_class*LIMIT_W+:LIMIT_W];
  assign need = {1'b0, limit} + {{LIMIT_W{1'b0}}, write_here};
  assign used = class_used[cmd_class*USED_W+:USED_W];

  always @(posedge clk) begin
    if (rst) begin
      marked_reg <= 1'b0;
    end else begin
      marked_reg <= decide && {{(LIMIT_W + 1 - USED_W) {1'b0}}, used} >= need;
    end
  end

  assign marked = marked_reg;

endmodule
