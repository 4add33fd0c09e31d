// Configuration cover points

`include "mcq_defs.vh"

module mcq_cfg_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire [          `MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input wire                                 s_apb_psel,
    input wire                                 s_apb_penable,
    input wire                                 s_apb_pwrite,
    input wire                                 s_apb_pready,
    input wire                                 s_apb_pslverr,
    input wire [       `MCQ_DRAIN_INDEX_W-1:0] ctl_drain_row,
    input wire [                NUM_PORTS-1:0] commit_error_reg,
    input wire                                 write_global_commit,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input wire                                 stamp_source_shadow_reg,
    input wire                                 cfg_stamp_source,
    input wire                                 stamp_residence_shadow_reg,
    input wire                                 cfg_stamp_residence,
    input wire                                 write_col_commit,
    input wire [      `MCQ_COMMIT_INDEX_W-1:0] commit_index,
    input wire [                NUM_PORTS-1:0] col_mark_enable_shadow_reg,
    input wire [                NUM_PORTS-1:0] col_mark_enable_reg,
    input wire [                NUM_PORTS-1:0] gang_member,
    input wire [                NUM_PORTS-1:0] cfg_col_mark_enable
);

  localparam integer PORTS_VALUE = NUM_PORTS;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Refused commit writes
  wire refused = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_pslverr;

  logic [NUM_PORTS-1:0] error_reg;

  always_ff @(posedge clk) begin
    error_reg <= commit_error_reg;
  end

  // A row commit whose shadow fails the checks
  c_commit_refused_row :
  cover property (@(posedge clk) disable iff (rst || !armed) (commit_error_reg & ~error_reg) != '0);

  // A commit or drain command naming no port, and a column commit with a zero quantum
  c_commit_refused_index :
  cover property (@(posedge clk) disable iff (rst || !armed)
      refused && (s_apb_paddr == `MCQ_REG_ROW_COMMIT || s_apb_paddr == `MCQ_REG_DRAIN_CTRL &&
      {1'b0, ctl_drain_row} >= PORTS_VALUE[`MCQ_DRAIN_INDEX_W:0]));

  c_commit_refused_column :
  cover property (@(posedge clk) disable iff (rst || !armed)
      refused && s_apb_paddr == `MCQ_REG_COL_COMMIT);

  // A drain command naming a member row of a gang
  c_drain_refused_member :
  cover property (@(posedge clk) disable iff (rst || !armed)
      refused && s_apb_paddr == `MCQ_REG_DRAIN_CTRL &&
      {1'b0, ctl_drain_row} < PORTS_VALUE[`MCQ_DRAIN_INDEX_W:0]);

  // Gangs joined and split, and a commit that replaces a pending target
  c_gang_join :
  cover property (@(posedge clk) disable iff (rst || !armed) (cfg_gang_active & ~$past(
      cfg_gang_active
  )) != '0);

  c_gang_split :
  cover property (@(posedge clk) disable iff (rst || !armed) ($past(
      cfg_gang_active
  ) & ~cfg_gang_active) != '0);

  c_gang_retarget :
  cover property (@(posedge clk) disable iff (rst || !armed)
      write_global_commit && cfg_gang_block != '0);

  // A commit that turns source stamping on or off
  c_stamp_commit :
  cover property (@(posedge clk) disable iff (rst || !armed)
      write_global_commit && stamp_source_shadow_reg != cfg_stamp_source);

  // A commit that turns residence stamping on or off
  c_residence_commit :
  cover property (@(posedge clk) disable iff (rst || !armed)
      write_global_commit && stamp_residence_shadow_reg != cfg_stamp_residence);

  // A column commit that turns marking on or off
  logic   mark_change;
  integer column;

  always_comb begin
    mark_change = 1'b0;
    for (column = 0; column < NUM_PORTS; column = column + 1) begin
      if (commit_index == column[`MCQ_COMMIT_INDEX_W-1:0]) begin
        mark_change = col_mark_enable_shadow_reg[column] != col_mark_enable_reg[column];
      end
    end
  end

  c_mark_commit :
  cover property (@(posedge clk) disable iff (rst || !armed) write_col_commit && mark_change);

  // A member column marking under its leader's setting
  c_mark_member :
  cover property (@(posedge clk) disable iff (rst || !armed)
      (gang_member & cfg_col_mark_enable) != '0);

endmodule

bind mcq_cfg mcq_cfg_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_cfg_cover (
    .clk                       (clk),
    .rst                       (rst),
    .s_apb_paddr               (s_apb_paddr),
    .s_apb_psel                (s_apb_psel),
    .s_apb_penable             (s_apb_penable),
    .s_apb_pwrite              (s_apb_pwrite),
    .s_apb_pready              (s_apb_pready),
    .s_apb_pslverr             (s_apb_pslverr),
    .ctl_drain_row             (ctl_drain_row),
    .commit_error_reg          (commit_error_reg),
    .write_global_commit       (write_global_commit),
    .cfg_gang_active           (cfg_gang_active),
    .cfg_gang_block            (cfg_gang_block),
    .stamp_source_shadow_reg   (stamp_source_shadow_reg),
    .cfg_stamp_source          (cfg_stamp_source),
    .stamp_residence_shadow_reg(stamp_residence_shadow_reg),
    .cfg_stamp_residence       (cfg_stamp_residence),
    .write_col_commit          (write_col_commit),
    .commit_index              (commit_index),
    .col_mark_enable_shadow_reg(col_mark_enable_shadow_reg),
    .col_mark_enable_reg       (col_mark_enable_reg),
    .gang_member               (gang_member),
    .cfg_col_mark_enable       (cfg_col_mark_enable)
);
