// Crosspoint descriptor push

`include "mcq_defs.vh"

module mcq_xpoint_push (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   clear,
    input  wire                                   cfg_ct_enable,
    input  wire [        `MCQ_COL_MODE_THR_W-1:0] cfg_ct_threshold,
    input  wire                                   cfg_leader,
    input  wire                                   cfg_store_forward,
    input  wire                                   cfg_beats,
    input  wire [               `MCQ_CLASSES-1:0] class_credit_ok,
    input  wire [               `MCQ_CLASSES-1:0] class_unpushed,
    input  wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] class_push_addr,
    input  wire                                   open_valid,
    input  wire [               `MCQ_CLASS_W-1:0] open_class,
    input  wire [                 `MCQ_TAG_W-1:0] open_tag,
    input  wire [               `MCQ_WORDS_W-1:0] open_words,
    input  wire [               `MCQ_WORDS_W-1:0] open_declared_words,
    input  wire [               `MCQ_UNITS_W-1:0] open_units,
    input  wire                                   open_mark,
    input  wire                                   open_pushed,
    input  wire [     `MCQ_DESC_W+`MCQ_TAG_W-1:0] desc_rd_data,
    output wire [               `MCQ_CLASSES-1:0] push_take,
    output wire [               `MCQ_CLASSES-1:0] push_complete,
    output wire                                   push_open,
    output wire                                   desc_rd_en,
    output wire [             `MCQ_XP_ADDR_W-1:0] desc_rd_addr,
    output wire                                   m_push_valid,
    output wire [               `MCQ_CLASS_W-1:0] m_push_class,
    output wire [                 `MCQ_TAG_W-1:0] m_push_tag,
    output wire [               `MCQ_WORDS_W-1:0] m_push_words,
    output wire [               `MCQ_UNITS_W-1:0] m_push_units,
    output wire                                   m_push_mark,
    output wire                                   m_push_errored,
    output wire                                   m_push_complete,
    output wire                                   m_evt_desc_corr,
    output wire                                   m_evt_desc_uncorr,
    output wire                                   stopped
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam ADDR_W = `MCQ_XP_ADDR_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam UNIT_SHIFT = UNITS_W - WORDS_W;
  localparam DESC_DATA_W = `MCQ_DESC_DATA_W + TAG_W;
  localparam DESC_TAG_LSB = `MCQ_DESC_W;
  localparam [WORDS_W-1:0] BEAT_ROUND = 3;

  reg     [         CLASSES-1:0] grant;
  reg     [         CLASS_W-1:0] grant_class;
  wire                           ct_ready;
  wire    [         CLASSES-1:0] ct_class;
  wire    [         CLASSES-1:0] eligible;
  wire                           grant_any;

  reg                            stage_valid_reg;
  reg                            stage_complete_reg;
  reg     [         CLASS_W-1:0] stage_class_reg;
  reg     [           TAG_W-1:0] stage_tag_reg;
  reg     [         WORDS_W-1:0] stage_words_reg;
  reg     [         UNITS_W-1:0] stage_units_reg;

  wire    [`MCQ_LANE_CODE_W-1:0] desc_code;
  wire    [     `MCQ_LANE_W-1:0] desc_data;
  wire                           desc_corrected;
  wire                           desc_uncorrectable;
  wire                           desc_check;
  wire                           desc_bad;
  wire                           desc_fixed;
  wire    [         UNITS_W-1:0] desc_units;
  wire    [         WORDS_W-1:0] desc_words;
  wire    [         WORDS_W-1:0] desc_push_words;
  wire    [           TAG_W-1:0] desc_tag;
  wire                           desc_mark;
  wire                           desc_errored;

  reg                            stopped_reg;
  reg                            push_valid_reg;
  reg     [         CLASS_W-1:0] push_class_reg;
  reg     [           TAG_W-1:0] push_tag_reg;
  reg     [         WORDS_W-1:0] push_words_reg;
  reg     [         UNITS_W-1:0] push_units_reg;
  reg                            push_mark_reg;
  reg                            push_errored_reg;
  reg                            push_complete_reg;
  reg                            evt_corr_reg;
  reg                            evt_uncorr_reg;

  integer                        class_index;

  // Find an open packet ready for cut-through
  // It must be the oldest unpushed packet of its class, so no complete
  // packet of that class may be waiting.
  assign ct_ready = cfg_ct_enable && !cfg_store_forward && open_valid && !open_pushed &&
      !open_mark && open_words >= cfg_ct_threshold;

  genvar class_bit;

  generate
    for (class_bit = 0; class_bit < CLASSES; class_bit = class_bit + 1) begin : g_eligible
      assign ct_class[class_bit] = ct_ready && open_class == class_bit &&
          !class_unpushed[class_bit];
      assign eligible[class_bit] = cfg_leader && !stopped_reg && class_credit_ok[class_bit] &&
          (class_unpushed[class_bit] || ct_class[class_bit]);
    end
  endgenerate

  // Pick the lowest class
  always @(*) begin
    grant       = {CLASSES{1'b0}};
    grant_class = {CLASS_W{1'b0}};
    for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
      if (eligible[class_index]) begin
        grant              = {CLASSES{1'b0}};
        grant[class_index] = 1'b1;
        grant_class        = class_index[CLASS_W-1:0];
      end
    end
  end

  assign grant_any     = |grant;
  assign push_take     = grant;
  assign push_complete = grant & class_unpushed;
  assign push_open     = |(grant & ct_class);

  // Read the head descriptor of the granted class
  assign desc_rd_en    = |push_complete;
  assign desc_rd_addr  = class_push_addr[grant_class*ADDR_W+:ADDR_W];

  // Stage the pick while the descriptor is read
  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg    <= 1'b0;
      stage_complete_reg <= 1'b0;
      stage_class_reg    <= {CLASS_W{1'b0}};
      stage_tag_reg      <= {TAG_W{1'b0}};
      stage_words_reg    <= {WORDS_W{1'b0}};
      stage_units_reg    <= {UNITS_W{1'b0}};
    end else begin
      stage_valid_reg    <= grant_any;
      stage_complete_reg <= desc_rd_en;
      stage_class_reg    <= grant_class;
      stage_tag_reg      <= open_tag;
      stage_words_reg    <= open_declared_words;
      stage_units_reg    <= open_units;
    end
  end

  // Decode the descriptor
  assign desc_code = {
    desc_rd_data[`MCQ_DESC_DATA_W+:`MCQ_CHECK_W],
    {(`MCQ_LANE_W - DESC_DATA_W) {1'b0}},
    desc_rd_data[DESC_TAG_LSB+:TAG_W],
    desc_rd_data[`MCQ_DESC_DATA_W-1:0]
  };

  mcq_secded_dec u_desc_dec (
      .code         (desc_code),
      .data         (desc_data),
      .corrected    (desc_corrected),
      .uncorrectable(desc_uncorrectable)
  );

  // Classify the descriptor error
  // A correction that lands on one of the padding bits cannot come from a
  // single flip in the stored bits, so it counts as uncorrectable.
  assign desc_check = stage_valid_reg && stage_complete_reg && !stopped_reg;
  assign desc_bad = desc_uncorrectable || (desc_corrected && |desc_data[`MCQ_LANE_W-1:DESC_DATA_W]);
  assign desc_fixed = desc_corrected && !desc_bad;

  assign desc_units = desc_data[`MCQ_DESC_UNITS_LSB+:UNITS_W];
  assign desc_tag = desc_data[`MCQ_DESC_DATA_W+:TAG_W];
  assign desc_mark = desc_data[`MCQ_DESC_ERROR] || desc_data[`MCQ_DESC_MARK];
  assign desc_errored = desc_data[`MCQ_DESC_ERROR] && !desc_data[`MCQ_DESC_MARK];
  assign desc_words = desc_units[UNITS_W-1:UNIT_SHIFT] +
      {{(WORDS_W - 1) {1'b0}}, |desc_units[UNIT_SHIFT-1:0]};

  // Count a gang column's packet in beats of four words
  assign desc_push_words = cfg_beats ? (desc_words + BEAT_ROUND) >> 2 : desc_words;

  // Register the push
  // Push fields load only with a staged pick, so an idle descriptor RAM
  // output never reaches them.
  always @(posedge clk) begin
    if (rst) begin
      stopped_reg       <= 1'b0;
      push_valid_reg    <= 1'b0;
      push_class_reg    <= {CLASS_W{1'b0}};
      push_complete_reg <= 1'b0;
      push_tag_reg      <= {TAG_W{1'b0}};
      push_words_reg    <= {WORDS_W{1'b0}};
      push_units_reg    <= {UNITS_W{1'b0}};
      push_mark_reg     <= 1'b0;
      push_errored_reg  <= 1'b0;
      evt_corr_reg      <= 1'b0;
      evt_uncorr_reg    <= 1'b0;
    end else begin
      stopped_reg    <= !clear && (stopped_reg || (desc_check && desc_bad));
      push_valid_reg <= stage_valid_reg && !stopped_reg && !(desc_check && desc_bad);
      evt_corr_reg   <= desc_check && desc_fixed;
      evt_uncorr_reg <= desc_check && desc_bad;
      if (stage_valid_reg) begin
        push_class_reg    <= stage_class_reg;
        push_complete_reg <= stage_complete_reg;
        if (stage_complete_reg) begin
          push_tag_reg <= desc_tag;
          push_words_reg <= desc_push_words;
          push_units_reg <= desc_units;
          push_mark_reg <= desc_mark;
          push_errored_reg <= desc_errored;
        end else begin
          push_tag_reg <= stage_tag_reg;
          push_words_reg <= stage_words_reg;
          push_units_reg <= stage_units_reg;
          push_mark_reg <= 1'b0;
          push_errored_reg <= 1'b0;
        end
      end
    end
  end

  // Outputs
  assign m_push_valid      = push_valid_reg;
  assign m_push_class      = push_class_reg;
  assign m_push_tag        = push_tag_reg;
  assign m_push_words      = push_words_reg;
  assign m_push_units      = push_units_reg;
  assign m_push_mark       = push_mark_reg;
  assign m_push_errored    = push_errored_reg;
  assign m_push_complete   = push_complete_reg;
  assign m_evt_desc_corr   = evt_corr_reg;
  assign m_evt_desc_uncorr = evt_uncorr_reg;
  assign stopped           = stopped_reg;

endmodule
