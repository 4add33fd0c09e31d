// Ingress link side

`include "mcq_defs.vh"

module mcq_ingress_link (
    input  wire                         link_clk,
    input  wire                         link_rst,
    input  wire                         link_core_rst,
    input  wire [      `MCQ_WORD_W-1:0] s_axis_tdata,
    input  wire                         s_axis_tvalid,
    output wire                         s_axis_tready,
    input  wire                         s_axis_tlast,
    input  wire                         s_axis_tuser,
    input  wire                         ctl_hold,
    output wire                         m_fifo_valid,
    output wire [      `MCQ_WORD_W-1:0] m_fifo_data,
    output wire                         m_fifo_last,
    output wire                         m_fifo_user,
    output wire [      `MCQ_KIND_W-1:0] m_fifo_kind,
    input  wire                         m_fifo_full,
    input  wire [`MCQ_IN_FIFO_ADDR_W:0] m_fifo_count
);

  localparam COUNT_W = `MCQ_IN_FIFO_ADDR_W + 1;
  localparam OWED_W = 2;
  localparam [OWED_W-1:0] OWED_MAX = {OWED_W{1'b1}};

  wire                   framing_rst;
  wire                   hold_sync;
  wire                   hold_now;
  wire                   accept;
  wire                   gap;
  wire                   word_push;
  wire                   marker_push;
  wire                   push;
  wire [      COUNT_W:0] count_after;
  wire                   reset_start;
  wire                   marker_first;
  wire [`MCQ_WORD_W-1:0] marker_word;
  wire [     OWED_W-1:0] owed_after;
  wire [     OWED_W-1:0] owed_next;

  reg                    marker_pending_reg;
  reg                    marker_pending_next;
  reg                    marker_reset_reg;
  reg                    marker_reset_next;
  reg                    in_packet_reg;
  reg                    in_packet_next;
  reg                    discard_reg;
  reg                    discard_next;
  reg                    ready_reg;
  wire                   ready_next;
  reg  [     OWED_W-1:0] owed_reg;
  reg                    in_reset_reg;

  // Bring the drain hold into the link clock
  // The synchronizer leaves reset holding, so tready stays low until the
  // core's real hold value has arrived.
  mcq_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_hold_sync (
      .clk(link_clk),
      .rst(framing_rst),
      .d  (ctl_hold),
      .q  (hold_sync)
  );

  // Apply the hold between packets only
  // Words of an open or broken packet still pass up to tlast, so a held port
  // never shows a gap inside a packet.
  assign hold_now      = hold_sync && !in_packet_reg && !discard_reg;

  // Drive tready
  // The reset terms are applied directly as well as through the register so
  // that no word is taken in the first cycle of either reset.
  assign framing_rst   = link_rst || link_core_rst;
  assign s_axis_tready = ready_reg && !framing_rst && !hold_now;
  assign accept        = s_axis_tvalid && s_axis_tready;

  // Detect link loss inside a packet
  assign gap           = in_packet_reg && !s_axis_tvalid;

  // Select the FIFO write
  // A pending marker holds tready low, so it never meets a word. A marker
  // carries its cause in the user bit: high after a reset, low after a gap.
  assign word_push     = accept && !discard_reg;
  assign marker_push   = marker_pending_reg && !m_fifo_full;
  assign push          = word_push || marker_push;

  assign m_fifo_valid  = push;
  assign m_fifo_data   = marker_push ? marker_word : s_axis_tdata;
  assign m_fifo_last   = word_push && s_axis_tlast;
  assign m_fifo_user   = word_push ? s_axis_tuser : marker_reset_reg;
  assign m_fifo_kind   = marker_push ? `MCQ_KIND_TRUNCATE : `MCQ_KIND_WORD;

  // Count the resets still owed a first marker
  // Every reset start owes one marker flagged as its first, and each stays
  // owed until the FIFO has room. A gang lane realigns on these flags only,
  // so a lane whose FIFO was full for part of a reset, or across two resets,
  // still shows each reset once however many markers it pushed.
  assign reset_start   = framing_rst && !in_reset_reg;
  assign marker_first  = owed_reg != {OWED_W{1'b0}};
  assign owed_after    = owed_reg - {{(OWED_W - 1) {1'b0}}, marker_push && marker_first};
  assign owed_next     = (reset_start && owed_after != OWED_MAX) ? owed_after + 1'b1 : owed_after;

  // Flag the first marker of each reset in its data
  assign marker_word   = {{(`MCQ_WORD_W - 1) {1'b0}}, marker_first} << `MCQ_MARKER_FIRST;

  // Track the framing
  always @* begin
    marker_pending_next = (marker_pending_reg && !marker_push) || owed_after != {OWED_W{1'b0}};
    marker_reset_next   = marker_reset_reg;
    in_packet_next      = in_packet_reg;
    discard_next        = discard_reg;

    if (gap) begin
      marker_pending_next = 1'b1;
      marker_reset_next   = 1'b0;
      in_packet_next      = 1'b0;
      discard_next        = 1'b1;
    end else if (word_push) begin
      in_packet_next = !s_axis_tlast;
    end else if (accept && s_axis_tlast) begin
      discard_next = 1'b0;
    end
  end

  // Predict room for the next cycle
  // The read pointer only moves forward, so the count after this cycle's
  // write is an upper bound on next cycle's count.
  assign count_after = {1'b0, m_fifo_count} + {{COUNT_W{1'b0}}, push};
  assign ready_next  = !marker_pending_next && count_after < `MCQ_IN_FIFO_DEPTH;

  always @(posedge link_clk) begin
    if (link_core_rst) begin
      owed_reg <= {{(OWED_W - 1) {1'b0}}, 1'b1};
    end else begin
      owed_reg <= owed_next;
    end

    in_reset_reg <= framing_rst;

    if (framing_rst) begin
      marker_pending_reg <= 1'b1;
      marker_reset_reg   <= 1'b1;
      in_packet_reg      <= 1'b0;
      discard_reg        <= 1'b0;
      ready_reg          <= 1'b0;
    end else begin
      marker_pending_reg <= marker_pending_next;
      marker_reset_reg   <= marker_reset_next;
      in_packet_reg      <= in_packet_next;
      discard_reg        <= discard_next;
      ready_reg          <= ready_next;
    end
  end

endmodule
