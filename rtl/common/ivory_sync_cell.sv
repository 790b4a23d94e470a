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
  // Simulation-only record of how many edges have passed since reset, so the latency check
  // starts only once the whole chain holds sampled input values.
  logic [STAGES-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      filled_q[0] <= 1'b1;
      for (int unsigned i = 1; i < STAGES; i++) begin
        filled_q[i] <= filled_q[i-1];
      end
    end
  end

  // The output is the input as sampled STAGES clock edges earlier.
  // Reset read by the assertion's disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) filled_q[STAGES-1] |-> q_o == $past(
      d_i, STAGES
  ))
  else $error("ivory_sync_cell: output is not the input delayed by STAGES cycles");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
