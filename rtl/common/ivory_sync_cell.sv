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
  // is either one; from then on the pin value of each edge comes out STAGES cycles later.
  // A monitor of the pin's last STAGES values and of the cycles since reset checks that at the
  // ports, in the one-expression form under FORMAL and as concurrent SVA otherwise.
  localparam int unsigned RunInW = $clog2(STAGES + 1);
  localparam logic [RunInW-1:0] RunInFull = RunInW'(STAGES);
  localparam logic [RunInW-1:0] RunInStep = RunInW'(1);

  logic [STAGES-1:0] d_history_q;  // d_i of the last STAGES edges, the oldest in the MSB
  logic [RunInW-1:0] run_in_q;  // edges since reset, saturating at STAGES
  logic              q_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_history_q <= {STAGES{RESET_VALUE}};
      run_in_q    <= '0;
    end else begin
      d_history_q <= (d_history_q << 1) | STAGES'(d_i);
      if (run_in_q != RunInFull) begin
        run_in_q <= run_in_q + RunInStep;
      end
    end
  end

  assign q_due = run_in_q == RunInFull;

`ifdef FORMAL
  delay_f :
  assert property (@(posedge clk_i) !rst_ni || !q_due || (q_o == d_history_q[STAGES-1]));
`else
  // Reset read by the assertions' disable iff only, not by any synchronous logic.
  // verilator lint_off SYNCASYNCNET
  delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_due |-> q_o == d_history_q[STAGES-1])
  else $error("ivory_sync_cell: q_o is not d_i of %0d edges back", STAGES);
  delay_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) q_due);

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_chain_check
    chain_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> stage_q[stage] == $past(
        stage_q[stage-1]
    ))
    else $error("ivory_sync_cell: stage %0d did not take the previous stage's value", stage);
    chain_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni));
  end
  // verilator lint_on SYNCASYNCNET
`endif
`endif

endmodule
