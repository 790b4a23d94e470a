// Synchronizer for one asynchronous input bit: a chain of STAGES flops clocked by clk_i.
// This is the one place where a synchronizer cell of the IHP SG13G2 kit would be bound;
// every unit that takes an asynchronous pin goes through it.
module ivory_sync_cell #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  // Two stages give the first flop a full clock period to resolve metastability at 50 MHz.
  if (STAGES < 1) begin : g_bad_stages
    $error("ivory_sync_cell: STAGES must be at least 1");
  end

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned i = 1; i < STAGES; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

`ifndef SYNTHESIS
  // The first stage samples an asynchronous pin, so its value at an edge that races the pin
  // is either one; the stages after it must pass the sampled value on unchanged.
  // Reset read by the assertion's disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_chain_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> stage_q[stage] == $past(
        stage_q[stage-1]
    ))
    else $error("ivory_sync_cell: stage %0d did not take the previous stage's value", stage);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
