// ivory-accel sequencer top level: flat ports for integrators, the reset synchronizer, and the
// units wired as the specification's block diagram shows. No logic of its own beyond packing
// the AXI4-Lite ports into the register block's request and response structs.
module ivory_accel_seq
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault
) (
    input  logic                       clk_i,
    // The pin also gates the top-level assertions, as a sampled condition only.
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       test_mode_i,
    // AXI4-Lite register port
    input  logic [      AxilAddrW-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [      AxilDataW-1:0] s_axil_wdata,
    input  logic [    AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [      AxilAddrW-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [      AxilDataW-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    // AXI4-Stream sample port
    output logic [          BeatW-1:0] m_axis_tdata,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic                       m_axis_tlast,
    // 3-wire SPI bus; the SDIO pad and its pull-up are outside the block
    output logic                       spi_sclk_o,
    output logic [CFG.num_sensors-1:0] spi_ncs_o,
    output logic                       spi_sdio_o,
    output logic                       spi_sdio_oe_o,
    input  logic                       spi_sdio_i,
    // Data-ready lines, asynchronous
    input  logic [CFG.num_sensors-1:0] int_i,
    output logic                       irq_o,
    output logic [          TimeW-1:0] timebase_o
);

  localparam int unsigned NumSensors = CFG.num_sensors;

  // The configuration is fixed at elaboration; out-of-range values stop it here.
  if (CFG.num_sensors < 1 || CFG.num_sensors > MaxSensors) begin : g_bad_num_sensors
    $error("CFG.num_sensors must be 1..%0d", MaxSensors);
  end
  if (CFG.sclk_div < MinSclkDiv || CFG.sclk_div > MaxSclkDiv || CFG.sclk_div % 2 != 0)
  begin : g_bad_sclk_div
    $error("CFG.sclk_div must be even and %0d..%0d", MinSclkDiv, MaxSclkDiv);
  end
  if (CFG.glitch_cycles < MinGlitchCycles || CFG.glitch_cycles > MaxGlitchCycles)
  begin : g_bad_glitch_cycles
    $error("CFG.glitch_cycles must be %0d..%0d", MinGlitchCycles, MaxGlitchCycles);
  end
  if (CFG.watchdog_cycles < 1) begin : g_bad_watchdog_cycles
    $error("CFG.watchdog_cycles must be at least 1");
  end
  if (CFG.fifo_depth < MinFifoDepth || CFG.fifo_depth > MaxFifoDepth) begin : g_bad_fifo_depth
    $error("CFG.fifo_depth must be %0d..%0d", MinFifoDepth, MaxFifoDepth);
  end

  // -----------------------------------------------------------------------------------------
  // Reset and time base
  // -----------------------------------------------------------------------------------------

  logic             rst_sync_n;
  logic [TimeW-1:0] time_now;
  logic [TimeW-1:0] time_stamp;

  ivory_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_sync_n)
  );

  ivory_timebase #(
      .CFG(CFG)
  ) u_timebase (
      .clk_i  (clk_i),
      .rst_ni (rst_sync_n),
      .time_o (time_now),
      .stamp_o(time_stamp)
  );

  assign timebase_o = time_now;

  // -----------------------------------------------------------------------------------------
  // Per-sensor data-ready qualification and control
  // -----------------------------------------------------------------------------------------

  logic           [   NumSensors-1:0]            qualify;
  logic           [   NumSensors-1:0]            int_level;
  logic           [   NumSensors-1:0][TimeW-1:0] int_timestamp;
  logic           [   NumSensors-1:0]            int_sync;

  sensor_cfg_t    [   NumSensors-1:0]            sensor_cfg;
  logic           [   NumSensors-1:0]            sensor_restart;
  sensor_status_t [   NumSensors-1:0]            sensor_status;
  sensor_event_t  [   NumSensors-1:0]            sensor_event;

  logic           [   NumSensors-1:0]            sensor_req_valid;
  sensor_req_t    [   NumSensors-1:0]            sensor_req;
  logic           [   NumSensors-1:0]            sensor_grant;
  logic           [   NumSensors-1:0]            sensor_done;
  logic           [MaxBurstBytes-1:0][      7:0] sensor_rdata;

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : g_sensor
    ivory_int_qualifier #(
        .CFG(CFG)
    ) u_int_qualifier (
        .clk_i      (clk_i),
        .rst_ni     (rst_sync_n),
        .int_i      (int_i[sensor]),
        .stamp_i    (time_stamp),
        .qualify_o  (qualify[sensor]),
        .level_o    (int_level[sensor]),
        .timestamp_o(int_timestamp[sensor]),
        .int_sync_o (int_sync[sensor])
    );

    ivory_sensor_ctrl #(
        .CFG     (CFG),
        .cfg_t   (sensor_cfg_t),
        .req_t   (sensor_req_t),
        .status_t(sensor_status_t),
        .event_t (sensor_event_t)
    ) u_sensor_ctrl (
        .clk_i      (clk_i),
        .rst_ni     (rst_sync_n),
        .cfg_i      (sensor_cfg[sensor]),
        .restart_i  (sensor_restart[sensor]),
        .qualify_i  (qualify[sensor]),
        .level_i    (int_level[sensor]),
        .timestamp_i(int_timestamp[sensor]),
        .int_sync_i (int_sync[sensor]),
        .time_i     (time_now),
        .req_valid_o(sensor_req_valid[sensor]),
        .req_o      (sensor_req[sensor]),
        .grant_i    (sensor_grant[sensor]),
        .done_i     (sensor_done[sensor]),
        .rdata_i    (sensor_rdata),
        .status_o   (sensor_status[sensor]),
        .event_o    (sensor_event[sensor])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Scheduler and SPI bit engine
  // -----------------------------------------------------------------------------------------

  logic       spi_req_valid;
  logic       spi_req_ready;
  spi_req_t   spi_req;
  logic       spi_rsp_valid;
  spi_rsp_t   spi_rsp;
  logic       frame_valid;
  frame_req_t frame;
  logic       apply_req;
  logic       apply_ack;

  ivory_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .sensor_req_valid_i(sensor_req_valid),
      .sensor_req_i      (sensor_req),
      .grant_o           (sensor_grant),
      .done_o            (sensor_done),
      .rdata_o           (sensor_rdata),
      .spi_req_valid_o   (spi_req_valid),
      .spi_req_ready_i   (spi_req_ready),
      .spi_req_o         (spi_req),
      .spi_rsp_valid_i   (spi_rsp_valid),
      .spi_rsp_i         (spi_rsp),
      .frame_valid_o     (frame_valid),
      .frame_o           (frame),
      .apply_req_i       (apply_req),
      .apply_ack_o       (apply_ack)
  );

  ivory_spi3w_engine #(
      .CFG  (CFG),
      .req_t(spi_req_t),
      .rsp_t(spi_rsp_t)
  ) u_spi3w_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .req_valid_i(spi_req_valid),
      .req_ready_o(spi_req_ready),
      .req_i      (spi_req),
      .rsp_valid_o(spi_rsp_valid),
      .rsp_o      (spi_rsp),
      .sclk_o     (spi_sclk_o),
      .ncs_o      (spi_ncs_o),
      .sdio_o     (spi_sdio_o),
      .sdio_oe_o  (spi_sdio_oe_o),
      .sdio_i     (spi_sdio_i)
  );

  // -----------------------------------------------------------------------------------------
  // Sample path: frame builder and stream FIFO
  // -----------------------------------------------------------------------------------------

  logic                          beat_valid;
  sample_beat_t                  beat;
  logic                          suspect;
  logic         [SensorIdxW-1:0] suspect_sensor;
  logic                          drop;
  logic         [SensorIdxW-1:0] drop_sensor;
  logic         [           5:0] fifo_level;

  ivory_frame_builder #(
      .CFG    (CFG),
      .frame_t(frame_req_t),
      .beat_t (sample_beat_t)
  ) u_frame_builder (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .frame_valid_i   (frame_valid),
      .frame_i         (frame),
      .beat_valid_o    (beat_valid),
      .beat_o          (beat),
      .suspect_o       (suspect),
      .suspect_sensor_o(suspect_sensor)
  );

  ivory_stream_fifo #(
      .CFG   (CFG),
      .beat_t(sample_beat_t)
  ) u_stream_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .push_valid_i   (beat_valid),
      .push_beat_i    (beat),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tlast_o (m_axis_tlast),
      .drop_o         (drop),
      .drop_sensor_o  (drop_sensor),
      .level_o        (fifo_level)
  );

  // -----------------------------------------------------------------------------------------
  // Register block
  // -----------------------------------------------------------------------------------------

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  // The SPI map has no DEVICE_ADDR; the register block drives zeros.
  logic [NumSensors-1:0][6:0] unused_dev_addr;

  assign axil_req = '{
          awaddr: s_axil_awaddr,
          awprot: s_axil_awprot,
          awvalid: s_axil_awvalid,
          wdata: s_axil_wdata,
          wstrb: s_axil_wstrb,
          wvalid: s_axil_wvalid,
          bready: s_axil_bready,
          araddr: s_axil_araddr,
          arprot: s_axil_arprot,
          arvalid: s_axil_arvalid,
          rready: s_axil_rready
      };

  assign s_axil_awready = axil_rsp.awready;
  assign s_axil_wready = axil_rsp.wready;
  assign s_axil_bresp = axil_rsp.bresp;
  assign s_axil_bvalid = axil_rsp.bvalid;
  assign s_axil_arready = axil_rsp.arready;
  assign s_axil_rdata = axil_rsp.rdata;
  assign s_axil_rresp = axil_rsp.rresp;
  assign s_axil_rvalid = axil_rsp.rvalid;

  ivory_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .axil_req_i      (axil_req),
      .axil_rsp_o      (axil_rsp),
      .sensor_cfg_o    (sensor_cfg),
      .restart_o       (sensor_restart),
      .apply_req_o     (apply_req),
      .apply_ack_i     (apply_ack),
      .sensor_status_i (sensor_status),
      .sensor_event_i  (sensor_event),
      .suspect_i       (suspect),
      .suspect_sensor_i(suspect_sensor),
      .drop_i          (drop),
      .drop_sensor_i   (drop_sensor),
      .fifo_level_i    (fifo_level),
      .time_i          (time_now),
      .irq_o           (irq_o),
      .dev_addr_o      (unused_dev_addr)
  );

  // -----------------------------------------------------------------------------------------
  // Invariants visible at the pins
  // -----------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // At most one sensor selected on the shared bus.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(~spi_ncs_o))
  else $error("more than one nCS low");

  // AXI4-Stream at the pins: a stalled beat stays on the bus unchanged.
  logic [BeatW-1:0] tdata_past;
  always_ff @(posedge clk_i) begin
    tdata_past <= m_axis_tdata;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && m_axis_tdata == tdata_past)
  else $error("stalled beat changed or withdrawn");

  // Antecedent of the check above: a beat held back by the sink.
  stream_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid && !m_axis_tready);
`endif

endmodule
