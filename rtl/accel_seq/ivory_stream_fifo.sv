// Sample FIFO and AXI4-Stream master: holds up to fifo_depth beats, counting the one on
// tdata, drops the newest beat when full and marks the next beat that enters with DROP.
// The two oldest beats sit in an output register pair, the rest in an ivory_ram_1r1w, so
// the RAM's one-cycle read latency never shows on the stream. Only a beat's variable bits
// are stored (sample_store_t).
module ivory_stream_fifo
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault,
    parameter type beat_t = sample_beat_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_valid_i,
    input  beat_t                  push_beat_i,
    output logic  [     BeatW-1:0] m_axis_tdata_o,
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic                   m_axis_tlast_o,
    output logic                   drop_o,
    output logic  [SensorIdxW-1:0] drop_sensor_o,
    output logic  [           5:0] level_o
);

  localparam int unsigned Depth = CFG.fifo_depth;
  localparam int unsigned LevelW = 6;
  // Beats held in the output register pair; the RAM holds only what is behind them.
  localparam int unsigned RegBeats = 2;
  // Entries the RAM can ever hold. The smallest FIFO keeps everything in the register pair
  // and still instantiates a one-entry RAM, which then is never written.
  localparam int unsigned RamBeats = (Depth > RegBeats) ? Depth - RegBeats : 0;
  localparam int unsigned RamDepth = (RamBeats > 0) ? RamBeats : 1;
  localparam int unsigned RamAddrW = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);
  localparam int unsigned HeldW = 2;
  localparam int unsigned StoreW = $bits(sample_store_t);
  localparam logic [LevelW-1:0] LevelFull = LevelW'(Depth);
  localparam logic [LevelW-1:0] LevelStep = LevelW'(1);
  localparam logic [RamAddrW-1:0] RamAddrLast = RamAddrW'(RamDepth - 1);
  localparam logic [RamAddrW-1:0] RamAddrStep = RamAddrW'(1);
  localparam logic [RamCountW-1:0] RamCountStep = RamCountW'(1);
  localparam logic [HeldW-1:0] HeldFull = HeldW'(RegBeats);
  localparam logic [HeldW-1:0] HeldOne = HeldW'(1);

  if (Depth < MinFifoDepth || Depth > MaxFifoDepth) begin : g_bad_depth
    $error("ivory_stream_fifo: CFG.fifo_depth must be 2..32");
  end

  if ($bits(beat_t) != BeatW) begin : g_bad_beat
    $error("ivory_stream_fifo: beat_t must be BeatW bits wide");
  end

  logic                           pop;
  logic                           full;
  logic                           push_accept;
  logic                           push_drop;
  logic                           keep_out;
  logic          [     HeldW-1:0] held_count;
  logic                           push_to_regs;
  logic                           push_to_ram;
  logic                           ram_empty;
  logic                           rd_issue;
  sample_store_t                  beat_in;
  sample_store_t                  ram_rd_data;
  beat_t                          beat_out;

  logic                           out_valid_q;
  logic                           out_valid_d;
  logic                           out_load;
  sample_store_t                  out_data_d;
  sample_store_t                  out_q;
  logic                           next_valid_q;
  logic                           next_valid_d;
  logic                           next_load;
  sample_store_t                  next_data_d;
  sample_store_t                  next_q;
  logic                           rd_pending_q;
  logic          [  RamAddrW-1:0] wr_addr_q;
  logic          [  RamAddrW-1:0] rd_addr_q;
  logic          [ RamCountW-1:0] ram_count_q;
  logic          [ RamCountW-1:0] ram_count_d;
  logic          [    LevelW-1:0] level_q;
  logic          [    LevelW-1:0] level_d;
  logic                           drop_pending_q;
  logic                           drop_q;
  logic          [SensorIdxW-1:0] drop_sensor_q;

  function automatic logic [RamAddrW-1:0] ram_addr_next(input logic [RamAddrW-1:0] addr);
    return (addr == RamAddrLast) ? '0 : addr + RamAddrStep;
  endfunction

  // The reserved fields and flag bits [7:5] are zero in every beat the frame builder makes:
  // they are not stored (so nothing reads them here), and tdata gets them back as zeros.
  // verilator lint_off UNUSEDSIGNAL
  function automatic sample_store_t beat_to_store(input beat_t beat);
    sample_store_t stored;
    stored.z         = beat.z;
    stored.y         = beat.y;
    stored.x         = beat.x;
    stored.format    = beat.format;
    stored.seq       = beat.seq;
    stored.flags     = beat.flags[FlagFirst:0];
    stored.sensor    = beat.sensor;
    stored.timestamp = beat.timestamp;
    return stored;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic beat_t store_to_beat(input sample_store_t stored);
    beat_t beat;
    beat                    = '0;
    beat.z                  = stored.z;
    beat.y                  = stored.y;
    beat.x                  = stored.x;
    beat.format             = stored.format;
    beat.seq                = stored.seq;
    beat.flags[FlagFirst:0] = stored.flags;
    beat.sensor             = stored.sensor;
    beat.timestamp          = stored.timestamp;
    return beat;
  endfunction

  // Drop-newest: a full FIFO refuses the push even if a beat leaves in the same cycle, so
  // the beat on tdata and every older one stay as they are.
  assign pop         = out_valid_q && m_axis_tready_i;
  assign full        = (level_q == LevelFull);
  assign push_accept = push_valid_i && !full;
  assign push_drop   = push_valid_i && full;

  always_comb begin
    beat_in                 = beat_to_store(push_beat_i);
    beat_in.flags[FlagDrop] = drop_pending_q;
  end

  // Order of the beats: out_q (on tdata), next_q, the RAM read data of last cycle's read,
  // then the RAM. Each cycle the register pair refills from that order after the pop; a
  // push joins it only when nothing older waits in the RAM and a register is free.
  assign keep_out     = out_valid_q && !pop;
  assign held_count   = HeldW'(keep_out) + HeldW'(next_valid_q) + HeldW'(rd_pending_q);
  assign ram_empty    = (ram_count_q == '0);
  assign push_to_regs = push_accept && ram_empty && (held_count != HeldFull);
  assign push_to_ram  = push_accept && !push_to_regs;
  // A read is issued only when its data is sure of a register in the next cycle, whatever
  // the consumer does then; the read register of the RAM therefore never holds a beat that
  // is not also counted in ram_count_q or rd_pending_q.
  assign rd_issue     = !ram_empty && (held_count != HeldFull);

  always_comb begin
    out_load    = 1'b0;
    out_data_d  = next_q;
    out_valid_d = out_valid_q;
    if (!keep_out) begin
      out_valid_d = next_valid_q || rd_pending_q || push_to_regs;
      // An emptied register keeps its old data: tdata is don't-care while tvalid is low.
      out_load    = out_valid_d;
      if (next_valid_q) begin
        out_data_d = next_q;
      end else if (rd_pending_q) begin
        out_data_d = ram_rd_data;
      end else begin
        out_data_d = beat_in;
      end
    end
  end

  always_comb begin
    next_load    = 1'b0;
    next_data_d  = ram_rd_data;
    next_valid_d = (held_count + HeldW'(push_to_regs)) == HeldFull;
    if (!(keep_out && next_valid_q)) begin
      // The second place goes to the RAM read data when one beat is ahead of it, else to
      // the push when exactly one beat is held.
      if (rd_pending_q && (keep_out || next_valid_q)) begin
        next_load   = 1'b1;
        next_data_d = ram_rd_data;
      end else if (push_to_regs && (held_count == HeldOne)) begin
        next_load   = 1'b1;
        next_data_d = beat_in;
      end
    end
  end

  // A beat enters the RAM by a write and leaves it by a read; it enters the FIFO by an
  // accepted push and leaves it by a pop.
  assign ram_count_d = ram_count_q + (push_to_ram ? RamCountStep : '0)
                                   - (rd_issue ? RamCountStep : '0);
  assign level_d = level_q + (push_accept ? LevelStep : '0) - (pop ? LevelStep : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      next_valid_q   <= 1'b0;
      rd_pending_q   <= 1'b0;
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      ram_count_q    <= '0;
      level_q        <= '0;
      drop_pending_q <= 1'b0;
      drop_q         <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      next_valid_q <= next_valid_d;
      rd_pending_q <= rd_issue;
      ram_count_q  <= ram_count_d;
      level_q      <= level_d;
      drop_q       <= push_drop;
      if (push_to_ram) begin
        wr_addr_q <= ram_addr_next(wr_addr_q);
      end
      if (rd_issue) begin
        rd_addr_q <= ram_addr_next(rd_addr_q);
      end
      // The flag covers every drop since the last beat that entered.
      if (push_drop) begin
        drop_pending_q <= 1'b1;
      end else if (push_accept) begin
        drop_pending_q <= 1'b0;
      end
    end
  end

  // No reset on the beat registers and the dropped sensor index: each is read only while
  // its valid bit (out_valid_q, next_valid_q, drop_q) is set, which is reset, and is written
  // in the cycle that sets it. tdata is don't-care while tvalid is low.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_data_d;
    end
    if (next_load) begin
      next_q <= next_data_d;
    end
    if (push_drop) begin
      drop_sensor_q <= push_beat_i.sensor;
    end
  end

  ivory_ram_1r1w #(
      .WIDTH(StoreW),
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

  assign beat_out        = store_to_beat(out_q);
  assign m_axis_tdata_o  = beat_out;
  assign m_axis_tvalid_o = out_valid_q;
  // Every beat is a one-beat packet.
  assign m_axis_tlast_o  = 1'b1;
  // The drop event is registered: it pulses in the cycle after the refused push.
  assign drop_o          = drop_q;
  assign drop_sensor_o   = drop_sensor_q;
  assign level_o         = level_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions. A port-level monitor (accepted pushes and pops counted, two tokens: the beats
  // of two arbitrary push numbers, followed to the pop of the same number) is shared by two
  // forms of each stream property: under FORMAL the one-expression form the formal tools
  // prove, otherwise concurrent SVA for simulation.
  // ---------------------------------------------------------------------------------------------

  // Pushes and pops are numbered modulo 2^MonIdxW, more than the FIFO can hold, so a number
  // names one beat for as long as that beat is inside.
  localparam int unsigned MonIdxW = LevelW;
  localparam logic [MonIdxW-1:0] MonIdxStep = MonIdxW'(1);

  // The DROP bit of tdata.
  function automatic logic [BeatW-1:0] drop_flag_mask();
    beat_t beat;
    beat                 = '0;
    beat.flags[FlagDrop] = 1'b1;
    return beat;
  endfunction
  localparam logic [BeatW-1:0] TDataDropMask = drop_flag_mask();

  // The two push numbers followed: free constants of the formal proof, random in simulation.
`ifdef FORMAL
  // verilator lint_off UNDRIVEN
  (* anyconst *)logic [MonIdxW-1:0] token_a_idx;
  (* anyconst *)logic [MonIdxW-1:0] token_b_idx;
  // verilator lint_on UNDRIVEN
`else
  logic [MonIdxW-1:0] token_a_idx;
  logic [MonIdxW-1:0] token_b_idx;
  initial begin
    token_a_idx = MonIdxW'($urandom);
    token_b_idx = MonIdxW'($urandom);
  end
`endif

  logic                      mon_full;
  logic                      mon_push_accept;
  logic                      mon_push_drop;
  logic                      mon_pop;
  beat_t                     mon_push_expect;
  logic                      mon_tdata_drop;
  logic                      token_a_push;
  logic                      token_b_push;
  logic                      token_a_pop;
  logic                      token_b_pop;
  logic                      level_in_range;
  logic        [MonIdxW-1:0] mon_pushed_q;  // accepted pushes, modulo 2^MonIdxW
  logic        [MonIdxW-1:0] mon_popped_q;  // pops, modulo 2^MonIdxW
  logic                      mon_drop_since_q;  // a push was refused since the last accepted one
  logic                      mon_waiting_q;  // last cycle: tvalid high, tready low
  logic        [  BeatW-1:0] mon_tdata_q;  // last cycle's tdata
  logic                      token_a_in_q;  // token A's beat is inside the FIFO
  logic                      token_b_in_q;
  beat_t                     token_a_beat_q;  // token A's beat as it must leave
  beat_t                     token_b_beat_q;
  int unsigned               beats_held;

  // From the ports alone: the FIFO is full when level_o is fifo_depth; a push is taken unless
  // the FIFO is full, a beat leaves on a handshake. The beat that enters after a refused push
  // carries DROP; every other bit leaves as it entered.
  assign mon_full        = 32'(level_o) == Depth;
  assign mon_push_accept = push_valid_i && !mon_full;
  assign mon_push_drop   = push_valid_i && mon_full;
  assign mon_pop         = m_axis_tvalid_o && m_axis_tready_i;
  assign mon_tdata_drop  = |(m_axis_tdata_o & TDataDropMask);
  always_comb begin
    mon_push_expect                 = push_beat_i;
    mon_push_expect.flags[FlagDrop] = mon_drop_since_q;
  end
  assign token_a_push   = mon_push_accept && (mon_pushed_q == token_a_idx);
  assign token_b_push   = mon_push_accept && (mon_pushed_q == token_b_idx);
  assign token_a_pop    = mon_pop && (mon_popped_q == token_a_idx);
  assign token_b_pop    = mon_pop && (mon_popped_q == token_b_idx);
  assign level_in_range = 32'(level_o) <= Depth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_pushed_q     <= '0;
      mon_popped_q     <= '0;
      mon_drop_since_q <= 1'b0;
      mon_waiting_q    <= 1'b0;
      token_a_in_q     <= 1'b0;
      token_b_in_q     <= 1'b0;
    end else begin
      if (mon_push_accept) begin
        mon_pushed_q <= mon_pushed_q + MonIdxStep;
      end
      if (mon_pop) begin
        mon_popped_q <= mon_popped_q + MonIdxStep;
      end
      if (mon_push_drop) begin
        mon_drop_since_q <= 1'b1;
      end else if (mon_push_accept) begin
        mon_drop_since_q <= 1'b0;
      end
      mon_waiting_q <= m_axis_tvalid_o && !m_axis_tready_i;
      if (token_a_push) begin
        token_a_in_q <= 1'b1;
      end else if (token_a_pop) begin
        token_a_in_q <= 1'b0;
      end
      if (token_b_push) begin
        token_b_in_q <= 1'b1;
      end else if (token_b_pop) begin
        token_b_in_q <= 1'b0;
      end
    end
  end

  // Data only: each is read only while its flag above (reset) is set, and is written in the
  // cycle that sets it.
  always_ff @(posedge clk_i) begin
    mon_tdata_q <= m_axis_tdata_o;
    if (token_a_push) begin
      token_a_beat_q <= mon_push_expect;
    end
    if (token_b_push) begin
      token_b_beat_q <= mon_push_expect;
    end
  end

  // Beats in each place they can be.
  assign beats_held = 32'(out_valid_q) + 32'(next_valid_q) + 32'(rd_pending_q) + 32'(ram_count_q);

`ifdef FORMAL
  // Stream properties, proved by tests/accel_seq/formal/formal_stream_fifo.sby; each is the
  // concurrent property of the same label below, with the implication written out.

  // The level never exceeds fifo_depth, and is the accepted pushes less the pops.
  level_in_range_f :
  assert property (@(posedge clk_i) !rst_ni || level_in_range);

  level_counts_f :
  assert property (@(posedge clk_i) !rst_ni || (MonIdxW'(level_o) == mon_pushed_q - mon_popped_q));

  tvalid_level_f :
  assert property (@(posedge clk_i) !rst_ni || (m_axis_tvalid_o == (level_o != '0)));

  // AXI4-Stream: a waiting beat stays valid and unchanged until it is taken.
  tvalid_held_f :
  assert property (@(posedge clk_i) !rst_ni || !mon_waiting_q || m_axis_tvalid_o);

  tdata_held_f :
  assert property (@(posedge clk_i) !rst_ni || !mon_waiting_q || (m_axis_tdata_o == mon_tdata_q));

  // The pop of a token's number takes the token's beat: beats leave in the order they
  // entered, none is lost, repeated or overwritten, and the first beat taken after a refused
  // push carries DROP (and no other does).
  token_a_order_f :
  assert property (@(posedge clk_i) !rst_ni || !token_a_pop || token_a_in_q);

  token_a_beat_f :
  assert property (@(posedge clk_i) !rst_ni || !token_a_pop ||
      (m_axis_tdata_o == BeatW'(token_a_beat_q)));

  token_a_drop_f :
  assert property (@(posedge clk_i) !rst_ni || !token_a_pop ||
      (mon_tdata_drop == token_a_beat_q.flags[FlagDrop]));

  token_b_order_f :
  assert property (@(posedge clk_i) !rst_ni || !token_b_pop || token_b_in_q);

  token_b_beat_f :
  assert property (@(posedge clk_i) !rst_ni || !token_b_pop ||
      (m_axis_tdata_o == BeatW'(token_b_beat_q)));

  token_b_drop_f :
  assert property (@(posedge clk_i) !rst_ni || !token_b_pop ||
      (mon_tdata_drop == token_b_beat_q.flags[FlagDrop]));

  // Strengthening invariants for the induction: where each beat sits (out_q, then next_q or
  // the RAM read register, then the RAM from the read address on), that each token's beat
  // sits at its place in that order, in its stored form, and that the DROP flag due matches
  // the FIFO's. They tie the port-level monitor to the FIFO's storage and are checked as
  // assertions, not assumed.
  logic          [MonIdxW-1:0] token_a_pos;  // beats ahead of token A
  logic          [MonIdxW-1:0] token_b_pos;
  sample_store_t               token_a_stored;  // what the FIFO holds at token A's place
  sample_store_t               token_b_stored;
  logic                        inv_ram_addr;
  int unsigned                 ram_end;  // RAM index after the last beat held
  logic                        token_a_in_place;  // token A's beat sits at its place, unchanged
  logic                        token_b_in_place;

  function automatic int unsigned ram_index(input int unsigned offset);
    return (32'(rd_addr_q) + offset) % RamDepth;
  endfunction

  assign token_a_pos = token_a_idx - mon_popped_q;
  assign token_b_pos = token_b_idx - mon_popped_q;
  assign ram_end = ram_index(32'(ram_count_q));
  assign inv_ram_addr = (32'(rd_addr_q) < RamDepth) && (32'(wr_addr_q) < RamDepth) &&
      (ram_end == 32'(wr_addr_q));

  assign token_a_in_place = store_to_beat(token_a_stored) == token_a_beat_q;
  assign token_b_in_place = store_to_beat(token_b_stored) == token_b_beat_q;

  always_comb begin
    if (token_a_pos == '0) begin
      token_a_stored = out_q;
    end else if (token_a_pos == MonIdxStep) begin
      token_a_stored = next_valid_q ? next_q : ram_rd_data;
    end else begin
      token_a_stored = u_ram.mem_view[ram_index(32'(token_a_pos)-RegBeats)*StoreW+:StoreW];
    end
    if (token_b_pos == '0) begin
      token_b_stored = out_q;
    end else if (token_b_pos == MonIdxStep) begin
      token_b_stored = next_valid_q ? next_q : ram_rd_data;
    end else begin
      token_b_stored = u_ram.mem_view[ram_index(32'(token_b_pos)-RegBeats)*StoreW+:StoreW];
    end
  end

  inv_level_held_f :
  assert property (@(posedge clk_i) !rst_ni || (32'(level_q) == beats_held));

  inv_pair_f :
  assert property (@(posedge clk_i) !rst_ni || ((!(next_valid_q || rd_pending_q) || out_valid_q) &&
      !(next_valid_q && rd_pending_q) && (ram_empty || (out_valid_q && (next_valid_q ||
      rd_pending_q))) && (32'(ram_count_q) <= RamBeats)));

  inv_ram_addr_f :
  assert property (@(posedge clk_i) !rst_ni || inv_ram_addr);

  inv_drop_pending_f :
  assert property (@(posedge clk_i) !rst_ni || (drop_pending_q == mon_drop_since_q));

  inv_token_a_f :
  assert property (@(posedge clk_i) !rst_ni || ((token_a_in_q == (token_a_pos < MonIdxW'(level_q)))
      && (!token_a_in_q || token_a_in_place)));

  inv_token_b_f :
  assert property (@(posedge clk_i) !rst_ni || ((token_b_in_q == (token_b_pos < MonIdxW'(level_q)))
      && (!token_b_in_q || token_b_in_place)));
`else
  // The level due after this cycle, from the ports.
  int unsigned push_stored;
  int unsigned beat_taken;
  int unsigned level_due;
  logic        beat_waiting;
  assign push_stored = 32'(mon_push_accept);
  assign beat_taken = 32'(mon_pop);
  assign level_due = 32'(level_o) + push_stored - beat_taken;
  assign beat_waiting = m_axis_tvalid_o && !m_axis_tready_i;

  // Every check below is sampled at the rising clock edge and off while reset is asserted;
  // the reset is read there as a condition only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // The level never exceeds the capacity and counts every beat held, the one on tdata
  // included; a beat is on tdata whenever the FIFO is not empty.
  level_in_range_a :
  assert property (level_in_range)
  else $error("ivory_stream_fifo: level above fifo_depth");

  level_counts_a :
  assert property (MonIdxW'(level_o) == mon_pushed_q - mon_popped_q)
  else $error("ivory_stream_fifo: level is not the accepted pushes less the pops");

  tvalid_level_a :
  assert property (m_axis_tvalid_o == (level_o != '0))
  else $error("ivory_stream_fifo: tvalid does not match a non-empty FIFO");

  // AXI4-Stream: once valid, a beat stays, unchanged, until it is taken.
  tvalid_held_a :
  assert property (mon_waiting_q |-> m_axis_tvalid_o)
  else $error("ivory_stream_fifo: tvalid fell before tready");

  tdata_held_a :
  assert property (mon_waiting_q |-> m_axis_tdata_o == mon_tdata_q)
  else $error("ivory_stream_fifo: tdata changed before tready");
  waiting_c :
  cover property (mon_waiting_q);

  assert property (beat_waiting |=> m_axis_tvalid_o && $stable(m_axis_tdata_o))
  else $error("ivory_stream_fifo: tvalid fell or tdata changed before tready");
  beat_waiting_c :
  cover property (beat_waiting);

  tlast_a :
  assert property (m_axis_tlast_o)
  else $error("ivory_stream_fifo: tlast low");

  // Tokens: the pop of a token's number takes the token's beat, DROP included.
  token_a_order_a :
  assert property (token_a_pop |-> token_a_in_q)
  else $error("ivory_stream_fifo: beat %0d left before it entered", token_a_idx);

  token_a_beat_a :
  assert property (token_a_pop |-> m_axis_tdata_o == BeatW'(token_a_beat_q))
  else $error("ivory_stream_fifo: beat %0d left changed or out of order", token_a_idx);

  token_a_drop_a :
  assert property (token_a_pop |-> mon_tdata_drop == token_a_beat_q.flags[FlagDrop])
  else $error("ivory_stream_fifo: beat %0d has a wrong DROP flag", token_a_idx);
  token_a_pop_c :
  cover property (token_a_pop);

  token_b_order_a :
  assert property (token_b_pop |-> token_b_in_q)
  else $error("ivory_stream_fifo: beat %0d left before it entered", token_b_idx);

  token_b_beat_a :
  assert property (token_b_pop |-> m_axis_tdata_o == BeatW'(token_b_beat_q))
  else $error("ivory_stream_fifo: beat %0d left changed or out of order", token_b_idx);

  token_b_drop_a :
  assert property (token_b_pop |-> mon_tdata_drop == token_b_beat_q.flags[FlagDrop])
  else $error("ivory_stream_fifo: beat %0d has a wrong DROP flag", token_b_idx);
  token_b_pop_c :
  cover property (token_b_pop);

  // The level counts every beat held, in the register pair, the RAM read and the RAM.
  level_held_a :
  assert property (32'(level_q) == beats_held)
  else $error("ivory_stream_fifo: level does not match the beats held");

  // The register pair fills in order, and the RAM holds beats only behind a full pair, so
  // it never needs more than fifo_depth - 2 entries.
  pair_in_order_a :
  assert property (next_valid_q || rd_pending_q |-> out_valid_q)
  else $error("ivory_stream_fifo: beat behind an empty output register");
  pair_second_c :
  cover property (next_valid_q || rd_pending_q);

  ram_behind_pair_a :
  assert property (!ram_empty |-> out_valid_q && (next_valid_q || rd_pending_q))
  else $error("ivory_stream_fifo: RAM holds beats while the register pair is not full");
  ram_used_c :
  cover property (!ram_empty);

  ram_count_a :
  assert property (32'(ram_count_q) <= RamBeats)
  else $error("ivory_stream_fifo: RAM holds more than fifo_depth - 2 beats");

  // Drops happen only when full, and every push is either stored or dropped.
  drop_when_full_a :
  assert property (drop_o |-> $past(push_valid_i) && 32'($past(level_o)) == Depth)
  else $error("ivory_stream_fifo: drop while not full");
  drop_c :
  cover property (drop_o);

  full_push_drops_a :
  assert property (mon_push_drop |=> drop_o && drop_pending_q)
  else $error("ivory_stream_fifo: push into a full FIFO not reported as a drop");
  full_push_c :
  cover property (mon_push_drop);

  level_step_a :
  assert property (1'b1 |=> 32'(level_o) == $past(level_due))
  else $error("ivory_stream_fifo: level is not the last level plus stored pushes less pops");

  // The drop sensor index names the refused push.
  drop_sensor_a :
  assert property (drop_o |-> drop_sensor_o == $past(push_beat_i.sensor))
  else $error("ivory_stream_fifo: drop_sensor_o is not the dropped beat's sensor");
`endif
`endif

endmodule
