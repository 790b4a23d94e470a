// Formal harness of the sample FIFO: free pushes, backpressure and reset (a reset in the
// first cycle), beats shaped as the frame builder makes them. FIFO_DEPTH is a parameter so
// the .sby file can name the depth it proves.
module formal_stream_fifo
  import ivory_accel_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = AccelCfgDefault.fifo_depth
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         push_valid_i,
    input sample_beat_t push_beat_i,
    input logic         m_axis_tready_i
);

  localparam accel_cfg_t Cfg = '{
      num_sensors: AccelCfgDefault.num_sensors,
      sclk_div: AccelCfgDefault.sclk_div,
      glitch_cycles: AccelCfgDefault.glitch_cycles,
      watchdog_cycles: AccelCfgDefault.watchdog_cycles,
      fifo_depth: FIFO_DEPTH
  };
  // Flag bits above FIRST are zero in every beat (specification section 7).
  localparam int unsigned FlagsUsed = FlagFirst + 1;

  // The unit's outputs have no load here: its properties sit inside it.
  // verilator lint_off UNUSEDSIGNAL
  logic [     BeatW-1:0] tdata;
  logic                  tvalid;
  logic                  tlast;
  logic                  drop;
  logic [SensorIdxW-1:0] drop_sensor;
  logic [           5:0] level;
  // verilator lint_on UNUSEDSIGNAL
  // The solver starts from any state; only this flag has an initial value, so that the
  // first cycle is a reset.
  // verilator lint_off PROCASSINIT
  logic                  first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end
  // verilator lint_on PROCASSINIT

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  // The frame builder's beats: reserved fields and unused flag bits zero, DROP clear (the
  // FIFO sets it). Every other bit, push_valid_i and tready are free in every cycle.
  always_comb begin
    assume (push_beat_i.reserved_hi == '0);
    assume (push_beat_i.reserved_lo == '0);
    assume (push_beat_i.flags[7:FlagsUsed] == '0);
    assume (!push_beat_i.flags[FlagDrop]);
  end

  ivory_stream_fifo #(
      .CFG(Cfg)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_beat_i    (push_beat_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (tlast),
      .drop_o         (drop),
      .drop_sensor_o  (drop_sensor),
      .level_o        (level)
  );

endmodule
