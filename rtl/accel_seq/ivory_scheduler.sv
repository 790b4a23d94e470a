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
  localparam int unsigned WaitW = SensorIdxW + 1;
  localparam logic [WaitW-1:0] WaitMax = WaitW'(NumSensors - 1);

  // Transfers granted minus responses seen, counted apart from the design's own busy flag.
  logic [1:0] in_flight_q;
  // Per sensor: DATA grants to other sensors while this one's DATA request was pending.
  logic [NumSensors-1:0][WaitW-1:0] data_wait_q;
  logic [NumSensors-1:0] data_grant;

  assign data_grant = grant & data_requests;

  // Previous-cycle copies: done_o goes to the owner at the response, the engine request
  // holds until accepted.
  logic [NumSensors-1:0] owner_onehot_past;
  eng_req_t spi_req_past;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_onehot_past <= '0;
      spi_req_past <= '0;
    end else begin
      owner_onehot_past <= NumSensors'(1) << owner_q;
      spi_req_past <= spi_req_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      data_wait_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'((grant != '0)) - 2'(spi_rsp_valid_i);
      for (int unsigned sensor = 0; sensor < NumSensors; sensor++) begin
        if (!data_requests[sensor] || grant[sensor]) begin
          data_wait_q[sensor] <= '0;
        end else if (data_grant != '0 && data_wait_q[sensor] != '1) begin
          data_wait_q[sensor] <= data_wait_q[sensor] + WaitW'(1);
        end
      end
    end
  end

  at_most_one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("more than one grant: %b", grant_o);

  grant_only_to_requester_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~sensor_req_valid_i) == '0)
  else $error("grant to a sensor without a request");

  no_grant_while_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o != '0 |-> spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0)
  else $error("grant while a transfer is on the bus or being handed over");

  no_grant_at_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_o |-> grant_o == '0)
  else $error("grant in the apply cycle");

  no_grant_after_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_o |=> grant_o == '0)
  else $error("grant in the cycle after the apply");

  apply_only_when_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_ack_o |-> apply_req_i && spi_req_ready_i && !spi_req_valid_o && in_flight_q == '0)
  else $error("apply acknowledged while a transfer is in flight");

  response_needs_transfer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_rsp_valid_i |-> in_flight_q == 2'd1 && !spi_req_valid_o && grant_o == '0)
  else $error("engine response without a transfer in flight");

  in_flight_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 2'd1)
  else $error("a second transfer granted before the response of the first");

  response_matches_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_rsp_valid_i |-> spi_rsp_i.sensor == owner_q && spi_rsp_i.read == granted_q.cmd.read)
  else $error("response for sensor %0d, granted %0d", spi_rsp_i.sensor, owner_q);

  done_follows_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_rsp_valid_i |=> done_o == owner_onehot_past)
  else $error("done_o not pulsed to the owner of the response");

  done_only_after_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o != '0 |-> $past(spi_rsp_valid_i))
  else $error("done_o without an engine response");

  frame_only_for_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o |-> done_o != '0 && granted_q.cls == ClassData)
  else $error("frame for a transfer that was not a sample read");

  data_before_maint_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_o & maint_requests) != '0 |-> data_requests == '0)
  else $error("MAINT granted while a DATA request was pending");

  for (genvar sensor = 0; sensor < NumSensors; sensor++) begin : gen_fairness
    round_robin_fair_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_wait_q[sensor] <= WaitMax)
    else $error("sensor %0d waited for %0d other DATA grants", sensor, data_wait_q[sensor]);
  end

  spi_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spi_req_valid_o && !spi_req_ready_i |=> spi_req_valid_o && spi_req_o == spi_req_past)
  else $error("engine request changed before it was accepted");

  handover_after_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o != '0 |=> spi_req_valid_o)
  else $error("granted request not handed to the engine in the next cycle");
`endif

endmodule
