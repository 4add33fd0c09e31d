// Multi-plane test harness

`include "mcq_defs.vh"

// Ports of one plane: its own core clock, resets and register port
`define MCQ_PLANE_PORTS(k) \
    input  logic                       core_clk``k, \
    input  logic                       core_rst_n``k, \
    input  logic                       link_rst_n``k, \
    input  logic [`MCQ_APB_ADDR_W-1:0] s_apb``k``_paddr, \
    input  logic                       s_apb``k``_psel, \
    input  logic                       s_apb``k``_penable, \
    input  logic                       s_apb``k``_pwrite, \
    input  logic [`MCQ_APB_DATA_W-1:0] s_apb``k``_pwdata, \
    input  logic [                3:0] s_apb``k``_pstrb, \
    input  logic [                2:0] s_apb``k``_pprot, \
    output logic [`MCQ_APB_DATA_W-1:0] s_apb``k``_prdata, \
    output logic                       s_apb``k``_pready, \
    output logic                       s_apb``k``_pslverr, \
    output logic                       irq``k

// One switch wrapped with its port split and egress checks
`define MCQ_PLANE(k) \
  mcq_tb plane``k ( \
      .core_clk     (core_clk``k), \
      .core_rst_n   (core_rst_n``k), \
      .link_clk     (link_clk), \
      .link_rst_n   (link_rst_n``k), \
      .s_apb_paddr  (s_apb``k``_paddr), \
      .s_apb_psel   (s_apb``k``_psel), \
      .s_apb_penable(s_apb``k``_penable), \
      .s_apb_pwrite (s_apb``k``_pwrite), \
      .s_apb_pwdata (s_apb``k``_pwdata), \
      .s_apb_pstrb  (s_apb``k``_pstrb), \
      .s_apb_pprot  (s_apb``k``_pprot), \
      .s_apb_prdata (s_apb``k``_prdata), \
      .s_apb_pready (s_apb``k``_pready), \
      .s_apb_pslverr(s_apb``k``_pslverr), \
      .irq          (irq``k) \
  );

module mcq_planes_tb (
    input logic link_clk,
    `MCQ_PLANE_PORTS(0),
`ifdef MCQ_PLANES_4
    `MCQ_PLANE_PORTS(2),
    `MCQ_PLANE_PORTS(3),
`endif
    `MCQ_PLANE_PORTS(1)
);

  `MCQ_PLANE(0)
  `MCQ_PLANE(1)
`ifdef MCQ_PLANES_4
  `MCQ_PLANE(2)
  `MCQ_PLANE(3)
`endif

endmodule

`undef MCQ_PLANE_PORTS
`undef MCQ_PLANE
