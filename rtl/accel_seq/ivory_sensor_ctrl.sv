// Per-sensor controller of the ivory-accel sequencer: writes and reads back the init table
// with retries, requests a six-byte sample read on each qualified data-ready (or poll
// expiry), and handles the watchdog, a stuck INT line and a failed init on its own.
module ivory_sensor_ctrl
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault,
    parameter type cfg_t = sensor_cfg_t,
    parameter type req_t = sensor_req_t,
    parameter type status_t = sensor_status_t,
    parameter type event_t = sensor_event_t
) (
    input logic clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input cfg_t cfg_i,
    input logic restart_i,
    input logic qualify_i,
    input logic level_i,
    input logic [TimeW-1:0] timestamp_i,
    input logic int_sync_i,
    input logic [TimeW-1:0] time_i,
    output logic req_valid_o,
    output req_t req_o,
    input logic grant_i,
    input logic done_i,
    input logic [MaxBurstBytes-1:0][7:0] rdata_i,
    output status_t status_o,
    output event_t event_o
);

  // -----------------------------------------------------------------------------------------------
  // Configuration checks and derived widths
  // -----------------------------------------------------------------------------------------------

  if (CFG.sclk_div < MinSclkDiv || CFG.sclk_div % 2 != 0) begin : gen_bad_sclk_div
    $error("CFG.sclk_div must be even and at least %0d", MinSclkDiv);
  end
  if (CFG.glitch_cycles < 1) begin : gen_bad_glitch_cycles
    $error("CFG.glitch_cycles must be at least 1");
  end
  if (CFG.watchdog_cycles < 1) begin : gen_bad_watchdog_cycles
    $error("CFG.watchdog_cycles must be at least 1");
  end

  // The entry index runs one past the table: InitEntries means "no entry left".
  localparam int unsigned EntryW = $clog2(InitEntries + 1);
  localparam int unsigned WatchdogW = $clog2(longint'(CFG.watchdog_cycles) + 1);
  localparam int unsigned StuckW = $clog2(CFG.sclk_div + 1);
  localparam int unsigned LowW = $clog2(CFG.glitch_cycles + 1);

  localparam logic [EntryW-1:0] EntryFirst = '0;
  localparam logic [WatchdogW-1:0] WatchdogLast = WatchdogW'(CFG.watchdog_cycles - 1);
  // The stuck window is 2H = sclk_div cycles long.
  localparam logic [StuckW-1:0] StuckLast = StuckW'(CFG.sclk_div - 1);
  localparam logic [LowW-1:0] LowNeeded = LowW'(CFG.glitch_cycles);
  // The first attempt and InitRetries retries may fail; the next failure is final.
  localparam logic [AttemptW-1:0] AttemptLimit = AttemptW'(InitRetries + 1);
  localparam logic [BurstCountW-1:0] MaintBytes = BurstCountW'(1);
  localparam logic [BurstCountW-1:0] SampleBytes = BurstCountW'(MaxBurstBytes);
  localparam logic [PollPeriodW-1:0] PollPeriodMin = PollPeriodW'(1);

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------

  sensor_state_e state_q;
  sensor_state_e state_d;
  // Init table walk: current entry, whether the next enabled entry must be looked up first,
  // and the phase (write, then one-byte readback) with the entry's fields held for the transfer.
  logic [EntryW-1:0] entry_q;
  logic [EntryW-1:0] entry_d;
  logic scan_q;
  logic scan_d;
  logic readback_q;
  logic readback_d;
  logic [SpiAddrW-1:0] entry_addr_q;
  logic [SpiAddrW-1:0] entry_addr_d;
  logic [7:0] entry_data_q;
  logic [7:0] entry_data_d;
  logic [7:0] entry_mask_q;
  logic [7:0] entry_mask_d;
  logic [AttemptW-1:0] attempts_q;
  logic [AttemptW-1:0] attempts_d;
  logic [7:0] format_q;
  logic [7:0] format_d;
  // Request bookkeeping: a request not yet granted, and a granted transfer awaiting done_i.
  logic pending_q;
  logic pending_d;
  logic outstanding_q;
  logic outstanding_d;
  // Metadata of the pending sample read.
  logic [TimeW-1:0] sample_time_q;
  logic [TimeW-1:0] sample_time_d;
  logic overrun_q;
  logic overrun_d;
  logic polled_q;
  logic polled_d;
  logic first_q;
  logic first_d;
  logic [7:0] seq_q;
  logic [7:0] seq_d;
  // Fault timers.
  logic [WatchdogW-1:0] watchdog_q;
  logic [WatchdogW-1:0] watchdog_d;
  logic stuck_watch_q;
  logic stuck_watch_d;
  logic [StuckW-1:0] stuck_count_q;
  logic [StuckW-1:0] stuck_count_d;
  logic [LowW-1:0] low_count_q;
  logic [LowW-1:0] low_count_d;
  logic [PollPeriodW-1:0] poll_count_q;
  logic [PollPeriodW-1:0] poll_count_d;
  event_t event_q;
  event_t event_d;

  // -----------------------------------------------------------------------------------------------
  // Next enabled init entry at or after entry_q
  // -----------------------------------------------------------------------------------------------

  logic next_found;
  logic [EntryW-1:0] next_entry;
  logic [SpiAddrW-1:0] next_addr;
  logic [7:0] next_data;
  logic [7:0] next_mask;

  always_comb begin
    next_found = 1'b0;
    next_entry = EntryW'(InitEntries);
    next_addr  = '0;
    next_data  = '0;
    next_mask  = '0;
    // Walk downwards so that the lowest qualifying index is the one left standing.
    for (int entry = InitEntries - 1; entry >= 0; entry--) begin
      if (cfg_i.init_table[entry].enable && EntryW'(entry) >= entry_q) begin
        next_found = 1'b1;
        next_entry = EntryW'(entry);
        next_addr  = cfg_i.init_table[entry].addr;
        next_data  = cfg_i.init_table[entry].data;
        next_mask  = cfg_i.init_table[entry].mask;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------------

  logic streaming;
  logic data_done;
  logic readback_match;
  logic watchdog_feed;
  logic watchdog_running;
  logic watchdog_expired;
  logic stuck_detected;
  logic poll_expired;
  logic [PollPeriodW-1:0] poll_period;
  logic start_init;
  logic enter_stream;
  logic enter_run;
  logic enter_poll;
  logic sample_event;
  logic [TimeW-1:0] sample_event_time;
  logic sample_event_polled;

  assign streaming = (state_q == SensRun) || (state_q == SensPoll);
  // In RUN and POLL every transfer this controller owns is a sample read.
  assign data_done = done_i && outstanding_q && streaming;
  assign readback_match = (rdata_i[0] & entry_mask_q) == (entry_data_q & entry_mask_q);
  assign watchdog_feed = (state_q == SensRun && qualify_i) || (state_q == SensPoll && data_done);
  // In RUN the watchdog measures the time between data-ready pulses. In POLL the reads are
  // timed by the controller itself, so it guards only a poll read that does not complete: a
  // POLL_PERIOD longer than watchdog_cycles must not make the sensor stale between polls.
  assign watchdog_running = (state_q == SensRun)
      || (state_q == SensPoll && (pending_q || outstanding_q));
  assign watchdog_expired = watchdog_running && !watchdog_feed && (watchdog_q == WatchdogLast);
  assign stuck_detected = (state_q == SensRun) && stuck_watch_q && int_sync_i
      && (stuck_count_q == StuckLast);
  assign poll_expired = (state_q == SensPoll) && (poll_count_q == '0);
  // A zero period would stop polling altogether; one cycle is the shortest meaningful period.
  assign poll_period = (cfg_i.poll_period == '0) ? PollPeriodMin : cfg_i.poll_period;

  always_comb begin
    state_d = state_q;
    entry_d = entry_q;
    scan_d = scan_q;
    readback_d = readback_q;
    entry_addr_d = entry_addr_q;
    entry_data_d = entry_data_q;
    entry_mask_d = entry_mask_q;
    attempts_d = attempts_q;
    format_d = format_q;
    pending_d = pending_q;
    outstanding_d = outstanding_q;
    sample_time_d = sample_time_q;
    overrun_d = overrun_q;
    polled_d = polled_q;
    first_d = first_q;
    seq_d = seq_q;
    watchdog_d = watchdog_q;
    stuck_watch_d = stuck_watch_q;
    stuck_count_d = stuck_count_q;
    low_count_d = low_count_q;
    poll_count_d = poll_count_q;
    event_d = '0;

    start_init = 1'b0;
    enter_stream = 1'b0;
    enter_run = 1'b0;
    enter_poll = 1'b0;
    sample_event = 1'b0;
    sample_event_time = timestamp_i;
    sample_event_polled = 1'b0;

    // The request is taken at the granting edge; the controller then waits for its done_i.
    if (grant_i) begin
      pending_d = 1'b0;
      outstanding_d = 1'b1;
      if (streaming) begin
        seq_d = seq_q + 8'd1;
        first_d = 1'b0;
        overrun_d = 1'b0;
        polled_d = 1'b0;
        event_d.sample = 1'b1;
      end
    end else if (done_i) begin
      outstanding_d = 1'b0;
    end

    // Timers that run inside their state; entering a state reloads them below.
    if (watchdog_running && !watchdog_expired) begin
      watchdog_d = watchdog_feed ? '0 : watchdog_q + WatchdogW'(1);
    end
    if (state_q == SensRun && stuck_watch_q) begin
      if (!int_sync_i || stuck_detected) begin
        stuck_watch_d = 1'b0;
      end else begin
        stuck_count_d = stuck_count_q + StuckW'(1);
      end
    end
    if (state_q == SensRun && data_done) begin
      // The window of 2H cycles starts in the cycle after the read's done_i.
      stuck_watch_d = 1'b1;
      stuck_count_d = '0;
    end
    if (state_q == SensPoll) begin
      poll_count_d = poll_expired ? poll_period - PollPeriodMin : poll_count_q - PollPeriodMin;
      if (int_sync_i) begin
        low_count_d = '0;
      end else if (low_count_q != LowNeeded) begin
        low_count_d = low_count_q + LowW'(1);
      end
    end

    if (!cfg_i.enable) begin
      // Withdraw any request; a transfer already granted still completes and is ignored.
      state_d   = SensDisabled;
      pending_d = 1'b0;
    end else if (restart_i) begin
      start_init = 1'b1;
    end else begin
      unique case (state_q)
        SensDisabled: begin
          start_init = 1'b1;
        end
        SensInit: begin
          if (scan_q) begin
            // A response still due from before the (re)start is discarded: wait for it.
            if (!outstanding_q) begin
              if (next_found) begin
                entry_d = next_entry;
                entry_addr_d = next_addr;
                entry_data_d = next_data;
                entry_mask_d = next_mask;
                readback_d = 1'b0;
                scan_d = 1'b0;
                pending_d = 1'b1;
              end else begin
                enter_stream = 1'b1;
              end
            end
          end else if (done_i && outstanding_q) begin
            if (!readback_q) begin
              readback_d = 1'b1;
              pending_d  = 1'b1;
            end else if (readback_match) begin
              if (entry_addr_q == AdxlDataFormat) begin
                format_d = entry_data_q;
              end
              entry_d = entry_q + EntryW'(1);
              readback_d = 1'b0;
              scan_d = 1'b1;
            end else if (attempts_q + AttemptW'(1) >= AttemptLimit) begin
              attempts_d = AttemptLimit;
              state_d = SensFailed;
              event_d.failed = 1'b1;
            end else begin
              attempts_d = attempts_q + AttemptW'(1);
              entry_d = EntryFirst;
              readback_d = 1'b0;
              scan_d = 1'b1;
            end
          end
        end
        SensRun: begin
          if (watchdog_expired) begin
            event_d.stale = 1'b1;
            start_init = 1'b1;
          end else begin
            if (qualify_i) begin
              sample_event = 1'b1;
            end
            if (stuck_detected) begin
              event_d.stuck = 1'b1;
              enter_poll = 1'b1;
            end else if (cfg_i.force_poll) begin
              enter_poll = 1'b1;
            end
          end
        end
        SensPoll: begin
          if (watchdog_expired) begin
            event_d.stale = 1'b1;
            start_init = 1'b1;
          end else begin
            if (poll_expired) begin
              sample_event = 1'b1;
              sample_event_time = time_i;
              sample_event_polled = 1'b1;
            end
            // Back to interrupt-driven reads once INT has been low long enough, with no
            // transfer in flight so that the stuck check after the next read is clean.
            if (!cfg_i.force_poll && low_count_d == LowNeeded && !outstanding_d) begin
              enter_run = 1'b1;
            end
          end
        end
        SensFailed: begin
        end
        default: begin
          start_init = 1'b1;
        end
      endcase
    end

    if (start_init) begin
      state_d = SensInit;
      entry_d = EntryFirst;
      scan_d = 1'b1;
      readback_d = 1'b0;
      attempts_d = '0;
      pending_d = 1'b0;
      overrun_d = 1'b0;
      polled_d = 1'b0;
      stuck_watch_d = 1'b0;
    end

    if (enter_stream) begin
      first_d = 1'b1;
      event_d.init_done = 1'b1;
      if (cfg_i.force_poll) begin
        enter_poll = 1'b1;
      end else begin
        enter_run = 1'b1;
      end
    end

    if (enter_run) begin
      state_d = SensRun;
      watchdog_d = '0;
      stuck_watch_d = 1'b0;
      // Data-ready may already be high (the last init write enables it, and it stays high
      // until the data registers are read): serve it at once with the held timestamp.
      if (level_i) begin
        sample_event = 1'b1;
        sample_event_time = timestamp_i;
        sample_event_polled = 1'b0;
      end
    end

    if (enter_poll) begin
      state_d = SensPoll;
      watchdog_d = '0;
      stuck_watch_d = 1'b0;
      poll_count_d = poll_period;
      low_count_d = '0;
    end

    // A new data-ready (or poll instant) before the pending read was granted replaces its
    // timestamp and marks the read OVERRUN.
    if (sample_event) begin
      if (pending_q && !grant_i) begin
        overrun_d = 1'b1;
      end
      pending_d = 1'b1;
      sample_time_d = sample_event_time;
      polled_d = sample_event_polled;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Every enabled sensor starts its init table at entry 0 after reset.
      state_q <= SensInit;
      entry_q <= EntryFirst;
      scan_q <= 1'b1;
      readback_q <= 1'b0;
      entry_addr_q <= '0;
      entry_data_q <= '0;
      entry_mask_q <= '0;
      attempts_q <= '0;
      format_q <= '0;
      pending_q <= 1'b0;
      outstanding_q <= 1'b0;
      sample_time_q <= '0;
      overrun_q <= 1'b0;
      polled_q <= 1'b0;
      first_q <= 1'b0;
      seq_q <= '0;
      watchdog_q <= '0;
      stuck_watch_q <= 1'b0;
      stuck_count_q <= '0;
      low_count_q <= '0;
      poll_count_q <= '0;
      event_q <= '0;
    end else begin
      state_q <= state_d;
      entry_q <= entry_d;
      scan_q <= scan_d;
      readback_q <= readback_d;
      entry_addr_q <= entry_addr_d;
      entry_data_q <= entry_data_d;
      entry_mask_q <= entry_mask_d;
      attempts_q <= attempts_d;
      format_q <= format_d;
      pending_q <= pending_d;
      outstanding_q <= outstanding_d;
      sample_time_q <= sample_time_d;
      overrun_q <= overrun_d;
      polled_q <= polled_d;
      first_q <= first_d;
      seq_q <= seq_d;
      watchdog_q <= watchdog_d;
      stuck_watch_q <= stuck_watch_d;
      stuck_count_q <= stuck_count_d;
      low_count_q <= low_count_d;
      poll_count_q <= poll_count_d;
      event_q <= event_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------

  // A pending request is held back while this sensor's previous transfer is still granted.
  assign req_valid_o = pending_q && !outstanding_q;

  always_comb begin
    req_o = '0;
    if (state_q == SensInit) begin
      req_o.cls = ClassMaint;
      req_o.cmd.read = readback_q;
      req_o.cmd.addr = entry_addr_q;
      req_o.cmd.nbytes = MaintBytes;
      req_o.cmd.wdata[0] = readback_q ? 8'h00 : entry_data_q;
    end else begin
      req_o.cls = ClassData;
      req_o.cmd.read = 1'b1;
      req_o.cmd.addr = AdxlDataX0;
      req_o.cmd.nbytes = SampleBytes;
      req_o.meta.timestamp = sample_time_q;
      req_o.meta.flags[FlagPolled] = polled_q;
      req_o.meta.flags[FlagOverrun] = overrun_q;
      req_o.meta.flags[FlagFirst] = first_q;
      req_o.meta.seq = seq_q;
      req_o.meta.format = format_q;
    end
  end

  always_comb begin
    status_o = '0;
    status_o.state = state_q;
    status_o.attempts = attempts_q;
    status_o.format = format_q;
  end

  assign event_o = event_q;

  // Only the first read byte is compared; the others belong to sample reads.
  logic unused_rdata;
  assign unused_rdata = ^rdata_i[MaxBurstBytes-1:1];

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic withdraw;
  assign withdraw = start_init || !cfg_i.enable;

  grant_needs_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> req_valid_o)
  else $error("grant_i without req_valid_o");

  no_request_while_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q |-> !req_valid_o)
  else $error("request presented while a granted transfer is outstanding");

  valid_falls_after_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |=> !req_valid_o)
  else $error("req_valid_o still high after the grant");

  // Class and command together, and their value in the previous cycle.
  logic [$bits(req_o.cls)+$bits(req_o.cmd)-1:0] req_command;
  logic [$bits(req_o.cls)+$bits(req_o.cmd)-1:0] req_command_past;
  assign req_command = {req_o.cls, req_o.cmd};
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_command_past <= '0;
    end else begin
      req_command_past <= req_command;
    end
  end

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !grant_i && !withdraw |=> req_valid_o && req_command == req_command_past)
  else $error("request class or command changed before the grant");

  one_done_per_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> outstanding_q && !grant_i)
  else $error("done_i without a granted transfer");

  state_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {SensDisabled, SensInit, SensRun, SensPoll, SensFailed})
  else $error("illegal sensor state %0d", state_q);

  attempts_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) attempts_q <= AttemptLimit)
  else $error("attempt count %0d above the limit", attempts_q);

  no_request_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {SensDisabled, SensFailed} |-> !req_valid_o)
  else $error("request presented while disabled or failed");

  failed_only_after_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SensFailed |-> attempts_q == AttemptLimit)
  else $error("FAILED before the last retry");

  // Init responses counted at the ports since the last restart: FAILED comes right after a
  // response, with the failed event, and only after the first attempt and InitRetries retries
  // have each had at least a write and its readback answered.
  localparam logic [7:0] MinResponsesBeforeFail = 8'(2 * (InitRetries + 1) - 1);
  logic [7:0] init_responses_q;
  logic [7:0] init_responses_past_q;
  logic       done_past_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_responses_q      <= '0;
      init_responses_past_q <= '0;
      done_past_q           <= 1'b0;
    end else begin
      init_responses_past_q <= init_responses_q;
      done_past_q           <= done_i;
      if (restart_i) begin
        init_responses_q <= '0;
      end else if (done_i && state_q == SensInit && init_responses_q != '1) begin
        init_responses_q <= init_responses_q + 8'd1;
      end
    end
  end

  failed_at_a_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != SensFailed ##1 state_q == SensFailed |->
      done_past_q && event_o.failed && init_responses_past_q >= MinResponsesBeforeFail)
  else $error("FAILED entered without a final readback response");
`endif

endmodule
