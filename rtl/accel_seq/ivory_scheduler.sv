// Transfer scheduler of the ivory-accel sequencer: grants one sensor request at a time onto
// the shared SPI bus (DATA before MAINT, round-robin inside each class, MAINT aged so it cannot
// starve), hands it to the bit engine, routes the response back and passes finished sample
// reads to the frame builder.
module ivory_scheduler
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault,
    parameter type ctrl_req_t = sensor_req_t,
    parameter type eng_req_t = spi_req_t,
    parameter type eng_rsp_t = spi_rsp_t,
    parameter type frame_t = frame_req_t
) (
    input logic clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [CFG.num_sensors-1:0] sensor_req_valid_i,
    input ctrl_req_t [CFG.num_sensors-1:0] sensor_req_i,
    output logic [CFG.num_sensors-1:0] grant_o,
    output logic [CFG.num_sensors-1:0] done_o,
    output logic [MaxBurstBytes-1:0][7:0] rdata_o,
    output logic spi_req_valid_o,
    input logic spi_req_ready_i,
    output eng_req_t spi_req_o,
    input logic spi_rsp_valid_i,
    input eng_rsp_t spi_rsp_i,
    output logic frame_valid_o,
    output frame_t frame_o,
    input logic apply_req_i,
    output logic apply_ack_o
);

  localparam int unsigned NumSensors = CFG.num_sensors;

  if (NumSensors < 1 || NumSensors > MaxSensors) begin : gen_bad_num_sensors
    $error("CFG.num_sensors must be 1 .. %0d", MaxSensors);
  end

  // Before the first grant of a class the search starts after the last sensor, at sensor 0.
  localparam logic [SensorIdxW-1:0] LastSensor = SensorIdxW'(NumSensors - 1);
  // Timed polling with a POLL_PERIOD shorter than the bus needs can keep a DATA request
  // pending at every grant. A MAINT request that has waited this long (one 3200 Hz period, in
  // which the bus was saturated) takes the next grant, so init and readback cannot starve.
  localparam int unsigned MaintAgeCycles = MaintAgeDefault;
  localparam int unsigned MaintWaitW = $clog2(MaintAgeCycles + 1);
  localparam logic [MaintWaitW-1:0] MaintAgeLimit = MaintWaitW'(MaintAgeCycles);
  localparam logic [MaintWaitW-1:0] MaintWaitStep = MaintWaitW'(1);

  // -----------------------------------------------------------------------------------------------
  // Arbitration
  // -----------------------------------------------------------------------------------------------

  // One-hot pick of the first requester after `last` in circular order.
  function automatic logic [NumSensors-1:0] round_robin_pick(input logic [NumSensors-1:0] requests,
                                                             input logic [SensorIdxW-1:0] last);
    logic [NumSensors-1:0] after_last;
    logic [NumSensors-1:0] candidates;
    logic [NumSensors-1:0] pick;
    for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
      after_last[sensor] = SensorIdxW'(sensor) > last;
    end
    candidates = ((requests & after_last) != '0) ? (requests & after_last) : requests;
    pick = '0;
    for (int sensor = NumSensors - 1; sensor >= 0; sensor--) begin
      if (candidates[sensor]) begin
        pick = '0;
        pick[sensor] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [SensorIdxW-1:0] onehot_index(input logic [NumSensors-1:0] onehot);
    logic [SensorIdxW-1:0] index;
    index = '0;
    for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
      if (onehot[sensor]) begin
        index = SensorIdxW'(sensor);
      end
    end
    return index;
  endfunction

  // Granted request, held from the grant until the response: its command goes to the engine
  // in the cycle after the grant, its metadata into the frame when the response arrives.
  ctrl_req_t granted_q;
  logic [SensorIdxW-1:0] owner_q;
  // The holding register is being handed to the engine.
  logic handover_q;
  // A transfer is granted and its response has not arrived yet.
  logic busy_q;
  logic apply_hold_q;
  logic [SensorIdxW-1:0] last_data_q;
  logic [SensorIdxW-1:0] last_maint_q;
  // Cycles a MAINT request has been waiting since the last MAINT grant, saturating.
  logic [MaintWaitW-1:0] maint_wait_q;
  logic [NumSensors-1:0] done_q;
  logic [MaxBurstBytes-1:0][7:0] rdata_q;
  logic frame_valid_q;

  logic [NumSensors-1:0] data_requests;
  logic [NumSensors-1:0] maint_requests;
  logic grant_possible;
  logic grant_allowed;
  logic any_data;
  logic any_maint;
  logic maint_aged;
  logic data_first;
  logic [NumSensors-1:0] grant;
  logic [SensorIdxW-1:0] grant_index;

  always_comb begin
    for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
      data_requests[sensor]  = sensor_req_valid_i[sensor] && sensor_req_i[sensor].cls == ClassData;
      maint_requests[sensor] = sensor_req_valid_i[sensor] && !data_requests[sensor];
    end
  end

  // The engine's ready covers the bus and the gap after it; busy_q covers the cycles from the
  // grant until the response, in which the engine may still show ready (handover).
  assign grant_possible = spi_req_ready_i && !busy_q && !apply_hold_q;
  // An apply takes the first cycle in which a grant would be possible.
  assign grant_allowed = grant_possible && !apply_req_i;
  assign apply_ack_o = grant_possible && apply_req_i;
  assign any_data = data_requests != '0;
  assign any_maint = maint_requests != '0;
  assign maint_aged = any_maint && (maint_wait_q == MaintAgeLimit);
  assign data_first = any_data && !maint_aged;

  always_comb begin
    grant = '0;
    if (grant_allowed) begin
      grant = data_first ? round_robin_pick(data_requests, last_data_q) :
          round_robin_pick(maint_requests, last_maint_q);
    end
  end

  assign grant_o = grant;
  assign grant_index = onehot_index(grant);

  // -----------------------------------------------------------------------------------------------
  // Handover and response
  // -----------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      owner_q <= '0;
      handover_q <= 1'b0;
      busy_q <= 1'b0;
      apply_hold_q <= 1'b0;
      last_data_q <= LastSensor;
      last_maint_q <= LastSensor;
      maint_wait_q <= '0;
      done_q <= '0;
      rdata_q <= '0;
      frame_valid_q <= 1'b0;
    end else begin
      // The sensor controllers take up the new configuration in the cycle after the apply.
      apply_hold_q <= apply_ack_o;
      done_q <= '0;
      frame_valid_q <= 1'b0;
      if (grant != '0) begin
        granted_q <= sensor_req_i[grant_index];
        owner_q <= grant_index;
        handover_q <= 1'b1;
        busy_q <= 1'b1;
        if (data_first) begin
          last_data_q <= grant_index;
        end else begin
          last_maint_q <= grant_index;
        end
      end else if (handover_q && spi_req_ready_i) begin
        handover_q <= 1'b0;
      end
      // The wait restarts with every MAINT grant and whenever no MAINT request waits, so a
      // request withdrawn before its grant (sensor disabled) leaves no credit behind.
      if (!any_maint || (grant != '0 && !data_first)) begin
        maint_wait_q <= '0;
      end else if (maint_wait_q != MaintAgeLimit) begin
        maint_wait_q <= maint_wait_q + MaintWaitStep;
      end
      if (spi_rsp_valid_i && busy_q) begin
        busy_q <= 1'b0;
        done_q <= NumSensors'(1) << owner_q;
        rdata_q <= spi_rsp_i.rdata;
        frame_valid_q <= granted_q.cls == ClassData;
      end
    end
  end

  assign spi_req_valid_o = handover_q;

  always_comb begin
    spi_req_o = '0;
    spi_req_o.sensor = owner_q;
    spi_req_o.cmd = granted_q.cmd;
  end

  assign done_o = done_q;
  assign rdata_o = rdata_q;
  assign frame_valid_o = frame_valid_q;

  // The next grant can come in the frame_valid_o cycle at the earliest and captures at that
  // cycle's closing edge, so the frame fields hold while frame_valid_o is high.
  always_comb begin
    frame_o = '0;
    frame_o.sensor = owner_q;
    frame_o.meta = granted_q.meta;
    frame_o.rdata = rdata_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Port-level monitor: requests, grants, hand-overs to the engine and responses as seen at
  // the ports, counted apart from the design's own state. Shared by the concurrent checks
  // that the simulations run and by the one-expression forms that the formal proof reads.
  localparam int unsigned WaitW = SensorIdxW + 1;
  localparam logic [WaitW-1:0] WaitMax = WaitW'(NumSensors - 1);

  logic [NumSensors-1:0] mon_data_req;
  logic [NumSensors-1:0] mon_maint_req;
  logic [NumSensors-1:0] mon_data_grant;
  logic mon_grant;
  logic [SensorIdxW-1:0] mon_grant_index;
  logic mon_handover;
  // Transfers granted minus responses seen.
  logic [1:0] in_flight_q;
  // The granted transfer has been taken by the engine.
  logic handed_q;
  logic grant_past_q;
  logic apply_ack_past_q;
  logic rsp_past_q;
  // The last grant as seen at the ports: sensor and request in the granting cycle.
  logic [SensorIdxW-1:0] cap_sensor_q;
  ctrl_req_t cap_req_q;
  logic [MaxBurstBytes-1:0][7:0] rsp_rdata_past_q;
  // Per sensor: DATA grants to other sensors while this one's DATA request was valid.
  logic [NumSensors-1:0][WaitW-1:0] data_wait_q;
  // Cycles some MAINT request has been valid since the last MAINT grant, saturating at the
  // age after which MAINT goes first (section 9); and whether the grant goes to MAINT.
  localparam int unsigned MaintSeenW = $clog2(MaintAgeDefault + 1);
  localparam logic [MaintSeenW-1:0] MaintSeenAged = MaintSeenW'(MaintAgeDefault);
  logic [MaintSeenW-1:0] maint_seen_q;
  logic maint_aged_seen;
  logic mon_maint_grant;
  logic [NumSensors-1:0] done_expected;

  always_comb begin
    mon_grant_index = '0;
    for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
      mon_data_req[sensor]  = sensor_req_valid_i[sensor] && sensor_req_i[sensor].cls == ClassData;
      mon_maint_req[sensor] = sensor_req_valid_i[sensor] && sensor_req_i[sensor].cls != ClassData;
      if (grant_o[sensor]) begin
        mon_grant_index = SensorIdxW'(sensor);
      end
    end
  end

  assign mon_grant = grant_o != '0;
  assign mon_maint_grant = (grant_o & mon_maint_req) != '0;
  assign maint_aged_seen = mon_maint_req != '0 && maint_seen_q == MaintSeenAged;
  assign mon_data_grant = grant_o & mon_data_req;
  assign mon_handover = spi_req_valid_o && spi_req_ready_i;
  assign done_expected = rsp_past_q ? NumSensors'(1) << cap_sensor_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      handed_q <= 1'b0;
      grant_past_q <= 1'b0;
      apply_ack_past_q <= 1'b0;
      rsp_past_q <= 1'b0;
      cap_sensor_q <= '0;
      cap_req_q <= '0;
      rsp_rdata_past_q <= '0;
      data_wait_q <= '0;
      maint_seen_q <= '0;
    end else begin
      in_flight_q  <= in_flight_q + 2'(mon_grant) - 2'(spi_rsp_valid_i);
      grant_past_q <= mon_grant;
      if (mon_maint_req == '0 || mon_maint_grant) begin
        maint_seen_q <= '0;
      end else if (maint_seen_q != MaintSeenAged) begin
        maint_seen_q <= maint_seen_q + MaintSeenW'(1);
      end
      apply_ack_past_q <= apply_ack_o;
      rsp_past_q <= spi_rsp_valid_i;
      rsp_rdata_past_q <= spi_rsp_i.rdata;
      if (mon_grant) begin
        cap_sensor_q <= mon_grant_index;
        cap_req_q <= sensor_req_i[mon_grant_index];
        handed_q <= 1'b0;
      end else if (mon_handover) begin
        handed_q <= 1'b1;
      end
      for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
        if (!mon_data_req[sensor] || grant_o[sensor]) begin
          data_wait_q[sensor] <= '0;
        end else if (mon_data_grant != '0 && data_wait_q[sensor] != '1) begin
          data_wait_q[sensor] <= data_wait_q[sensor] + WaitW'(1);
        end
      end
    end
  end

`ifdef FORMAL
  // One-expression forms of the checks below, for the formal proof (tests/accel_seq/formal).
  always_comb begin
    if (rst_ni) begin
      at_most_one_grant_f : assert ((grant_o & (grant_o - 1'b1)) == '0);
      grant_only_to_requester_f : assert ((grant_o & ~sensor_req_valid_i) == '0);
      no_grant_in_flight_f :
      assert (!mon_grant || (spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0));
      no_grant_at_apply_f : assert (!apply_ack_o || !mon_grant);
      no_grant_after_apply_f : assert (!apply_ack_past_q || !mon_grant);
      apply_only_when_quiet_f :
      assert (!apply_ack_o ||
          (apply_req_i && spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0));
      data_before_maint_f : assert (!mon_maint_grant || mon_data_req == '0 || maint_aged_seen);
      aged_maint_first_f : assert (!(maint_aged_seen && mon_grant) || mon_maint_grant);
      in_flight_bounded_f : assert (in_flight_q <= 2'd1);
      handover_after_grant_f : assert (!grant_past_q || spi_req_valid_o);
      handover_is_granted_request_f :
      assert (!spi_req_valid_o || (spi_req_o.sensor == cap_sensor_q &&
          spi_req_o.cmd == cap_req_q.cmd && in_flight_q == 2'd1 && !handed_q));
      response_needs_transfer_f :
      assert (!spi_rsp_valid_i || (in_flight_q == 2'd1 && handed_q &&
          spi_rsp_i.sensor == cap_sensor_q && spi_rsp_i.read == cap_req_q.cmd.read));
      done_to_owner_f : assert (done_o == done_expected);
      done_data_f : assert (!rsp_past_q || rdata_o == rsp_rdata_past_q);
      frame_for_data_read_f : assert (frame_valid_o == (rsp_past_q && cap_req_q.cls == ClassData));
      frame_matches_grant_f :
      assert (!frame_valid_o || (frame_o.sensor == cap_sensor_q &&
          frame_o.meta == cap_req_q.meta && frame_o.rdata == rsp_rdata_past_q));
    end
  end

  // Strengthening invariants on internal state, for the induction only: the monitor's view
  // of the transfer in flight, the captured request, the apply hold, the MAINT age and the
  // round-robin pointers agree with the design's own registers.
  always_comb begin
    if (rst_ni) begin
      inv_in_flight_f : assert (in_flight_q == {1'b0, busy_q});
      inv_handover_f : assert (!handover_q || (busy_q && !handed_q));
      inv_handed_f : assert (!busy_q || handed_q == !handover_q);
      inv_capture_f : assert (cap_sensor_q == owner_q && cap_req_q == granted_q);
      inv_apply_hold_f : assert (apply_hold_q == apply_ack_past_q);
      inv_maint_age_f : assert (maint_wait_q == maint_seen_q);
      inv_last_in_range_f :
      assert (32'(last_data_q) < NumSensors && 32'(last_maint_q) < NumSensors);
    end
  end

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : gen_fairness_f
    // Circular distance from the last DATA grant forward to this sensor, 1 .. NumSensors:
    // every DATA grant to another sensor while this one waits moves the pointer closer.
    int unsigned distance_to_sensor;
    assign distance_to_sensor = (sensor > 32'(last_data_q)) ? sensor - 32'(last_data_q) :
        sensor + NumSensors - 32'(last_data_q);
    always_comb begin
      if (rst_ni) begin
        round_robin_bound_f : assert (data_wait_q[sensor] <= WaitMax);
        inv_round_robin_f : assert (32'(data_wait_q[sensor]) + distance_to_sensor <= NumSensors);
      end
    end
  end
`else
  at_most_one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("more than one grant: %b", grant_o);

  grant_only_to_requester_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~sensor_req_valid_i) == '0)
  else $error("grant to a sensor without a request");

  no_grant_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_grant |-> spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0)
  else $error("grant while a transfer is on the bus or being handed over");

  no_grant_at_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_o |-> !mon_grant)
  else $error("grant in the apply cycle");

  no_grant_after_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_past_q |-> !mon_grant)
  else $error("grant in the cycle after the apply");

  apply_only_when_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_ack_o |-> apply_req_i && spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0)
  else $error("apply acknowledged while a transfer is in flight");

  // DATA before MAINT, unless a MAINT request has waited the aging time: then MAINT first.
  data_before_maint_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_maint_grant |-> mon_data_req == '0 || maint_aged_seen)
  else $error("MAINT granted while a DATA request was valid, before the aging time");

  aged_maint_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_aged_seen && mon_grant |-> mon_maint_grant)
  else $error("DATA granted over a MAINT request that has waited the aging time");

  in_flight_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 2'd1)
  else $error("a second transfer granted before the response of the first");

  handover_after_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_past_q |-> spi_req_valid_o)
  else $error("granted request not handed to the engine in the next cycle");

  // The engine gets the granted sensor's command, once per grant; a wrong sensor, a wrong
  // command or a second hand-over of one grant fails here.
  handover_is_granted_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_req_valid_o |-> spi_req_o.sensor == cap_sensor_q && spi_req_o.cmd == cap_req_q.cmd
      && in_flight_q == 2'd1 && !handed_q)
  else $error("engine request is not the granted one, or handed over twice");

  // The engine answers only a transfer it took (an input check here; assumed by the proof).
  response_needs_transfer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_rsp_valid_i |-> in_flight_q == 2'd1 && handed_q && spi_rsp_i.sensor == cap_sensor_q
      && spi_rsp_i.read == cap_req_q.cmd.read)
  else $error("engine response without a transfer in flight");

  done_to_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o == done_expected)
  else $error("done_o %b, expected %b after the response", done_o, done_expected);

  done_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_past_q |-> rdata_o == rsp_rdata_past_q)
  else $error("done_o without the response's read bytes");

  frame_for_data_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o == (rsp_past_q && cap_req_q.cls == ClassData))
  else $error("frame_valid_o is not exactly one per finished DATA read");

  frame_matches_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o |-> frame_o.sensor == cap_sensor_q && frame_o.meta == cap_req_q.meta
      && frame_o.rdata == rsp_rdata_past_q)
  else $error("frame does not carry the metadata granted and the bytes read");

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : gen_fairness
    round_robin_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_wait_q[sensor] <= WaitMax)
    else $error("sensor %0d waited for %0d other DATA grants", sensor, data_wait_q[sensor]);
  end

  // Antecedents of the implications above, so a run shows that each one fires.
  grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mon_grant);
  apply_ack_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_o);
  apply_ack_past_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_past_q);
  maint_grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mon_maint_grant);
  aged_grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) maint_aged_seen && mon_grant);
  grant_past_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_past_q);
  handover_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spi_req_valid_o);
  response_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spi_rsp_valid_i);
  response_past_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_past_q);
  frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_valid_o);
`endif
`endif

endmodule
