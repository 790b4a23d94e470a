// I2C accelerometer sequencer top level (the I2C sequencer's specification): flat ports, the reset
// synchronizer, the SPI sequencer's units (section 11) around the I2C bit engine. Its own
// logic: the adapter between the scheduler and the engine (device address in, response error
// held for the done cycle, no frame after an error) and the AXI4-Lite port packing.
module ivory_accel_i2c_seq
  import ivory_accel_pkg::*;
  import ivory_accel_i2c_pkg::*;
#(
    parameter i2c_cfg_t CFG = I2cCfgDefault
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
    // I2C bus, open drain: an output high pulls its line low; pads and pull-ups are outside
    output logic                       i2c_scl_oe_o,
    input  logic                       i2c_scl_i,
    output logic                       i2c_sda_oe_o,
    input  logic                       i2c_sda_i,
    // Data-ready lines, asynchronous
    input  logic [CFG.num_sensors-1:0] int_i,
    output logic                       irq_o,
    output logic [          TimeW-1:0] timebase_o
);

  localparam int unsigned NumSensors = CFG.num_sensors;
  // The reused units take the SPI configuration struct (specification, section 11).
  localparam accel_cfg_t SeqCfg = seq_cfg(CFG);

  // The configuration is fixed at elaboration; out-of-range values stop it here (section 3).
  if (CFG.num_sensors < 1 || CFG.num_sensors > MaxSensors) begin : g_bad_num_sensors
    $error("CFG.num_sensors must be 1..%0d", MaxSensors);
  end
  if (CFG.scl_low_cycles < MinSclLowCycles || CFG.scl_low_cycles > MaxSclLowCycles)
  begin : g_bad_scl_low_cycles
    $error("CFG.scl_low_cycles must be %0d..%0d", MinSclLowCycles, MaxSclLowCycles);
  end
  if (CFG.scl_high_cycles < MinSclHighCycles) begin : g_bad_scl_high_cycles
    $error("CFG.scl_high_cycles must be at least %0d", MinSclHighCycles);
  end
  if (CFG.scl_low_cycles + CFG.scl_high_cycles < MinSclPeriodCycles) begin : g_bad_scl_period
    $error("CFG.scl_low_cycles + CFG.scl_high_cycles must be at least %0d", MinSclPeriodCycles);
  end
  // The upper limit is that of the 8-bit field in the CONFIG register.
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
  if (CFG.stretch_limit < MinStretchLimit) begin : g_bad_stretch_limit
    $error("CFG.stretch_limit must be at least %0d", MinStretchLimit);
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
      .CFG(SeqCfg)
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

  logic              [   NumSensors-1:0]               qualify;
  logic              [   NumSensors-1:0]               int_level;
  logic              [   NumSensors-1:0][   TimeW-1:0] int_timestamp;
  logic              [   NumSensors-1:0]               int_sync;

  sensor_cfg_t       [   NumSensors-1:0]               sensor_cfg;
  logic              [   NumSensors-1:0]               sensor_restart;
  sensor_status_t    [   NumSensors-1:0]               sensor_status;
  i2c_sensor_event_t [   NumSensors-1:0]               sensor_event;
  logic              [   NumSensors-1:0][I2cAddrW-1:0] dev_addr;

  logic              [   NumSensors-1:0]               sensor_req_valid;
  sensor_req_t       [   NumSensors-1:0]               sensor_req;
  logic              [   NumSensors-1:0]               sensor_grant;
  logic              [   NumSensors-1:0]               sensor_done;
  logic              [MaxBurstBytes-1:0][         7:0] sensor_rdata;
  i2c_err_e                                            done_err_q;
  i2c_done_t                                           sensor_done_data;

  // Every controller sees the bytes and the error of the response its done_i ends.
  assign sensor_done_data = '{err: done_err_q, rdata: sensor_rdata};

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : g_sensor
    ivory_int_qualifier #(
        .CFG(SeqCfg)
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
        .CFG          (SeqCfg),
        .cfg_t        (sensor_cfg_t),
        .req_t        (sensor_req_t),
        .status_t     (sensor_status_t),
        .event_t      (i2c_sensor_event_t),
        .rdata_t      (i2c_done_t),
        .I2C          (1'b1),
        .ERR_NONE     (I2cErrNone),
        .ERR_ADDR_NACK(I2cErrAddrNack),
        .ERR_DATA_NACK(I2cErrDataNack)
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
        .rdata_i    (sensor_done_data),
        .status_o   (sensor_status[sensor]),
        .event_o    (sensor_event[sensor])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Scheduler and I2C bit engine
  // -----------------------------------------------------------------------------------------

  // The scheduler is the SPI block's, with its own request and response types; the top adds
  // the device address to the request and holds the response error (section 11).
  logic       sched_req_valid;
  logic       eng_req_ready;
  spi_req_t   sched_req;
  i2c_req_t   eng_req;
  logic       eng_rsp_valid;
  spi_rsp_t   sched_rsp;
  i2c_rsp_t   eng_rsp;
  logic       sched_frame_valid;
  logic       frame_valid;
  frame_req_t frame;
  logic       apply_req;
  logic       apply_ack;
  logic       bus_clear;
  logic       bus_stuck;
  logic       scl_level;
  logic       sda_level;

  ivory_scheduler #(
      .CFG       (SeqCfg),
      .ctrl_req_t(sensor_req_t),
      .eng_req_t (spi_req_t),
      .eng_rsp_t (spi_rsp_t),
      .frame_t   (frame_req_t)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .sensor_req_valid_i(sensor_req_valid),
      .sensor_req_i      (sensor_req),
      .grant_o           (sensor_grant),
      .done_o            (sensor_done),
      .rdata_o           (sensor_rdata),
      .spi_req_valid_o   (sched_req_valid),
      .spi_req_ready_i   (eng_req_ready),
      .spi_req_o         (sched_req),
      .spi_rsp_valid_i   (eng_rsp_valid),
      .spi_rsp_i         (sched_rsp),
      .frame_valid_o     (sched_frame_valid),
      .frame_o           (frame),
      .apply_req_i       (apply_req),
      .apply_ack_o       (apply_ack)
  );

  // The device address is the register block's active copy, which changes only at an apply;
  // the scheduler takes no apply between a grant and its response, so the engine request
  // holds while it waits to be accepted.
  assign eng_req = '{
          sensor: sched_req.sensor,
          dev_addr: dev_addr[sched_req.sensor],
          cmd: sched_req.cmd
      };
  assign sched_rsp = '{sensor: eng_rsp.sensor, read: eng_rsp.read, rdata: eng_rsp.rdata};

  // The scheduler raises the owner's done and its frame one cycle after the response. The
  // error is held here from one response to the next, so it is valid in that cycle: the
  // controller reads it with done, and a DATA read that ended in an error gives no frame.
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      done_err_q <= I2cErrNone;
    end else if (eng_rsp_valid) begin
      done_err_q <= eng_rsp.err;
    end
  end

  assign frame_valid = sched_frame_valid && done_err_q == I2cErrNone;

  // The ACK bits of a response are not needed: err sums them up.
  logic unused_ack;
  assign unused_ack = ^eng_rsp.ack;

  ivory_i2c_engine #(
      .CFG  (CFG),
      .req_t(i2c_req_t),
      .rsp_t(i2c_rsp_t)
  ) u_i2c_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .req_valid_i(sched_req_valid),
      .req_ready_o(eng_req_ready),
      .req_i      (eng_req),
      .rsp_valid_o(eng_rsp_valid),
      .rsp_o      (eng_rsp),
      .bus_clear_o(bus_clear),
      .scl_level_o(scl_level),
      .sda_level_o(sda_level),
      .scl_oe_o   (i2c_scl_oe_o),
      .scl_i      (i2c_scl_i),
      .sda_oe_o   (i2c_sda_oe_o),
      .sda_i      (i2c_sda_i)
  );

  // One pulse per engine response that declared the bus stuck (BUS_STUCK_COUNT, IRQ).
  assign bus_stuck = eng_rsp_valid && eng_rsp.err == I2cErrBusStuck;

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
      .CFG    (SeqCfg),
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
      .CFG   (SeqCfg),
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
      .CFG                (SeqCfg),
      .req_t              (axil_req_t),
      .rsp_t              (axil_rsp_t),
      .cfg_t              (sensor_cfg_t),
      .status_t           (sensor_status_t),
      .event_t            (i2c_sensor_event_t),
      .I2C_REGS           (1'b1),
      .ID_VALUE           (IdValueI2c),
      .POLL_PERIOD_RESET  (PollPeriodDefaultI2c),
      .INIT_TABLE_RESET   (default_init_table_i2c()),
      .ENABLE_RESET       (default_enable_i2c()),
      .CONFIG_VALUE       (config_value_i2c(CFG)),
      .I2C_TIMING_VALUE   (i2c_timing_value(CFG)),
      .STRETCH_LIMIT_VALUE(AxilDataW'(CFG.stretch_limit))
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
      .dev_addr_o      (dev_addr),
      .bus_clear_i     (bus_clear),
      .bus_stuck_i     (bus_stuck),
      .scl_level_i     (scl_level),
      .sda_level_i     (sda_level)
  );

  // -----------------------------------------------------------------------------------------
  // Invariants visible at the pins and between the units
  // -----------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Bus ownership: a sensor owns the bus from its grant to its done; at most one at a time.
  logic     [NumSensors-1:0] owner_q;
  // The pins and the units' outputs one edge earlier.
  logic     [     BeatW-1:0] tdata_past_q;
  logic                      rdata_stall_q;
  logic     [ AxilDataW-1:0] rdata_past_q;
  logic     [           1:0] rresp_past_q;
  logic                      bresp_stall_q;
  logic     [           1:0] bresp_past_q;
  logic                      rsp_valid_past_q;
  i2c_err_e                  rsp_err_past_q;
  logic                      grant_onehot;
  logic                      done_onehot;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      owner_q <= '0;
    end else begin
      owner_q <= (owner_q & ~sensor_done) | sensor_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    tdata_past_q <= m_axis_tdata;
    rdata_stall_q <= s_axil_rvalid && !s_axil_rready;
    rdata_past_q <= s_axil_rdata;
    rresp_past_q <= s_axil_rresp;
    bresp_stall_q <= s_axil_bvalid && !s_axil_bready;
    bresp_past_q <= s_axil_bresp;
    rsp_valid_past_q <= eng_rsp_valid;
    rsp_err_past_q <= eng_rsp.err;
  end

  assign grant_onehot = $onehot(sensor_grant);
  assign done_onehot  = $onehot(sensor_done);

  // The synchronized reset, not the pin, releases the units; checks start after it.
  one_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $onehot0(owner_q))
  else $error("more than one sensor owns the bus: %b", owner_q);

  grant_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      sensor_grant != '0 |-> grant_onehot && (owner_q & ~sensor_done) == '0)
  else $error("grant while sensor %b owns the bus", owner_q);

  done_to_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      sensor_done != '0 |-> done_onehot && (sensor_done & ~owner_q) == '0)
  else $error("done %b to a sensor that does not own the bus (%b)", sensor_done, owner_q);

  // The error a controller reads with its done is that of the response just before it.
  done_err_of_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      rsp_valid_past_q |-> sensor_done != '0 && done_err_q == rsp_err_past_q)
  else $error("done without the error of the response it ends");

  // A frame only for a DATA read whose response had no error.
  frame_only_without_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      frame_valid |-> sched_frame_valid && rsp_valid_past_q && rsp_err_past_q == I2cErrNone)
  else $error("frame after a response with an error");

  // The engine request names its owner and the owner's device address.
  logic [NumSensors-1:0] req_owner;
  assign req_owner = NumSensors'(1) << eng_req.sensor;

  dev_addr_of_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      sched_req_valid |-> owner_q == req_owner && eng_req.dev_addr == dev_addr[eng_req.sensor])
  else $error("engine request does not carry its owner's device address");

  // AXI4-Stream at the pins: a stalled beat stays on the bus unchanged.
  stream_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && m_axis_tdata == tdata_past_q)
  else $error("stalled beat changed or withdrawn");

  // AXI4-Lite responses hold until taken.
  read_response_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      rdata_stall_q |-> s_axil_rvalid && s_axil_rdata == rdata_past_q
      && s_axil_rresp == rresp_past_q)
  else $error("AXI4-Lite read response changed or withdrawn before rready");

  write_response_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      bresp_stall_q |-> s_axil_bvalid && s_axil_bresp == bresp_past_q)
  else $error("AXI4-Lite write response changed or withdrawn before bready");

  // Reset releases both lines at once (specification, section 4.8); checked at the edge
  // after the pin was seen low, when the asynchronous reset has certainly reached the flops.
  lines_released_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |=> !i2c_scl_oe_o && !i2c_sda_oe_o)
  else $error("SCL or SDA driven during reset");

  // Antecedents of the checks above, and the I2C events, so a run shows that each one fires.
  grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) sensor_grant != '0);
  done_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) sensor_done != '0);
  response_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) eng_rsp_valid);
  response_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
      eng_rsp_valid && eng_rsp.err != I2cErrNone);
  frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) frame_valid);
  handover_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) sched_req_valid);
  bus_stuck_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) bus_stuck);
  bus_clear_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) bus_clear);
  stream_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) m_axis_tvalid && !m_axis_tready);
  read_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) rdata_stall_q);
  write_stalled_c :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) bresp_stall_q);
  in_reset_c :
  cover property (@(posedge clk_i) !rst_ni);
`endif

endmodule
