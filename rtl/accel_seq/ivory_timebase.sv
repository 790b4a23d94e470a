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

  // Port-level monitor: whether a clock cycle out of reset has been seen, and the time base
  // value the monitor saw in the last cycle.
  logic             released_q;
  logic [TimeW-1:0] time_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q  <= 1'b0;
      time_seen_q <= '0;
    end else begin
      released_q  <= 1'b1;
      time_seen_q <= time_o;
    end
  end

  // time_o is 0 in the first cycle after the reset releases.
  time_zero_after_release_a :
  assert property (!released_q |-> time_o == '0)
  else $error("ivory_timebase: time_o %0d in the first cycle after reset", time_o);

  // Then one count per clock cycle, wrapping at 2^32. A bench that writes the count (to start
  // it near the wrap) pauses the assertions for the edge that sees the jump.
  time_counts_cycles_a :
  assert property (released_q |-> time_o == time_seen_q + TimeW'(1))
  else $error("ivory_timebase: time_o %0d after %0d a cycle earlier", time_o, time_seen_q);

  // The stamp is the time less the synchronizer depth in every cycle.
  stamp_offset_a :
  assert property (stamp_o == time_o - StampOffset)
  else $error("ivory_timebase: stamp_o is not time_o - SyncStages");

  // Antecedents of the checks above.
  first_cycle_c :
  cover property (!released_q);
  counting_c :
  cover property (released_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
