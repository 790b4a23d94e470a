// Stream FIFO and AXI4-Stream master of the thermometer controller: holds up to fifo_depth
// 64-bit beats, counting the one on tdata, drops the newest beat when full and marks the
// next beat that enters with DROP. The oldest beat sits in an output register, the rest in
// an ivory_ram_1r1w.
module ivory_temp3w_fifo
  import ivory_temp3w_pkg::*;
#(
    parameter temp3w_cfg_t CFG = Temp3wCfgDefault,
    parameter type beat_t = t3w_beat_t
) (
    input  logic               clk_i,
    // The assertions' disable iff samples the asynchronous reset as a condition.
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_valid_i,
    input  beat_t              push_beat_i,
    output logic  [ BeatW-1:0] m_axis_tdata_o,
    output logic               m_axis_tvalid_o,
    input  logic               m_axis_tready_i,
    output logic               m_axis_tlast_o,
    output logic               drop_o,
    output logic  [LevelW-1:0] level_o
);

  localparam int unsigned Depth = CFG.fifo_depth;
  // The RAM holds what waits behind the output register.
  localparam int unsigned RamDepth = Depth - 1;
  localparam int unsigned RamAddrW = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);
  localparam logic [LevelW-1:0] LevelFull = LevelW'(Depth);
  localparam logic [RamAddrW-1:0] RamAddrLast = RamAddrW'(RamDepth - 1);

  if (Depth < MinFifoDepth || Depth > MaxFifoDepth) begin : g_bad_depth
    $error("ivory_temp3w_fifo: CFG.fifo_depth must be 2..16");
  end

  if ($bits(beat_t) != BeatW) begin : g_bad_beat
    $error("ivory_temp3w_fifo: beat_t must be BeatW bits wide");
  end

  logic                  pop;
  logic                  full;
  logic                  push_accept;
  logic                  push_drop;
  logic                  out_free;
  logic                  push_to_out;
  logic                  push_to_ram;
  logic                  rd_issue;
  beat_t                 beat_in;
  logic  [    BeatW-1:0] ram_rd_data;
  logic                  out_valid_q;
  logic  [    BeatW-1:0] out_q;
  logic                  rd_pending_q;
  logic  [ RamAddrW-1:0] wr_addr_q;
  logic  [ RamAddrW-1:0] rd_addr_q;
  logic  [RamCountW-1:0] ram_count_q;
  logic  [   LevelW-1:0] level_q;
  logic                  drop_pending_q;
  logic                  drop_q;

  function automatic logic [RamAddrW-1:0] ram_addr_next(input logic [RamAddrW-1:0] addr);
    return (addr == RamAddrLast) ? '0 : addr + RamAddrW'(1);
  endfunction

  // Drop-newest: a full FIFO refuses the push even if a beat leaves in the same cycle.
  assign pop         = out_valid_q && m_axis_tready_i;
  assign full        = (level_q == LevelFull);
  assign push_accept = push_valid_i && !full;
  assign push_drop   = push_valid_i && full;

  always_comb begin
    beat_in                 = push_beat_i;
    beat_in.flags[FlagDrop] = drop_pending_q;
  end

  // Order of the beats: out_q, the RAM read in flight, then the RAM. The output register
  // takes the read data of last cycle's read, or a push when nothing older waits.
  assign out_free    = !out_valid_q || pop;
  assign push_to_out = push_accept && out_free && !rd_pending_q && (ram_count_q == '0);
  assign push_to_ram = push_accept && !push_to_out;
  // A read is issued when the output register will be free for its data in the next cycle.
  assign rd_issue    = (ram_count_q != '0) && !rd_pending_q && out_free;

  ivory_ram_1r1w #(
      .WIDTH(BeatW),
      .DEPTH(RamDepth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_to_ram),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(beat_in),
      .rd_en_i  (rd_issue),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(ram_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      rd_pending_q   <= 1'b0;
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      ram_count_q    <= '0;
      level_q        <= '0;
      drop_pending_q <= 1'b0;
      drop_q         <= 1'b0;
    end else begin
      rd_pending_q <= rd_issue;
      if (rd_pending_q) begin
        out_valid_q <= 1'b1;
      end else if (push_to_out) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
      if (push_to_ram) begin
        wr_addr_q <= ram_addr_next(wr_addr_q);
      end
      if (rd_issue) begin
        rd_addr_q <= ram_addr_next(rd_addr_q);
      end
      ram_count_q <= ram_count_q + RamCountW'(push_to_ram) - RamCountW'(rd_issue);
      level_q <= level_q + LevelW'(push_accept) - LevelW'(pop);
      if (push_drop) begin
        drop_pending_q <= 1'b1;
      end else if (push_accept) begin
        drop_pending_q <= 1'b0;
      end
      drop_q <= push_drop;
    end
  end

  // Data register without reset: tdata is meaningful only while tvalid is high.
  always_ff @(posedge clk_i) begin
    if (rd_pending_q) begin
      out_q <= ram_rd_data;
    end else if (push_to_out) begin
      out_q <= beat_in;
    end
  end

  assign m_axis_tdata_o  = out_q;
  assign m_axis_tvalid_o = out_valid_q;
  // Every beat is a packet of its own; the flop that marks tvalid marks tlast.
  assign m_axis_tlast_o  = out_valid_q;
  assign drop_o          = drop_q;
  assign level_o         = level_q;

`ifndef SYNTHESIS
  // AXI4-Stream: a beat once offered stays, unchanged, until it is taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !m_axis_tready_i |=> out_valid_q && $stable(
      out_q
  ))
  else $error("ivory_temp3w_fifo: tvalid fell or tdata changed before tready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LevelFull)
  else $error("ivory_temp3w_fifo: level above the depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ram_count_q) <= RamDepth)
  else $error("ivory_temp3w_fifo: RAM holds more than its entries");

  // The level is the sum of the beats in the output register, in flight and in the RAM.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(level_q) == 32'(out_valid_q) + 32'(rd_pending_q) + 32'(ram_count_q))
  else $error("ivory_temp3w_fifo: level does not match the stored beats");

  // A read's data always finds the output register free.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> out_free)
  else $error("ivory_temp3w_fifo: RAM data arrives at a full output register");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_to_out && rd_pending_q))
  else $error("ivory_temp3w_fifo: push overtakes an older beat");
`endif

endmodule
