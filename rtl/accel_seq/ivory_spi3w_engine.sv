// 3-wire SPI bit engine: runs one request at a time on the shared SCLK/SDIO bus in SPI mode 3
// (command byte, then 1 to MaxBurstBytes data bytes), turns SDIO around for reads, samples the
// synchronized pin, and returns one response when nCS rises. Timing: ADXL345 data sheet, SPI
// timing table, with H = sclk_div / 2 clock cycles per SCLK phase.
module ivory_spi3w_engine
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault,
    parameter type req_t = spi_req_t,
    parameter type rsp_t = spi_rsp_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  req_t                       req_i,
    output logic                       rsp_valid_o,
    output rsp_t                       rsp_o,
    output logic                       sclk_o,
    output logic [CFG.num_sensors-1:0] ncs_o,
    output logic                       sdio_o,
    output logic                       sdio_oe_o,
    input  logic                       sdio_i
);

  // ---------------------------------------------------------------------------------------------
  // Configuration and timing constants
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned NumSensors = CFG.num_sensors;
  localparam int unsigned HalfPeriod = CFG.sclk_div / 2;  // H: cycles per SCLK phase
  localparam int unsigned LeadCycles = HalfPeriod;  // nCS fall to the first SCLK fall
  localparam int unsigned LagCycles = HalfPeriod;  // after the last bit's high phase
  localparam int unsigned GapCycles = 2 * HalfPeriod;  // all nCS high between transfers
  localparam int unsigned BitsPerByte = 8;
  localparam int unsigned BitInByteW = $clog2(BitsPerByte);
  localparam int unsigned CmdBits = BitsPerByte;  // command byte: R/W, MB, A5..A0
  localparam int unsigned FrameBits = BitsPerByte * (1 + MaxBurstBytes);  // longest transfer
  // Wire bit index: {byte on the wire (0 = command), bit in byte (0 = MSB)}. The byte field
  // is as wide as nbytes, so the last bit of a transfer is {nbytes, all ones}.
  localparam int unsigned BitIdxW = BurstCountW + BitInByteW;
  localparam int unsigned PhaseCntW = $clog2(GapCycles);
  localparam logic [PhaseCntW-1:0] HalfPeriodLast = PhaseCntW'(HalfPeriod - 1);
  localparam logic [PhaseCntW-1:0] LeadLast = PhaseCntW'(LeadCycles - 1);
  localparam logic [PhaseCntW-1:0] LagLast = PhaseCntW'(LagCycles - 1);
  // The gap state ends one cycle early: req_ready_o is a flop, set at the edge that ends the
  // gap state, so the earliest accepting edge is exactly GapCycles after nCS rose.
  localparam logic [PhaseCntW-1:0] GapLast = PhaseCntW'(GapCycles - 2);
  // The synchronizer output seen SyncStages cycles after the edge that raised SCLK is the
  // pin value at that edge. In the high phase the counter reads j - 1 at the j-th edge.
  localparam logic [PhaseCntW-1:0] SampleCnt = PhaseCntW'(SyncStages - 1);
  // Turnaround at the first edge after the 8th rising edge.
  localparam logic [PhaseCntW-1:0] ReleaseCnt = PhaseCntW'(0);
  localparam logic [BitIdxW-1:0] CmdLastBit = BitIdxW'(CmdBits - 1);
  localparam logic [BitInByteW-1:0] ByteLastBit = BitInByteW'(BitsPerByte - 1);

  // Configurations the engine cannot run stop elaboration.
  if ((CFG.sclk_div % 2) != 0 || CFG.sclk_div < MinSclkDiv) begin : g_bad_sclk_div
    $error("ivory_spi3w_engine: CFG.sclk_div must be even and at least %0d", MinSclkDiv);
  end
  if (CFG.num_sensors < 1 || CFG.num_sensors > MaxSensors) begin : g_bad_num_sensors
    $error("ivory_spi3w_engine: CFG.num_sensors must be 1 to %0d", MaxSensors);
  end
  // The sample must be taken inside the high phase it belongs to.
  if (HalfPeriod <= SyncStages) begin : g_bad_sync_depth
    $error("ivory_spi3w_engine: H = sclk_div / 2 must exceed SyncStages");
  end

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    StGap,   // all nCS high, waiting out t_CS,DIS before the next transfer (also after reset)
    StIdle,  // req_ready_o high
    StLead,  // nCS low, SCLK high, command bit 7 on SDIO
    StLow,   // SCLK low phase of one bit
    StHigh,  // SCLK high phase of one bit; its rising edge is the sampling instant
    StLag    // after the last bit's high phase, before nCS rises
  } state_e;

  state_e                   state_q;
  logic   [  PhaseCntW-1:0] phase_cnt_q;  // cycles spent in the current phase, minus one
  logic   [    BitIdxW-1:0] bit_idx_q;  // wire bit being sent or received
  logic   [BurstCountW-1:0] nbytes_q;  // data bytes of the running transfer
  logic   [  FrameBits-1:0] tx_q;  // bits still to be set on SDIO, next one in the MSB
  logic                     sclk_q;
  logic   [ NumSensors-1:0] ncs_q;
  logic                     sdio_q;
  logic                     sdio_oe_q;
  logic                     ready_q;
  logic                     rsp_valid_q;
  rsp_t                     rsp_q;  // sensor and read flag of the transfer, and the read bytes

  logic                     sdio_sync;
  logic                     accept;
  logic                     phase_cnt_last;
  logic                     last_bit;
  logic   [ BitInByteW-1:0] bit_in_byte;
  logic   [BurstCountW-1:0] wire_byte;
  logic   [BurstCountW-1:0] data_byte;
  logic                     sample_now;
  logic                     release_now;
  logic   [  FrameBits-1:0] tx_frame;
  logic   [BitsPerByte-1:0] cmd_byte;
  logic   [ NumSensors-1:0] ncs_select;

  // ---------------------------------------------------------------------------------------------
  // SDIO input synchronizer: the pin is asynchronous to clk_i; reset value 1 is the pull-up
  // level the line shows while nobody drives it.
  // ---------------------------------------------------------------------------------------------

  ivory_sync_cell #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b1)
  ) u_sdio_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sdio_i),
      .q_o   (sdio_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------

  // ready_q is high only in StIdle, after the gap: an accepted request starts at once.
  assign accept   = req_valid_i && ready_q;

  // Command byte: R/W in bit 7, MB in bit 6 whenever more than one data byte follows, so the
  // sensor increments the register address after each byte.
  assign cmd_byte = {req_i.cmd.read, (req_i.cmd.nbytes > BurstCountW'(1)), req_i.cmd.addr};

  // Wire order: command, then data byte 0 first, each MSB first. A read carries zeros in the
  // data positions; the master does not drive them.
  always_comb begin
    tx_frame = '0;
    tx_frame[FrameBits-1-:BitsPerByte] = cmd_byte;
    if (!req_i.cmd.read) begin
      for (int unsigned i = 0; i < MaxBurstBytes; i++) begin
        tx_frame[FrameBits-1-BitsPerByte*(i+1)-:BitsPerByte] = req_i.cmd.wdata[i];
      end
    end
  end

  // One nCS low for the addressed sensor. An index at or above NumSensors selects none, so
  // a faulty request cannot reach a sensor (the assertion below reports it).
  always_comb begin
    for (int unsigned i = 0; i < NumSensors; i++) begin
      ncs_select[i] = (32'(req_i.sensor) != i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bit timing
  // ---------------------------------------------------------------------------------------------

  assign bit_in_byte = bit_idx_q[BitInByteW-1:0];
  assign wire_byte = bit_idx_q[BitIdxW-1:BitInByteW];
  assign data_byte = wire_byte - BurstCountW'(1);
  assign last_bit = (bit_idx_q == {nbytes_q, ByteLastBit});

  always_comb begin
    unique case (state_q)
      StLead:  phase_cnt_last = (phase_cnt_q == LeadLast);
      StLow:   phase_cnt_last = (phase_cnt_q == HalfPeriodLast);
      StHigh:  phase_cnt_last = (phase_cnt_q == HalfPeriodLast);
      StLag:   phase_cnt_last = (phase_cnt_q == LagLast);
      StGap:   phase_cnt_last = (phase_cnt_q == GapLast);
      default: phase_cnt_last = 1'b0;
    endcase
  end

  // Turnaround: the master drives command bit 0 for one cycle after the 8th rising edge,
  // well past the sensor's t_HOLD (5 ns), and is off H - 1 cycles before the 9th falling
  // edge, after which the sensor drives within t_SDO (40 ns): the line never has two drivers.
  assign release_now = (state_q == StHigh) && rsp_q.read && (bit_idx_q == CmdLastBit) &&
      (phase_cnt_q == ReleaseCnt);

  // The sensor holds each read bit until t_SDO after the next falling edge, H cycles after
  // the rising edge, so the synchronized value taken SyncStages cycles later is that bit.
  assign sample_now = (state_q == StHigh) && rsp_q.read && (wire_byte != '0) &&
      (phase_cnt_q == SampleCnt);

  // ---------------------------------------------------------------------------------------------
  // Sequencer. Every output is a flop here, reset asynchronously: a reset anywhere in a
  // transfer raises nCS, parks SCLK high and releases SDIO at once.
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // After reset the gap runs first, so even a reset that cut a transfer leaves the
      // sensor t_CS,DIS of nCS high before the next one.
      state_q     <= StGap;
      phase_cnt_q <= '0;
      bit_idx_q   <= '0;
      nbytes_q    <= '0;
      tx_q        <= '0;
      sclk_q      <= 1'b1;
      ncs_q       <= '1;
      sdio_q      <= 1'b1;
      sdio_oe_q   <= 1'b0;
      ready_q     <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      phase_cnt_q <= phase_cnt_q + PhaseCntW'(1);
      if (release_now) begin
        sdio_oe_q <= 1'b0;
      end
      if (sample_now && (data_byte < BurstCountW'(MaxBurstBytes))) begin
        // Bit 0 of the byte on the wire is its MSB.
        rsp_q.rdata[data_byte][~bit_in_byte] <= sdio_sync;
      end
      unique case (state_q)
        StGap: begin
          if (phase_cnt_last) begin
            state_q <= StIdle;
            ready_q <= 1'b1;
          end
        end
        StIdle: begin
          phase_cnt_q <= '0;
          if (accept) begin
            // nCS falls at the accepting edge with command bit 7 already on SDIO.
            state_q      <= StLead;
            ready_q      <= 1'b0;
            ncs_q        <= ncs_select;
            sdio_q       <= cmd_byte[BitsPerByte-1];
            sdio_oe_q    <= 1'b1;
            tx_q         <= tx_frame;
            bit_idx_q    <= '0;
            nbytes_q     <= req_i.cmd.nbytes;
            rsp_q        <= '0;
            rsp_q.sensor <= req_i.sensor;
            rsp_q.read   <= req_i.cmd.read;
          end
        end
        StLead: begin
          if (phase_cnt_last) begin
            // First falling edge: bit 0 (command bit 7) is set here, unchanged on the line.
            state_q     <= StLow;
            phase_cnt_q <= '0;
            sclk_q      <= 1'b0;
            sdio_q      <= tx_q[FrameBits-1];
            tx_q        <= tx_q << 1;
          end
        end
        StLow: begin
          if (phase_cnt_last) begin
            state_q     <= StHigh;
            phase_cnt_q <= '0;
            sclk_q      <= 1'b1;
          end
        end
        StHigh: begin
          if (phase_cnt_last) begin
            phase_cnt_q <= '0;
            if (last_bit) begin
              state_q <= StLag;
            end else begin
              // Falling edge: the master sets the next bit, a full high phase after the
              // rising edge that sampled the previous one (t_HOLD), and H before the next
              // rising edge (t_SETUP).
              state_q   <= StLow;
              sclk_q    <= 1'b0;
              sdio_q    <= tx_q[FrameBits-1];
              tx_q      <= tx_q << 1;
              bit_idx_q <= bit_idx_q + BitIdxW'(1);
            end
          end
        end
        StLag: begin
          if (phase_cnt_last) begin
            // End of transfer: nCS rises, SDIO is released and the response goes out in
            // the first nCS-high cycle.
            state_q     <= StGap;
            phase_cnt_q <= '0;
            ncs_q       <= '1;
            sdio_oe_q   <= 1'b0;
            rsp_valid_q <= 1'b1;
          end
        end
        // An illegal state code (an upset of the state register) parks the bus as reset does
        // and waits out the gap, so no nCS is left low until the next transfer.
        default: begin
          state_q     <= StGap;
          phase_cnt_q <= '0;
          sclk_q      <= 1'b1;
          ncs_q       <= '1;
          sdio_oe_q   <= 1'b0;
          ready_q     <= 1'b0;
        end
      endcase
    end
  end

  assign req_ready_o = ready_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;
  assign sclk_o      = sclk_q;
  assign ncs_o       = ncs_q;
  assign sdio_o      = sdio_q;
  assign sdio_oe_o   = sdio_oe_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions. A port-level monitor (outputs one cycle back, counters of requests, responses,
  // SCLK edges and nCS-high cycles) is shared by two forms of each bus property: under FORMAL
  // the one-expression form the formal tools prove, otherwise concurrent SVA for simulation.
  // ---------------------------------------------------------------------------------------------

  // Longest nCS-low time: lead, every bit of the longest transfer, lag (684 cycles at H = 6).
  // The response of a request comes in the first nCS-high cycle after it, at the latest this
  // many cycles after the cycle that follows the accepting edge.
  localparam int unsigned NcsLowMax = LeadCycles + FrameBits * 2 * HalfPeriod + LagCycles;
  localparam int unsigned MonGapW = $clog2(GapCycles + 1);
  localparam int unsigned MonRiseW = $clog2(CmdBits + 1);
  localparam int unsigned MonBusyW = $clog2(NcsLowMax + 2);
  // Requests and responses are counted modulo 4: enough to tell none or one outstanding from
  // a second accept or a response without a request.
  localparam int unsigned MonCountW = 2;
  localparam logic [MonGapW-1:0] MonGapFull = MonGapW'(GapCycles);
  localparam logic [MonGapW-1:0] MonGapStep = MonGapW'(1);
  localparam logic [MonRiseW-1:0] MonRiseFull = MonRiseW'(CmdBits);
  localparam logic [MonRiseW-1:0] MonRiseStep = MonRiseW'(1);
  localparam logic [MonBusyW-1:0] MonBusyDue = MonBusyW'(NcsLowMax);
  localparam logic [MonBusyW-1:0] MonBusyFull = MonBusyW'(NcsLowMax + 1);
  localparam logic [MonBusyW-1:0] MonBusyStep = MonBusyW'(1);
  localparam logic [MonCountW-1:0] MonCountStep = MonCountW'(1);
  localparam logic [MonCountW-1:0] MonCountOne = MonCountW'(1);
  localparam logic [NumSensors-1:0] CsLowStep = NumSensors'(1);

  logic                  any_cs_low;
  logic [NumSensors-1:0] cs_low_mask;
  logic                  one_cs_low;
  logic                  ncs_fall;
  logic                  sclk_moved;
  logic                  sclk_rise;
  logic                  mon_accept;
  logic                  mon_in_read_data;
  logic [ MonCountW-1:0] mon_outstanding;
  logic                  mon_sclk_q;  // sclk_o one cycle back
  logic                  mon_cs_low_q;  // any_cs_low one cycle back
  logic [   MonGapW-1:0] mon_high_cycles_q;  // all-nCS-high cycles before this one, saturating
  logic [  MonRiseW-1:0] mon_rises_q;  // rising SCLK edges of this transfer so far, saturating
  logic                  mon_read_q;  // read flag of the last accepted request
  logic [SensorIdxW-1:0] mon_sensor_q;  // sensor index of the last accepted request
  logic [ MonCountW-1:0] mon_accepted_q;
  logic [ MonCountW-1:0] mon_responded_q;
  logic [  MonBusyW-1:0] mon_busy_q;  // cycles since the last accepting edge, minus one
  logic                  read_data_phase;

  assign any_cs_low = !(&ncs_o);
  assign cs_low_mask = ~ncs_o;
  // $onehot0 of the low nCS lines, in a form the formal front end reads.
  assign one_cs_low = (cs_low_mask & (cs_low_mask - CsLowStep)) == '0;
  assign ncs_fall = any_cs_low && !mon_cs_low_q;
  assign sclk_moved = sclk_o != mon_sclk_q;
  assign sclk_rise = sclk_o && !mon_sclk_q;
  assign mon_accept = req_valid_i && req_ready_o;
  assign mon_outstanding = mon_accepted_q - mon_responded_q;
  // A read's data phase as seen on the pins: from the cycle after the 8th rising SCLK edge of
  // the transfer until nCS rises.
  assign mon_in_read_data = any_cs_low && mon_read_q && (mon_rises_q == MonRiseFull);
  // From one cycle after the 8th rising edge of a read to nCS rising, from the engine's state.
  assign read_data_phase = rsp_q.read && (((wire_byte != '0) &&
      ((state_q == StLow) || (state_q == StHigh) || (state_q == StLag))) ||
      ((state_q == StHigh) && (bit_idx_q == CmdLastBit) && (phase_cnt_q != '0)));

  // The monitor resets with the engine: a reset ends every transfer and every request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_sclk_q        <= 1'b1;
      mon_cs_low_q      <= 1'b0;
      mon_high_cycles_q <= '0;
      mon_rises_q       <= '0;
      mon_read_q        <= 1'b0;
      mon_sensor_q      <= '0;
      mon_accepted_q    <= '0;
      mon_responded_q   <= '0;
      mon_busy_q        <= '0;
    end else begin
      mon_sclk_q   <= sclk_o;
      mon_cs_low_q <= any_cs_low;
      if (any_cs_low) begin
        mon_high_cycles_q <= '0;
      end else if (mon_high_cycles_q != MonGapFull) begin
        mon_high_cycles_q <= mon_high_cycles_q + MonGapStep;
      end
      if (!any_cs_low) begin
        mon_rises_q <= '0;
      end else if (sclk_rise && (mon_rises_q != MonRiseFull)) begin
        mon_rises_q <= mon_rises_q + MonRiseStep;
      end
      if (mon_accept) begin
        mon_read_q     <= req_i.cmd.read;
        mon_sensor_q   <= req_i.sensor;
        mon_accepted_q <= mon_accepted_q + MonCountStep;
        mon_busy_q     <= '0;
      end else if (mon_busy_q != MonBusyFull) begin
        mon_busy_q <= mon_busy_q + MonBusyStep;
      end
      if (rsp_valid_o) begin
        mon_responded_q <= mon_responded_q + MonCountStep;
      end
    end
  end

`ifdef FORMAL
  // Bus properties, proved by tests/accel_seq/formal/formal_spi3w_engine.sby; each is the
  // concurrent property of the same label below, with the implication written out. The
  // formal model samples the reset once per cycle, so these hold from the first cycle after
  // it (the simulation checks skip that cycle, for resets shorter than a clock period).

  // At most one nCS low.
  ncs_one_low_f :
  assert property (@(posedge clk_i) !rst_ni || one_cs_low);

  // SCLK moves only while an nCS is low, in this cycle and the one before.
  sclk_in_transfer_f :
  assert property (@(posedge clk_i) !rst_ni || !sclk_moved || (any_cs_low && mon_cs_low_q));

  // The master never drives SDIO in a read's data phase.
  sdio_off_in_read_f :
  assert property (@(posedge clk_i) !rst_ni || !mon_in_read_data || !sdio_oe_o);

  // At least 2H cycles with every nCS high before any nCS falls, also after a reset.
  ncs_gap_f :
  assert property (@(posedge clk_i) !rst_ni || !ncs_fall || (mon_high_cycles_q == MonGapFull));

  // Accepted requests minus responses is 0 or 1; a response needs an outstanding request
  // and carries its sensor index and read flag; it comes within NcsLowMax + 1 cycles.
  rsp_outstanding_f :
  assert property (@(posedge clk_i) !rst_ni || (mon_outstanding <= MonCountOne));

  rsp_matches_request_f :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid_o || ((mon_outstanding == MonCountOne)
      && (rsp_o.sensor == mon_sensor_q) && (rsp_o.read == mon_read_q)));

  rsp_in_time_f :
  assert property (@(posedge clk_i) !rst_ni || (mon_outstanding == '0) ||
      (mon_busy_q <= MonBusyDue));

  // Strengthening invariants for the induction: they tie the monitor to the engine's state
  // (the timing of section 4.2 as the engine counts it), so that the properties above are
  // inductive at a small depth. They are checked as assertions too, not assumed.
  localparam int unsigned BitCycles = 2 * HalfPeriod;
  logic        inv_in_transfer;
  logic        inv_rsp_cycle;
  int unsigned inv_bit;
  int unsigned inv_phase;
  int unsigned inv_rises;
  int unsigned inv_busy;
  logic        inv_phase_legal;

  assign inv_in_transfer = (state_q == StLead) || (state_q == StLow) || (state_q == StHigh) ||
      (state_q == StLag);
  assign inv_rsp_cycle = (state_q == StGap) && (phase_cnt_q == '0) && rsp_valid_q;
  assign inv_bit = 32'(bit_idx_q);
  assign inv_phase = 32'(phase_cnt_q);

  always_comb begin
    inv_phase_legal = 1'b1;
    inv_rises       = 0;
    inv_busy        = 0;
    unique case (state_q)
      StGap:   inv_phase_legal = phase_cnt_q <= GapLast;
      StIdle:  inv_phase_legal = 1'b1;
      StLead: begin
        inv_phase_legal = phase_cnt_q <= LeadLast;
        inv_busy        = inv_phase;
      end
      StLow: begin
        inv_phase_legal = phase_cnt_q <= HalfPeriodLast;
        inv_rises       = inv_bit;
        inv_busy        = HalfPeriod + BitCycles * inv_bit + inv_phase;
      end
      StHigh: begin
        inv_phase_legal = phase_cnt_q <= HalfPeriodLast;
        inv_rises       = (phase_cnt_q == '0) ? inv_bit : inv_bit + 1;
        inv_busy        = BitCycles + BitCycles * inv_bit + inv_phase;
      end
      StLag: begin
        inv_phase_legal = phase_cnt_q <= LagLast;
        inv_rises       = inv_bit + 1;
        inv_busy        = BitCycles + BitCycles * inv_bit + HalfPeriod + inv_phase;
      end
      default: inv_phase_legal = 1'b0;
    endcase
    if (inv_rises > CmdBits) begin
      inv_rises = CmdBits;
    end
  end

  inv_state_f :
  assert property (@(posedge clk_i) !rst_ni || inv_phase_legal);

  inv_ready_f :
  assert property (@(posedge clk_i) !rst_ni || (req_ready_o == (state_q == StIdle)));

  inv_rsp_valid_f :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid_q ||
      ((state_q == StGap) && (phase_cnt_q == '0)));

  inv_bits_f :
  assert property (@(posedge clk_i) !rst_ni || !inv_in_transfer || ((32'(nbytes_q) >= 1) &&
      (32'(nbytes_q) <= MaxBurstBytes) && (wire_byte <= nbytes_q) &&
      ((state_q != StLead) || (bit_idx_q == '0)) && ((state_q != StLag) || last_bit)));

  inv_ncs_f :
  assert property (@(posedge clk_i) !rst_ni || (inv_in_transfer ? ((32'(rsp_q.sensor) <
      NumSensors) && (ncs_q == ~(NumSensors'(1) << rsp_q.sensor))) : (ncs_q == '1)));

  inv_sclk_f :
  assert property (@(posedge clk_i) !rst_ni || (sclk_q == (state_q != StLow)));

  inv_mon_sclk_f :
  assert property (@(posedge clk_i) !rst_ni || (mon_sclk_q == !(((state_q == StLow) &&
      (phase_cnt_q != '0)) || ((state_q == StHigh) && (phase_cnt_q == '0)))));

  inv_mon_cs_f :
  assert property (@(posedge clk_i) !rst_ni || (mon_cs_low_q == ((inv_in_transfer &&
      !((state_q == StLead) && (phase_cnt_q == '0))) || inv_rsp_cycle)));

  inv_mon_gap_f :
  assert property (@(posedge clk_i) !rst_ni ||
      ((mon_high_cycles_q <= MonGapFull) && ((state_q != StGap) ||
      (32'(mon_high_cycles_q) == inv_phase)) &&
      ((state_q != StIdle) || (32'(mon_high_cycles_q) >= GapCycles - 1)) &&
      ((state_q != StLead) || (phase_cnt_q != '0) || (mon_high_cycles_q == MonGapFull))));

  inv_mon_outstanding_f :
  assert property (@(posedge clk_i) !rst_ni ||
      (mon_outstanding == ((inv_in_transfer || inv_rsp_cycle) ? MonCountOne : '0)));

  inv_mon_request_f :
  assert property (@(posedge clk_i) !rst_ni || !(inv_in_transfer || inv_rsp_cycle) ||
      ((mon_sensor_q == rsp_q.sensor) && (mon_read_q == rsp_q.read)));

  inv_mon_rises_f :
  assert property (@(posedge clk_i) !rst_ni || !inv_in_transfer || (32'(mon_rises_q) == inv_rises));

  inv_mon_busy_f :
  assert property (@(posedge clk_i) !rst_ni || !inv_in_transfer || (32'(mon_busy_q) == inv_busy));

  inv_mon_busy_rsp_f :
  assert property (@(posedge clk_i) !rst_ni || !inv_rsp_cycle ||
      (32'(mon_busy_q) == BitCycles * (inv_bit + 2)));

  inv_sdio_released_f :
  assert property (@(posedge clk_i) !rst_ni || !read_data_phase || !sdio_oe_q);
`else
  logic after_reset_q;
  logic checks_off;
  logic req_in_range;

  assign req_in_range = (32'(req_i.cmd.nbytes) >= 1) && (32'(req_i.cmd.nbytes) <= MaxBurstBytes) &&
      (32'(req_i.sensor) < NumSensors);

  // High in the first cycle after any reset, even one shorter than a clock period that no
  // edge samples: it cancels checks that were running when the reset cut the transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
    end
  end

  // The reset is read by the assertions' disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  assign checks_off = !rst_ni || after_reset_q;
  // verilator lint_on SYNCASYNCNET

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (checks_off);
  // verilator lint_on SYNCASYNCNET

  // Requester error: an accepted request names a sensor on the bus and 1..MaxBurstBytes bytes
  // (an assumption of the formal harness).
  request_in_range_a :
  assert property (accept |-> req_in_range)
  else
    $error(
        "ivory_spi3w_engine: request out of range (sensor %0d, %0d bytes)",
        req_i.sensor,
        req_i.cmd.nbytes
    );
  accept_c :
  cover property (accept);

  // The requester holds its request while it waits.
  request_held_a :
  assert property (req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  else $error("ivory_spi3w_engine: request withdrawn or changed before it was accepted");
  request_waits_c :
  cover property (req_valid_i && !req_ready_o);

  // At most one sensor selected.
  ncs_one_low_a :
  assert property (one_cs_low)
  else $error("ivory_spi3w_engine: more than one nCS low");

  // SCLK moves only inside a transfer, and idles high.
  sclk_in_transfer_a :
  assert property (sclk_moved |-> any_cs_low && mon_cs_low_q)
  else $error("ivory_spi3w_engine: SCLK toggled with every nCS high");
  sclk_moved_c :
  cover property (sclk_moved);

  bus_idle_a :
  assert property (!any_cs_low |-> sclk_o && !sdio_oe_o)
  else $error("ivory_spi3w_engine: bus not idle (SCLK high, SDIO released) with every nCS high");
  bus_idle_c :
  cover property (!any_cs_low);

  // No accept while a transfer runs.
  no_ready_in_transfer_a :
  assert property (any_cs_low |-> !req_ready_o)
  else $error("ivory_spi3w_engine: ready during a transfer");
  in_transfer_c :
  cover property (any_cs_low);

  // Lead: nCS falls with SCLK high and stays so for H cycles before the first falling edge.
  lead_a :
  assert property (ncs_fall |-> (any_cs_low && sclk_o && sdio_oe_o) [* LeadCycles] ##1 !sclk_o)
  else $error("ivory_spi3w_engine: lead is not H cycles");
  ncs_fall_c :
  cover property (ncs_fall);

  // Every low phase is exactly H cycles and ends in a rising edge.
  sclk_low_phase_a :
  assert property ($fell(sclk_o) |-> (!sclk_o && any_cs_low) [* HalfPeriod] ##1 sclk_o)
  else $error("ivory_spi3w_engine: SCLK low phase is not H cycles");
  sclk_fall_c :
  cover property ($fell(sclk_o));

  // Every high phase but the last is exactly H cycles.
  sclk_high_phase_a :
  assert property (sclk_rise && !last_bit |-> (sclk_o && any_cs_low) [* HalfPeriod] ##1 !sclk_o)
  else $error("ivory_spi3w_engine: SCLK high phase is not H cycles");
  sclk_rise_c :
  cover property (sclk_rise && !last_bit);

  // After the last rising edge: its high phase H, then the lag H, then nCS rises.
  last_bit_lag_a :
  assert property (sclk_rise && last_bit |->
      (sclk_o && any_cs_low) [* (HalfPeriod + LagCycles)] ##1 !any_cs_low)
  else $error("ivory_spi3w_engine: nCS does not rise 2H cycles after the last rising edge");
  sclk_last_rise_c :
  cover property (sclk_rise && last_bit);

  // Gap: every nCS stays high for at least 2H cycles between transfers, and after a reset.
  ncs_gap_a :
  assert property (ncs_fall |-> mon_high_cycles_q == MonGapFull)
  else $error("ivory_spi3w_engine: gap between transfers shorter than 2H cycles");

  gap_after_transfer_a :
  assert property ($fell(any_cs_low) |-> (!any_cs_low) [* GapCycles])
  else $error("ivory_spi3w_engine: gap between transfers shorter than 2H cycles");
  ncs_rise_c :
  cover property ($fell(any_cs_low));

  // Turnaround: the master still drives at the 8th rising edge of a read and lets go one
  // cycle later...
  turnaround_a :
  assert property (sclk_rise && rsp_q.read && (bit_idx_q == CmdLastBit) |->
      sdio_oe_o ##1 !sdio_oe_o)
  else $error("ivory_spi3w_engine: SDIO not released one cycle after the 8th rising edge");
  turnaround_c :
  cover property (sclk_rise && rsp_q.read && (bit_idx_q == CmdLastBit));

  // ...stays low through the whole data phase (by the pins and by the engine's state), and
  // is high throughout a write.
  sdio_off_in_read_a :
  assert property (mon_in_read_data |-> !sdio_oe_o)
  else $error("ivory_spi3w_engine: SDIO driven in a read's data phase (8 rising edges seen)");
  read_data_c :
  cover property (mon_in_read_data);

  read_data_phase_a :
  assert property (read_data_phase |-> !sdio_oe_o)
  else $error("ivory_spi3w_engine: SDIO driven in a read's data phase");
  read_data_phase_c :
  cover property (read_data_phase);

  sdio_on_in_write_a :
  assert property (any_cs_low && !rsp_q.read |-> sdio_oe_o)
  else $error("ivory_spi3w_engine: SDIO not driven during a write");
  write_transfer_c :
  cover property (any_cs_low && !rsp_q.read);

  // One response per transfer, for one cycle, exactly when nCS rises at its end.
  rsp_at_end_a :
  assert property (rsp_valid_o |-> $fell(any_cs_low))
  else $error("ivory_spi3w_engine: response outside the end of a transfer");
  rsp_c :
  cover property (rsp_valid_o);

  end_has_rsp_a :
  assert property ($fell(any_cs_low) |-> rsp_valid_o)
  else $error("ivory_spi3w_engine: transfer ended without a response");

  accept_starts_a :
  assert property (accept |=> any_cs_low || (32'(rsp_o.sensor) >= NumSensors))
  else $error("ivory_spi3w_engine: accepted request did not start a transfer");

  // Accepted requests minus responses is 0 or 1; a response needs an outstanding request
  // and carries its sensor index and read flag; it comes within NcsLowMax + 1 cycles.
  rsp_outstanding_a :
  assert property (mon_outstanding <= MonCountOne)
  else $error("ivory_spi3w_engine: more than one request outstanding, or a response too many");

  rsp_matches_request_a :
  assert property (rsp_valid_o |->
      (mon_outstanding == MonCountOne) && (rsp_o.sensor == mon_sensor_q) &&
      (rsp_o.read == mon_read_q))
  else $error("ivory_spi3w_engine: response without its request, or for another sensor");

  rsp_in_time_a :
  assert property (mon_outstanding != '0 |-> mon_busy_q <= MonBusyDue)
  else $error("ivory_spi3w_engine: no response %0d cycles after the request", NcsLowMax + 1);
  outstanding_c :
  cover property (mon_outstanding != '0);
`endif
`endif

endmodule
