// Ingress cover points

`include "mcq_defs.vh"

module mcq_ingress_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                       core_clk,
    input wire                       core_rst,
    input wire [`MCQ_HDR_MASK_W-1:0] hdr_mask,
    input wire [ `MCQ_HDR_LEN_W-1:0] hdr_len,
    input wire [   `MCQ_CLASS_W-1:0] hdr_class,
    input wire [ `MCQ_HDR_CRC_W-1:0] hdr_crc,
    input wire [    `MCQ_MODE_W-1:0] cfg_mode,
    input wire [      NUM_PORTS-1:0] cfg_out_enable,
    input wire [      NUM_PORTS-1:0] reject_bits,
    input wire [     `MCQ_CRC_W-1:0] crc_calc,
    input wire [     `MCQ_CLASS_W:0] class_count,
    input wire                       start,
    input wire                       start_kept,
    input wire [   `MCQ_CLASS_W-1:0] in_class,
    input wire                       length_error,
    input wire                       evt_plane_reg,
    input wire                       cfg_row_gang,
    input wire [                1:0] cfg_lane,
    input wire                       cfg_stamp_residence,
    input wire                       hdr_stamped_reg,
    input wire                       pkt_stamped_reg,
    input wire                       gang_emit,
    input wire                       gang_first,
    input wire                       gang_last,
    input wire                       gang_stamped,
    input wire                       emit,
    input wire                       emit_last
);

  localparam [`MCQ_HDR_MASK_W-1:0] PORT_BITS = {`MCQ_HDR_MASK_W{1'b1}} >> (`MCQ_HDR_MASK_W - NUM_PORTS);
  localparam RULES = 10;
  localparam RULE_CRC = 0;
  localparam RULE_CLASS = 1;
  localparam RULE_LEN_ZERO = 2;
  localparam RULE_LEN_MAX = 3;
  localparam RULE_MASK_EMPTY = 4;
  localparam RULE_MASK_RANGE = 5;
  localparam RULE_LEN_UNIT = 6;
  localparam RULE_LEN_MIN = 7;
  localparam RULE_OUT_DISABLED = 8;
  localparam RULE_GANG = 9;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );

  // Split the header check into its rules
  wire [RULES-1:0] rule_hit;

  assign rule_hit[RULE_CRC] = crc_calc != hdr_crc;
  assign rule_hit[RULE_CLASS] = {1'b0, hdr_class} >= class_count;
  assign rule_hit[RULE_LEN_ZERO] = hdr_len == '0;
  assign rule_hit[RULE_LEN_MAX] = hdr_len > `MCQ_MAX_BYTES;
  assign rule_hit[RULE_MASK_EMPTY] = hdr_mask == '0;
  assign rule_hit[RULE_MASK_RANGE] = (hdr_mask & ~PORT_BITS) != '0;
  assign rule_hit[RULE_LEN_UNIT] = hdr_len[1:0] != 2'b00;
  assign rule_hit[RULE_LEN_MIN] = hdr_len < `MCQ_MIN_BYTES;
  assign rule_hit[RULE_OUT_DISABLED] = (hdr_mask[NUM_PORTS-1:0] & ~cfg_out_enable) != '0;
  assign rule_hit[RULE_GANG] = (hdr_mask[NUM_PORTS-1:0] & reject_bits) != '0;

  // Line the rules up with the check stage
  logic [RULES-1:0] rule_reg;

  always_ff @(posedge core_clk) begin
    rule_reg <= rule_hit;
  end

  wire [RULES-1:0] first_rule = rule_reg & {RULES{start}};

  // Header rules, each seen on a first word
  c_hdr_crc :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_CRC]);

  c_hdr_class :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_CLASS]);

  c_hdr_len_zero :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_LEN_ZERO]);

  c_hdr_len_max :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_LEN_MAX]);

  c_hdr_mask_empty :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_MASK_EMPTY]);

  c_hdr_mask_range :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_MASK_RANGE]);

  c_hdr_len_unit :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_LEN_UNIT]);

  c_hdr_len_min :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_LEN_MIN]);

  c_hdr_out_disabled :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      first_rule[RULE_OUT_DISABLED]);

  c_hdr_gang :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) first_rule[RULE_GANG]);

  c_hdr_beats :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) length_error);

  // Row modes and the classes in use
  wire kept_one = start_kept && cfg_mode == `MCQ_MODE_ONE;
  wire kept_two = start_kept && cfg_mode == `MCQ_MODE_TWO;
  wire kept_four = start_kept && cfg_mode == `MCQ_MODE_FOUR;

  c_mode_one_class0 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_one && in_class == 0);

  c_mode_two_class0 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_two && in_class == 0);

  c_mode_two_class1 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_two && in_class == 1);

  c_mode_four_class0 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_four && in_class == 0);

  c_mode_four_class1 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_four && in_class == 1);

  c_mode_four_class2 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_four && in_class == 2);

  c_mode_four_class3 :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) kept_four && in_class == 3);

  // A header of another plane dropped and counted
  c_plane_drop :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed) evt_plane_reg);

  // Stamped packets of a port row and of a gang lane
  c_stamped_port :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      start_kept && hdr_stamped_reg);

  c_stamped_gang :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      cfg_row_gang && gang_emit && gang_first && gang_stamped);

  // A packet that ends under an enable other than its own
  // The enable was committed while the packet was open, and the packet
  // kept the decision of its header.
  c_residence_mid_packet_port :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      !cfg_row_gang && emit && emit_last && !start && pkt_stamped_reg != cfg_stamp_residence);

  c_residence_mid_packet_gang :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      cfg_row_gang && cfg_lane == 2'd0 && gang_emit && gang_last && !gang_first
      && gang_stamped != cfg_stamp_residence);

endmodule

bind mcq_ingress_core mcq_ingress_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_ingress_cover (
    .core_clk           (core_clk),
    .core_rst           (core_rst),
    .hdr_mask           (hdr_mask),
    .hdr_len            (hdr_len),
    .hdr_class          (hdr_class),
    .hdr_crc            (hdr_crc),
    .cfg_mode           (cfg_mode),
    .cfg_out_enable     (cfg_out_enable),
    .reject_bits        (reject_bits),
    .crc_calc           (crc_calc),
    .class_count        (class_count),
    .start              (start),
    .start_kept         (start_kept),
    .in_class           (in_class),
    .length_error       (length_error),
    .evt_plane_reg      (evt_plane_reg),
    .cfg_row_gang       (cfg_row_gang),
    .cfg_lane           (cfg_lane),
    .cfg_stamp_residence(cfg_stamp_residence),
    .hdr_stamped_reg    (hdr_stamped_reg),
    .pkt_stamped_reg    (pkt_stamped_reg),
    .gang_emit          (gang_emit),
    .gang_first         (gang_first),
    .gang_last          (gang_last),
    .gang_stamped       (gang_stamped),
    .emit               (emit),
    .emit_last          (emit_last)
);
