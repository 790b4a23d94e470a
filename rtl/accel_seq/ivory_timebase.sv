// Free-running time base of the sequencer: a cycle counter that starts at 0 in the first
// cycle after reset release and wraps at 2^32, plus the same count less the input
// synchronizer depth, so a qualifier can stamp an edge with the cycle in which it hit the pin.
module ivory_timebase
  import ivory_accel_pkg::*;
#(
    // The time base has no configuration knob; CFG keeps the interface uniform across units.
    // verilator lint_off UNUSEDPARAM
    parameter accel_cfg_t CFG = AccelCfgDefault
    // verilator lint_on UNUSEDPARAM
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [TimeW-1:0] time_o,
    output logic [TimeW-1:0] stamp_o
);

  // A pin edge reaches the qualifier's counter SyncStages cycles after it happened.
  localparam logic [TimeW-1:0] StampOffset = TimeW'(SyncStages);
  localparam logic [TimeW-1:0] TimeStep = TimeW'(1);

  logic [TimeW-1:0] time_q;
  logic [TimeW-1:0] time_d;
  logic [TimeW-1:0] stamp_q;

  assign time_d = time_q + TimeStep;

  // The stamp is its own register, reset to 0 - SyncStages, so it equals time_o - SyncStages
  // (modulo 2^32) in every cycle without a subtractor between a flop and the output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q  <= '0;
      stamp_q <= '0 - StampOffset;
    end else begin
      time_q  <= time_d;
      stamp_q <= time_d - StampOffset;
    end
  end

  assign time_o  = time_q;
  assign stamp_o = stamp_q;

`ifndef SYNTHESIS
  // Every check below is sampled at the rising clock edge and off while reset is asserted;
  // the reset is read there as a condition only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Port-level monitor: clock cycles seen since the reset released, wrapping at 2^32 like
  // the time base it is compared with.
  logic [TimeW-1:0] cycles_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_seen_q <= '0;
    end else begin
      cycles_seen_q <= cycles_seen_q + TimeW'(1);
    end
  end

  // time_o counts the cycles since the reset released: 0 in the first cycle after release.
  time_counts_cycles_a :
  assert property (time_o == cycles_seen_q)
  else $error("ivory_timebase: time_o %0d after %0d cycles out of reset", time_o, cycles_seen_q);

  // The stamp is the time less the synchronizer depth in every cycle.
  stamp_offset_a :
  assert property (stamp_o == time_o - StampOffset)
  else $error("ivory_timebase: stamp_o is not time_o - SyncStages");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
