// Crosspoint class state

`include "mcq_defs.vh"

module mcq_xpoint_class (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [   `MCQ_XP_ADDR_W-1:0] cfg_base,
    input  wire [   `MCQ_XP_USED_W-1:0] cfg_size,
    input  wire                         clear,
    input  wire                         word_write,
    input  wire                         desc_write,
    input  wire                         open_here,
    input  wire                         push_take,
    input  wire                         push_complete,
    input  wire                         free_apply,
    input  wire [     `MCQ_WORDS_W-1:0] free_words,
    input  wire                         end_apply,
    output wire [   `MCQ_XP_ADDR_W-1:0] wr_addr,
    output wire [   `MCQ_XP_ADDR_W-1:0] rd_addr,
    output wire [   `MCQ_XP_ADDR_W-1:0] desc_wr_addr,
    output wire [   `MCQ_XP_ADDR_W-1:0] push_addr,
    output wire [   `MCQ_XP_USED_W-1:0] used,
    output wire [   `MCQ_XP_USED_W-1:0] free,
    output wire                         unpushed,
    output wire [`MCQ_WIN_CREDIT_W-1:0] credit
);

  localparam ADDR_W = `MCQ_XP_ADDR_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam CREDIT_W = `MCQ_WIN_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_RESET = `MCQ_WIN_DEPTH;

  reg  [  USED_W-1:0] region_end_reg;
  reg  [  ADDR_W-1:0] wr_ptr_reg;
  reg  [  ADDR_W-1:0] wr_ptr_next;
  reg  [  ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W-1:0] rd_ptr_next;
  reg  [  ADDR_W-1:0] desc_wr_ptr_reg;
  reg  [  ADDR_W-1:0] desc_wr_ptr_next;
  reg  [  ADDR_W-1:0] push_ptr_reg;
  reg  [  ADDR_W-1:0] push_ptr_next;
  reg  [  USED_W-1:0] used_reg;
  reg  [  USED_W-1:0] used_next;
  reg  [  USED_W-1:0] unpushed_reg;
  reg  [  USED_W-1:0] unpushed_next;
  reg  [CREDIT_W-1:0] credit_reg;
  reg  [CREDIT_W-1:0] credit_next;
  wire                idle;
  wire [  USED_W-1:0] free_step;

  // Step a pointer forward inside the circular region
  function automatic [ADDR_W-1:0] advance;
    input [ADDR_W-1:0] pointer;
    input [`MCQ_WORDS_W-1:0] step;
    input [USED_W-1:0] region_end;
    input [USED_W-1:0] size;
    reg [USED_W-1:0] sum;
    begin
      sum = {1'b0, pointer} + {{(USED_W - `MCQ_WORDS_W) {1'b0}}, step};
      if (sum >= region_end) begin
        sum = sum - size;
      end
      advance = sum[ADDR_W-1:0];
    end
  endfunction

  // Register the region end
  // It loads from the configuration on every cycle, reset included, so the
  // pointers follow a new region one cycle after it is applied.
  always @(posedge clk) begin
    region_end_reg <= {1'b0, cfg_base} + cfg_size;
  end

  // Return idle pointers to the base
  // Every pointer returns to the region base while the class holds nothing,
  // so a repartitioned region starts clean without a reset.
  assign idle = used_reg == {USED_W{1'b0}} && unpushed_reg == {USED_W{1'b0}} && !open_here;

  assign free_step = free_apply ? {{(USED_W - `MCQ_WORDS_W) {1'b0}}, free_words} : {USED_W{1'b0}};

  // Next pointers
  always @(*) begin
    wr_ptr_next      = wr_ptr_reg;
    rd_ptr_next      = rd_ptr_reg;
    desc_wr_ptr_next = desc_wr_ptr_reg;
    push_ptr_next    = push_ptr_reg;

    if (idle && !word_write) begin
      wr_ptr_next      = cfg_base;
      rd_ptr_next      = cfg_base;
      desc_wr_ptr_next = cfg_base;
      push_ptr_next    = cfg_base;
    end else begin
      if (word_write) begin
        wr_ptr_next = advance(wr_ptr_reg, 1, region_end_reg, cfg_size);
      end
      if (free_apply) begin
        rd_ptr_next = advance(rd_ptr_reg, free_words, region_end_reg, cfg_size);
      end
      if (desc_write) begin
        desc_wr_ptr_next = advance(desc_wr_ptr_reg, 1, region_end_reg, cfg_size);
      end
      if (push_complete) begin
        push_ptr_next = advance(push_ptr_reg, 1, region_end_reg, cfg_size);
      end
    end
  end

  // Next counts
  always @(*) begin
    used_next     = used_reg - free_step;
    unpushed_next = unpushed_reg;
    credit_next   = credit_reg;
    if (word_write) begin
      used_next = used_next + 1'b1;
    end
    if (desc_write && !push_complete) begin
      unpushed_next = unpushed_reg + 1'b1;
    end else if (push_complete && !desc_write) begin
      unpushed_next = unpushed_reg - 1'b1;
    end
    if (end_apply && !push_take) begin
      credit_next = credit_reg + 1'b1;
    end else if (push_take && !end_apply) begin
      credit_next = credit_reg - 1'b1;
    end
  end

  // State registers
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg      <= cfg_base;
      rd_ptr_reg      <= cfg_base;
      desc_wr_ptr_reg <= cfg_base;
      push_ptr_reg    <= cfg_base;
      used_reg        <= {USED_W{1'b0}};
      unpushed_reg    <= {USED_W{1'b0}};
      credit_reg      <= CREDIT_RESET;
    end else if (clear) begin
      wr_ptr_reg      <= cfg_base;
      rd_ptr_reg      <= cfg_base;
      desc_wr_ptr_reg <= cfg_base;
      push_ptr_reg    <= cfg_base;
      used_reg        <= {USED_W{1'b0}};
      unpushed_reg    <= {USED_W{1'b0}};
      credit_reg      <= CREDIT_RESET;
    end else begin
      wr_ptr_reg      <= wr_ptr_next;
      rd_ptr_reg      <= rd_ptr_next;
      desc_wr_ptr_reg <= desc_wr_ptr_next;
      push_ptr_reg    <= push_ptr_next;
      used_reg        <= used_next;
      unpushed_reg    <= unpushed_next;
      credit_reg      <= credit_next;
    end
  end

  // Outputs
  assign wr_addr      = wr_ptr_reg;
  assign rd_addr      = rd_ptr_reg;
  assign desc_wr_addr = desc_wr_ptr_reg;
  assign push_addr    = push_ptr_reg;
  assign used         = used_reg;
  assign free         = cfg_size - used_reg;
  assign unpushed     = unpushed_reg != {USED_W{1'b0}};
  assign credit       = credit_reg;

endmodule
