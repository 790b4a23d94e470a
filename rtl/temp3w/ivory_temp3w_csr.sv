// AXI4-Lite register block of the thermometer controller: identification, control, shadow
// and active settings with apply between transfers, the last reading with its timestamp,
// minimum and maximum, status, counters and the interrupt.
module ivory_temp3w_csr
  import ivory_temp3w_pkg::*;
#(
    parameter temp3w_cfg_t CFG = Temp3wCfgDefault,
    parameter type req_t = t3w_axil_req_t,
    parameter type rsp_t = t3w_axil_rsp_t
) (
    input  logic                      clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  req_t                      axil_req_i,
    output rsp_t                      axil_rsp_o,
    output t3w_active_t               active_o,
    output logic                      apply_req_o,
    output logic                      apply_restart_o,
    input  logic                      apply_ack_i,
    output logic                      reinit_req_o,
    input  logic                      reinit_ack_i,
    input  t3w_reading_t              reading_i,
    input  t3w_event_t                event_i,
    input  t3w_status_t               status_i,
    input  logic                      drop_i,
    input  logic         [LevelW-1:0] fifo_level_i,
    output logic                      irq_o
);

  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordW = AxilAddrW - WordLsb;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelVersion,
    SelParams,
    SelSampleCycles,
    SelEepromWait,
    SelControl,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelConfig,
    SelTh,
    SelTl,
    SelHighLimit,
    SelLowLimit,
    SelHysteresis,
    SelPartConfig,
    SelPartTh,
    SelPartTl,
    SelTemp,
    SelTempTime,
    SelTempMin,
    SelTempMax,
    SelReadings,
    SelDrops,
    SelLostCount,
    SelEepromWrites,
    SelMismatches,
    SelFifoStatus
  } reg_sel_e;

  function automatic reg_sel_e decode(input logic [WordW-1:0] word);
    unique case (word)
      RegId[AxilAddrW-1:WordLsb]:           return SelId;
      RegVersion[AxilAddrW-1:WordLsb]:      return SelVersion;
      RegParams[AxilAddrW-1:WordLsb]:       return SelParams;
      RegSampleCycles[AxilAddrW-1:WordLsb]: return SelSampleCycles;
      RegEepromWait[AxilAddrW-1:WordLsb]:   return SelEepromWait;
      RegControl[AxilAddrW-1:WordLsb]:      return SelControl;
      RegStatus[AxilAddrW-1:WordLsb]:       return SelStatus;
      RegIrqStatus[AxilAddrW-1:WordLsb]:    return SelIrqStatus;
      RegIrqEnable[AxilAddrW-1:WordLsb]:    return SelIrqEnable;
      RegConfig[AxilAddrW-1:WordLsb]:       return SelConfig;
      RegTh[AxilAddrW-1:WordLsb]:           return SelTh;
      RegTl[AxilAddrW-1:WordLsb]:           return SelTl;
      RegHighLimit[AxilAddrW-1:WordLsb]:    return SelHighLimit;
      RegLowLimit[AxilAddrW-1:WordLsb]:     return SelLowLimit;
      RegHysteresis[AxilAddrW-1:WordLsb]:   return SelHysteresis;
      RegPartConfig[AxilAddrW-1:WordLsb]:   return SelPartConfig;
      RegPartTh[AxilAddrW-1:WordLsb]:       return SelPartTh;
      RegPartTl[AxilAddrW-1:WordLsb]:       return SelPartTl;
      RegTemp[AxilAddrW-1:WordLsb]:         return SelTemp;
      RegTempTime[AxilAddrW-1:WordLsb]:     return SelTempTime;
      RegTempMin[AxilAddrW-1:WordLsb]:      return SelTempMin;
      RegTempMax[AxilAddrW-1:WordLsb]:      return SelTempMax;
      RegReadings[AxilAddrW-1:WordLsb]:     return SelReadings;
      RegDrops[AxilAddrW-1:WordLsb]:        return SelDrops;
      RegLostCount[AxilAddrW-1:WordLsb]:    return SelLostCount;
      RegEepromWrites[AxilAddrW-1:WordLsb]: return SelEepromWrites;
      RegMismatches[AxilAddrW-1:WordLsb]:   return SelMismatches;
      RegFifoStatus[AxilAddrW-1:WordLsb]:   return SelFifoStatus;
      default:                              return SelNone;
    endcase
  endfunction

  // Bytes of a register that a write changes: strobe expanded to bits.
  function automatic logic [AxilDataW-1:0] strobe_bits(input logic [AxilDataW/8-1:0] strb);
    logic [AxilDataW-1:0] bits;
    for (int unsigned i = 0; i < AxilDataW / 8; i++) begin
      bits[8*i+:8] = {8{strb[i]}};
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite write channel: AW and W in either order, one write outstanding
  // ---------------------------------------------------------------------------------------------

  logic                       awready_q;
  logic                       wready_q;
  logic                       aw_full_q;
  logic     [      WordW-1:0] aw_word_q;
  logic                       w_full_q;
  logic     [  AxilDataW-1:0] w_data_q;
  logic     [AxilDataW/8-1:0] w_strb_q;
  logic                       bvalid_q;
  logic     [            1:0] bresp_q;
  logic                       aw_take;
  logic                       w_take;
  logic                       write_commit;
  logic     [      WordW-1:0] write_word;
  logic     [  AxilDataW-1:0] write_data;
  logic     [  AxilDataW-1:0] write_mask;
  reg_sel_e                   write_sel;
  logic                       aw_full_d;
  logic                       w_full_d;
  logic                       bvalid_d;

  assign aw_take = axil_req_i.awvalid && awready_q;
  assign w_take = axil_req_i.wvalid && wready_q;
  assign write_commit = (aw_full_q || aw_take) && (w_full_q || w_take) && !bvalid_q;
  assign write_word = aw_full_q ? aw_word_q : axil_req_i.awaddr[AxilAddrW-1:WordLsb];
  assign write_data = w_full_q ? w_data_q : axil_req_i.wdata;
  assign write_mask = strobe_bits(w_full_q ? w_strb_q : axil_req_i.wstrb);
  assign write_sel = decode(write_word);
  assign aw_full_d = (aw_full_q || aw_take) && !write_commit;
  assign w_full_d = (w_full_q || w_take) && !write_commit;
  assign bvalid_d = write_commit || (bvalid_q && !axil_req_i.bready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      aw_full_q <= 1'b0;
      aw_word_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= AxiRespOkay;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      bvalid_q  <= bvalid_d;
      awready_q <= !aw_full_d && !bvalid_d;
      wready_q  <= !w_full_d && !bvalid_d;
      if (aw_take) begin
        aw_word_q <= axil_req_i.awaddr[AxilAddrW-1:WordLsb];
      end
      if (w_take) begin
        w_data_q <= axil_req_i.wdata;
        w_strb_q <= axil_req_i.wstrb;
      end
      if (write_commit) begin
        bresp_q <= (write_sel == SelNone) ? AxiRespSlverr : AxiRespOkay;
      end
    end
  end

  function automatic logic write_to(input reg_sel_e sel, input logic commit,
                                    input reg_sel_e target);
    return commit && (sel == target);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Shadow and active settings, control
  // ---------------------------------------------------------------------------------------------

  t3w_active_t                 shadow_q;
  t3w_active_t                 active_q;
  logic                        apply_pending_q;
  logic                        reinit_pending_q;
  logic        [ IrqCount-1:0] irq_enable_q;
  logic        [ IrqCount-1:0] irq_status_q;
  logic        [ IrqCount-1:0] irq_status_d;
  logic        [ IrqCount-1:0] irq_events;
  logic                        irq_q;
  logic                        control_write;
  logic                        clear_minmax;
  logic        [ConfigNvW-1:0] masked_config;
  logic        [    TempW-1:0] masked_th;
  logic        [    TempW-1:0] masked_tl;
  logic        [         15:0] masked_high;
  logic        [         15:0] masked_low;
  logic        [    TempW-1:0] masked_hyst;
  logic        [ IrqCount-1:0] masked_irq_enable;

  function automatic logic [AxilDataW-1:0] merge(input logic [AxilDataW-1:0] old_value,
                                                 input logic [AxilDataW-1:0] data,
                                                 input logic [AxilDataW-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  assign masked_config = ConfigNvW'(merge(AxilDataW'(shadow_q.config_nv), write_data, write_mask));
  assign masked_th = TempW'(merge(AxilDataW'(shadow_q.th), write_data, write_mask));
  assign masked_tl = TempW'(merge(AxilDataW'(shadow_q.tl), write_data, write_mask));
  assign masked_high = 16'(merge(AxilDataW'(shadow_q.high_limit), write_data, write_mask));
  assign masked_low = 16'(merge(AxilDataW'(shadow_q.low_limit), write_data, write_mask));
  assign masked_hyst = TempW'(merge(AxilDataW'(shadow_q.hysteresis), write_data, write_mask));
  assign masked_irq_enable = IrqCount'(merge(AxilDataW'(irq_enable_q), write_data, write_mask));
  assign control_write = write_to(write_sel, write_commit, SelControl);
  assign clear_minmax = control_write && write_mask[CtrlClearMinMax] && write_data[CtrlClearMinMax];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '{
          config_nv: ConfigDefault,
          th: ThDefault,
          tl: TlDefault,
          high_limit: HighLimitDefault,
          low_limit: LowLimitDefault,
          hysteresis: HysteresisDefault
      };
      active_q <= '{
          config_nv: ConfigDefault,
          th: ThDefault,
          tl: TlDefault,
          high_limit: HighLimitDefault,
          low_limit: LowLimitDefault,
          hysteresis: HysteresisDefault
      };
      apply_pending_q <= 1'b0;
      reinit_pending_q <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      // The copy takes the shadows as they were before a write in the same cycle.
      if (apply_ack_i) begin
        active_q <= shadow_q;
      end
      if (write_to(write_sel, write_commit, SelConfig)) begin
        shadow_q.config_nv <= masked_config;
      end
      if (write_to(write_sel, write_commit, SelTh)) begin
        shadow_q.th <= masked_th;
      end
      if (write_to(write_sel, write_commit, SelTl)) begin
        shadow_q.tl <= masked_tl;
      end
      if (write_to(write_sel, write_commit, SelHighLimit)) begin
        shadow_q.high_limit <= masked_high;
      end
      if (write_to(write_sel, write_commit, SelLowLimit)) begin
        shadow_q.low_limit <= masked_low;
      end
      if (write_to(write_sel, write_commit, SelHysteresis)) begin
        shadow_q.hysteresis <= masked_hyst;
      end
      if (write_to(write_sel, write_commit, SelIrqEnable)) begin
        irq_enable_q <= masked_irq_enable;
      end
      // A request written in the cycle of an acknowledge starts another apply.
      if (control_write && write_mask[CtrlApply] && write_data[CtrlApply]) begin
        apply_pending_q <= 1'b1;
      end else if (apply_ack_i) begin
        apply_pending_q <= 1'b0;
      end
      if (control_write && write_mask[CtrlReinit] && write_data[CtrlReinit]) begin
        reinit_pending_q <= 1'b1;
      end else if (reinit_ack_i) begin
        reinit_pending_q <= 1'b0;
      end
    end
  end

  assign active_o = active_q;
  assign apply_req_o = apply_pending_q;
  assign reinit_req_o = reinit_pending_q;
  assign apply_restart_o = (shadow_q.config_nv != active_q.config_nv) ||
      (shadow_q.th != active_q.th) || (shadow_q.tl != active_q.tl);

  // ---------------------------------------------------------------------------------------------
  // Readings, counters, interrupt
  // ---------------------------------------------------------------------------------------------

  logic [    TempW-1:0] part_config_q;
  logic [    TempW-1:0] part_th_q;
  logic [    TempW-1:0] part_tl_q;
  logic [         15:0] temp_q;
  logic [    TimeW-1:0] temp_time_q;
  logic [         15:0] temp_min_q;
  logic [         15:0] temp_max_q;
  logic [         15:0] min_base;
  logic [         15:0] max_base;
  logic [         15:0] reading_temp;
  logic                 reading_counts;
  logic                 valid_q;
  logic [AxilDataW-1:0] readings_q;
  logic [AxilDataW-1:0] drops_q;
  logic [AxilDataW-1:0] lost_count_q;
  logic [AxilDataW-1:0] eeprom_writes_q;
  logic [AxilDataW-1:0] mismatches_q;
  logic [   LevelW-1:0] high_water_q;

  assign reading_temp = 16'($signed(reading_i.value));
  assign reading_counts = reading_i.temp_valid && !reading_i.suspect && !reading_i.out_of_range;
  assign min_base = clear_minmax ? TempMinReset : temp_min_q;
  assign max_base = clear_minmax ? TempMaxReset : temp_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_config_q   <= '0;
      part_th_q       <= '0;
      part_tl_q       <= '0;
      temp_q          <= '0;
      temp_time_q     <= '0;
      temp_min_q      <= TempMinReset;
      temp_max_q      <= TempMaxReset;
      valid_q         <= 1'b0;
      readings_q      <= '0;
      drops_q         <= '0;
      lost_count_q    <= '0;
      eeprom_writes_q <= '0;
      mismatches_q    <= '0;
      high_water_q    <= '0;
    end else begin
      if (reading_i.config_valid) begin
        part_config_q <= {4'b0000, reading_i.value[7:0]};
      end
      if (reading_i.th_valid) begin
        part_th_q <= reading_i.value;
      end
      if (reading_i.tl_valid) begin
        part_tl_q <= reading_i.value;
      end
      if (reading_i.temp_valid) begin
        temp_q      <= reading_temp;
        temp_time_q <= reading_i.timestamp;
        valid_q     <= 1'b1;
        readings_q  <= readings_q + 32'd1;
      end
      // A clear in the same cycle as a reading takes the reading as the new extremes.
      temp_min_q <= (reading_counts && $signed(
          reading_temp
      ) < $signed(
          min_base
      )) ? reading_temp : min_base;
      temp_max_q <= (reading_counts && $signed(
          reading_temp
      ) > $signed(
          max_base
      )) ? reading_temp : max_base;
      if (drop_i) begin
        drops_q <= drops_q + 32'd1;
      end
      if (event_i.lost) begin
        lost_count_q <= lost_count_q + 32'd1;
      end
      if (event_i.eeprom_write) begin
        eeprom_writes_q <= eeprom_writes_q + 32'd1;
      end
      if (event_i.mismatch) begin
        mismatches_q <= mismatches_q + 32'd1;
      end
      if (fifo_level_i > high_water_q) begin
        high_water_q <= fifo_level_i;
      end
    end
  end

  always_comb begin
    irq_events               = '0;
    irq_events[IrqFailed]    = event_i.failed;
    irq_events[IrqLost]      = event_i.lost;
    irq_events[IrqRange]     = event_i.out_of_range;
    irq_events[IrqOverTemp]  = event_i.over_rise;
    irq_events[IrqUnderTemp] = event_i.under_rise;
    irq_events[IrqSuspect]   = event_i.suspect;
    irq_events[IrqDrop]      = drop_i;
    irq_events[IrqApplyDone] = apply_ack_i;
  end

  // Write one to clear; an event in the same cycle keeps its bit set.
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_to(write_sel, write_commit, SelIrqStatus)) begin
      irq_status_d = irq_status_q & ~(write_data[IrqCount-1:0] & write_mask[IrqCount-1:0]);
    end
    irq_status_d = irq_status_d | irq_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      // The pin follows the status bits in the same cycle, from a flop.
      irq_q <= |(irq_status_d & (write_to(
          write_sel, write_commit, SelIrqEnable
      ) ? masked_irq_enable : irq_enable_q));
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite read channel: one read outstanding, registered data
  // ---------------------------------------------------------------------------------------------

  logic                     arready_q;
  logic                     rvalid_q;
  logic                     rvalid_d;
  logic     [AxilDataW-1:0] rdata_q;
  logic     [          1:0] rresp_q;
  logic                     ar_take;
  reg_sel_e                 read_sel;
  logic     [AxilDataW-1:0] read_value;

  assign ar_take  = axil_req_i.arvalid && arready_q;
  assign read_sel = decode(axil_req_i.araddr[AxilAddrW-1:WordLsb]);
  assign rvalid_d = ar_take || (rvalid_q && !axil_req_i.rready);

  always_comb begin
    read_value = '0;
    unique case (read_sel)
      SelId:           read_value = IdValue;
      SelVersion:      read_value = VersionValue;
      SelParams:       read_value = {11'd0, 5'(CFG.fifo_depth), 16'(CFG.clk_div)};
      SelSampleCycles: read_value = AxilDataW'(CFG.sample_cycles);
      SelEepromWait:   read_value = AxilDataW'(CFG.eeprom_wait_cycles);
      SelControl: begin
        read_value[CtrlApply]  = apply_pending_q;
        read_value[CtrlReinit] = reinit_pending_q;
      end
      SelStatus: begin
        read_value[StatusStateLsb+:2]           = status_i.state;
        read_value[StatusStepLsb+:2]            = status_i.step;
        read_value[StatusAttemptsLsb+:AttemptW] = status_i.attempts;
        read_value[StatusOver]                  = status_i.over_temp;
        read_value[StatusUnder]                 = status_i.under_temp;
        read_value[StatusValid]                 = valid_q;
      end
      SelIrqStatus:    read_value = AxilDataW'(irq_status_q);
      SelIrqEnable:    read_value = AxilDataW'(irq_enable_q);
      SelConfig:       read_value = AxilDataW'(shadow_q.config_nv);
      SelTh:           read_value = AxilDataW'(shadow_q.th);
      SelTl:           read_value = AxilDataW'(shadow_q.tl);
      SelHighLimit:    read_value = AxilDataW'(shadow_q.high_limit);
      SelLowLimit:     read_value = AxilDataW'(shadow_q.low_limit);
      SelHysteresis:   read_value = AxilDataW'(shadow_q.hysteresis);
      SelPartConfig:   read_value = AxilDataW'(part_config_q);
      SelPartTh:       read_value = AxilDataW'(part_th_q);
      SelPartTl:       read_value = AxilDataW'(part_tl_q);
      SelTemp:         read_value = AxilDataW'(temp_q);
      SelTempTime:     read_value = temp_time_q;
      SelTempMin:      read_value = AxilDataW'(temp_min_q);
      SelTempMax:      read_value = AxilDataW'(temp_max_q);
      SelReadings:     read_value = readings_q;
      SelDrops:        read_value = drops_q;
      SelLostCount:    read_value = lost_count_q;
      SelEepromWrites: read_value = eeprom_writes_q;
      SelMismatches:   read_value = mismatches_q;
      SelFifoStatus: begin
        read_value[LevelW-1:0] = fifo_level_i;
        read_value[8+:LevelW]  = high_water_q;
      end
      default:         read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= AxiRespOkay;
    end else begin
      rvalid_q  <= rvalid_d;
      arready_q <= !rvalid_d;
      if (ar_take) begin
        rdata_q <= read_value;
        rresp_q <= (read_sel == SelNone) ? AxiRespSlverr : AxiRespOkay;
      end
    end
  end

  always_comb begin
    axil_rsp_o         = '0;
    axil_rsp_o.awready = awready_q;
    axil_rsp_o.wready  = wready_q;
    axil_rsp_o.bresp   = bresp_q;
    axil_rsp_o.bvalid  = bvalid_q;
    axil_rsp_o.arready = arready_q;
    axil_rsp_o.rdata   = rdata_q;
    axil_rsp_o.rresp   = rresp_q;
    axil_rsp_o.rvalid  = rvalid_q;
  end

  // Protection bits and the byte offset inside a word carry no meaning for this block.
  logic unused_axil;
  assign unused_axil = ^{
          axil_req_i.awprot,
          axil_req_i.arprot,
          axil_req_i.awaddr[WordLsb-1:0],
          axil_req_i.araddr[WordLsb-1:0]
      };

`ifndef SYNTHESIS
  // AXI4-Lite: responses hold until taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_q && !axil_req_i.bready |=> bvalid_q && $stable(
      bresp_q
  ))
  else $error("ivory_temp3w_csr: B response dropped or changed before bready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_q && !axil_req_i.rready |=> rvalid_q && $stable(
      rdata_q
  ) && $stable(
      rresp_q
  ))
  else $error("ivory_temp3w_csr: R response dropped or changed before rready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_commit |=> bvalid_q)
  else $error("ivory_temp3w_csr: write without a B response");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_take |=> rvalid_q)
  else $error("ivory_temp3w_csr: read without an R response");

  // At most one write and one read outstanding, counted at the ports.
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_take) - 2'(bvalid_q && axil_req_i.bready);
      w_open_q  <= w_open_q + 2'(w_take) - 2'(bvalid_q && axil_req_i.bready);
      ar_open_q <= ar_open_q + 2'(ar_take) - 2'(rvalid_q && axil_req_i.rready);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_open_q <= 2'd1 && w_open_q <= 2'd1 && ar_open_q <= 2'd1)
  else $error("ivory_temp3w_csr: more than one access outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bvalid_q || (aw_open_q == 2'd1 && w_open_q == 2'd1))
  else $error("ivory_temp3w_csr: B response without both AW and W");

  // Apply is acknowledged only while requested; the copy then matches the shadows.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apply_ack_i || apply_pending_q)
  else $error("ivory_temp3w_csr: apply acknowledged without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !reinit_ack_i || reinit_pending_q)
  else $error("ivory_temp3w_csr: REINIT acknowledged without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack_i |=> active_q == $past(
      shadow_q
  ))
  else $error("ivory_temp3w_csr: apply did not copy the shadows");

  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_q == |(irq_status_q & irq_enable_q))
  else $error("ivory_temp3w_csr: irq_o does not match the enabled status bits");
`endif

endmodule
