// RAM with one write and one synchronous read port, built from flops. This wrapper is where
// an SRAM macro of the IHP SG13G2 kit would be bound for arrays above 4,096 bits.
module ivory_ram_1r1w #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 16,
    // Address width; one bit for a single-entry RAM, whose address is always 0.
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // The user's reset, read only by the checks below: the array itself has none.
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

  // Largest array kept in flops; synthesis refuses bigger memories, and a larger
  // configuration would bind a kit SRAM macro here instead of the flop array.
  localparam int unsigned MaxFlopBits = 4096;

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_shape
    $error("ivory_ram_1r1w: WIDTH and DEPTH must be at least 1");
  end

  if (WIDTH * DEPTH > MaxFlopBits) begin : g_too_big
    $error("ivory_ram_1r1w: WIDTH * DEPTH above 4,096 bits needs a kit SRAM macro here");
  end

  // No reset on the array or the read register: they hold data only. The user tracks which
  // entries are valid in its own reset control state and reads only entries it has written,
  // so a power-up value is never used, and leaving the reset off keeps the array as small
  // as an SRAM macro's behaviour.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read register: the data of the address presented with rd_en_i, one cycle later. A read
  // of the address written in the same cycle returns the old data, as a macro's would.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

`ifndef SYNTHESIS
  // Off while the user's reset is asserted, when its enables and addresses may still hold
  // their power-up values. Under FORMAL in the one-expression form the formal tools take.
`ifdef FORMAL
  // Every entry, flat, for the user's strengthening invariants in its formal proofs (the
  // formal front end reads a memory only at an index, not as a whole).
  logic [DEPTH*WIDTH-1:0] mem_view;
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_mem_view
    assign mem_view[entry*WIDTH+:WIDTH] = mem_q[entry];
  end

  wr_addr_in_range_f :
  assert property (@(posedge clk_i) !rst_ni || !wr_en_i || (32'(wr_addr_i) < DEPTH));

  rd_addr_in_range_f :
  assert property (@(posedge clk_i) !rst_ni || !rd_en_i || (32'(rd_addr_i) < DEPTH));
`else
  wr_addr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
  else $error("ivory_ram_1r1w: write address %0d out of range", wr_addr_i);
  write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i);

  rd_addr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
  else $error("ivory_ram_1r1w: read address %0d out of range", rd_addr_i);
  read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i);
`endif
`endif

endmodule
