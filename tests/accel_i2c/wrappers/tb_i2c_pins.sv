// Bus pins only, for the bench's own checks: the test drives the two output enables from
// Python as a master would, and the bench resolves the lines onto scl_i and sda_i.
module tb_i2c_pins (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic scl_pull_i,
    input  logic sda_pull_i,
    output logic scl_oe_o,
    output logic sda_oe_o,
    // verilator lint_off UNUSEDSIGNAL
    // The bench drives the resolved lines here; the Python master reads them from the pins.
    input  logic scl_i,
    input  logic sda_i
    // verilator lint_on UNUSEDSIGNAL
);

  // Flops, so the enables change at rising edges as the engine's do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scl_oe_o <= 1'b0;
      sda_oe_o <= 1'b0;
    end else begin
      scl_oe_o <= scl_pull_i;
      sda_oe_o <= sda_pull_i;
    end
  end

endmodule
