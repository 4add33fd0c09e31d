// Column read and egress port

`include "mcq_defs.vh"

module mcq_colread #(
    parameter NUM_PORTS = 32
) (
    input  wire                            core_clk,
    input  wire                            core_rst,
    input  wire [NUM_PORTS*`MCQ_RAM_W-1:0] s_rd_data,
    input  wire [           NUM_PORTS-1:0] s_rd_valid,
    input  wire                            s_meta_valid,
    input  wire                            s_meta_first,
    input  wire                            s_meta_last,
    input  wire                            s_meta_drop,
    input  wire                            s_meta_filler,
    input  wire [   $clog2(NUM_PORTS)-1:0] s_meta_row,
    input  wire [        `MCQ_CLASS_W-1:0] s_meta_class,
    input  wire                            s_meta_pad,
    input  wire                            cfg_gang,
    input  wire [                     1:0] cfg_lane,
    input  wire                            cfg_stamp_source,
    output wire                            m_gang_poison,
    input  wire [                     2:0] s_gang_poison,
    output wire [                     1:0] m_eg_credit_return,
    output wire                            m_evt_data_corr,
    output wire                            m_evt_data_uncorr,
    output wire                            m_evt_packet_out,
    output wire [        `MCQ_CLASS_W-1:0] m_evt_out_class,
    output wire [          `MCQ_LEN_W-1:0] m_evt_out_bytes,
    output wire                            m_evt_out_poisoned,
    output wire                            m_evt_res_valid,
    output wire [        `MCQ_STAMP_W-1:0] m_evt_res_time,
    output wire                            m_evt_congested,
    output wire                            m_age_tick,
    input  wire                            link_clk,
    input  wire                            link_rst,
    input  wire                            link_core_rst,
    output wire [         `MCQ_WORD_W-1:0] m_axis_tdata,
    output wire                            m_axis_tvalid,
    input  wire                            m_axis_tready,
    output wire                            m_axis_tlast,
    output wire                            m_axis_tuser
);

  localparam N = NUM_PORTS;
  localparam RAM_W = `MCQ_RAM_W;
  localparam WORD_W = `MCQ_WORD_W;
  localparam LANES = `MCQ_LANES;
  localparam LANE_W = `MCQ_LANE_W;
  localparam LANE_CODE_W = `MCQ_LANE_CODE_W;
  localparam CODE_W = `MCQ_CODE_W;
  localparam ADDR_W = `MCQ_EG_FIFO_ADDR_W;
  localparam COUNT_W = ADDR_W + 1;
  localparam RETURN_W = 2;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam LEN_W = `MCQ_LEN_W;
  localparam STAMP_W = `MCQ_STAMP_W;
  localparam TIME_W = `MCQ_TIME_W;
  localparam ROW_W = $clog2(NUM_PORTS);
  localparam SOURCE_W = `MCQ_HDR_SOURCE_W;
  localparam META_W = 6 + CLASS_W + ROW_W;
  localparam TREE_RADIX = 4;
  localparam LEVEL1 = (N + TREE_RADIX - 1) / TREE_RADIX;
  localparam LEVEL2 = (LEVEL1 + TREE_RADIX - 1) / TREE_RADIX;

  // Egress entry fields
  localparam ENTRY_W = WORD_W + 3;
  localparam ENTRY_FIRST = WORD_W;
  localparam ENTRY_LAST = WORD_W + 1;
  localparam ENTRY_ERROR = WORD_W + 2;
  localparam [COUNT_W-1:0] START_WORDS = 2;

  // Residence is taken at the read command, this many cycles before the
  // word leaves the read tree
  localparam [TIME_W-1:0] READ_DELAY = `MCQ_XP_RD_LAT + `MCQ_TREE_STAGES;

  // Read valids and the FIFO full flag are read by the bound checker only.
  wire unused_checked;

  // Decide the source stamp with the header word's read command
  // Only a port column or lane 0 of an output gang reads a header word.
  wire meta_source_stamp;

  assign meta_source_stamp = cfg_stamp_source && s_meta_first && !(cfg_gang && cfg_lane != 2'd0);

  // Align metadata with the read data
  wire              meta_rd_valid;
  wire [META_W-1:0] meta_rd_data;

  mcq_pipe #(
      .WIDTH (META_W),
      .STAGES(`MCQ_XP_RD_LAT)
  ) u_meta_rd (
      .clk(core_clk),
      .rst(core_rst),
      .s_valid(s_meta_valid),
      .s_data({
        meta_source_stamp,
        s_meta_row,
        s_meta_pad,
        s_meta_class,
        s_meta_filler,
        s_meta_drop,
        s_meta_last,
        s_meta_first
      }),
      .m_valid(meta_rd_valid),
      .m_data(meta_rd_data)
  );

  // Carry metadata alongside the read tree
  wire              meta_tree_valid;
  wire [META_W-1:0] meta_tree_data;

  mcq_pipe #(
      .WIDTH (META_W),
      .STAGES(`MCQ_TREE_STAGES)
  ) u_meta_tree (
      .clk    (core_clk),
      .rst    (core_rst),
      .s_valid(meta_rd_valid),
      .s_data (meta_rd_data),
      .m_valid(meta_tree_valid),
      .m_data (meta_tree_data)
  );

  // Read tree, 4:1 per stage
  // Crosspoints drive zero when not read, so each stage is a plain OR.
  reg     [LEVEL1*RAM_W-1:0] level1_next;
  reg     [LEVEL1*RAM_W-1:0] level1_reg;
  reg     [LEVEL2*RAM_W-1:0] level2_next;
  reg     [LEVEL2*RAM_W-1:0] level2_reg;
  reg     [       RAM_W-1:0] level3_next;
  reg     [       RAM_W-1:0] level3_reg;

  integer                    row_index;
  integer                    group_index;
  integer                    pair_index;

  always @(*) begin
    row_index   = 0;
    level1_next = {(LEVEL1 * RAM_W) {1'b0}};
    for (row_index = 0; row_index < N; row_index = row_index + 1) begin
      level1_next[(row_index/TREE_RADIX)*RAM_W+:RAM_W] = level1_next[(row_index/TREE_RADIX)*RAM_W+:RAM_W] |
          s_rd_data[row_index*RAM_W+:RAM_W];
    end
  end

  always @(*) begin
    group_index = 0;
    level2_next = {(LEVEL2 * RAM_W) {1'b0}};
    for (group_index = 0; group_index < LEVEL1; group_index = group_index + 1) begin
      level2_next[(group_index/TREE_RADIX)*RAM_W+:RAM_W] = level2_next[(group_index/TREE_RADIX)*RAM_W+:RAM_W] |
          level1_reg[group_index*RAM_W+:RAM_W];
    end
  end

  always @(*) begin
    pair_index  = 0;
    level3_next = {RAM_W{1'b0}};
    for (pair_index = 0; pair_index < LEVEL2; pair_index = pair_index + 1) begin
      level3_next = level3_next | level2_reg[pair_index*RAM_W+:RAM_W];
    end
  end

  always @(posedge core_clk) begin
    level1_reg <= level1_next;
    level2_reg <= level2_next;
    level3_reg <= level3_next;
  end

  // Decode the four lanes
  wire [WORD_W-1:0] decoded;
  wire [ LANES-1:0] lane_corrected;
  wire [ LANES-1:0] lane_uncorrectable;
  wire              side_error;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      mcq_secded_dec u_dec (
          .code         (level3_reg[lane*LANE_CODE_W+:LANE_CODE_W]),
          .data         (decoded[lane*LANE_W+:LANE_W]),
          .corrected    (lane_corrected[lane]),
          .uncorrectable(lane_uncorrectable[lane])
      );
    end
  endgenerate

  assign side_error = level3_reg[CODE_W+`MCQ_SIDE_ERROR];

  // Check the side bits against their parity
  wire side_parity_bad;

  assign side_parity_bad = ^level3_reg[CODE_W+:`MCQ_SIDE_PARITY+1];

  // Mark the packet on its last word
  wire               tree_first;
  wire               tree_last;
  wire               tree_drop;
  wire               tree_filler;
  wire [CLASS_W-1:0] tree_class;
  wire               tree_pad;
  wire [  ROW_W-1:0] tree_row;
  wire               tree_source_stamp;
  wire               word_uncorrectable;
  wire               word_corrected;
  wire               poison;
  reg                poison_reg;

  assign tree_first = meta_tree_data[0];
  assign tree_last = meta_tree_data[1];
  assign tree_drop = meta_tree_data[2];
  assign tree_filler = meta_tree_data[3];
  assign tree_class = meta_tree_data[4+:CLASS_W];
  assign tree_pad = meta_tree_data[4+CLASS_W];
  assign tree_row = meta_tree_data[5+CLASS_W+:ROW_W];
  assign tree_source_stamp = meta_tree_data[5+CLASS_W+ROW_W];
  assign word_uncorrectable = lane_uncorrectable != {LANES{1'b0}} || side_parity_bad;
  assign word_corrected = lane_corrected != {LANES{1'b0}} && !word_uncorrectable;
  assign poison = (poison_reg && !tree_first) || word_uncorrectable;

  always @(posedge core_clk) begin
    if (core_rst) begin
      poison_reg <= 1'b0;
    end else if (meta_tree_valid) begin
      poison_reg <= poison && !tree_last;
    end
  end

  // Keep the header length of the packet being written
  wire [LEN_W-1:0] tree_bytes;
  reg  [LEN_W-1:0] bytes_reg;

  assign tree_bytes = tree_first ? decoded[`MCQ_HDR_LEN_LSB+:LEN_W] : bytes_reg;

  always @(posedge core_clk) begin
    if (meta_tree_valid && tree_first) begin
      bytes_reg <= tree_bytes;
    end
  end

  // Count core cycles on the time base of the ingress stamp
  // Every ingress counter starts at zero with the core reset and advances
  // every cycle, so this copy always holds the same value.
  reg [TIME_W-1:0] now_reg;
  reg              age_bit_reg;
  reg              age_tick_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      now_reg      <= {TIME_W{1'b0}};
      age_bit_reg  <= 1'b0;
      age_tick_reg <= 1'b0;
    end else begin
      now_reg      <= now_reg + 1'b1;
      age_bit_reg  <= now_reg[`MCQ_AGE_BIT];
      age_tick_reg <= now_reg[`MCQ_AGE_BIT] != age_bit_reg;
    end
  end

  // Saturate the residence of a first word
  // The crosspoint marks a packet aged once it has been held across two age
  // ticks, which every packet older than 2^23 cycles has been. The 24-bit
  // difference of every other packet is exact, so a stamp that has wrapped
  // never reads as a small residence.
  wire [ TIME_W-1:0] tree_stamp;
  wire               tree_aged;
  wire               tree_stamped;
  wire [ TIME_W-1:0] residence;
  wire               residence_long;
  wire [STAMP_W-1:0] residence_saturated;

  assign tree_stamp = level3_reg[CODE_W+`MCQ_SIDE_STAMP_LSB+:TIME_W];
  assign tree_aged = level3_reg[CODE_W+`MCQ_SIDE_AGED];
  assign tree_stamped = level3_reg[CODE_W+`MCQ_SIDE_STAMPED];
  assign residence = now_reg - tree_stamp - READ_DELAY;
  assign residence_long = residence[TIME_W-1:STAMP_W] != {(TIME_W - STAMP_W) {1'b0}};
  assign residence_saturated = tree_aged || residence_long ? `MCQ_RES_SATURATED :
      residence[STAMP_W-1:0];

  // Write the switch fields of a stamped or marked header
  // The read row goes into the source field and the residence into its own
  // field. The congestion mark is ORed into the sender's bit. Only a port or
  // lane 0 of an output gang reads a header word.
  wire                member;
  wire                tree_header;
  wire                tree_marked;
  wire                residence_stamp;
  wire                header_marked;
  reg  [SOURCE_W-1:0] source;
  reg  [  WORD_W-1:0] entry_data;

  assign member = cfg_gang && cfg_lane != 2'd0;
  assign tree_header = tree_first && !member;
  assign tree_marked = level3_reg[CODE_W+`MCQ_SIDE_CONGESTED];
  assign residence_stamp = tree_header && tree_stamped;
  assign header_marked = tree_header && tree_marked;

  always @(*) begin
    source            = {SOURCE_W{1'b0}};
    source[ROW_W-1:0] = tree_row;
    entry_data        = decoded;
    if (tree_source_stamp) begin
      entry_data[`MCQ_HDR_SOURCE_LSB+:SOURCE_W] = source;
    end
    if (residence_stamp) begin
      entry_data[`MCQ_HDR_RES_LSB+:`MCQ_HDR_RES_W] = residence_saturated;
    end
    if (header_marked) begin
      entry_data[`MCQ_HDR_MARK_BIT] = 1'b1;
    end
  end

  // Write the egress entry
  // Words of a packet finished under the stuck-egress rule are dropped. A
  // filler entry carries no read and ends that packet at the port. A pad
  // word of an output gang is read and checked like any word, and leaves
  // with zero data.
  wire               tree_write;
  wire               tree_end;
  reg                write_reg;
  reg  [ENTRY_W-1:0] entry_reg;
  reg                evt_corr_reg;
  reg                evt_uncorr_reg;
  reg                evt_packet_reg;
  reg  [CLASS_W-1:0] evt_class_reg;
  reg  [  LEN_W-1:0] evt_bytes_reg;
  reg                evt_poisoned_reg;
  reg                evt_res_valid_reg;
  reg  [STAMP_W-1:0] evt_res_time_reg;
  reg                evt_congested_reg;

  assign tree_write = meta_tree_valid && !tree_drop;
  assign tree_end   = tree_last && (poison || side_error);

  always @(posedge core_clk) begin
    if (core_rst) begin
      write_reg         <= 1'b0;
      evt_corr_reg      <= 1'b0;
      evt_uncorr_reg    <= 1'b0;
      evt_packet_reg    <= 1'b0;
      evt_res_valid_reg <= 1'b0;
      evt_congested_reg <= 1'b0;
    end else begin
      write_reg         <= tree_write;
      evt_corr_reg      <= meta_tree_valid && !tree_filler && word_corrected;
      evt_uncorr_reg    <= meta_tree_valid && !tree_filler && word_uncorrectable;
      evt_packet_reg    <= tree_write && !tree_filler && tree_last && !member;
      evt_res_valid_reg <= meta_tree_valid && tree_header;
      evt_congested_reg <= meta_tree_valid && header_marked;
    end
  end

  always @(posedge core_clk) begin
    if (tree_filler) begin
      entry_reg <= {1'b1, 1'b1, 1'b0, {WORD_W{1'b0}}};
    end else if (tree_pad) begin
      entry_reg <= {tree_end, tree_last, tree_first, {WORD_W{1'b0}}};
    end else begin
      entry_reg <= {tree_end, tree_last, tree_first, entry_data};
    end
    evt_class_reg    <= tree_class;
    evt_bytes_reg    <= tree_bytes;
    evt_poisoned_reg <= tree_end;
    evt_res_time_reg <= residence_saturated;
  end

  // Exchange the packet poison with the other lanes of an output gang
  // The last words of a beat leave the four read trees in the same cycle, so
  // each lane's registered poison meets the others' while its last entry is
  // waiting to be written.
  reg                lane_poison_reg;
  wire               others_poison;
  wire [ENTRY_W-1:0] fifo_wr_data;

  assign others_poison = cfg_gang && s_gang_poison != 3'd0;
  assign fifo_wr_data = {
    entry_reg[ENTRY_ERROR] || (others_poison && entry_reg[ENTRY_LAST]), entry_reg[ENTRY_LAST:0]
  };

  always @(posedge core_clk) begin
    if (core_rst) begin
      lane_poison_reg <= 1'b0;
    end else begin
      lane_poison_reg <= meta_tree_valid && tree_end;
    end
  end

  // Hold the leader's packet event one cycle for the combined poison
  reg               gang_packet_reg;
  reg [CLASS_W-1:0] gang_class_reg;
  reg [  LEN_W-1:0] gang_bytes_reg;
  reg               gang_poisoned_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      gang_packet_reg <= 1'b0;
    end else begin
      gang_packet_reg <= cfg_gang && evt_packet_reg;
    end
  end

  always @(posedge core_clk) begin
    gang_class_reg    <= evt_class_reg;
    gang_bytes_reg    <= evt_bytes_reg;
    gang_poisoned_reg <= evt_poisoned_reg || others_poison;
  end

  // Egress FIFO
  // The scheduler holds one credit per entry, so the write side never
  // checks for room.
  wire               fifo_full;
  wire [COUNT_W-1:0] fifo_wr_count;
  wire               fifo_rd_en;
  wire [ENTRY_W-1:0] fifo_rd_data;
  wire               fifo_empty;
  wire [COUNT_W-1:0] fifo_rd_count;

  mcq_async_fifo #(
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .wr_clk  (core_clk),
      .wr_rst  (core_rst),
      .wr_en   (write_reg),
      .wr_data (fifo_wr_data),
      .wr_full (fifo_full),
      .wr_count(fifo_wr_count),
      .rd_clk  (link_clk),
      .rd_rst  (link_core_rst),
      .rd_en   (fifo_rd_en),
      .rd_data (fifo_rd_data),
      .rd_empty(fifo_empty),
      .rd_count(fifo_rd_count)
  );

  // Return credits as the synchronized read pointer advances
  // The write-side count drops by the entries freed since the last cycle,
  // net of the word written in that cycle.
  reg  [ COUNT_W-1:0] count_prev_reg;
  reg                 write_prev_reg;
  reg  [RETURN_W-1:0] return_reg;
  wire [   COUNT_W:0] freed;

  assign freed = {1'b0, count_prev_reg} + {{COUNT_W{1'b0}}, write_prev_reg} - {1'b0, fifo_wr_count};

  always @(posedge core_clk) begin
    if (core_rst) begin
      count_prev_reg <= {COUNT_W{1'b0}};
      write_prev_reg <= 1'b0;
      return_reg     <= {RETURN_W{1'b0}};
    end else begin
      count_prev_reg <= fifo_wr_count;
      write_prev_reg <= write_reg;
      return_reg     <= freed[RETURN_W-1:0];
    end
  end

  assign unused_checked = &{1'b0, s_rd_valid, fifo_full, freed[COUNT_W:RETURN_W]};

  assign m_eg_credit_return = return_reg;
  assign m_evt_data_corr = evt_corr_reg;
  assign m_evt_data_uncorr = evt_uncorr_reg;
  assign m_gang_poison = lane_poison_reg;
  assign m_evt_packet_out = cfg_gang ? gang_packet_reg : evt_packet_reg;
  assign m_evt_out_class = cfg_gang ? gang_class_reg : evt_class_reg;
  assign m_evt_out_bytes = cfg_gang ? gang_bytes_reg : evt_bytes_reg;
  assign m_evt_out_poisoned = cfg_gang ? gang_poisoned_reg : evt_poisoned_reg;
  assign m_evt_res_valid = evt_res_valid_reg;
  assign m_evt_res_time = evt_res_time_reg;
  assign m_evt_congested = evt_congested_reg;
  assign m_age_tick = age_tick_reg;

  // Link-side framing
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SEND = 2'd1;
  localparam [1:0] STATE_DISCARD = 2'd2;

  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  reg               out_valid_reg;
  reg               out_valid_next;
  reg  [WORD_W-1:0] out_data_reg;
  reg  [WORD_W-1:0] out_data_next;
  reg               out_last_reg;
  reg               out_last_next;
  reg               out_user_reg;
  reg               out_user_next;
  reg               out_first_reg;
  reg               out_first_next;
  reg               pop;

  wire              out_shown;
  wire              out_moved;
  wire              out_free;
  wire              keep_first;
  reg               port_inside;
  wire              head_first;
  wire              head_last;
  wire              head_error;
  wire              head_startable;

  // Offer the port register
  // The register is hidden while the link reset is in effect, so a first
  // word that has not moved can be kept through the reset and offered after
  // it. A port that has sent only part of a packet drops the rest instead.
  assign out_shown  = out_valid_reg && !link_rst;
  assign out_moved  = out_shown && m_axis_tready;
  assign out_free   = !out_valid_reg || out_moved;
  assign keep_first = out_valid_reg && out_first_reg && !link_core_rst;

  // Find whether the port is inside a packet after this cycle
  // A word held in the port register has not moved, so a held first word
  // leaves the port outside its packet and a held last word leaves it inside.
  always @(*) begin
    if (out_moved) begin
      port_inside = !out_last_reg;
    end else if (state_reg == STATE_SEND) begin
      port_inside = !(out_valid_reg && out_first_reg);
    end else begin
      port_inside = out_valid_reg && out_last_reg && !out_first_reg;
    end
  end

  assign head_first     = fifo_rd_data[ENTRY_FIRST];
  assign head_last      = fifo_rd_data[ENTRY_LAST];
  assign head_error     = fifo_rd_data[ENTRY_ERROR];
  assign head_startable = !fifo_empty && head_first && (head_last || fifo_rd_count >= START_WORDS);

  always @(*) begin
    state_next     = state_reg;
    out_valid_next = out_valid_reg && !out_moved;
    out_data_next  = out_data_reg;
    out_last_next  = out_last_reg;
    out_user_next  = out_user_reg;
    out_first_next = out_first_reg;
    pop            = 1'b0;

    if (link_rst) begin
      if (!keep_first) begin
        state_next     = STATE_DISCARD;
        out_valid_next = 1'b0;
      end
    end else if (link_core_rst) begin
      // End a started packet with an errored filler word
      // The FIFO is being cleared, so the rest of the packet is lost. The
      // filler replaces a word held in the port register, because it must be
      // the next word the port sends.
      out_valid_next = port_inside;
      out_data_next  = {WORD_W{1'b0}};
      out_last_next  = 1'b1;
      out_user_next  = 1'b1;
      out_first_next = 1'b0;
      state_next     = STATE_DISCARD;
    end else begin
      case (state_reg)
        STATE_SEND: begin
          if (out_free && !fifo_empty) begin
            pop            = 1'b1;
            out_valid_next = 1'b1;
            out_data_next  = fifo_rd_data[WORD_W-1:0];
            out_last_next  = head_last;
            out_user_next  = head_last && head_error;
            out_first_next = 1'b0;
            if (head_last) begin
              state_next = STATE_IDLE;
            end
          end
        end

        STATE_IDLE: begin
          if (!fifo_empty && !head_first) begin
            state_next = STATE_DISCARD;
          end else if (out_free && head_startable) begin
            pop            = 1'b1;
            out_valid_next = 1'b1;
            out_data_next  = fifo_rd_data[WORD_W-1:0];
            out_last_next  = head_last;
            out_user_next  = head_last && head_error;
            out_first_next = 1'b1;
            if (!head_last) begin
              state_next = STATE_SEND;
            end
          end
        end

        default: begin
          // Drop the rest of a packet cut by a link reset
          if (!fifo_empty) begin
            if (head_first) begin
              state_next = STATE_IDLE;
            end else begin
              pop = 1'b1;
            end
          end
        end
      endcase
    end
  end

  always @(posedge link_clk) begin
    if (link_rst && !keep_first) begin
      state_reg     <= STATE_DISCARD;
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_user_reg  <= 1'b0;
      out_first_reg <= 1'b0;
    end else begin
      state_reg     <= state_next;
      out_valid_reg <= out_valid_next;
      out_last_reg  <= out_last_next;
      out_user_reg  <= out_user_next;
      out_first_reg <= out_first_next;
    end
  end

  always @(posedge link_clk) begin
    out_data_reg <= out_data_next;
  end

  assign fifo_rd_en    = pop;
  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tvalid = out_shown;
  assign m_axis_tlast  = out_last_reg;
  assign m_axis_tuser  = out_user_reg;

endmodule
