// Bit engine of the DS1626 3-wire bus: RST, CLK and DQ direction for one transfer of an
// 8-bit command and a 0, 8 or 12-bit data phase, LSB first. CLK idles high; the part takes
// DQ at the rising edge and drives read data after the falling edge.
module ivory_temp3w_engine
  import ivory_temp3w_pkg::*;
#(
    parameter temp3w_cfg_t CFG = Temp3wCfgDefault,
    parameter type req_t = t3w_req_t,
    parameter type rsp_t = t3w_rsp_t
) (
    input  logic clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    output logic t3w_rst_o,
    output logic t3w_clk_o,
    output logic t3w_dq_o,
    output logic t3w_dq_oe_o,
    input  logic t3w_dq_i
);

  localparam int unsigned Half = CFG.clk_div / 2;
  localparam int unsigned Gap = 2 * Half;
  localparam int unsigned HalfCntW = $clog2(Half);
  localparam int unsigned GapCntW = $clog2(Gap);
  // Half periods of a transfer: the lead, then a low and a high one per bit, 20 bits at most.
  localparam int unsigned HalfIdxW = 6;
  localparam int unsigned CmdBits = 8;
  localparam int unsigned TxBits = CmdBits + TempW;
  localparam int unsigned RxIdxW = $clog2(TempW);
  localparam logic [HalfCntW-1:0] HalfLast = HalfCntW'(Half - 1);
  localparam logic [HalfCntW-1:0] SampleCnt = HalfCntW'(SyncStages - 1);
  localparam logic [HalfCntW-1:0] ReleaseCnt = HalfCntW'(DqReleaseCycles - 1);
  localparam logic [GapCntW-1:0] GapLast = GapCntW'(Gap - 1);
  // The high phase of command bit 7, after which a read hands DQ to the part.
  localparam logic [HalfIdxW-1:0] CmdLastHigh = HalfIdxW'(2 * CmdBits);
  localparam logic [HalfIdxW-1:0] FirstDataHigh = HalfIdxW'(2 * CmdBits + 2);
  localparam logic [HalfIdxW-1:0] HalfStep = HalfIdxW'(1);

  if (Half <= DqReleaseCycles || Half <= SyncStages) begin : g_bad_half
    $error("ivory_temp3w_engine: CFG.clk_div too small for the DQ turnaround and sampling");
  end

  logic                req_take;
  logic                busy_q;
  logic                half_end;
  logic                last_half;
  logic                sample_now;
  logic [HalfIdxW-1:0] half_next;
  logic [  RxIdxW-1:0] rx_index;
  logic [HalfCntW-1:0] half_cnt_q;
  logic [HalfIdxW-1:0] half_idx_q;
  logic [HalfIdxW-1:0] last_half_q;
  logic                read_q;
  logic [  TxBits-1:0] tx_q;
  logic [   TempW-1:0] rx_q;
  logic [ GapCntW-1:0] gap_cnt_q;
  logic                rsp_valid_q;
  logic                rst_q;
  logic                clk_q;
  logic                dq_q;
  logic                dq_oe_q;
  logic                dq_sync;

  // DQ is asynchronous to clk_i: the part drives it from CLK, through a pad and the board.
  ivory_sync_cell #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b1)
  ) u_dq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (t3w_dq_i),
      .q_o   (dq_sync)
  );

  // Last half period of a transfer with n bits is 2n: the high phase of the last bit.
  function automatic logic [HalfIdxW-1:0] last_half_of(input t3w_len_e len);
    unique case (len)
      Len8:    return HalfIdxW'(2 * (CmdBits + 8));
      Len12:   return HalfIdxW'(2 * (CmdBits + TempW));
      default: return HalfIdxW'(2 * CmdBits);
    endcase
  endfunction

  assign req_ready_o = !busy_q && (gap_cnt_q == '0);
  assign req_take = req_valid_i && req_ready_o;
  assign half_end = busy_q && (half_cnt_q == HalfLast);
  assign last_half = (half_idx_q == last_half_q);
  assign half_next = half_idx_q + HalfStep;
  // The registered read bit of a high phase is the pin value just before CLK rose.
  assign sample_now = busy_q && half_idx_q[0] == 1'b0 && half_idx_q >= FirstDataHigh &&
      half_cnt_q == SampleCnt;
  // Data bit j has its high phase in half period 2(8+j)+2; sampling happens only there.
  assign rx_index = RxIdxW'(half_idx_q[HalfIdxW-1:1] - FirstDataHigh[HalfIdxW-1:1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      half_cnt_q  <= '0;
      half_idx_q  <= '0;
      last_half_q <= '0;
      read_q      <= 1'b0;
      tx_q        <= '0;
      rx_q        <= '0;
      // The engine starts in the gap, so RST is low for 2H cycles even when reset cut a
      // transfer short.
      gap_cnt_q   <= GapLast;
      rsp_valid_q <= 1'b0;
      rst_q       <= 1'b0;
      clk_q       <= 1'b1;
      dq_q        <= 1'b0;
      dq_oe_q     <= 1'b0;
    end else begin
      rsp_valid_q <= busy_q && last_half && half_cnt_q == SampleCnt;
      if (gap_cnt_q != '0) begin
        gap_cnt_q <= gap_cnt_q - GapCntW'(1);
      end
      if (req_take) begin
        busy_q      <= 1'b1;
        half_cnt_q  <= '0;
        half_idx_q  <= '0;
        last_half_q <= last_half_of(req_i.len);
        read_q      <= req_i.read;
        tx_q        <= {req_i.wdata, req_i.cmd};
        rx_q        <= '0;
        rst_q       <= 1'b1;
        dq_q        <= req_i.cmd[0];
        dq_oe_q     <= 1'b1;
      end else if (busy_q) begin
        half_cnt_q <= half_end ? '0 : half_cnt_q + HalfCntW'(1);
        if (sample_now) begin
          rx_q[rx_index] <= dq_sync;
        end
        if (read_q && half_idx_q == CmdLastHigh && half_cnt_q == ReleaseCnt) begin
          dq_oe_q <= 1'b0;
        end
        if (half_end) begin
          if (last_half) begin
            // End of the last high phase: RST falls with CLK high, DQ is released.
            busy_q    <= 1'b0;
            rst_q     <= 1'b0;
            dq_oe_q   <= 1'b0;
            gap_cnt_q <= GapLast;
          end else begin
            half_idx_q <= half_next;
            // Odd half periods are the low phases: CLK falls and the next bit goes out.
            clk_q      <= !half_next[0];
            if (half_next[0] && half_idx_q != '0) begin
              dq_q <= tx_q[1];
              tx_q <= tx_q >> 1;
            end
          end
        end
      end
    end
  end

  assign t3w_rst_o   = rst_q;
  assign t3w_clk_o   = clk_q;
  assign t3w_dq_o    = dq_q;
  assign t3w_dq_oe_o = dq_oe_q;
  assign rsp_valid_o = rsp_valid_q;

  always_comb begin
    rsp_o       = '0;
    rsp_o.rdata = rx_q;
  end

`ifndef SYNTHESIS
  // Idle bus: RST low, CLK high, DQ released.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_q || (clk_q && !dq_oe_q))
  else $error("ivory_temp3w_engine: CLK low or DQ driven while RST is low");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q == rst_q)
  else $error("ivory_temp3w_engine: RST does not mark the transfer");

  // The data phase of a read belongs to the part.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(busy_q && read_q && half_idx_q > CmdLastHigh && dq_oe_q))
  else $error("ivory_temp3w_engine: DQ driven in the data phase of a read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_ready_o && busy_q))
  else $error("ivory_temp3w_engine: ready during a transfer");

  // The requester holds its request until it is taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("ivory_temp3w_engine: request changed or withdrawn before it was taken");

  // One response per request, before RST falls.
  logic [1:0] open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(req_take) - 2'(rsp_valid_q);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd1)
  else $error("ivory_temp3w_engine: more than one transfer outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q |-> busy_q && open_q == 2'd1)
  else $error("ivory_temp3w_engine: response without a transfer on the bus");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(busy_q) |-> open_q == 2'd0)
  else $error("ivory_temp3w_engine: RST fell before the response");

  // CLK changes only at half-period boundaries, so each phase lasts H cycles.
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !$changed(
      busy_q
  ) && $changed(
      clk_q
  ) |-> $past(
      half_end
  ))
  else $error("ivory_temp3w_engine: CLK changed inside a half period");
`endif

endmodule
