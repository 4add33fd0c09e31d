// Crosspoint checker

`include "mcq_defs.vh"

module mcq_xpoint_check (
    input wire                                      clk,
    input wire                                      rst,
    input wire                                      s_row_valid,
    input wire                                      s_row_sel,
    input wire                                      open_valid_reg,
    input wire                                      read_apply,
    input wire                                      discard_apply,
    input wire                                      dep_valid_reg,
    input wire [                  `MCQ_CLASS_W-1:0] cmd_class_reg,
    input wire [                  `MCQ_WORDS_W-1:0] cmd_words_reg,
    input wire [   `MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_used,
    input wire [`MCQ_CLASSES*`MCQ_WIN_CREDIT_W-1:0] class_credit,
    input wire [                  `MCQ_CLASSES-1:0] push_take,
    input wire                                      word_write,
    input wire [                `MCQ_XP_ADDR_W-1:0] data_wr_addr,
    input wire [                `MCQ_XP_ADDR_W-1:0] data_rd_addr,
    input wire                                      desc_write,
    input wire [                `MCQ_XP_ADDR_W-1:0] desc_wr_addr,
    input wire                                      desc_rd_en,
    input wire [                `MCQ_XP_ADDR_W-1:0] desc_rd_addr,
    input wire                                      m_push_valid,
    input wire [                  `MCQ_CLASS_W-1:0] m_push_class,
    input wire                                      m_rd_valid,
    input wire [                    `MCQ_RAM_W-1:0] m_rd_data,
    input wire                                      push_open,
    input wire                                      m_dep_valid,
    input wire [                  `MCQ_CLASS_W-1:0] m_dep_class,
    input wire                                      s_apply,
    input wire                                      class_clear,
    input wire                                      s_cmd_valid,
    input wire                                      m_empty,
    input wire                                      stop_clear,
    input wire                                      inject_data,
    input wire                                      inject_desc,
    input wire                                      inject_rearm,
    input wire [                  `MCQ_CLASSES-1:0] m_tmo_valid,
    input wire [                `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout,
    input wire                                      slice_mode,
    input wire                                      leader,
    input wire                                      port_to_gang,
    input wire                                      first_take,
    input wire [                               1:0] s_row_beats,
    input wire                                      s_cmd_op,
    input wire                                      s_cmd_last,
    input wire                                      s_cmd_free,
    input wire [                `MCQ_CLASSES*2-1:0] head_reads_reg,
    input wire                                      m_push_complete,
    input wire                                      m_prog_open_valid,
    input wire [                  `MCQ_WORDS_W-1:0] m_prog_done_words,
    input wire                                      m_evt_credit_viol,
    input wire                                      m_evt_desc_corr,
    input wire                                      m_evt_desc_uncorr,
    input wire                                      cmd_first_reg,
    input wire [                  `MCQ_CLASS_W-1:0] s_cmd_class,
    input wire                                      free_apply,
    input wire [                  `MCQ_WORDS_W-1:0] free_words,
    input wire                                      cfg_mark_enable,
    input wire [              `MCQ_MARK_THRS_W-1:0] cfg_mark_threshold,
    input wire [   `MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_size
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );


  localparam CLASSES = `MCQ_CLASSES;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam CREDIT_W = `MCQ_WIN_CREDIT_W;
  localparam COUNT_W = 8;

  wire [USED_W-1:0] cmd_used;

  assign cmd_used = class_used[cmd_class_reg*USED_W+:USED_W];

  // Row protocol, one packet open at a time
  a_first_while_open :
  assert property (@(posedge clk) disable iff (rst || !armed) first_take |-> !open_valid_reg);

  // Reads only reach written words
  a_read_written :
  assert property (@(posedge clk) disable iff (rst || !armed) read_apply |-> cmd_used != '0);

  // Discards free words in order
  a_discard_used :
  assert property (@(posedge clk) disable iff (rst || !armed)
      discard_apply && !slice_mode |->
      cmd_used >= {{(USED_W - `MCQ_WORDS_W) {1'b0}}, cmd_words_reg});

  // No read and write of one address
  a_data_collision :
  assert property (@(posedge clk) disable iff (rst || !armed)
      word_write && read_apply |-> data_wr_addr != data_rd_addr);

  a_desc_collision :
  assert property (@(posedge clk) disable iff (rst || !armed)
      desc_write && desc_rd_en |-> desc_wr_addr != desc_rd_addr);

  // Window credit bounds and outstanding packets per class
  genvar class_index;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      wire [CREDIT_W-1:0] credit;
      wire                push_here;
      wire                dep_here;
      wire                end_here;
      reg  [ COUNT_W-1:0] outstanding_reg;

      assign credit    = class_credit[class_index*CREDIT_W+:CREDIT_W];
      assign push_here = m_push_valid && m_push_class == class_index;
      assign dep_here  = m_dep_valid && m_dep_class == class_index;
      assign end_here  = dep_valid_reg && cmd_class_reg == class_index;

      always @(posedge clk) begin
        if (rst) begin
          outstanding_reg <= '0;
        end else begin
          outstanding_reg <= outstanding_reg + COUNT_W'(push_here) - COUNT_W'(dep_here && leader);
        end
      end

      a_credit_max :
      assert property (@(posedge clk) disable iff (rst || !armed) credit <= `MCQ_WIN_DEPTH);

      a_credit_take :
      assert property (@(posedge clk) disable iff (rst || !armed) push_take[class_index] |-> credit != '0);

      a_credit_return :
      assert property (@(posedge clk) disable iff (rst || !armed)
          end_here && leader && !push_take[class_index] |-> credit < `MCQ_WIN_DEPTH);

      a_dep_after_push :
      assert property (@(posedge clk) disable iff (rst || !armed)
          dep_here && leader |-> outstanding_reg != '0 || push_here);

      // A member keeps its whole window, because it never pushes
      a_member_credit :
      assert property (@(posedge clk) disable iff (rst || !armed)
          !leader |-> credit == `MCQ_WIN_DEPTH);

      // No slice is read past its beats
      a_slice_reads :
      assert property (@(posedge clk) disable iff (rst || !armed)
          slice_mode && read_apply && cmd_class_reg == class_index |->
          head_reads_reg[class_index*2+:2] != 2'd3);

      c_credit_empty :
      cover property (@(posedge clk) disable iff (rst || !armed) credit == '0);
    end
  endgenerate

  // Follow the packets whose first word has been read
  // A read of a class with no packet started is the first word of its head.
  logic [CLASSES-1:0] started_reg;
  logic               first_read_reg;

  always_ff @(posedge clk) begin
    if (rst || class_clear) begin
      started_reg    <= '0;
      first_read_reg <= 1'b0;
    end else begin
      for (int index = 0; index < CLASSES; index++) begin
        if (cmd_class_reg == `MCQ_CLASS_W'(index)) begin
          started_reg[index] <= (started_reg[index] || read_apply) && !dep_valid_reg;
        end
      end
      first_read_reg <= read_apply && !started_reg[cmd_class_reg] && leader;
    end
  end

  wire read_aged = m_rd_data[`MCQ_CODE_W+`MCQ_SIDE_AGED];

  // Only the leader's first word of a packet is marked aged
  a_aged_first :
  assert property (@(posedge clk) disable iff (rst || !armed) read_aged |-> first_read_reg);

  c_aged_read :
  cover property (@(posedge clk) disable iff (rst || !armed) read_aged);

  // Recompute the congestion mark of a first word
  // The settings and H are taken in the cycle in which the command arrives
  // at the crosspoint. H is the count of that cycle less the free applied in
  // it, which belongs to an earlier command. The decision then waits for the
  // command to be applied as a first read on the leader.
  localparam THR_W = `MCQ_MARK_THR_W;

  wire [USED_W-1:0] arrive_used = class_used[s_cmd_class*USED_W+:USED_W];
  wire [USED_W-1:0] arrive_freed =
      free_apply && cmd_class_reg == s_cmd_class ? USED_W'(free_words) : '0;
  wire [THR_W-1:0] arrive_k = cfg_mark_threshold[s_cmd_class*THR_W+:THR_W];
  wire [USED_W-1:0] arrive_z = class_size[s_cmd_class*USED_W+:USED_W];
  wire [USED_W-1:0] arrive_h = arrive_used - arrive_freed;
  wire arrive_rule = cfg_mark_enable && 16 * int'(arrive_h) >= int'(arrive_k) * int'(arrive_z);

  logic mark_rule_reg;
  logic mark_expected_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      mark_rule_reg     <= 1'b0;
      mark_expected_reg <= 1'b0;
    end else begin
      mark_rule_reg     <= arrive_rule;
      mark_expected_reg <= read_apply && cmd_first_reg && leader && mark_rule_reg;
    end
  end

  wire read_marked = m_rd_data[`MCQ_CODE_W+`MCQ_SIDE_CONGESTED];

  a_mark_rule :
  assert property (@(posedge clk) disable iff (rst || !armed) read_marked == mark_expected_reg);

  // A mark only ever rides on the first word of a packet
  a_mark_first :
  assert property (@(posedge clk) disable iff (rst || !armed) read_marked |-> first_read_reg);

  // One push pick per cycle
  a_push_onehot :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(push_take));

  // Read data is zero between reads
  a_rd_data_zero :
  assert property (@(posedge clk) disable iff (rst || !armed) !m_rd_valid |-> m_rd_data == '0);

  // Row apply only on an empty crosspoint with no traffic
  a_apply_empty :
  assert property (@(posedge clk) disable iff (rst || !armed)
      s_apply |-> m_empty && !(s_row_valid && s_row_sel) && !s_cmd_valid && !m_push_valid);

  // Stopped clear with no word, packet or push in flight
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (rst || !armed)
      stop_clear |-> !word_write && !open_valid_reg && !m_push_valid);

  // One corrupted write per arming
  a_inject_once :
  assert property (@(posedge clk) disable iff (rst || !armed)
      inject_data || inject_desc |=> !(inject_data || inject_desc) || inject_rearm);

  c_inject_rearm :
  cover property (@(posedge clk) disable iff (rst || !armed)
      inject_rearm && (inject_data || inject_desc));

  // No timeout request with the timeout off for a cycle
  a_tmo_off :
  assert property (@(posedge clk) disable iff (rst || !armed) $past(
      cfg_hol_timeout
  ) == '0 |-> m_tmo_valid == '0);

  // A port crosspoint ends a packet exactly on a last or discard command
  a_port_free :
  assert property (@(posedge clk) disable iff (rst || !armed)
      !slice_mode |-> s_cmd_free == (s_cmd_valid && (s_cmd_last || s_cmd_op == `MCQ_OP_DISCARD)));

  // A slice discard frees the slice with the same command
  a_slice_discard :
  assert property (@(posedge clk) disable iff (rst || !armed)
      slice_mode && s_cmd_valid && s_cmd_op == `MCQ_OP_DISCARD |-> s_cmd_free);

  // A slice holds one to three beats
  a_slice_beats :
  assert property (@(posedge clk) disable iff (rst || !armed)
      slice_mode && first_take |-> s_row_beats != 2'd0);

  // A member is silent towards the scheduler and the statistics
  // The export pipeline of a former leader empties in two cycles.
  a_member_silent :
  assert property (@(posedge clk) disable iff (rst || !armed) !leader && !$past(
      leader
  ) && !$past(
      leader, 2
  ) |-> !m_push_valid && !desc_rd_en && !m_prog_open_valid && m_prog_done_words == '0 &&
      !m_evt_credit_viol && !m_evt_desc_corr && !m_evt_desc_uncorr && m_tmo_valid == '0);

  // A port sending to a gang is never pushed before it is complete
  a_port_to_gang_whole :
  assert property (@(posedge clk) disable iff (rst || !armed)
      port_to_gang && m_push_valid |-> m_push_complete);

  c_slice_free_pads :
  cover property (@(posedge clk) disable iff (rst || !armed)
      slice_mode && dep_valid_reg && !read_apply && cmd_used != '0);

  c_member_free :
  cover property (@(posedge clk) disable iff (rst || !armed) !leader && dep_valid_reg);

  c_stop_clear :
  cover property (@(posedge clk) disable iff (rst || !armed) stop_clear);

  c_tmo :
  cover property (@(posedge clk) disable iff (rst || !armed) m_tmo_valid != '0);

  c_tmo_classes :
  cover property (@(posedge clk) disable iff (rst || !armed) !$onehot0(m_tmo_valid));

  c_open_push :
  cover property (@(posedge clk) disable iff (rst || !armed) push_open);

  c_desc_push :
  cover property (@(posedge clk) disable iff (rst || !armed) desc_rd_en);

endmodule

bind mcq_xpoint mcq_xpoint_check u_mcq_xpoint_check (
    .clk               (clk),
    .rst               (rst),
    .s_row_valid       (s_row_valid),
    .s_row_sel         (s_row_sel),
    .open_valid_reg    (open_valid_reg),
    .read_apply        (read_apply),
    .discard_apply     (discard_apply),
    .dep_valid_reg     (dep_valid_reg),
    .cmd_class_reg     (cmd_class_reg),
    .cmd_words_reg     (cmd_words_reg),
    .class_used        (class_used),
    .class_credit      (class_credit),
    .push_take         (push_take),
    .word_write        (word_write),
    .data_wr_addr      (data_wr_addr),
    .data_rd_addr      (data_rd_addr),
    .desc_write        (desc_write),
    .desc_wr_addr      (desc_wr_addr),
    .desc_rd_en        (desc_rd_en),
    .desc_rd_addr      (desc_rd_addr),
    .m_push_valid      (m_push_valid),
    .m_push_class      (m_push_class),
    .m_rd_valid        (m_rd_valid),
    .m_rd_data         (m_rd_data),
    .push_open         (push_open),
    .m_dep_valid       (m_dep_valid),
    .m_dep_class       (m_dep_class),
    .s_apply           (s_apply),
    .class_clear       (class_clear),
    .s_cmd_valid       (s_cmd_valid),
    .m_empty           (m_empty),
    .stop_clear        (stop_clear),
    .inject_data       (inject_data),
    .inject_desc       (inject_desc),
    .inject_rearm      (inject_rearm),
    .m_tmo_valid       (m_tmo_valid),
    .cfg_hol_timeout   (cfg_hol_timeout),
    .slice_mode        (slice_mode),
    .leader            (leader),
    .port_to_gang      (port_to_gang),
    .first_take        (first_take),
    .s_row_beats       (s_row_beats),
    .s_cmd_op          (s_cmd_op),
    .s_cmd_last        (s_cmd_last),
    .s_cmd_free        (s_cmd_free),
    .head_reads_reg    (head_reads_reg),
    .m_push_complete   (m_push_complete),
    .m_prog_open_valid (m_prog_open_valid),
    .m_prog_done_words (m_prog_done_words),
    .m_evt_credit_viol (m_evt_credit_viol),
    .m_evt_desc_corr   (m_evt_desc_corr),
    .m_evt_desc_uncorr (m_evt_desc_uncorr),
    .cmd_first_reg     (cmd_first_reg),
    .s_cmd_class       (s_cmd_class),
    .free_apply        (free_apply),
    .free_words        (free_words),
    .cfg_mark_enable   (cfg_mark_enable),
    .cfg_mark_threshold(cfg_mark_threshold),
    .class_size        (class_size)
);
