// Reset synchronizer: asserts the internal reset at once with rst_ni and releases it on the
// second rising edge of clk_i after rst_ni rises, so every flop leaves reset in the same
// cycle with a full period of recovery time. test_mode_i bypasses it for scan.
module ivory_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  // Flops between the pin and the internal reset; two give the first a period to resolve.
  localparam int unsigned ReleaseStages = 2;

  logic release_sync;

  // The release is a synchronizer whose input is tied high: the reset clears the chain
  // asynchronously and the ones reach the output ReleaseStages edges after the pin rises.
  ivory_sync_cell #(
      .STAGES     (ReleaseStages),
      .RESET_VALUE(1'b0)
  ) u_release_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (release_sync)
  );

  // In scan the reset must be controllable straight from the pin.
  assign rst_no = test_mode_i ? rst_ni : release_sync;

`ifndef SYNTHESIS
  // The pin and test mode are read by these assertions as conditions only, not by any
  // synchronous logic.
  // verilator lint_off SYNCASYNCNET

  // The internal reset is low whenever the pin is.
  reset_follows_pin_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("ivory_reset_sync: internal reset released while rst_ni is low");

  // Scan bypass: in test mode the internal reset follows every pin edge at once, with no clock
  // edge in between, so a scan tester controls it straight from the pin. Checked at the pin's
  // edges (and test mode's), after the settling of that time step.
  always @(rst_ni or test_mode_i) begin
    if (test_mode_i) begin
      bypass_follows_pin_a :
      assert final (rst_no == rst_ni)
      else $error("ivory_reset_sync: internal reset does not follow rst_ni in test mode");
    end
  end

  // Release on the second rising edge after the pin rises: the edge that first sees rst_ni
  // high and the next one still sample the internal reset low, the third samples it high.
  release_on_second_edge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || test_mode_i) $rose(
      rst_ni
  ) |-> !rst_no ##1 !rst_no ##1 rst_no)
  else $error("ivory_reset_sync: release is not on the second edge after rst_ni rises");

  // Antecedents of the checks above.
  pin_low_c :
  cover property (@(posedge clk_i) !rst_ni);
  bypass_c :
  cover property (@(negedge rst_ni) test_mode_i);
  release_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni || test_mode_i) $rose(rst_ni));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
