// Test-plan cover points of the sequencer top level (specification sections 6, 8, 9 and 14),
// bound into every ivory_accel_seq of a coverage build; Verilator counts each cover property.
module ivory_accel_seq_cover
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic           [CFG.num_sensors-1:0] qualify_i,
    input logic           [CFG.num_sensors-1:0] int_sync_i,
    input sensor_status_t [CFG.num_sensors-1:0] sensor_status_i,
    input sensor_event_t  [CFG.num_sensors-1:0] sensor_event_i,
    input logic                                 frame_valid_i,
    input logic                                 beat_valid_i,
    input logic           [     SensorIdxW-1:0] beat_sensor_i,
    input logic           [                7:0] beat_flags_i,
    input logic                                 drop_i,
    input logic                                 apply_req_i,
    input logic                                 apply_ack_i,
    input logic           [CFG.num_sensors-1:0] ncs_i,
    input logic                                 tvalid_i,
    input logic                                 tready_i,
    input logic           [          BeatW-1:0] tdata_i,
    input logic           [      AxilAddrW-1:0] awaddr_i,
    input logic                                 aw_handshake_i,
    input logic                                 b_okay_handshake_i
);

  localparam int unsigned NumSensors = CFG.num_sensors;
  // The requirements' backpressure case: tready low for ten 3200 Hz periods.
  localparam int unsigned HoldPeriods = 10;
  localparam int unsigned HoldCycles = HoldPeriods * PollPeriodDefault;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);
  // A glitch is one synchronized sample short of qualifying.
  localparam int unsigned GlitchSamples = CFG.glitch_cycles - 1;
  localparam int unsigned RunW = $clog2(CFG.glitch_cycles + 1);
  // Cycles since the last DATA read ended, saturating well above any glitch window.
  localparam int unsigned SinceW = 8;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam logic [AxilAddrW-1:0] TableBytes = AxilAddrW'(4 * InitEntries);

  // -----------------------------------------------------------------------------------------------
  // Bus, stream and apply
  // -----------------------------------------------------------------------------------------------

  logic                      bus_busy;
  sample_beat_t              beat_out;
  logic                      unused_beat_out;
  logic         [SinceW-1:0] since_burst_end_q;
  logic         [ HoldW-1:0] tready_low_q;
  logic                      apply_waited_q;
  logic                      apply_waited_d;

  assign bus_busy = !(&ncs_i);
  assign beat_out = sample_beat_t'(tdata_i);
  // Only the flags of the beat on the stream matter here.
  assign unused_beat_out = ^{beat_out.reserved_hi, beat_out.z, beat_out.y, beat_out.x,
      beat_out.format, beat_out.seq, beat_out.reserved_lo, beat_out.sensor, beat_out.timestamp};

  // nCS one cycle back: a fall starts a transfer of that sensor.
  logic [NumSensors-1:0] ncs_past_q;

  // An APPLY that finds a transfer on the bus waits for it; the cover counts such applies when
  // they complete.
  always_comb begin
    apply_waited_d = apply_waited_q;
    if (apply_ack_i) begin
      apply_waited_d = 1'b0;
    end else if (apply_req_i && bus_busy) begin
      apply_waited_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_burst_end_q <= SinceMax;
      tready_low_q      <= '0;
      apply_waited_q    <= 1'b0;
      ncs_past_q        <= '1;
    end else begin
      apply_waited_q <= apply_waited_d;
      ncs_past_q     <= ncs_i;
      if (frame_valid_i) begin
        since_burst_end_q <= '0;
      end else if (since_burst_end_q != SinceMax) begin
        since_burst_end_q <= since_burst_end_q + SinceW'(1);
      end
      if (tready_i) begin
        tready_low_q <= '0;
      end else if (tready_low_q != HoldW'(HoldCycles)) begin
        tready_low_q <= tready_low_q + HoldW'(1);
      end
    end
  end

  two_ints_same_cycle_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(qualify_i) >= 2);

  fifo_full_drop_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

  drop_flag_delivered_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && tready_i && beat_out.flags[FlagDrop]);

  // tready low for ten periods, with a beat waiting at the end of them.
  tready_held_low_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && !tready_i && tready_low_q == HoldW'(HoldCycles - 1));

  apply_during_transfer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_i && apply_waited_q);

  // One cover per build configuration: a beat of the highest sensor index streams.
  if (NumSensors == 1) begin : g_num_sensors_1
    num_sensors_1_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_i && beat_sensor_i == SensorIdxW'(0));
  end
  if (NumSensors == 4) begin : g_num_sensors_4
    num_sensors_4_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_i && beat_sensor_i == SensorIdxW'(3));
  end
  if (NumSensors == 8) begin : g_num_sensors_8
    num_sensors_8_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        beat_valid_i && beat_sensor_i == SensorIdxW'(7));
  end

  // -----------------------------------------------------------------------------------------------
  // Register writes: address of the write in progress
  // -----------------------------------------------------------------------------------------------

  logic [AxilAddrW-1:0] write_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (aw_handshake_i) begin
      write_addr_q <= awaddr_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Per sensor: state transitions, faults and their recovery, glitches, shadow writes
  // -----------------------------------------------------------------------------------------------

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : g_sensor
    localparam logic [AxilAddrW-1:0] TableBase = AxilAddrW'(SensorBase + sensor * SensorStride);

    sensor_state_e state;
    sensor_state_e state_past_q;
    logic [AttemptW-1:0] attempts_past_q;
    sensor_event_t events;
    logic unused_events;
    logic own_beat;
    logic table_write;
    logic [RunW-1:0] run_q;
    // Faults seen and not yet recovered from.
    logic stale_q;
    logic stuck_q;
    logic failed_q;
    logic suspect_q;
    // Synchronized INT high in RUN in every cycle since this sensor's last beat, and a DATA read
    // of this sensor started in that state (a re-read) whose INT has not been seen low yet.
    logic int_high_since_beat_q;
    logic reread_start;
    logic reread_q;

    assign state = sensor_status_i[sensor].state;
    assign events = sensor_event_i[sensor];
    // Sample and init-done events show in the beats and the state instead.
    assign unused_events = events.sample ^ events.init_done;
    assign own_beat = beat_valid_i && beat_sensor_i == SensorIdxW'(sensor);
    assign table_write = write_addr_q >= TableBase && write_addr_q < TableBase + TableBytes;
    assign reread_start = ncs_past_q[sensor] && !ncs_i[sensor] && int_high_since_beat_q
        && state == SensRun;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        // The controller leaves reset in INIT (specification section 6).
        state_past_q <= SensInit;
        attempts_past_q <= '0;
        run_q <= '0;
        stale_q <= 1'b0;
        stuck_q <= 1'b0;
        failed_q <= 1'b0;
        suspect_q <= 1'b0;
        int_high_since_beat_q <= 1'b0;
        reread_q <= 1'b0;
      end else begin
        state_past_q <= state;
        attempts_past_q <= sensor_status_i[sensor].attempts;
        if (!int_sync_i[sensor]) begin
          run_q <= '0;
        end else if (run_q != RunW'(CFG.glitch_cycles)) begin
          run_q <= run_q + RunW'(1);
        end
        if (events.stale) begin
          stale_q <= 1'b1;
        end else if (own_beat) begin
          stale_q <= 1'b0;
        end
        if (events.stuck) begin
          stuck_q <= 1'b1;
        end else if (state_past_q == SensPoll && state == SensRun) begin
          stuck_q <= 1'b0;
        end
        if (events.failed) begin
          failed_q <= 1'b1;
        end else if (own_beat) begin
          failed_q <= 1'b0;
        end
        if (own_beat) begin
          suspect_q <= beat_flags_i[FlagSuspect];
        end
        if (!int_sync_i[sensor] || state != SensRun) begin
          int_high_since_beat_q <= 1'b0;
          reread_q <= 1'b0;
        end else begin
          if (own_beat) begin
            int_high_since_beat_q <= 1'b1;
          end
          if (reread_start) begin
            reread_q <= 1'b1;
          end
        end
      end
    end

    // Every edge of the state diagram of specification section 6; the event that caused an
    // edge is registered in the same cycle as the new state.
    disabled_to_init_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensDisabled && state == SensInit);

    init_to_run_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state == SensRun);

    init_to_poll_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state == SensPoll);

    init_retry_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state == SensInit
        && sensor_status_i[sensor].attempts > attempts_past_q);

    init_to_failed_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state == SensFailed);

    init_to_disabled_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state == SensDisabled);

    run_to_poll_stuck_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensRun && state == SensPoll && events.stuck);

    run_to_poll_forced_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensRun && state == SensPoll && !events.stuck);

    run_to_init_watchdog_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensRun && state == SensInit && events.stale);

    run_to_init_restart_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensRun && state == SensInit && !events.stale);

    run_to_disabled_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensRun && state == SensDisabled);

    poll_to_run_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensPoll && state == SensRun);

    poll_to_init_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensPoll && state == SensInit);

    poll_to_disabled_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensPoll && state == SensDisabled);

    failed_to_init_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensFailed && state == SensInit);

    failed_to_disabled_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensFailed && state == SensDisabled);

    // The four faults of specification section 11, and the way back from each: a beat after a
    // stale restart and after a failed init (REINIT), RUN again after a stuck INT, and a clean
    // beat after a suspect one.
    stale_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) events.stale);

    stale_recovered_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stale_q && own_beat);

    stuck_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) events.stuck);

    stuck_recovered_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        stuck_q && state_past_q == SensPoll && state == SensRun);

    init_failed_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) events.failed);

    init_failed_recovered_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) failed_q && own_beat);

    init_retry_recovered_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        state_past_q == SensInit && state inside {SensRun, SensPoll}
        && sensor_status_i[sensor].attempts != '0);

    suspect_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) own_beat && beat_flags_i[FlagSuspect]);

    suspect_recovered_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        suspect_q && own_beat && !beat_flags_i[FlagSuspect]);

    // A pin pulse one cycle short of qualifying that overlaps the end of a DATA read, or
    // starts at most 2H cycles after it.
    glitch_at_burst_end_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        GlitchSamples > 0 && !int_sync_i[sensor] && run_q == RunW'(GlitchSamples)
        && since_burst_end_q <= SinceW'(GlitchSamples + CFG.sclk_div));

    // A sample that landed during its own sensor's read: the part loaded it as nCS rose, so INT
    // stayed high through the stuck window (specification section 6). The sensor reads again in
    // RUN, and INT is low after that re-read with the sensor still in RUN (no STUCK).
    sample_in_own_read_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) reread_start);

    sample_in_own_read_run_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        reread_q && !int_sync_i[sensor] && state == SensRun);

    // A shadow INIT_ENTRY write of this sensor answered while its init retries.
    shadow_write_in_retry_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        b_okay_handshake_i && table_write && state == SensInit
        && sensor_status_i[sensor].attempts != '0);
  end

endmodule

bind ivory_accel_seq ivory_accel_seq_cover #(
    .CFG(CFG)
) u_accel_seq_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .qualify_i         (qualify),
    .int_sync_i        (int_sync),
    .sensor_status_i   (sensor_status),
    .sensor_event_i    (sensor_event),
    .frame_valid_i     (frame_valid),
    .beat_valid_i      (beat_valid),
    .beat_sensor_i     (beat.sensor),
    .beat_flags_i      (beat.flags),
    .drop_i            (drop),
    .apply_req_i       (apply_req),
    .apply_ack_i       (apply_ack),
    .ncs_i             (spi_ncs_o),
    .tvalid_i          (m_axis_tvalid),
    .tready_i          (m_axis_tready),
    .tdata_i           (m_axis_tdata),
    .awaddr_i          (s_axil_awaddr),
    .aw_handshake_i    (s_axil_awvalid && s_axil_awready),
    .b_okay_handshake_i(s_axil_bvalid && s_axil_bready && s_axil_bresp == AxiRespOkay)
);
