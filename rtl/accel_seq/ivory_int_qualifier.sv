// Data-ready qualifier for one sensor: synchronizes the asynchronous INT pin, requires
// glitch_cycles consecutive high samples before the edge counts, and reports the qualified
// level and the time-base value of the cycle in which the pin rose.
module ivory_int_qualifier
  import ivory_accel_pkg::*;
#(
    parameter accel_cfg_t CFG = AccelCfgDefault
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             int_i,
    input  logic [TimeW-1:0] stamp_i,
    output logic             qualify_o,
    output logic             level_o,
    output logic [TimeW-1:0] timestamp_o,
    output logic             int_sync_o
);

  localparam int unsigned GlitchCycles = CFG.glitch_cycles;
  // The run counter saturates at GlitchCycles, so a long high run never wraps into a second
  // qualification. The guards only keep an illegal value from hiding the range error below.
  localparam int unsigned RunCountW = (GlitchCycles > 0) ? $clog2(GlitchCycles + 1) : 1;
  localparam int unsigned RunLast = (GlitchCycles > 0) ? GlitchCycles - 1 : 0;
  localparam logic [RunCountW-1:0] RunCountFull = RunCountW'(GlitchCycles);
  localparam logic [RunCountW-1:0] RunCountLast = RunCountW'(RunLast);
  localparam logic [RunCountW-1:0] RunCountStep = RunCountW'(1);

  if (GlitchCycles < 1) begin : g_bad_glitch_cycles
    $error("ivory_int_qualifier: CFG.glitch_cycles must be at least 1");
  end

  logic                 int_sync;
  logic [RunCountW-1:0] run_count_q;
  logic [RunCountW-1:0] run_count_d;
  logic                 first_sample;
  logic                 qualify_d;
  logic                 qualify_q;
  logic                 level_d;
  logic                 level_q;
  logic [    TimeW-1:0] run_stamp_q;
  logic [    TimeW-1:0] qualify_stamp;
  logic [    TimeW-1:0] timestamp_q;

  ivory_sync_cell #(
      .STAGES     (SyncStages),
      .RESET_VALUE(1'b0)
  ) u_int_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (int_i),
      .q_o   (int_sync)
  );

  // The first high sample of a run carries the stamp of the cycle in which the pin rose,
  // because stamp_i lags the time base by the synchronizer depth.
  assign first_sample = int_sync && (run_count_q == '0);
  // The sample that completes GlitchCycles consecutive highs; the counter then saturates,
  // so this happens once per high run.
  assign qualify_d = int_sync && (run_count_q == RunCountLast);
  // A one-sample run qualifies on its first sample and takes stamp_i directly.
  assign qualify_stamp = first_sample ? stamp_i : run_stamp_q;
  // Qualified level: set with the qualify pulse, cleared by the first low sample.
  assign level_d = int_sync && (level_q || qualify_d);

  always_comb begin
    if (!int_sync) begin
      run_count_d = '0;
    end else if (run_count_q != RunCountFull) begin
      run_count_d = run_count_q + RunCountStep;
    end else begin
      run_count_d = run_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      qualify_q   <= 1'b0;
      level_q     <= 1'b0;
      timestamp_q <= '0;
    end else begin
      run_count_q <= run_count_d;
      qualify_q   <= qualify_d;
      level_q     <= level_d;
      if (qualify_d) begin
        timestamp_q <= qualify_stamp;
      end
    end
  end

  // No reset: the run stamp is read only while the run counter is non-zero, that is after
  // the first high sample of the run has written it.
  always_ff @(posedge clk_i) begin
    if (first_sample) begin
      run_stamp_q <= stamp_i;
    end
  end

  assign qualify_o   = qualify_q;
  assign level_o     = level_q;
  assign timestamp_o = timestamp_q;
  assign int_sync_o  = int_sync;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Concurrent checks for simulation (the formal front end does not read them). Every check
  // below is sampled at the rising clock edge and off while reset is asserted; the reset is
  // read there as a condition only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // The qualify pulse lasts one cycle.
  assert property (qualify_o |=> !qualify_o)
  else $error("ivory_int_qualifier: qualify_o longer than one cycle");
  qualify_c :
  cover property (qualify_o);

  // A pulse starts a qualified level that was low, so a high run gives at most one pulse.
  assert property (qualify_o |-> level_o && !$past(level_o))
  else $error("ivory_int_qualifier: qualify_o without a fresh qualified level");

  // The level rises only with a qualify pulse.
  assert property ($rose(level_o) |-> qualify_o)
  else $error("ivory_int_qualifier: level_o rose without a qualify pulse");
  level_rise_c :
  cover property ($rose(level_o));

  // Every cycle of a qualified level follows a high synchronizer sample, and the level
  // holds for as long as the samples stay high.
  assert property (level_o |-> $past(int_sync_o))
  else $error("ivory_int_qualifier: level_o high after a low synchronizer sample");
  level_c :
  cover property (level_o);

  assert property (level_o && int_sync_o |=> level_o)
  else $error("ivory_int_qualifier: level_o fell while the pin stayed high");
  level_held_c :
  cover property (level_o && int_sync_o);

  // A qualify pulse follows exactly GlitchCycles consecutive high samples: the counter had
  // counted GlitchCycles - 1 and the last sample was high.
  assert property (qualify_o |-> $past(int_sync_o) && $past(run_count_q) == RunCountLast)
  else $error("ivory_int_qualifier: qualify_o without glitch_cycles high samples");

  // The counter counts consecutive high samples: a low sample clears it, a high one adds one
  // up to saturation.
  assert property (!int_sync_o |=> run_count_q == '0)
  else $error("ivory_int_qualifier: a low sample did not clear the run counter");
  low_sample_c :
  cover property (!int_sync_o);

  logic run_counting;
  assign run_counting = int_sync_o && (run_count_q != RunCountFull);

  assert property (run_counting |=> run_count_q == $past(run_count_q) + RunCountStep)
  else $error("ivory_int_qualifier: a high sample did not advance the run counter");
  run_counting_c :
  cover property (run_counting);

  // A run of GlitchCycles high samples that starts after a low one always qualifies.
  assert property (!int_sync_o ##1 int_sync_o [* GlitchCycles] |=> qualify_o)
  else $error("ivory_int_qualifier: glitch_cycles high samples did not qualify");
  full_run_c :
  cover property (!int_sync_o ##1 int_sync_o [* GlitchCycles]);

  // The timestamp changes only with a qualify pulse.
  assert property (!qualify_o |=> qualify_o || $stable(timestamp_o))
  else $error("ivory_int_qualifier: timestamp_o changed without a qualify pulse");
  no_qualify_c :
  cover property (!qualify_o);
`endif
`endif

endmodule
