// Controller of the DS1626 thermometer: boot wait, init of configuration, TH and TL (read,
// write only when different, EEPROM wait, verify, retries), Start Convert T, readings on
// timebase_i each followed by a configuration read, reading checks and alarms.
module ivory_temp3w_ctrl
  import ivory_temp3w_pkg::*;
#(
    parameter temp3w_cfg_t CFG = Temp3wCfgDefault,
    parameter type req_t = t3w_req_t,
    parameter type rsp_t = t3w_rsp_t,
    parameter type beat_t = t3w_beat_t
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic         [TimeW-1:0] timebase_i,
    input  t3w_active_t              active_i,
    input  logic                     apply_req_i,
    input  logic                     apply_restart_i,
    output logic                     apply_ack_o,
    input  logic                     reinit_req_i,
    output logic                     reinit_ack_o,
    output logic                     eng_req_valid_o,
    input  logic                     eng_req_ready_i,
    output req_t                     eng_req_o,
    input  logic                     eng_rsp_valid_i,
    input  rsp_t                     eng_rsp_i,
    output logic                     beat_valid_o,
    output beat_t                    beat_o,
    output t3w_reading_t             reading_o,
    output t3w_event_t               event_o,
    output t3w_status_t              status_o,
    output logic                     over_temp_o,
    output logic                     under_temp_o
);

  localparam int unsigned WaitW = 27;  // holds eeprom_wait_cycles up to 2^26
  localparam logic [WaitW-1:0] WaitLast = WaitW'(CFG.eeprom_wait_cycles - 1);
  localparam logic [TimeW-1:0] SamplePeriod = TimeW'(CFG.sample_cycles);
  localparam logic [AttemptW-1:0] AttemptsFail = AttemptW'(InitRetries + 1);
  localparam int unsigned CmpW = 18;  // limits and hysteresis compared without overflow

  typedef enum logic [3:0] {
    SBoot,        // no transfer after reset (tRI after a write that reset may have cut)
    SRestart,     // one idle cycle after an apply or REINIT, then the first init read
    SInitRead,    // read of the step's register in flight
    SInitWrite,   // write of the step's register in flight
    SInitWait,    // EEPROM write time
    SInitVerify,  // readback in flight
    SStart,       // Start Convert T in flight
    SRun,         // waiting for the due time
    SReadTemp,    // Read Temperature in flight
    SReadConfig,  // configuration read after a reading in flight
    SFailed       // a step failed its last verify read
  } ctrl_state_e;

  ctrl_state_e                 state_q;
  ctrl_state_e                 state_d;
  t3w_step_e                   step_q;
  t3w_step_e                   step_d;
  logic         [AttemptW-1:0] attempts_q;
  logic         [AttemptW-1:0] attempts_d;
  logic         [   WaitW-1:0] wait_cnt_q;
  logic         [   WaitW-1:0] wait_cnt_d;
  logic                        wait_armed_q;
  logic                        wait_armed_d;
  logic         [   TimeW-1:0] due_q;
  logic         [   TimeW-1:0] due_d;
  logic         [   TimeW-1:0] stamp_q;
  logic         [   TimeW-1:0] stamp_d;
  logic                        first_q;
  logic                        first_d;
  logic         [         7:0] seq_q;
  logic         [         7:0] seq_d;
  logic                        over_q;
  logic                        over_d;
  logic                        under_q;
  logic                        under_d;
  logic                        req_valid_q;
  logic                        req_valid_d;
  req_t                        req_q;
  req_t                        req_d;
  logic                        beat_valid_q;
  logic                        beat_valid_d;
  beat_t                       beat_q;
  beat_t                       beat_d;

  logic                        rsp_take;
  logic         [   TempW-1:0] rdata;
  logic                        step_match;
  logic         [   TimeW-1:0] due_diff;
  logic                        due_now;
  logic                        ack_window;
  logic                        restart;
  logic                        reading_take;
  logic                        temp_suspect;
  logic                        temp_out_of_range;
  logic signed  [    CmpW-1:0] temp_wide;
  logic signed  [    CmpW-1:0] high_wide;
  logic signed  [    CmpW-1:0] low_wide;
  logic signed  [    CmpW-1:0] hyst_wide;
  logic                        over_next;
  logic                        under_next;
  logic                        config_lost;
  t3w_event_t                  event_d;
  t3w_reading_t                reading_d;

  // ---------------------------------------------------------------------------------------------
  // Transfers of the init steps
  // ---------------------------------------------------------------------------------------------

  function automatic req_t read_req(input t3w_step_e step);
    req_t req;
    req      = '0;
    req.read = 1'b1;
    unique case (step)
      StepTh: begin
        req.cmd = CmdReadTh;
        req.len = Len12;
      end
      StepTl: begin
        req.cmd = CmdReadTl;
        req.len = Len12;
      end
      default: begin
        req.cmd = CmdReadConfig;
        req.len = Len8;
      end
    endcase
    return req;
  endfunction

  function automatic req_t write_req(input t3w_step_e step, input logic [ConfigNvW-1:0] config_nv,
                                     input logic [TempW-1:0] th, input logic [TempW-1:0] tl);
    req_t req;
    req = '0;
    unique case (step)
      StepTh: begin
        req.cmd   = CmdWriteTh;
        req.len   = Len12;
        req.wdata = th;
      end
      StepTl: begin
        req.cmd   = CmdWriteTl;
        req.len   = Len12;
        req.wdata = tl;
      end
      default: begin
        // THF and TLF are written as zero; DONE and NVB are read only.
        req.cmd   = CmdWriteConfig;
        req.len   = Len8;
        req.wdata = TempW'(config_nv);
      end
    endcase
    return req;
  endfunction

  function automatic req_t command_req(input logic [7:0] cmd, input t3w_len_e len,
                                       input logic read);
    req_t req;
    req      = '0;
    req.cmd  = cmd;
    req.len  = len;
    req.read = read;
    return req;
  endfunction

  assign rsp_take = eng_rsp_valid_i;
  assign rdata = eng_rsp_i.rdata;

  always_comb begin
    unique case (step_q)
      StepTh:  step_match = (rdata == active_i.th);
      StepTl:  step_match = (rdata == active_i.tl);
      default: step_match = (rdata[ConfigNvW-1:0] == active_i.config_nv);
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Readings: checks and alarms with hysteresis, in 18-bit signed arithmetic
  // ---------------------------------------------------------------------------------------------

  assign temp_suspect = (rdata == ReadingAllOnes);
  assign temp_out_of_range = ($signed(rdata) < RangeMin) || ($signed(rdata) > RangeMax);
  assign temp_wide = CmpW'($signed(rdata));
  assign high_wide = CmpW'($signed(active_i.high_limit));
  assign low_wide = CmpW'($signed(active_i.low_limit));
  assign hyst_wide = $signed({{(CmpW - TempW) {1'b0}}, active_i.hysteresis});

  always_comb begin
    over_next = over_q;
    if (temp_wide > high_wide) begin
      over_next = 1'b1;
    end else if (temp_wide <= high_wide - hyst_wide) begin
      over_next = 1'b0;
    end
    under_next = under_q;
    if (temp_wide < low_wide) begin
      under_next = 1'b1;
    end else if (temp_wide >= low_wide + hyst_wide) begin
      under_next = 1'b0;
    end
  end

  assign config_lost = (rdata[ConfigNvW-1:0] != active_i.config_nv);

  // A reading falls due once timebase_i has reached the due time (wrap-safe compare).
  assign due_diff = timebase_i - due_q;
  assign due_now = (state_q == SRun) && !due_diff[TimeW-1];

  // Apply and REINIT are taken only between transfers: no request held, the engine idle.
  assign ack_window = (state_q == SBoot) ||
      ((state_q == SRun || state_q == SFailed) && !due_now && !req_valid_q && eng_req_ready_i);
  assign apply_ack_o = ack_window && apply_req_i;
  assign reinit_ack_o = ack_window && reinit_req_i;
  assign restart = (state_q != SBoot) && (reinit_ack_o || (apply_ack_o && apply_restart_i));

  assign reading_take = rsp_take && (state_q == SReadTemp);

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    state_d      = state_q;
    step_d       = step_q;
    attempts_d   = attempts_q;
    wait_cnt_d   = wait_cnt_q;
    wait_armed_d = wait_armed_q;
    due_d        = due_q;
    stamp_d      = stamp_q;
    first_d      = first_q;
    seq_d        = seq_q;
    over_d       = over_q;
    under_d      = under_q;
    req_valid_d  = req_valid_q && !eng_req_ready_i;
    req_d        = req_q;
    beat_valid_d = 1'b0;
    beat_d       = beat_q;
    event_d      = '0;

    unique case (state_q)
      SBoot: begin
        if (wait_cnt_q == '0) begin
          state_d     = SInitRead;
          step_d      = StepConfig;
          attempts_d  = '0;
          req_valid_d = 1'b1;
          req_d       = read_req(StepConfig);
        end else begin
          wait_cnt_d = wait_cnt_q - WaitW'(1);
        end
      end

      SRestart: begin
        state_d     = SInitRead;
        step_d      = StepConfig;
        attempts_d  = '0;
        req_valid_d = 1'b1;
        req_d       = read_req(StepConfig);
      end

      SInitRead, SInitVerify: begin
        if (rsp_take) begin
          if (step_match) begin
            attempts_d  = '0;
            req_valid_d = 1'b1;
            unique case (step_q)
              StepConfig: begin
                state_d = SInitRead;
                step_d  = StepTh;
                req_d   = read_req(StepTh);
              end
              StepTh: begin
                state_d = SInitRead;
                step_d  = StepTl;
                req_d   = read_req(StepTl);
              end
              default: begin
                state_d = SStart;
                req_d   = command_req(CmdStartConvert, LenNone, 1'b0);
              end
            endcase
          end else if (state_q == SInitVerify) begin
            event_d.mismatch = 1'b1;
            attempts_d       = attempts_q + AttemptW'(1);
            if (attempts_q + AttemptW'(1) == AttemptsFail) begin
              event_d.failed = 1'b1;
              state_d        = SFailed;
            end else begin
              state_d     = SInitWrite;
              req_valid_d = 1'b1;
              req_d       = write_req(step_q, active_i.config_nv, active_i.th, active_i.tl);
            end
          end else begin
            state_d     = SInitWrite;
            req_valid_d = 1'b1;
            req_d       = write_req(step_q, active_i.config_nv, active_i.th, active_i.tl);
          end
        end
      end

      SInitWrite: begin
        if (rsp_take) begin
          event_d.eeprom_write = 1'b1;
          state_d              = SInitWait;
          wait_armed_d         = 1'b0;
        end
      end

      SInitWait: begin
        // The EEPROM time counts from the end of the write's gap, so RST stays low for at
        // least 2H + eeprom_wait_cycles after the write.
        if (!wait_armed_q) begin
          if (eng_req_ready_i) begin
            wait_armed_d = 1'b1;
            wait_cnt_d   = WaitLast;
          end
        end else if (wait_cnt_q == '0) begin
          wait_armed_d = 1'b0;
          state_d      = SInitVerify;
          req_valid_d  = 1'b1;
          req_d        = read_req(step_q);
        end else begin
          wait_cnt_d = wait_cnt_q - WaitW'(1);
        end
      end

      SStart: begin
        if (rsp_take) begin
          state_d = SRun;
          due_d   = timebase_i + SamplePeriod;
        end
      end

      SRun: begin
        if (due_now) begin
          state_d     = SReadTemp;
          stamp_d     = due_q;
          due_d       = due_q + SamplePeriod;
          req_valid_d = 1'b1;
          req_d       = command_req(CmdReadTemp, Len12, 1'b1);
        end
      end

      SReadTemp: begin
        if (rsp_take) begin
          over_d                    = over_next;
          under_d                   = under_next;
          event_d.over_rise         = over_next && !over_q;
          event_d.under_rise        = under_next && !under_q;
          event_d.suspect           = temp_suspect;
          event_d.out_of_range      = temp_out_of_range;
          beat_valid_d              = 1'b1;
          beat_d                    = '0;
          beat_d.timestamp          = stamp_q;
          beat_d.temp               = 16'($signed(rdata));
          beat_d.seq                = seq_q;
          beat_d.flags[FlagSuspect] = temp_suspect;
          beat_d.flags[FlagRange]   = temp_out_of_range;
          beat_d.flags[FlagFirst]   = first_q;
          beat_d.flags[FlagOver]    = over_next;
          beat_d.flags[FlagUnder]   = under_next;
          seq_d                     = seq_q + 8'd1;
          first_d                   = 1'b0;
          state_d                   = SReadConfig;
          req_valid_d               = 1'b1;
          req_d                     = command_req(CmdReadConfig, Len8, 1'b1);
        end
      end

      SReadConfig: begin
        if (rsp_take) begin
          if (config_lost) begin
            event_d.lost = 1'b1;
            first_d      = 1'b1;
            state_d      = SInitRead;
            step_d       = StepConfig;
            attempts_d   = '0;
            req_valid_d  = 1'b1;
            req_d        = read_req(StepConfig);
          end else begin
            state_d = SRun;
          end
        end
      end

      SFailed: begin
      end

      default: begin
        state_d = SBoot;
      end
    endcase

    // A restart is taken only in an idle cycle of RUN or FAILED, where no branch above
    // changed anything but the state.
    if (restart) begin
      state_d    = SRestart;
      first_d    = 1'b1;
      step_d     = StepConfig;
      attempts_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SBoot;
      step_q       <= StepConfig;
      attempts_q   <= '0;
      wait_cnt_q   <= WaitLast;
      wait_armed_q <= 1'b0;
      due_q        <= '0;
      stamp_q      <= '0;
      first_q      <= 1'b1;
      seq_q        <= '0;
      over_q       <= 1'b0;
      under_q      <= 1'b0;
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      step_q       <= step_d;
      attempts_q   <= attempts_d;
      wait_cnt_q   <= wait_cnt_d;
      wait_armed_q <= wait_armed_d;
      due_q        <= due_d;
      stamp_q      <= stamp_d;
      first_q      <= first_d;
      seq_q        <= seq_d;
      over_q       <= over_d;
      under_q      <= under_d;
      req_valid_q  <= req_valid_d;
      req_q        <= req_d;
      beat_valid_q <= beat_valid_d;
    end
  end

  // The beat is data only: beat_valid_q marks when it is meaningful.
  always_ff @(posedge clk_i) begin
    beat_q <= beat_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    reading_d = '0;
    reading_d.value = rdata;
    reading_d.timestamp = stamp_q;
    reading_d.suspect = temp_suspect;
    reading_d.out_of_range = temp_out_of_range;
    reading_d.temp_valid = reading_take;
    reading_d.config_valid = rsp_take && ((state_q == SReadConfig) ||
        ((state_q == SInitRead || state_q == SInitVerify) && step_q == StepConfig));
    reading_d.th_valid     = rsp_take && (state_q == SInitRead || state_q == SInitVerify) &&
        step_q == StepTh;
    reading_d.tl_valid     = rsp_take && (state_q == SInitRead || state_q == SInitVerify) &&
        step_q == StepTl;
  end

  assign reading_o = reading_d;
  assign event_o = event_d;
  assign eng_req_valid_o = req_valid_q;
  assign eng_req_o = req_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign over_temp_o = over_q;
  assign under_temp_o = under_q;

  always_comb begin
    status_o            = '0;
    status_o.step       = step_q;
    status_o.attempts   = attempts_q;
    status_o.over_temp  = over_q;
    status_o.under_temp = under_q;
    unique case (state_q)
      SBoot:                        status_o.state = StateBoot;
      SRun, SReadTemp, SReadConfig: status_o.state = StateRun;
      SFailed:                      status_o.state = StateFailed;
      default:                      status_o.state = StateInit;
    endcase
  end

`ifndef SYNTHESIS
  logic in_flight;
  assign in_flight = state_q inside {SInitRead, SInitWrite, SInitVerify, SStart, SReadTemp,
                                     SReadConfig};

  // The request is held until the engine takes it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q && !eng_req_ready_i |=> req_valid_q && $stable(
      req_q
  ))
  else $error("ivory_temp3w_ctrl: request changed before the engine took it");

  // A request is held only in a state that waits for its response.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid_q || in_flight)
  else $error("ivory_temp3w_ctrl: request held outside a transfer state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_take || (in_flight && !req_valid_q))
  else $error("ivory_temp3w_ctrl: response without a transfer");

  // Apply and REINIT only between transfers.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(apply_ack_o || reinit_ack_o) || !(in_flight || req_valid_q || state_q == SInitWait))
  else $error("ivory_temp3w_ctrl: apply taken during a transfer or an EEPROM wait");

  assert property (@(posedge clk_i) disable iff (!rst_ni) attempts_q <= AttemptsFail)
  else $error("ivory_temp3w_ctrl: attempt count beyond the last retry");

  // FAILED is reached only through the last failed verify read of a step.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SFailed |-> attempts_q == AttemptsFail)
  else $error("ivory_temp3w_ctrl: FAILED without the last retry");

  // Readings are due at most once per sample period: the due time always leads the time
  // base by at most one period while running.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SRun |-> !due_diff[TimeW-1] || (due_q - timebase_i) <= SamplePeriod)
  else $error("ivory_temp3w_ctrl: due time more than one period ahead");

  // The alarms change only with a reading.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reading_take |=> $stable(
      over_q
  ) && $stable(
      under_q
  ))
  else $error("ivory_temp3w_ctrl: alarm changed without a reading");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q |=> !beat_valid_q)
  else $error("ivory_temp3w_ctrl: beat offered in two consecutive cycles");
`endif

endmodule
