// Gate-level test harness

`include "mcq_defs.vh"

// Split one port out of the flattened vectors
`define MCQ_GATE_TB_PORT(p) \
  wire [`MCQ_WORD_W-1:0] s_axis_p``p``_tdata; \
  wire s_axis_p``p``_tvalid; \
  wire s_axis_p``p``_tready; \
  wire s_axis_p``p``_tlast; \
  wire s_axis_p``p``_tuser; \
  wire [`MCQ_WORD_W-1:0] m_axis_p``p``_tdata; \
  wire m_axis_p``p``_tvalid; \
  wire m_axis_p``p``_tready; \
  wire m_axis_p``p``_tlast; \
  wire m_axis_p``p``_tuser; \
  wire [`MCQ_CREDIT_W-1:0] m_credit_p``p``_tdata; \
  wire m_credit_p``p``_tvalid; \
  wire m_credit_p``p``_tready; \
  if (p < NUM_PORTS) begin : g_port_``p`` \
    assign s_axis_tdata[p*`MCQ_WORD_W+:`MCQ_WORD_W] = s_axis_p``p``_tdata; \
    assign s_axis_tvalid[p] = s_axis_p``p``_tvalid; \
    assign s_axis_tlast[p] = s_axis_p``p``_tlast; \
    assign s_axis_tuser[p] = s_axis_p``p``_tuser; \
    assign s_axis_p``p``_tready = s_axis_tready[p]; \
    assign m_axis_p``p``_tdata = m_axis_tdata[p*`MCQ_WORD_W+:`MCQ_WORD_W]; \
    assign m_axis_p``p``_tvalid = m_axis_tvalid[p]; \
    assign m_axis_p``p``_tlast = m_axis_tlast[p]; \
    assign m_axis_p``p``_tuser = m_axis_tuser[p]; \
    assign m_axis_tready[p] = m_axis_p``p``_tready; \
    assign m_credit_p``p``_tdata = m_credit_tdata[p*`MCQ_CREDIT_W+:`MCQ_CREDIT_W]; \
    assign m_credit_p``p``_tvalid = m_credit_tvalid[p]; \
    assign m_credit_tready[p] = m_credit_p``p``_tready; \
  end else begin : g_unused_``p`` \
    assign s_axis_p``p``_tready = 1'b0; \
    assign m_axis_p``p``_tdata = {`MCQ_WORD_W{1'b0}}; \
    assign m_axis_p``p``_tvalid = 1'b0; \
    assign m_axis_p``p``_tlast = 1'b0; \
    assign m_axis_p``p``_tuser = 1'b0; \
    assign m_credit_p``p``_tdata = {`MCQ_CREDIT_W{1'b0}}; \
    assign m_credit_p``p``_tvalid = 1'b0; \
  end

// The netlist is driven with the signal names of the RTL harness, so the same
// cocotb environment runs on both. The egress checks of the RTL harness are
// concurrent assertions, which Icarus does not run, and are left out.
module mcq_gate_tb (
    input  wire                       core_clk,
    input  wire                       core_rst_n,
    input  wire                       link_clk,
    input  wire                       link_rst_n,
    input  wire [`MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MCQ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`MCQ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq
);

  localparam NUM_PORTS = `MCQ_NUM_PORTS;

  // Flattened port vectors, also read by the testbench monitors
  wire [NUM_PORTS*`MCQ_WORD_W-1:0] s_axis_tdata;
  wire [NUM_PORTS-1:0] s_axis_tvalid;
  wire [NUM_PORTS-1:0] s_axis_tready;
  wire [NUM_PORTS-1:0] s_axis_tlast;
  wire [NUM_PORTS-1:0] s_axis_tuser;
  wire [NUM_PORTS*`MCQ_WORD_W-1:0] m_axis_tdata;
  wire [NUM_PORTS-1:0] m_axis_tvalid;
  wire [NUM_PORTS-1:0] m_axis_tready;
  wire [NUM_PORTS-1:0] m_axis_tlast;
  wire [NUM_PORTS-1:0] m_axis_tuser;
  wire [NUM_PORTS*`MCQ_CREDIT_W-1:0] m_credit_tdata;
  wire [NUM_PORTS-1:0] m_credit_tvalid;
  wire [NUM_PORTS-1:0] m_credit_tready;

  // Per-port signals for the stream drivers
  `MCQ_GATE_TB_PORT(0)
  `MCQ_GATE_TB_PORT(1)
  `MCQ_GATE_TB_PORT(2)
  `MCQ_GATE_TB_PORT(3)
  `MCQ_GATE_TB_PORT(4)
  `MCQ_GATE_TB_PORT(5)
  `MCQ_GATE_TB_PORT(6)
  `MCQ_GATE_TB_PORT(7)
  `MCQ_GATE_TB_PORT(8)
  `MCQ_GATE_TB_PORT(9)
  `MCQ_GATE_TB_PORT(10)
  `MCQ_GATE_TB_PORT(11)
  `MCQ_GATE_TB_PORT(12)
  `MCQ_GATE_TB_PORT(13)
  `MCQ_GATE_TB_PORT(14)
  `MCQ_GATE_TB_PORT(15)
  `MCQ_GATE_TB_PORT(16)
  `MCQ_GATE_TB_PORT(17)
  `MCQ_GATE_TB_PORT(18)
  `MCQ_GATE_TB_PORT(19)
  `MCQ_GATE_TB_PORT(20)
  `MCQ_GATE_TB_PORT(21)
  `MCQ_GATE_TB_PORT(22)
  `MCQ_GATE_TB_PORT(23)
  `MCQ_GATE_TB_PORT(24)
  `MCQ_GATE_TB_PORT(25)
  `MCQ_GATE_TB_PORT(26)
  `MCQ_GATE_TB_PORT(27)
  `MCQ_GATE_TB_PORT(28)
  `MCQ_GATE_TB_PORT(29)
  `MCQ_GATE_TB_PORT(30)
  `MCQ_GATE_TB_PORT(31)

  mcq_top u_top (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .link_clk       (link_clk),
      .link_rst_n     (link_rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_credit_tdata (m_credit_tdata),
      .m_credit_tvalid(m_credit_tvalid),
      .m_credit_tready(m_credit_tready),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq)
  );

endmodule

`undef MCQ_GATE_TB_PORT
