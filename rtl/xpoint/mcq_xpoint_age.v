// Crosspoint head age

`include "mcq_defs.vh"

module mcq_xpoint_age (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    input  wire                      s_hol_tick,
    input  wire [`MCQ_TIMEOUT_W-1:0] cfg_hol_timeout,
    input  wire                      head_complete,
    input  wire                      push_here,
    input  wire [    `MCQ_TAG_W-1:0] push_tag,
    input  wire                      command_here,
    input  wire                      end_here,
    output wire                      request,
    output wire [    `MCQ_TAG_W-1:0] head_tag,
    output wire                      pushed_none
);

  localparam TAG_W = `MCQ_TAG_W;
  localparam TIMEOUT_W = `MCQ_TIMEOUT_W;
  localparam DEPTH = `MCQ_WIN_DEPTH;
  localparam INDEX_W = `MCQ_WIN_ADDR_W;
  localparam COUNT_W = `MCQ_WIN_CREDIT_W;

  reg [DEPTH*TAG_W-1:0] tags_reg;
  reg [    INDEX_W-1:0] wr_index_reg;
  reg [    INDEX_W-1:0] rd_index_reg;
  reg [    COUNT_W-1:0] count_reg;
  reg [  TIMEOUT_W-1:0] age_reg;
  reg                   commanded_reg;
  reg [  TIMEOUT_W-1:0] age_next;
  reg                   expired_reg;

  // Keep the tags of pushed packets in push order
  // A class has at most one window of pushes outstanding, so the queue never
  // holds more than MCQ_WIN_DEPTH tags and its front is the head packet.
  always @(posedge clk) begin
    if (rst || clear) begin
      tags_reg     <= {(DEPTH * TAG_W) {1'b0}};
      wr_index_reg <= {INDEX_W{1'b0}};
      rd_index_reg <= {INDEX_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
    end else begin
      if (push_here) begin
        tags_reg[wr_index_reg*TAG_W+:TAG_W] <= push_tag;
        wr_index_reg                        <= wr_index_reg + 1'b1;
      end
      if (end_here) begin
        rd_index_reg <= rd_index_reg + 1'b1;
      end
      if (push_here && !end_here) begin
        count_reg <= count_reg + 1'b1;
      end else if (end_here && !push_here) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Count ticks while the complete head waits for its first command
  always @* begin
    age_next = age_reg;
    if (end_here || command_here || commanded_reg || !head_complete) begin
      age_next = {TIMEOUT_W{1'b0}};
    end else if (s_hol_tick && age_reg != {TIMEOUT_W{1'b1}}) begin
      age_next = age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      age_reg       <= {TIMEOUT_W{1'b0}};
      commanded_reg <= 1'b0;
    end else begin
      age_reg       <= age_next;
      commanded_reg <= !end_here && (commanded_reg || command_here);
    end
  end

  // Flag the age at the limit
  // The flag is compared with the next age, so it rises in the cycle the age
  // reaches the limit. The limit is the one of the cycle before, which keeps
  // the column's copy of the limit off the path into the scheduler's class
  // pick. A new limit therefore counts one core cycle later.
  always @(posedge clk) begin
    if (rst || clear) begin
      expired_reg <= 1'b0;
    end else begin
      expired_reg <= cfg_hol_timeout != {TIMEOUT_W{1'b0}} && age_next >= cfg_hol_timeout;
    end
  end

  // Request a timeout once the age reaches the limit
  // The request waits for the head to be pushed, because the scheduler can
  // only discard a packet that it holds.
  assign request     = expired_reg && count_reg != {COUNT_W{1'b0}};
  assign head_tag    = tags_reg[rd_index_reg*TAG_W+:TAG_W];
  assign pushed_none = count_reg == {COUNT_W{1'b0}};

endmodule
