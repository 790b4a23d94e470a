// Per-sensor controller of the ivory-accel sequencer: writes and reads back the init table
// with retries, requests a six-byte sample read on each qualified data-ready (or poll
// expiry), and handles the watchdog, a stuck INT line (after one re-read) and a failed init on
// its own. With I2C set it also acts on the I2C engine's response error (the I2C sequencer's
// specification, sections 8 and 11).
module ivory_sensor_ctrl
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault,
    parameter type cfg_t = sensor_cfg_t,
    parameter type req_t = sensor_req_t,
    parameter type status_t = sensor_status_t,
    parameter type event_t = sensor_event_t,
    // What done_i delivers: the read bytes, and with I2C set also the response error (a struct
    // with fields err and rdata, ivory_accel_i2c_pkg::i2c_done_t).
    parameter type rdata_t = logic [MaxBurstBytes-1:0][7:0],
    // I2C behaviour: response errors, and event_t has a nack field. The error codes are the I2C
    // engine's (the I2C sequencer's specification, section 4.7); the I2C top passes its package's
    // values.
    parameter bit I2C = 1'b0,
    parameter logic [1:0] ERR_NONE = 2'd0,
    parameter logic [1:0] ERR_ADDR_NACK = 2'd1,
    parameter logic [1:0] ERR_DATA_NACK = 2'd2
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
    input rdata_t rdata_i,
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
  // Re-read mark: the last stuck window ended with INT high and its sample was read again.
  logic reread_q;
  logic reread_d;
  // INT high in every cycle since the last DATA grant, and that taken for the window at the
  // read's response (a read granted during the window must not reload it): only a window of
  // a read with INT held high is a sample held through the burst (or a stuck line), and not a
  // rise that the qualifier serves.
  logic int_held_q;
  logic int_held_d;
  logic window_held_q;
  logic window_held_d;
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
  logic stuck_window_end;
  logic held_window_end;
  logic reread_event;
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
  // The transfer that done_i ends failed on the bus (I2C only; an SPI response has no error).
  logic bus_error;
  // The init write or readback that done_i ends is a failed attempt.
  logic attempt_failed;

  assign streaming = (state_q == SensRun) || (state_q == SensPoll);
  // In RUN and POLL every transfer this controller owns is a sample read.
  assign data_done = done_i && outstanding_q && streaming;

  // The SPI and I2C builds differ only inside generate branches and in procedural branches
  // guarded by the parameter I2C, so the SPI build elaborates to the same logic as before the
  // I2C generalisation (the I2C sequencer's specification, section 11). Both branches share one
  // label, so bus_error calls gen_response.done_error() in either build.
  if (I2C) begin : gen_response
    // The transfer that done_i ends failed on the bus (NACK or stuck bus). done_i comes only
    // to the owner of the transfer.
    function automatic logic done_error();
      return done_i && rdata_i.err != ERR_NONE;
    endfunction
    assign readback_match = (rdata_i.rdata[0] & entry_mask_q) == (entry_data_q & entry_mask_q);
  end else begin : gen_response
    // SPI responses carry no error.
    function automatic logic done_error();
      return 1'b0;
    endfunction
    assign readback_match = (rdata_i[0] & entry_mask_q) == (entry_data_q & entry_mask_q);
  end
  assign bus_error = I2C && gen_response.done_error();
  // A readback that differs under the entry's mask, or with I2C a write or readback that failed
  // on the bus (the I2C sequencer's specification, section 8).
  assign attempt_failed = bus_error || (readback_q && !readback_match);
  assign watchdog_feed = (state_q == SensRun && qualify_i) || (state_q == SensPoll && data_done);
  // In RUN the watchdog measures the time between data-ready pulses. In POLL the reads are
  // timed by the controller itself, so it guards only a poll read that does not complete: a
  // POLL_PERIOD longer than watchdog_cycles must not make the sensor stale between polls.
  assign watchdog_running = (state_q == SensRun)
      || (state_q == SensPoll && (pending_q || outstanding_q));
  assign watchdog_expired = watchdog_running && !watchdog_feed && (watchdog_q == WatchdogLast);
  // The last cycle of a stuck window with INT high in all of its cycles (the window closes at
  // the first low cycle). If INT was also high in every cycle since the read's grant, the
  // first such window is taken as a sample that the part loaded at the end of the burst and is
  // read again, and the window after that re-read ending so too means a stuck line. INT seen
  // low since the grant means a new rise, which the qualifier serves. A DATA read granted
  // during the window ends it with no verdict: that read takes whatever the part loaded, and
  // its own window decides (section 6).
  assign stuck_window_end = (state_q == SensRun) && stuck_watch_q && int_sync_i && !grant_i
      && (stuck_count_q == StuckLast);
  assign held_window_end = stuck_window_end && window_held_q;
  assign reread_event = held_window_end && !reread_q;
  assign stuck_detected = held_window_end && reread_q;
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
    reread_d = reread_q;
    int_held_d = int_held_q && int_sync_i;
    window_held_d = window_held_q;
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
        int_held_d = int_sync_i;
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
      if (!int_sync_i) begin
        // INT seen low: the read before was healthy, and so was the one before a re-read.
        stuck_watch_d = 1'b0;
        reread_d = 1'b0;
      end else if (grant_i) begin
        // The next read is on its way: it clears a held sample, its window decides.
        stuck_watch_d = 1'b0;
      end else if (stuck_window_end) begin
        stuck_watch_d = 1'b0;
        if (!window_held_q) begin
          // A rise since the grant: a new data-ready, not a held sample.
          reread_d = 1'b0;
        end
      end else begin
        stuck_count_d = stuck_count_q + StuckW'(1);
      end
    end
    if (state_q == SensRun && data_done) begin
      // The window of 2H cycles starts in the cycle after the read's done_i.
      stuck_watch_d = 1'b1;
      stuck_count_d = '0;
      window_held_d = int_held_q && int_sync_i;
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
            if (attempt_failed) begin
              if (attempts_q + AttemptW'(1) >= AttemptLimit) begin
                attempts_d = AttemptLimit;
                state_d = SensFailed;
                event_d.failed = 1'b1;
              end else begin
                attempts_d = attempts_q + AttemptW'(1);
                entry_d = EntryFirst;
                readback_d = 1'b0;
                scan_d = 1'b1;
              end
            end else if (!readback_q) begin
              readback_d = 1'b1;
              pending_d  = 1'b1;
            end else begin
              if (entry_addr_q == AdxlDataFormat) begin
                format_d = entry_data_q;
              end
              entry_d = entry_q + EntryW'(1);
              readback_d = 1'b0;
              scan_d = 1'b1;
            end
          end
        end
        SensRun: begin
          if (watchdog_expired) begin
            event_d.stale = 1'b1;
            start_init = 1'b1;
          end else if (data_done && bus_error) begin
            // A sample read that failed on the bus gives no frame (the top drops it) and init
            // starts again: the part may have lost power or its configuration.
            start_init = 1'b1;
          end else begin
            if (qualify_i) begin
              sample_event = 1'b1;
            end
            // The re-read goes the way of a qualify pulse (OVERRUN, FIRST, sequence number),
            // timed at this cycle; with a qualify pulse in the same cycle it is the newer event.
            if (reread_event) begin
              sample_event = 1'b1;
              sample_event_time = time_i;
              reread_d = 1'b1;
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
          end else if (data_done && bus_error) begin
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
      reread_d = 1'b0;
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
      reread_d = 1'b0;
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
      reread_d = 1'b0;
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
      reread_q <= 1'b0;
      int_held_q <= 1'b0;
      window_held_q <= 1'b0;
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
      reread_q <= reread_d;
      int_held_q <= int_held_d;
      window_held_q <= window_held_d;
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

  // Only the first read byte is compared; the others belong to sample reads.
  logic unused_rdata;

  if (I2C) begin : gen_event
    // A NACK on the address or on a byte the master sent: one pulse per transfer, also for a
    // response that a restart discards (NACK_COUNT counts every NACKed transfer). The nack
    // field exists only in the I2C event type; event_q leaves it zero.
    logic   nack_event_q;
    event_t nack_only;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nack_event_q <= 1'b0;
      end else begin
        nack_event_q <= done_i && (rdata_i.err == ERR_ADDR_NACK || rdata_i.err == ERR_DATA_NACK);
      end
    end

    always_comb begin
      nack_only = '0;
      nack_only.nack = nack_event_q;
    end

    assign event_o = event_q | nack_only;
    assign unused_rdata = ^rdata_i.rdata[MaxBurstBytes-1:1];
  end else begin : gen_event
    assign event_o = event_q;
    assign unused_rdata = ^rdata_i[MaxBurstBytes-1:1];
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Port-level monitor: grants, responses and the init table walk as seen at the ports,
  // apart from the design's own state. It follows the specification's INIT (section 6): for
  // each enabled table entry in order a one-byte MAINT write and then its one-byte readback;
  // a readback that differs under the entry's mask is a failed attempt and starts the table
  // again. With I2C set, a write or readback whose response carries an error is a failed attempt
  // too, and a sample read with an error starts INIT again (the I2C sequencer's specification,
  // section 8). Counting starts afresh at a restart, while the sensor is disabled, at the stale
  // event (the watchdog starts INIT again) and at a failed sample read. A transfer granted
  // before such a start is not counted. The checks assume what the register block guarantees:
  // the active init table changes only with a restart or while the sensor is disabled.
  localparam int unsigned PosW = $clog2(InitEntries + 1);
  localparam logic [2:0] FailLimit = 3'(InitRetries + 1);

  logic mon_start;
  logic mon_grant;
  logic mon_maint_req;
  // The response at done_i carries an error (I2C only), and it ends a sample read.
  logic mon_error;
  logic mon_data_error;
  logic [7:0] mon_first_byte;
  // Granted, done not seen yet; counted (not discarded by a start); a readback; a sample read.
  logic open_q;
  logic open_counted_q;
  logic open_readback_q;
  logic open_data_q;
  // Next table position to look at, and the entry whose write was granted last.
  logic [PosW-1:0] pos_q;
  logic expect_readback_q;
  logic [PosW-1:0] cur_entry_q;
  logic [SpiAddrW-1:0] cur_addr_q;
  logic [7:0] cur_data_q;
  logic [7:0] cur_mask_q;
  // Readback responses that differed under the mask since counting started.
  logic [2:0] failures_q;
  logic grant_past_q;
  logic failed_past_q;
  logic hold_past_q;
  logic [$bits(req_o.cls)+$bits(req_o.cmd)-1:0] req_command;
  logic [$bits(req_o.cls)+$bits(req_o.cmd)-1:0] req_command_past_q;
  // First enabled entry at or after pos_q in the active table.
  logic next_found_m;
  logic [PosW-1:0] next_entry_m;
  logic [SpiAddrW-1:0] next_addr_m;
  logic [7:0] next_data_m;
  logic [7:0] next_mask_m;
  logic readback_differs;
  logic write_as_table;
  logic readback_as_table;

  if (I2C) begin : gen_monitor_response
    assign mon_error = done_i && rdata_i.err != ERR_NONE;
    assign mon_first_byte = rdata_i.rdata[0];
  end else begin : gen_monitor_response
    assign mon_error = 1'b0;
    assign mon_first_byte = rdata_i[0];
  end

  assign mon_data_error = mon_error && open_q && open_data_q;
  assign mon_start = restart_i || !cfg_i.enable || event_o.stale || mon_data_error;
  assign mon_grant = grant_i && req_valid_o;
  assign mon_maint_req = req_o.cls == ClassMaint;
  assign req_command = {req_o.cls, req_o.cmd};
  assign readback_differs = ((mon_first_byte ^ cur_data_q) & cur_mask_q) != '0;

  always_comb begin
    next_found_m = 1'b0;
    next_entry_m = PosW'(InitEntries);
    next_addr_m  = '0;
    next_data_m  = '0;
    next_mask_m  = '0;
    for (int entry = InitEntries - 1; entry >= 0; entry--) begin
      if (cfg_i.init_table[entry].enable && PosW'(entry) >= pos_q) begin
        next_found_m = 1'b1;
        next_entry_m = PosW'(entry);
        next_addr_m  = cfg_i.init_table[entry].addr;
        next_data_m  = cfg_i.init_table[entry].data;
        next_mask_m  = cfg_i.init_table[entry].mask;
      end
    end
  end

  // The MAINT request presented is the next table write, or the readback of the last write.
  assign write_as_table = !req_o.cmd.read && next_found_m && req_o.cmd.addr == next_addr_m
      && req_o.cmd.wdata[0] == next_data_m && req_o.cmd.nbytes == BurstCountW'(1);
  assign readback_as_table = req_o.cmd.read && req_o.cmd.addr == cur_addr_q
      && req_o.cmd.nbytes == BurstCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_counted_q <= 1'b0;
      open_readback_q <= 1'b0;
      open_data_q <= 1'b0;
      pos_q <= '0;
      expect_readback_q <= 1'b0;
      cur_entry_q <= '0;
      cur_addr_q <= '0;
      cur_data_q <= '0;
      cur_mask_q <= '0;
      failures_q <= '0;
      grant_past_q <= 1'b0;
      failed_past_q <= 1'b0;
      hold_past_q <= 1'b0;
      req_command_past_q <= '0;
    end else begin
      grant_past_q <= mon_grant;
      failed_past_q <= status_o.state == SensFailed;
      hold_past_q <= req_valid_o && !grant_i && !restart_i && cfg_i.enable;
      req_command_past_q <= req_command;
      if (mon_grant) begin
        open_q <= 1'b1;
        open_counted_q <= !mon_start && mon_maint_req;
        open_readback_q <= req_o.cmd.read;
        open_data_q <= !mon_maint_req;
      end else if (done_i) begin
        open_q <= 1'b0;
      end
      if (mon_start) begin
        // A transfer still open at a start is not counted: its response is discarded.
        open_counted_q <= 1'b0;
        pos_q <= '0;
        expect_readback_q <= 1'b0;
        failures_q <= '0;
      end else if (mon_grant && mon_maint_req && !req_o.cmd.read) begin
        expect_readback_q <= 1'b1;
        cur_entry_q <= next_entry_m;
        cur_addr_q <= next_addr_m;
        cur_data_q <= next_data_m;
        cur_mask_q <= next_mask_m;
      end else if (done_i && open_q && open_counted_q && (open_readback_q || mon_error)) begin
        expect_readback_q <= 1'b0;
        if (readback_differs || mon_error) begin
          pos_q <= '0;
          failures_q <= (failures_q == '1) ? failures_q : failures_q + 3'd1;
        end else begin
          pos_q <= cur_entry_q + PosW'(1);
        end
      end
    end
  end

  // Port-level monitor of the stuck rule (section 6). The window is the 2H (sclk_div) cycles
  // after the response of a DATA read in RUN; the monitor counts it to its end and notes
  // whether INT (the synchronized level) was high in all of its cycles and in every cycle from
  // the read's grant to its response (held_q, taken into win_held_q at the response).
  // high_window_q is the re-read mark as the ports show it: the last window that ended did so
  // with INT held high, and no window has seen INT low since. Outside RUN there is no window
  // and no mark: entering RUN or POLL and starting INIT clear the mark, and every way into RUN
  // passes through INIT or POLL.
  localparam int unsigned WindowW = $clog2(CFG.sclk_div + 1);
  localparam logic [WindowW-1:0] WindowLast = WindowW'(CFG.sclk_div - 1);

  logic mon_data_done;
  logic mon_window_last;
  logic mon_window_high;
  logic win_open_q;
  logic win_high_q;
  logic held_q;
  logic win_held_q;
  logic [WindowW-1:0] win_count_q;
  logic high_window_q;
  // Registered from the last cycle of a window that ended with INT high and no start in that
  // cycle: the first such window (a re-read is due) or the one after a re-read (stuck is due),
  // with the time base of that cycle and whether a read was pending there and not granted.
  logic reread_due_q;
  logic stuck_due_q;
  logic [TimeW-1:0] reread_time_q;
  logic reread_overrun_q;

  assign mon_data_done = done_i && open_q && open_data_q && status_o.state == SensRun;
  assign mon_window_last = status_o.state == SensRun && win_open_q && win_count_q == WindowLast
      && !grant_i;
  assign mon_window_high = mon_window_last && win_high_q && int_sync_i && win_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_open_q <= 1'b0;
      win_high_q <= 1'b0;
      held_q <= 1'b0;
      win_held_q <= 1'b0;
      win_count_q <= '0;
      high_window_q <= 1'b0;
      reread_due_q <= 1'b0;
      stuck_due_q <= 1'b0;
      reread_time_q <= '0;
      reread_overrun_q <= 1'b0;
    end else begin
      reread_due_q <= mon_window_high && !high_window_q && !mon_start;
      stuck_due_q <= mon_window_high && high_window_q && !mon_start;
      reread_time_q <= time_i;
      reread_overrun_q <= req_valid_o && !grant_i;
      if (grant_i && status_o.state inside {SensRun, SensPoll}) begin
        held_q <= int_sync_i;
      end else if (!int_sync_i) begin
        held_q <= 1'b0;
      end
      if (status_o.state != SensRun) begin
        win_open_q <= 1'b0;
        high_window_q <= 1'b0;
      end else begin
        if (win_open_q && !int_sync_i) begin
          high_window_q <= 1'b0;
        end
        if (win_open_q && grant_i) begin
          // A DATA grant ends the window with no verdict.
          win_open_q <= 1'b0;
        end else if (mon_window_last) begin
          win_open_q <= 1'b0;
          high_window_q <= mon_window_high;
        end else if (win_open_q) begin
          win_count_q <= win_count_q + WindowW'(1);
          win_high_q  <= win_high_q && int_sync_i;
        end
        // A response in the last cycle of a window ends that window and starts the next.
        if (mon_data_done) begin
          win_open_q  <= 1'b1;
          win_high_q  <= 1'b1;
          win_held_q  <= held_q && int_sync_i;
          win_count_q <= '0;
        end
      end
    end
  end

`ifdef FORMAL
  // One-expression forms of the checks below, for the formal proof (tests/accel_seq/formal).
  always_comb begin
    if (rst_ni) begin
      state_legal_f :
      assert (status_o.state inside {SensDisabled, SensInit, SensRun, SensPoll, SensFailed});
      no_request_when_idle_f :
      assert (!(status_o.state inside {SensDisabled, SensFailed}) || !req_valid_o);
      one_request_outstanding_f : assert (!open_q || !req_valid_o);
      valid_falls_after_grant_f : assert (!grant_past_q || !req_valid_o);
      request_stable_f :
      assert (!hold_past_q || event_o.stale || (req_valid_o && req_command == req_command_past_q));
      failed_exactly_f : assert ((status_o.state == SensFailed) == (failures_q == FailLimit));
      failures_bounded_f : assert (failures_q <= FailLimit);
      attempts_reported_f :
      assert (status_o.state == SensDisabled || event_o.stale || status_o.attempts == failures_q);
      failed_event_f : assert (event_o.failed == (status_o.state == SensFailed && !failed_past_q));
      init_write_as_table_f :
      assert (!req_valid_o || !mon_maint_req || mon_start || expect_readback_q || write_as_table);
      readback_as_table_f :
      assert (!req_valid_o || !mon_maint_req || mon_start || !expect_readback_q ||
          readback_as_table);
      stuck_after_reread_f : assert (event_o.stuck == (stuck_due_q && !event_o.stale));
      reread_pending_f :
      assert (!reread_due_q || event_o.stale || ((req_valid_o || open_q) &&
          req_o.meta.timestamp == reread_time_q && !req_o.meta.flags[FlagPolled] &&
          (!reread_overrun_q || req_o.meta.flags[FlagOverrun])));
    end
  end

  // Strengthening invariants on internal state, for the induction only: they tie the
  // design's init walk (entry, phase, captured entry fields, attempt count) to the monitor.
  always_comb begin
    if (rst_ni) begin
      inv_outstanding_f : assert (outstanding_q == open_q);
      // A counted transfer is an init access; a transfer outstanding in RUN or POLL is a
      // sample read (the I2C error rules tell the two apart by the class granted).
      inv_counted_is_maint_f : assert (!(open_counted_q && open_data_q));
      // FAILED is entered at a response and takes no grant.
      inv_failed_idle_f : assert (state_q != SensFailed || !outstanding_q);
      // A response still due in the scan belongs to a transfer from before a (re)start.
      inv_scan_outstanding_f :
      assert (!(state_q == SensInit && scan_q && outstanding_q) ||
          (entry_q == EntryFirst && attempts_q == '0));
      inv_stream_data_f :
      assert (!((state_q == SensRun || state_q == SensPoll) && outstanding_q) || open_data_q);
      inv_no_pending_when_idle_f :
      assert (!(state_q inside {SensDisabled, SensFailed}) || !pending_q);
      inv_no_pending_in_scan_f : assert (!(state_q == SensInit && scan_q && pending_q));
      inv_init_one_request_f : assert (!(state_q == SensInit && outstanding_q && pending_q));
      inv_failures_in_init_f : assert (state_q != SensInit || failures_q < FailLimit);
      inv_attempts_f : assert (attempts_q <= FailLimit);
      inv_counted_f :
      assert ((open_q && open_counted_q) == (outstanding_q && state_q == SensInit && !scan_q));
      inv_readback_phase_f :
      assert (!(outstanding_q && state_q == SensInit && !scan_q) || open_readback_q == readback_q);
      inv_expect_f :
      assert (expect_readback_q ==
          (state_q == SensInit && !scan_q && (readback_q || outstanding_q)));
      inv_current_entry_f :
      assert (!expect_readback_q || (cur_entry_q == entry_q && cur_addr_q == entry_addr_q &&
          cur_data_q == entry_data_q && cur_mask_q == entry_mask_q));
      inv_scan_position_f :
      assert (!(state_q == SensInit && scan_q) || event_o.stale || pos_q == entry_q);
      inv_pending_write_f :
      assert (!(state_q == SensInit && !scan_q && !readback_q && !outstanding_q) || restart_i ||
          !cfg_i.enable || (next_found_m && next_entry_m == entry_q && next_addr_m == entry_addr_q
          && next_data_m == entry_data_q && next_mask_m == entry_mask_q));
      // The design's stuck window and re-read mark against the monitor's: the design closes
      // its window at the first low cycle, the monitor counts on with INT seen low.
      inv_window_f :
      assert (!(state_q == SensRun && stuck_watch_q) ||
          (win_open_q && win_high_q && win_count_q == stuck_count_q));
      inv_window_open_f :
      assert (!(state_q == SensRun && win_open_q && win_high_q) || stuck_watch_q);
      inv_window_count_f : assert (!win_open_q || win_count_q <= WindowLast);
      inv_reread_f : assert (state_q != SensRun || reread_q == high_window_q);
      inv_held_f : assert (int_held_q == held_q);
      inv_window_held_f :
      assert (!(state_q == SensRun && stuck_watch_q) || window_held_q == win_held_q);
      // The mark is set only as a window ends, so a window already seen low has cleared it.
      inv_window_low_f : assert (!(win_open_q && !win_high_q) || !high_window_q);
      inv_reread_idle_f : assert (!(state_q inside {SensInit, SensPoll, SensFailed}) || !reread_q);
    end
  end
`else
  // The checks look one edge ahead (1'b1 |=> check): the first edge of a simulation samples
  // the power-up state before any reset.
  state_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> status_o.state inside {SensDisabled, SensInit, SensRun, SensPoll, SensFailed})
  else $error("illegal sensor state %0d", status_o.state);

  no_request_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.state inside {SensDisabled, SensFailed} |-> !req_valid_o)
  else $error("request presented while disabled or failed");

  // At most one request outstanding: no request while a granted transfer waits for its done.
  one_request_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> !req_valid_o)
  else $error("request presented while a granted transfer is outstanding");

  valid_falls_after_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_past_q |-> !req_valid_o)
  else $error("req_valid_o still high after the grant");

  // Class and command hold until the grant, unless a restart, a disable or the stale event
  // withdraws or replaces the request.
  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_past_q |-> event_o.stale || (req_valid_o && req_command == req_command_past_q))
  else $error("request class or command changed before the grant");

  // FAILED exactly after the first attempt and InitRetries retries failed, never fewer and
  // never more; the failed event in the first FAILED cycle only.
  failed_exactly_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> (status_o.state == SensFailed) == (failures_q == FailLimit))
  else $error("state %0d after %0d failed init attempts", status_o.state, failures_q);

  failures_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> failures_q <= FailLimit)
  else $error("%0d failed init attempts without FAILED", failures_q);

  // In the cycle of the stale event INIT has already started afresh; the count follows.
  attempts_reported_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.state != SensDisabled && !event_o.stale |-> status_o.attempts == failures_q)
  else $error("ATTEMPTS %0d, %0d failed attempts seen", status_o.attempts, failures_q);

  failed_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> event_o.failed == (status_o.state == SensFailed && !failed_past_q))
  else $error("failed event not exactly at the entry into FAILED");

  // Init transfers walk the active table: each enabled entry written, then read back.
  init_write_as_table_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && mon_maint_req && !mon_start && !expect_readback_q |-> write_as_table)
  else $error("init write is not the next enabled table entry");

  readback_as_table_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && mon_maint_req && !mon_start && expect_readback_q |-> readback_as_table)
  else $error("init readback is not of the entry just written");

  // A stuck event only in the cycle after a window that ended with INT held high (high since
  // the read's grant) while the window before it (the one that gave the re-read) had ended so
  // too; and always then, unless the watchdog expired in that cycle or a start came (section 6).
  stuck_after_reread_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> event_o.stuck == (stuck_due_q && !event_o.stale))
  else $error("stuck event %0b, stuck due after a re-read %0b", event_o.stuck, stuck_due_q);

  // The first window that ends with INT held high makes a DATA read pending, timed at the window's
  // last cycle, not POLLED, OVERRUN if a read was pending there and not granted.
  reread_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> !reread_due_q || event_o.stale || ((req_valid_o || open_q)
      && req_o.meta.timestamp == reread_time_q && !req_o.meta.flags[FlagPolled]
      && (!reread_overrun_q || req_o.meta.flags[FlagOverrun])))
  else $error("no re-read pending with TIME %0d after a window with INT high", reread_time_q);

  // Antecedents of the implications above, so a run shows that each one fires.
  idle_state_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.state inside {SensDisabled, SensFailed});
  open_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_q);
  grant_past_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_past_q);
  hold_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_past_q);
  attempts_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.state != SensDisabled && !event_o.stale);
  init_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && mon_maint_req && !mon_start && !expect_readback_q);
  readback_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && mon_maint_req && !mon_start && expect_readback_q);
  readback_differs_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && open_q && open_counted_q && open_readback_q && readback_differs);
  // The re-read, the re-read whose window then sees INT low (a healthy sensor stays in RUN),
  // the stuck event after a re-read, and a window that ends high after INT rose since the
  // grant (a new data-ready for the qualifier, no re-read).
  reread_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reread_due_q && !event_o.stale);
  reread_healthy_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.state == SensRun && high_window_q && win_open_q && !int_sync_i);
  stuck_after_reread_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stuck_due_q && event_o.stuck);
  rise_since_grant_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mon_window_last && win_high_q && int_sync_i && !win_held_q);

  if (I2C) begin : gen_i2c_checks
    // One NACK event per NACKed response, in the cycle after it.
    logic nack_seen_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nack_seen_q <= 1'b0;
      end else begin
        nack_seen_q <= done_i && rdata_i.err inside {ERR_ADDR_NACK, ERR_DATA_NACK};
      end
    end

    nack_event_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> event_o.nack == nack_seen_q)
    else $error("nack event %0b, NACKed response %0b", event_o.nack, nack_seen_q);

    init_error_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) mon_error && open_q && open_counted_q);
    data_error_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) mon_data_error);
    nack_event_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) nack_seen_q);
  end
  failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) failures_q == FailLimit);
`endif
`endif

endmodule
