// Test top: the bit engine alone with its clock divider a parameter (the other fields at their
// defaults). Same ports as ivory_temp3w_engine, the request and response flattened.
module tb_temp3w_engine_cfg
  import ivory_temp3w_pkg::*;
#(
    parameter int unsigned CLK_DIV = Temp3wCfgDefault.clk_div
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  logic [$bits(t3w_req_t)-1:0] req_i,
    output logic                        rsp_valid_o,
    output logic [$bits(t3w_rsp_t)-1:0] rsp_o,
    output logic                        t3w_rst_o,
    output logic                        t3w_clk_o,
    output logic                        t3w_dq_o,
    output logic                        t3w_dq_oe_o,
    input  logic                        t3w_dq_i
);

  localparam temp3w_cfg_t Cfg = '{
      clk_div: CLK_DIV,
      sample_cycles: Temp3wCfgDefault.sample_cycles,
      eeprom_wait_cycles: Temp3wCfgDefault.eeprom_wait_cycles,
      fifo_depth: Temp3wCfgDefault.fifo_depth
  };

  t3w_rsp_t rsp;

  ivory_temp3w_engine #(
      .CFG  (Cfg),
      .req_t(t3w_req_t),
      .rsp_t(t3w_rsp_t)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (t3w_req_t'(req_i)),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp),
      .t3w_rst_o  (t3w_rst_o),
      .t3w_clk_o  (t3w_clk_o),
      .t3w_dq_o   (t3w_dq_o),
      .t3w_dq_oe_o(t3w_dq_oe_o),
      .t3w_dq_i   (t3w_dq_i)
  );

  assign rsp_o = rsp;

endmodule
