// I2C bit engine: runs one request at a time as a single Fast-mode master with 7-bit addressing
// (register write, or register pointer write then repeated START and burst read with master
// ACK and final NACK), open-drain SCL and SDA, clock stretching with a time-out, bus clear and
// the bus-free time; one response per request. Timing: the specification, section 4.
module ivory_i2c_engine
  import ivory_accel_pkg::*;
  import ivory_accel_i2c_pkg::*;
#(
    parameter i2c_cfg_t CFG = I2cCfgDefault,
    parameter type req_t = i2c_req_t,
    parameter type rsp_t = i2c_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    output logic bus_clear_o,
    output logic scl_level_o,
    output logic sda_level_o,
    output logic scl_oe_o,
    input  logic scl_i,
    output logic sda_oe_o,
    input  logic sda_i
);

  // ---------------------------------------------------------------------------------------------
  // Configuration and timing constants
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned LowCycles = CFG.scl_low_cycles;  // L
  localparam int unsigned HighCycles = CFG.scl_high_cycles;  // Hc
  // Q: SDA changes Q cycles after SCL is seen low, so the hold covers the SCL fall.
  localparam int unsigned DataChange = LowCycles / 4;
  // A line that has not read low by half the low phase falls too slowly for Fast-mode; SDA
  // changes then, which still leaves the set-up time before the release.
  localparam int unsigned LatestChange = LowCycles / 2;
  localparam int unsigned SamplePoint = HighCycles / 2;  // S: mid-way through the high phase
  localparam int unsigned StretchLimit = CFG.stretch_limit;
  // The bus-free wait gives up after this long and leaves the bus to the line check.
  localparam int unsigned BusFreeLimit = 2 * LowCycles;
  localparam int unsigned BitsPerByte = 8;
  localparam int unsigned AckSlot = BitsPerByte;  // ninth clock of a byte
  localparam int unsigned PhaseMax = (LowCycles > HighCycles) ? LowCycles : HighCycles;
  localparam int unsigned TimerMax = (StretchLimit > BusFreeLimit) ? StretchLimit : BusFreeLimit;
  localparam int unsigned PhaseCntW = $clog2(PhaseMax + 1);
  localparam int unsigned TimerW = $clog2(TimerMax + 1);
  localparam int unsigned FreeCntW = $clog2(LowCycles + 1);
  localparam int unsigned BitIdxW = $clog2(AckSlot + 1);
  // Wire byte index: 0 address + W, 1 register, then write data, or 2 address + R and read data.
  localparam int unsigned ByteIdxW = $clog2(3 + MaxBurstBytes);
  localparam int unsigned ClearCntW = $clog2(BusClearClocks + 1);
  localparam int unsigned AckIdxW = $clog2(MaxAckBytes);

  localparam logic [PhaseCntW-1:0] LowLast = PhaseCntW'(LowCycles - 1);
  localparam logic [PhaseCntW-1:0] HighLast = PhaseCntW'(HighCycles - 1);
  localparam logic [TimerW-1:0] DataChangeCnt = TimerW'(DataChange - 1);
  localparam logic [PhaseCntW-1:0] LatestChangeCnt = PhaseCntW'(LatestChange - 1);
  localparam logic [PhaseCntW-1:0] SampleCnt = PhaseCntW'(SamplePoint);
  // The first high cycle is the one in which the synchronized SCL reads high; the count
  // enters the high phase state at one.
  localparam logic [PhaseCntW-1:0] HighFirstCnt = PhaseCntW'(1);
  localparam logic [PhaseCntW-1:0] SdaStuckLast = PhaseCntW'(LowCycles - 1);
  localparam logic [TimerW-1:0] StretchLast = TimerW'(StretchLimit - 1);
  localparam logic [TimerW-1:0] BusFreeLast = TimerW'(BusFreeLimit - 1);
  localparam logic [FreeCntW-1:0] FreeFull = FreeCntW'(LowCycles);
  localparam logic [BitIdxW-1:0] AckBit = BitIdxW'(AckSlot);
  localparam logic [ByteIdxW-1:0] ByteAddrWrite = ByteIdxW'(0);
  localparam logic [ByteIdxW-1:0] ByteRegister = ByteIdxW'(1);
  localparam logic [ByteIdxW-1:0] ByteAddrRead = ByteIdxW'(2);
  localparam logic [ByteIdxW-1:0] ByteFirstRead = ByteIdxW'(3);
  localparam logic [ClearCntW-1:0] ClearLast = ClearCntW'(BusClearClocks - 1);

  // Configurations the engine cannot run within the Fast-mode limits stop elaboration.
  if (CFG.num_sensors < 1 || CFG.num_sensors > MaxSensors) begin : g_bad_num_sensors
    $error("ivory_i2c_engine: CFG.num_sensors must be 1 to %0d", MaxSensors);
  end
  if (CFG.scl_low_cycles < MinSclLowCycles || CFG.scl_low_cycles > MaxSclLowCycles)
  begin : g_bad_scl_low
    $error(
        "ivory_i2c_engine: CFG.scl_low_cycles must be %0d to %0d", MinSclLowCycles, MaxSclLowCycles
    );
  end
  if (CFG.scl_high_cycles < MinSclHighCycles) begin : g_bad_scl_high
    $error("ivory_i2c_engine: CFG.scl_high_cycles must be at least %0d", MinSclHighCycles);
  end
  if (CFG.scl_low_cycles + CFG.scl_high_cycles < MinSclPeriodCycles) begin : g_bad_scl_period
    $error(
        "ivory_i2c_engine: CFG.scl_low_cycles + CFG.scl_high_cycles must be at least %0d",
        MinSclPeriodCycles
    );
  end
  if (CFG.stretch_limit < MinStretchLimit) begin : g_bad_stretch_limit
    $error("ivory_i2c_engine: CFG.stretch_limit must be at least %0d", MinStretchLimit);
  end

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    StBusFree,    // both lines released, waiting out t_BUF (also after reset)
    StIdle,       // req_ready_o high
    StCheck,      // request taken, bus not free: wait, bus clear or report it stuck
    StStartHold,  // SDA low with SCL high: t_HD;STA after START or Sr, or the bus clear's START
    StLow,        // SCL held low by the master for L cycles
    StHighWait,   // SCL released, waiting to see it high (rise time, clock stretching)
    StHigh        // SCL seen high: Hc cycles, SDA sampled in the middle
  } state_e;

  // What the current SCL clock is, which decides SDA in its low phase and the action at the
  // end of its high phase.
  typedef enum logic [2:0] {
    SymBit,       // a data or ACK bit of the transfer
    SymRestart,   // SDA released in the low phase, Sr at the end of the high phase
    SymStop,      // SDA low in the low phase, STOP at the end of the high phase
    SymClear,     // a bus-clear clock: SDA released; START and STOP once it reads high
    SymClearStop  // the bus clear's START held with SCL high, then its STOP
  } symbol_e;

  state_e                    state_q;
  symbol_e                   sym_q;
  logic    [  PhaseCntW-1:0] phase_cnt_q;  // cycles in the current phase (see each state)
  // Stretch time-out, the bus-free wait's limit, and in the low phase the cycles since SCL
  // was seen low.
  logic    [     TimerW-1:0] timer_q;
  logic    [   FreeCntW-1:0] free_cnt_q;  // consecutive cycles with both lines released and high
  logic    [   FreeCntW-1:0] free_cnt_d;
  logic    [    BitIdxW-1:0] bit_idx_q;  // bit of the byte, 0 = MSB, 8 = ACK slot
  logic    [   ByteIdxW-1:0] byte_idx_q;  // byte on the wire
  logic    [  ClearCntW-1:0] clear_cnt_q;  // bus-clear clocks sent before the current one
  logic                      cleared_q;  // this request has had its bus clear
  logic                      sda_sample_q;  // SDA taken in the middle of the high phase
  req_t                      req_q;
  rsp_t                      rsp_q;
  logic                      rsp_valid_q;
  logic                      bus_clear_q;
  logic                      scl_oe_q;
  logic                      sda_oe_q;

  logic                      scl_sync;
  logic                      sda_sync;
  logic                      lines_high;
  logic                      bus_free;
  logic                      accept;
  logic                      rx_byte;
  logic                      last_byte;
  logic                      addr_byte;
  logic    [BitsPerByte-1:0] tx_byte;
  logic                      tx_bit;
  logic                      sda_drive_low;
  logic                      target_ack;
  logic    [   ByteIdxW-1:0] data_idx;
  logic                      low_seen;
  logic                      data_change;

  // ---------------------------------------------------------------------------------------------
  // Input synchronizers: both pins are asynchronous to clk_i. Reset value 1 is the level of a
  // released line under its pull-up.
  // ---------------------------------------------------------------------------------------------

  ivory_sync_cell #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b1)
  ) u_scl_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (scl_i),
      .q_o   (scl_sync)
  );

  ivory_sync_cell #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b1)
  ) u_sda_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sda_i),
      .q_o   (sda_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Bus-free count: t_BUF is measured on the lines, from SDA seen high after a STOP.
  // ---------------------------------------------------------------------------------------------

  assign lines_high = scl_sync && sda_sync;

  always_comb begin
    if (!lines_high || scl_oe_q || sda_oe_q) begin
      free_cnt_d = '0;
    end else if (free_cnt_q != FreeFull) begin
      free_cnt_d = free_cnt_q + FreeCntW'(1);
    end else begin
      free_cnt_d = free_cnt_q;
    end
  end

  assign bus_free = (free_cnt_q == FreeFull);

  // ---------------------------------------------------------------------------------------------
  // Byte sequencing of the taken request
  // ---------------------------------------------------------------------------------------------

  assign accept = req_valid_i && (state_q == StIdle);

  // Bytes the target sends: the data of a read.
  assign rx_byte = req_q.cmd.read && (byte_idx_q >= ByteFirstRead);
  // Last byte of the transfer: the last write data byte, or the last read byte.
  assign last_byte = req_q.cmd.read ?
      (byte_idx_q == ByteIdxW'(32'(ByteAddrRead) + 32'(req_q.cmd.nbytes))) :
      (byte_idx_q == ByteIdxW'(32'(ByteRegister) + 32'(req_q.cmd.nbytes)));
  // A NACK on a device address byte is an address NACK, on any other byte a data NACK.
  assign addr_byte = (byte_idx_q == ByteAddrWrite) ||
      (req_q.cmd.read && (byte_idx_q == ByteAddrRead));
  assign data_idx = req_q.cmd.read ? (byte_idx_q - ByteFirstRead) : (byte_idx_q - ByteAddrRead);

  // The byte the master sends, MSB first.
  always_comb begin
    if (byte_idx_q == ByteAddrWrite) begin
      tx_byte = {req_q.dev_addr, 1'b0};
    end else if (byte_idx_q == ByteRegister) begin
      tx_byte = BitsPerByte'(req_q.cmd.addr);
    end else if (req_q.cmd.read) begin
      tx_byte = {req_q.dev_addr, 1'b1};
    end else if (32'(data_idx) < MaxBurstBytes) begin
      tx_byte = req_q.cmd.wdata[data_idx];
    end else begin
      tx_byte = '0;
    end
  end

  assign tx_bit = tx_byte[BitsPerByte-1-32'(bit_idx_q[BitIdxW-2:0])];

  // SDA in the low phase of the current clock, set a quarter of the way in.
  always_comb begin
    unique case (sym_q)
      SymBit: begin
        if (bit_idx_q != AckBit) begin
          sda_drive_low = !rx_byte && !tx_bit;
        end else begin
          // The target ACKs the bytes the master sent; the master ACKs every read byte but
          // the last, which it NACKs.
          sda_drive_low = rx_byte && !last_byte;
        end
      end
      SymStop: sda_drive_low = 1'b1;
      default: sda_drive_low = 1'b0;
    endcase
  end

  // Low phase: the cycles since SCL was seen low are counted from the first one; SDA changes
  // at the end of the Q-th, or half-way through the low phase if SCL never reads low.
  assign low_seen = !scl_sync || (timer_q != '0);
  assign data_change = (state_q == StLow) && ((timer_q == DataChangeCnt) ||
      (phase_cnt_q == LatestChangeCnt));

  // The sample of the ACK slot, low for an ACK.
  assign target_ack = !sda_sample_q;

  // ---------------------------------------------------------------------------------------------
  // Sequencer. Both line drivers are flops, reset asynchronously: a reset anywhere in a
  // transfer releases SCL and SDA at once.
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StBusFree;
      sym_q        <= SymBit;
      phase_cnt_q  <= '0;
      timer_q      <= '0;
      free_cnt_q   <= '0;
      bit_idx_q    <= '0;
      byte_idx_q   <= '0;
      clear_cnt_q  <= '0;
      cleared_q    <= 1'b0;
      sda_sample_q <= 1'b1;
      req_q        <= '0;
      rsp_q        <= '0;
      rsp_valid_q  <= 1'b0;
      bus_clear_q  <= 1'b0;
      scl_oe_q     <= 1'b0;
      sda_oe_q     <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      bus_clear_q <= 1'b0;
      free_cnt_q  <= free_cnt_d;
      unique case (state_q)
        StBusFree: begin
          timer_q <= timer_q + TimerW'(1);
          if (free_cnt_d == FreeFull || timer_q == BusFreeLast) begin
            state_q <= StIdle;
          end
        end
        StIdle: begin
          if (accept) begin
            req_q        <= req_i;
            rsp_q        <= '0;
            rsp_q.sensor <= req_i.sensor;
            rsp_q.read   <= req_i.cmd.read;
            sym_q        <= SymBit;
            byte_idx_q   <= ByteAddrWrite;
            bit_idx_q    <= '0;
            cleared_q    <= 1'b0;
            phase_cnt_q  <= '0;
            timer_q      <= '0;
            if (bus_free) begin
              // START at the accepting edge.
              state_q  <= StStartHold;
              sda_oe_q <= 1'b1;
            end else begin
              state_q <= StCheck;
            end
          end
        end
        StCheck: begin
          // The check is bounded: a bus that neither comes free nor shows a held SDA within
          // the stretch limit (SCL held low, or lines that keep moving) is reported stuck.
          timer_q <= timer_q + TimerW'(1);
          if (bus_free) begin
            state_q     <= StStartHold;
            phase_cnt_q <= '0;
            sda_oe_q    <= 1'b1;
          end else if (scl_sync && !sda_sync && phase_cnt_q == SdaStuckLast) begin
            // SDA low with SCL high for L cycles: a target is holding it, no edge is due.
            phase_cnt_q <= '0;
            if (!cleared_q) begin
              state_q     <= StLow;
              sym_q       <= SymClear;
              timer_q     <= '0;
              clear_cnt_q <= '0;
              cleared_q   <= 1'b1;
              bus_clear_q <= 1'b1;
              scl_oe_q    <= 1'b1;
            end else begin
              state_q     <= StBusFree;
              timer_q     <= '0;
              rsp_q.err   <= I2cErrBusStuck;
              rsp_valid_q <= 1'b1;
            end
          end else if (timer_q == StretchLast) begin
            state_q     <= StBusFree;
            timer_q     <= '0;
            phase_cnt_q <= '0;
            rsp_q.err   <= I2cErrBusStuck;
            rsp_valid_q <= 1'b1;
          end else if (scl_sync && !sda_sync) begin
            phase_cnt_q <= phase_cnt_q + PhaseCntW'(1);
          end else begin
            phase_cnt_q <= '0;
          end
        end
        StStartHold: begin
          phase_cnt_q <= phase_cnt_q + PhaseCntW'(1);
          if (phase_cnt_q == HighLast) begin
            phase_cnt_q <= '0;
            timer_q     <= '0;
            if (sym_q == SymClearStop) begin
              // STOP: every target is idle; the request's own line check and t_BUF follow.
              state_q  <= StCheck;
              sda_oe_q <= 1'b0;
              sym_q    <= SymBit;
            end else begin
              state_q  <= StLow;
              scl_oe_q <= 1'b1;
            end
          end
        end
        StLow: begin
          phase_cnt_q <= phase_cnt_q + PhaseCntW'(1);
          if (low_seen) begin
            timer_q <= timer_q + TimerW'(1);
          end
          if (data_change) begin
            sda_oe_q <= sda_drive_low;
          end
          if (phase_cnt_q == LowLast) begin
            state_q  <= StHighWait;
            timer_q  <= '0;
            scl_oe_q <= 1'b0;
          end
        end
        StHighWait: begin
          timer_q <= timer_q + TimerW'(1);
          if (scl_sync) begin
            state_q     <= StHigh;
            phase_cnt_q <= HighFirstCnt;
          end else if (timer_q == StretchLast) begin
            // SCL held low past the limit: give up the transfer and let go of SDA too.
            state_q     <= StBusFree;
            timer_q     <= '0;
            sda_oe_q    <= 1'b0;
            rsp_q.err   <= I2cErrBusStuck;
            rsp_valid_q <= 1'b1;
          end
        end
        StHigh: begin
          phase_cnt_q <= phase_cnt_q + PhaseCntW'(1);
          if (phase_cnt_q == SampleCnt) begin
            sda_sample_q <= sda_sync;
            if (sym_q == SymBit && rx_byte && bit_idx_q != AckBit &&
                32'(data_idx) < MaxBurstBytes) begin
              rsp_q.rdata[data_idx][BitsPerByte-1-32'(bit_idx_q[BitIdxW-2:0])] <= sda_sync;
            end
          end
          if (phase_cnt_q == HighLast) begin
            phase_cnt_q <= '0;
            timer_q     <= '0;
            unique case (sym_q)
              SymBit: begin
                // The next clock follows in every case.
                state_q  <= StLow;
                scl_oe_q <= 1'b1;
                if (bit_idx_q != AckBit) begin
                  bit_idx_q <= bit_idx_q + BitIdxW'(1);
                end else begin
                  bit_idx_q <= '0;
                  if (!rx_byte && 32'(byte_idx_q) < MaxAckBytes) begin
                    rsp_q.ack[byte_idx_q[AckIdxW-1:0]] <= target_ack;
                  end
                  if (!rx_byte && !target_ack) begin
                    sym_q     <= SymStop;
                    rsp_q.err <= addr_byte ? I2cErrAddrNack : I2cErrDataNack;
                  end else if (last_byte) begin
                    sym_q <= SymStop;
                  end else if (req_q.cmd.read && byte_idx_q == ByteRegister) begin
                    sym_q <= SymRestart;
                  end else begin
                    byte_idx_q <= byte_idx_q + ByteIdxW'(1);
                  end
                end
              end
              SymRestart: begin
                // Sr: SDA falls with SCL high; the read address byte follows the hold.
                state_q    <= StStartHold;
                sda_oe_q   <= 1'b1;
                sym_q      <= SymBit;
                byte_idx_q <= ByteAddrRead;
              end
              SymStop: begin
                state_q     <= StBusFree;
                timer_q     <= '0;
                sda_oe_q    <= 1'b0;
                rsp_valid_q <= 1'b1;
              end
              default: begin
                // Bus clear: once SDA reads high, a START in this high phase and a STOP after
                // its hold, with no further SCL fall: a target still sending would drive its
                // next bit at a fall, and a START ends any transfer a target was in. Else
                // another clock, up to nine.
                clear_cnt_q <= clear_cnt_q + ClearCntW'(1);
                if (sda_sample_q) begin
                  state_q  <= StStartHold;
                  sym_q    <= SymClearStop;
                  sda_oe_q <= 1'b1;
                end else if (clear_cnt_q == ClearLast) begin
                  state_q     <= StBusFree;
                  timer_q     <= '0;
                  rsp_q.err   <= I2cErrBusStuck;
                  rsp_valid_q <= 1'b1;
                end else begin
                  state_q  <= StLow;
                  scl_oe_q <= 1'b1;
                end
              end
            endcase
          end
        end
        default: begin
          state_q <= StBusFree;
        end
      endcase
    end
  end

  assign req_ready_o = (state_q == StIdle);
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;
  assign bus_clear_o = bus_clear_q;
  assign scl_level_o = scl_sync;
  assign sda_level_o = sda_sync;
  assign scl_oe_o    = scl_oe_q;
  assign sda_oe_o    = sda_oe_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  logic after_reset_q;
  logic checks_off;
  logic lines_idle_state;
  logic sda_condition;
  logic clear_start;
  logic clear_stop;
  logic low_phase_move;
  logic [TimerW-1:0] seen_low_cycles_q;
  logic sda_condition_q;
  logic outstanding_q;
  logic req_in_range;

  // High in the first cycle after any reset, even one shorter than a clock period that no
  // edge samples: it cancels checks that were running when the reset cut the transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
    end
  end

  // The edges at which the master may move SDA with SCL released: START (from idle or after
  // the line check), Sr, STOP, the bus clear's START and STOP, and letting go of a stuck bus.
  assign clear_start = (state_q == StHigh) && (phase_cnt_q == HighLast) && (sym_q == SymClear) &&
      sda_sample_q;
  assign clear_stop = (state_q == StStartHold) && (phase_cnt_q == HighLast) &&
      (sym_q == SymClearStop);
  assign sda_condition = ((state_q == StIdle) && accept && bus_free) ||
      ((state_q == StCheck) && bus_free) ||
      ((state_q == StHigh) && (phase_cnt_q == HighLast) &&
       ((sym_q == SymRestart) || (sym_q == SymStop))) || clear_start || clear_stop ||
      ((state_q == StHighWait) && !scl_sync && (timer_q == StretchLast));
  // SDA moves in the master's low phase: a data change.
  assign low_phase_move = (state_q == StLow) && (sda_drive_low != sda_oe_q) && data_change;

  // One request in flight: set when a request is taken, cleared after its response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sda_condition_q <= 1'b0;
      outstanding_q   <= 1'b0;
    end else begin
      sda_condition_q <= sda_condition;
      if (accept) begin
        outstanding_q <= 1'b1;
      end else if (rsp_valid_q) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  assign lines_idle_state = (state_q == StBusFree) || (state_q == StIdle) || (state_q == StCheck);
  assign req_in_range = (32'(req_i.cmd.nbytes) >= 1) && (32'(req_i.cmd.nbytes) <= MaxBurstBytes) &&
      (32'(req_i.sensor) < CFG.num_sensors);

  // The reset is read by the assertions' disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  assign checks_off = !rst_ni || after_reset_q;

  // Lines released whenever no transfer runs. Also in the one-expression form that formal
  // tools prove.
  assert property (@(posedge clk_i) disable iff (checks_off) lines_idle_state |->
      !scl_oe_o && !sda_oe_o)
  else $error("ivory_i2c_engine: a line is driven while no transfer runs");
  lines_idle_c :
  cover property (@(posedge clk_i) disable iff (checks_off) lines_idle_state);

  assert property (@(posedge clk_i) checks_off || !lines_idle_state || (!scl_oe_o && !sda_oe_o))
  else $error("ivory_i2c_engine: a line is driven while no transfer runs (formal form)");

  // SDA moves only while the master holds SCL low, except for START, Sr and STOP.
  assert property (@(posedge clk_i) disable iff (checks_off) !$stable(
      sda_oe_o
  ) |-> (scl_oe_o && $past(
      scl_oe_o
  )) || sda_condition_q)
  else $error("ivory_i2c_engine: SDA changed while SCL was released outside START or STOP");
  sda_moved_c :
  cover property (@(posedge clk_i) disable iff (checks_off) !$stable(sda_oe_o));
  // Each condition the master makes with SCL released: START, Sr or STOP, and a stuck bus let go.
  sda_condition_c :
  cover property (@(posedge clk_i) disable iff (checks_off) sda_condition);
  // The bus clear ends in a START and a STOP with SCL high.
  bus_clear_start_c :
  cover property (@(posedge clk_i) disable iff (checks_off) clear_start);
  bus_clear_stop_c :
  cover property (@(posedge clk_i) disable iff (checks_off) clear_stop);

  // A data change comes Q cycles after SCL was first seen low (the transmitter's hold covers
  // the SCL fall), or at the latest half-way through the low phase. The cycles are counted
  // here apart from the sequencer's own count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_low_cycles_q <= '0;
    end else if (state_q != StLow) begin
      seen_low_cycles_q <= '0;
    end else if ((!scl_sync || seen_low_cycles_q != '0) && seen_low_cycles_q != DataChangeCnt) begin
      seen_low_cycles_q <= seen_low_cycles_q + TimerW'(1);
    end
  end

  assert property (@(posedge clk_i) disable iff (checks_off) low_phase_move |->
      (seen_low_cycles_q == DataChangeCnt) || (phase_cnt_q == LatestChangeCnt))
  else $error("ivory_i2c_engine: SDA changed before SCL had read low for Q cycles");
  low_phase_move_c :
  cover property (@(posedge clk_i) disable iff (checks_off) low_phase_move);
  stretch_given_up_c :
  cover property (@(posedge clk_i) disable iff (checks_off)
      (state_q == StHighWait) && !scl_sync && (timer_q == StretchLast));

  // The two lines never move at the same edge.
  assert property (@(posedge clk_i) disable iff (checks_off) !(!$stable(
      sda_oe_o
  ) && !$stable(
      scl_oe_o
  )))
  else $error("ivory_i2c_engine: SCL and SDA changed at the same edge");

  // One response per request: none without a request in flight, no request taken while one is.
  assert property (@(posedge clk_i) disable iff (checks_off) rsp_valid_o |-> outstanding_q)
  else $error("ivory_i2c_engine: response without a request");
  response_c :
  cover property (@(posedge clk_i) disable iff (checks_off) rsp_valid_o);
  // Every response code.
  response_ok_c :
  cover property (@(posedge clk_i) disable iff (checks_off) rsp_valid_o && rsp_o.err == I2cErrNone);
  response_addr_nack_c :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_valid_o && rsp_o.err == I2cErrAddrNack);
  response_data_nack_c :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_valid_o && rsp_o.err == I2cErrDataNack);
  response_bus_stuck_c :
  cover property (@(posedge clk_i) disable iff (checks_off)
      rsp_valid_o && rsp_o.err == I2cErrBusStuck);

  assert property (@(posedge clk_i) checks_off || !rsp_valid_o || outstanding_q)
  else $error("ivory_i2c_engine: response without a request (formal form)");

  assert property (@(posedge clk_i) disable iff (checks_off) accept |-> !outstanding_q)
  else $error("ivory_i2c_engine: request taken while another is in flight");
  accept_c :
  cover property (@(posedge clk_i) disable iff (checks_off) accept);

  assert property (@(posedge clk_i) disable iff (checks_off) req_ready_o |-> !outstanding_q)
  else $error("ivory_i2c_engine: ready while a request is in flight");
  ready_c :
  cover property (@(posedge clk_i) disable iff (checks_off) req_ready_o);

  // A transfer in flight keeps the engine out of idle until its response.
  assert property (@(posedge clk_i) disable iff (checks_off) outstanding_q && !rsp_valid_o |->
      !req_ready_o)
  else $error("ivory_i2c_engine: request in flight but engine idle without a response");
  in_flight_c :
  cover property (@(posedge clk_i) disable iff (checks_off) outstanding_q && !rsp_valid_o);

  // SCL low phase: L cycles of the master's own count; released phase at least Hc cycles.
  assert property (@(posedge clk_i) disable iff (checks_off) $rose(
      scl_oe_o
  ) |-> scl_oe_o [* LowCycles] ##1 !scl_oe_o)
  else $error("ivory_i2c_engine: SCL low phase is not L cycles");
  scl_pulled_c :
  cover property (@(posedge clk_i) disable iff (checks_off) $rose(scl_oe_o));

  assert property (@(posedge clk_i) disable iff (checks_off) $fell(
      scl_oe_o
  ) |-> !scl_oe_o [* HighCycles])
  else $error("ivory_i2c_engine: SCL released for fewer than Hc cycles");
  scl_released_c :
  cover property (@(posedge clk_i) disable iff (checks_off) $fell(scl_oe_o));

  // A START from idle only on a free bus (t_BUF).
  assert property (@(posedge clk_i) disable iff (checks_off) accept && !bus_free |=> !sda_oe_o)
  else $error("ivory_i2c_engine: START on a bus that was not free");
  accept_bus_busy_c :
  cover property (@(posedge clk_i) disable iff (checks_off) accept && !bus_free);
  // A bus clear starts.
  bus_clear_c :
  cover property (@(posedge clk_i) disable iff (checks_off) bus_clear_o);

  // Requester errors: an accepted request names a slot on the bus and 1..MaxBurstBytes bytes,
  // and a waiting request is held.
  assert property (@(posedge clk_i) disable iff (checks_off) accept |-> req_in_range)
  else
    $error(
        "ivory_i2c_engine: request out of range (sensor %0d, %0d bytes)",
        req_i.sensor,
        req_i.cmd.nbytes
    );

  assert property (@(posedge clk_i) disable iff (checks_off) req_valid_i && !req_ready_o |=>
      req_valid_i && $stable(
      req_i
  ))
  else $error("ivory_i2c_engine: request withdrawn or changed before it was accepted");
  request_waits_c :
  cover property (@(posedge clk_i) disable iff (checks_off) req_valid_i && !req_ready_o);

  // The response names the request it answers.
  assert property (@(posedge clk_i) disable iff (checks_off) rsp_valid_o |->
      rsp_o.sensor == req_q.sensor && rsp_o.read == req_q.cmd.read)
  else $error("ivory_i2c_engine: response does not match its request");
  // The antecedents of the range check and of the response match are covered by accept_c and
  // response_c above.
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
