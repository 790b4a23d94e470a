// Test top: ivory_temp3w with every configuration field a parameter, so a bench can scale the
// sample period and the EEPROM wait down. Same flat ports as ivory_temp3w.
module tb_temp3w_cfg
  import ivory_temp3w_pkg::*;
#(
    parameter int unsigned CLK_DIV = Temp3wCfgDefault.clk_div,
    parameter int unsigned SAMPLE_CYCLES = Temp3wCfgDefault.sample_cycles,
    parameter int unsigned EEPROM_WAIT_CYCLES = Temp3wCfgDefault.eeprom_wait_cycles,
    parameter int unsigned FIFO_DEPTH = Temp3wCfgDefault.fifo_depth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   test_mode_i,
    input  logic [      TimeW-1:0] timebase_i,
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [      BeatW-1:0] m_axis_tdata,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic                   m_axis_tlast,
    output logic                   t3w_rst_o,
    output logic                   t3w_clk_o,
    output logic                   t3w_dq_o,
    output logic                   t3w_dq_oe_o,
    input  logic                   t3w_dq_i,
    output logic                   irq_o,
    output logic                   over_temp_o,
    output logic                   under_temp_o
);

  localparam temp3w_cfg_t Cfg = '{
      clk_div: CLK_DIV,
      sample_cycles: SAMPLE_CYCLES,
      eeprom_wait_cycles: EEPROM_WAIT_CYCLES,
      fifo_depth: FIFO_DEPTH
  };

  ivory_temp3w #(
      .CFG(Cfg)
  ) u_temp3w (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_mode_i   (test_mode_i),
      .timebase_i    (timebase_i),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .t3w_rst_o     (t3w_rst_o),
      .t3w_clk_o     (t3w_clk_o),
      .t3w_dq_o      (t3w_dq_o),
      .t3w_dq_oe_o   (t3w_dq_oe_o),
      .t3w_dq_i      (t3w_dq_i),
      .irq_o         (irq_o),
      .over_temp_o   (over_temp_o),
      .under_temp_o  (under_temp_o)
  );

endmodule
