// DS1626 3-wire thermometer controller, top level: flat ports for integrators, the reset
// synchronizer, and the units wired as the specification's block diagram shows. No logic of
// its own beyond packing the AXI4-Lite ports into the register block's structs.
module ivory_temp3w
  import ivory_temp3w_pkg::*;
#(
    parameter temp3w_cfg_t CFG = Temp3wCfgDefault
) (
    input  logic                   clk_i,
    // The pin also gates the top-level assertions, as a sampled condition only.
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   test_mode_i,
    // Free-running count of clk_i, synchronous
    input  logic [      TimeW-1:0] timebase_i,
    // AXI4-Lite register port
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
    // AXI4-Stream reading port
    output logic [      BeatW-1:0] m_axis_tdata,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic                   m_axis_tlast,
    // DS1626 3-wire bus; the DQ pad and its pull-up are outside the block
    output logic                   t3w_rst_o,
    output logic                   t3w_clk_o,
    output logic                   t3w_dq_o,
    output logic                   t3w_dq_oe_o,
    input  logic                   t3w_dq_i,
    output logic                   irq_o,
    output logic                   over_temp_o,
    output logic                   under_temp_o
);

  // The configuration is fixed at elaboration; out-of-range values stop it here.
  if (CFG.clk_div < MinClkDiv || CFG.clk_div > MaxClkDiv || CFG.clk_div % 2 != 0)
  begin : g_bad_clk_div
    $error("CFG.clk_div must be even and %0d..%0d", MinClkDiv, MaxClkDiv);
  end
  if (CFG.sample_cycles < MinSamplePerClkDiv * CFG.clk_div ||
      CFG.sample_cycles > MaxSampleCycles) begin : g_bad_sample_cycles
    $error("CFG.sample_cycles must be %0d x clk_div .. 2^30", MinSamplePerClkDiv);
  end
  if (CFG.eeprom_wait_cycles < 1 || CFG.eeprom_wait_cycles > MaxEepromWaitCycles)
  begin : g_bad_eeprom_wait
    $error("CFG.eeprom_wait_cycles must be 1 .. 2^26");
  end
  if (CFG.fifo_depth < MinFifoDepth || CFG.fifo_depth > MaxFifoDepth) begin : g_bad_fifo_depth
    $error("CFG.fifo_depth must be %0d..%0d", MinFifoDepth, MaxFifoDepth);
  end

  logic                       rst_n;
  logic                       eng_req_valid;
  logic                       eng_req_ready;
  t3w_req_t                   eng_req;
  logic                       eng_rsp_valid;
  t3w_rsp_t                   eng_rsp;
  t3w_active_t                active;
  logic                       apply_req;
  logic                       apply_restart;
  logic                       apply_ack;
  logic                       reinit_req;
  logic                       reinit_ack;
  logic                       beat_valid;
  t3w_beat_t                  beat;
  t3w_reading_t               reading;
  t3w_event_t                 ctrl_event;
  t3w_status_t                status;
  logic                       drop;
  logic          [LevelW-1:0] fifo_level;
  t3w_axil_req_t              axil_req;
  t3w_axil_rsp_t              axil_rsp;

  ivory_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_n)
  );

  ivory_temp3w_engine #(
      .CFG  (CFG),
      .req_t(t3w_req_t),
      .rsp_t(t3w_rsp_t)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_valid_i(eng_req_valid),
      .req_ready_o(eng_req_ready),
      .req_i      (eng_req),
      .rsp_valid_o(eng_rsp_valid),
      .rsp_o      (eng_rsp),
      .t3w_rst_o  (t3w_rst_o),
      .t3w_clk_o  (t3w_clk_o),
      .t3w_dq_o   (t3w_dq_o),
      .t3w_dq_oe_o(t3w_dq_oe_o),
      .t3w_dq_i   (t3w_dq_i)
  );

  ivory_temp3w_ctrl #(
      .CFG   (CFG),
      .req_t (t3w_req_t),
      .rsp_t (t3w_rsp_t),
      .beat_t(t3w_beat_t)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .timebase_i     (timebase_i),
      .active_i       (active),
      .apply_req_i    (apply_req),
      .apply_restart_i(apply_restart),
      .apply_ack_o    (apply_ack),
      .reinit_req_i   (reinit_req),
      .reinit_ack_o   (reinit_ack),
      .eng_req_valid_o(eng_req_valid),
      .eng_req_ready_i(eng_req_ready),
      .eng_req_o      (eng_req),
      .eng_rsp_valid_i(eng_rsp_valid),
      .eng_rsp_i      (eng_rsp),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .reading_o      (reading),
      .event_o        (ctrl_event),
      .status_o       (status),
      .over_temp_o    (over_temp_o),
      .under_temp_o   (under_temp_o)
  );

  ivory_temp3w_fifo #(
      .CFG   (CFG),
      .beat_t(t3w_beat_t)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .push_valid_i   (beat_valid),
      .push_beat_i    (beat),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tlast_o (m_axis_tlast),
      .drop_o         (drop),
      .level_o        (fifo_level)
  );

  always_comb begin
    axil_req         = '0;
    axil_req.awaddr  = s_axil_awaddr;
    axil_req.awprot  = s_axil_awprot;
    axil_req.awvalid = s_axil_awvalid;
    axil_req.wdata   = s_axil_wdata;
    axil_req.wstrb   = s_axil_wstrb;
    axil_req.wvalid  = s_axil_wvalid;
    axil_req.bready  = s_axil_bready;
    axil_req.araddr  = s_axil_araddr;
    axil_req.arprot  = s_axil_arprot;
    axil_req.arvalid = s_axil_arvalid;
    axil_req.rready  = s_axil_rready;
  end

  ivory_temp3w_csr #(
      .CFG  (CFG),
      .req_t(t3w_axil_req_t),
      .rsp_t(t3w_axil_rsp_t)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axil_req_i     (axil_req),
      .axil_rsp_o     (axil_rsp),
      .active_o       (active),
      .apply_req_o    (apply_req),
      .apply_restart_o(apply_restart),
      .apply_ack_i    (apply_ack),
      .reinit_req_o   (reinit_req),
      .reinit_ack_i   (reinit_ack),
      .reading_i      (reading),
      .event_i        (ctrl_event),
      .status_i       (status),
      .drop_i         (drop),
      .fifo_level_i   (fifo_level),
      .irq_o          (irq_o)
  );

  assign s_axil_awready = axil_rsp.awready;
  assign s_axil_wready  = axil_rsp.wready;
  assign s_axil_bresp   = axil_rsp.bresp;
  assign s_axil_bvalid  = axil_rsp.bvalid;
  assign s_axil_arready = axil_rsp.arready;
  assign s_axil_rdata   = axil_rsp.rdata;
  assign s_axil_rresp   = axil_rsp.rresp;
  assign s_axil_rvalid  = axil_rsp.rvalid;

`ifndef SYNTHESIS
  // Reset holds the bus idle: RST low, CLK high, DQ released.
  assert property (@(posedge clk_i) !rst_ni |-> !t3w_rst_o && t3w_clk_o && !t3w_dq_oe_o)
  else $error("ivory_temp3w: bus not idle during reset");

  // One beat per temperature reading, in the cycle after the controller took it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |-> $past(reading.temp_valid))
  else $error("ivory_temp3w: beat without a reading");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reading.temp_valid |=> beat_valid)
  else $error("ivory_temp3w: reading without a beat");
`endif

endmodule
