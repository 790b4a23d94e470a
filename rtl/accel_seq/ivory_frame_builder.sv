// Turns a finished six-byte data read and its frame metadata into one sample beat: 12-bit
// left-justified axes sign-extended to 16 bits, the suspect flag for an all-0xFF read
// (floating SDIO), and a one-cycle suspect event for the register block.
module ivory_frame_builder
  import ivory_accel_pkg::*;
#(
    // The beat layout has no configuration knob; CFG keeps the interface uniform across units.
    // verilator lint_off UNUSEDPARAM
    parameter accel_cfg_t CFG = AccelCfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type frame_t = frame_req_t,
    parameter type beat_t = sample_beat_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    frame_valid_i,
    input  frame_t                  frame_i,
    output logic                    beat_valid_o,
    output beat_t                   beat_o,
    output logic                    suspect_o,
    output logic   [SensorIdxW-1:0] suspect_sensor_o
);

  // Data byte order of the burst from DATAX0: X0, X1, Y0, Y1, Z0, Z1.
  localparam int unsigned ByteX0 = 0;
  localparam int unsigned ByteX1 = 1;
  localparam int unsigned ByteY0 = 2;
  localparam int unsigned ByteY1 = 3;
  localparam int unsigned ByteZ0 = 4;
  localparam int unsigned ByteZ1 = 5;
  // Full resolution at 16 g, left justified: the high byte and the upper nibble of the low
  // byte form a 12-bit two's complement value.
  localparam int unsigned AxisRawW = 12;
  localparam int unsigned AxisW = 16;
  localparam int unsigned AxisExtendW = AxisW - AxisRawW;

  logic all_ones;
  beat_t beat_d;
  logic beat_valid_q;
  beat_t beat_q;
  logic suspect_q;
  logic [SensorIdxW-1:0] suspect_sensor_q;

  // A sensor that does not drive SDIO (still in 4-wire mode, or disconnected) reads the
  // pull-up in all 48 bits.
  assign all_ones = &frame_i.rdata;

  always_comb begin
    beat_d = '0;
    beat_d.timestamp = frame_i.meta.timestamp;
    beat_d.sensor = frame_i.sensor;
    // DROP belongs to the FIFO, which sets it on the beat after a drop; SUSPECT is decided
    // here from the data alone.
    beat_d.flags = frame_i.meta.flags;
    beat_d.flags[FlagDrop] = 1'b0;
    beat_d.flags[FlagSuspect] = all_ones;
    beat_d.seq = frame_i.meta.seq;
    beat_d.format = frame_i.meta.format;
    beat_d.x = {
      {AxisExtendW{frame_i.rdata[ByteX1][7]}}, frame_i.rdata[ByteX1], frame_i.rdata[ByteX0][7:4]
    };
    beat_d.y = {
      {AxisExtendW{frame_i.rdata[ByteY1][7]}}, frame_i.rdata[ByteY1], frame_i.rdata[ByteY0][7:4]
    };
    beat_d.z = {
      {AxisExtendW{frame_i.rdata[ByteZ1][7]}}, frame_i.rdata[ByteZ1], frame_i.rdata[ByteZ0][7:4]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      suspect_q    <= 1'b0;
    end else begin
      beat_valid_q <= frame_valid_i;
      suspect_q    <= frame_valid_i && all_ones;
    end
  end

  // No reset on the beat and the suspect sensor index: they are read only together with
  // beat_valid_o and suspect_o, which are reset, and are written by every frame.
  always_ff @(posedge clk_i) begin
    if (frame_valid_i) begin
      beat_q           <= beat_d;
      suspect_sensor_q <= frame_i.sensor;
    end
  end

  assign beat_valid_o     = beat_valid_q;
  assign beat_o           = beat_q;
  assign suspect_o        = suspect_q;
  assign suspect_sensor_o = suspect_sensor_q;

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

  // One beat per frame, one cycle later.
  assert property (beat_valid_o == $past(frame_valid_i))
  else $error("ivory_frame_builder: beat_valid_o is not frame_valid_i delayed by one cycle");

  // The suspect event comes with its beat, names its sensor and matches the beat's flag.
  assert property (suspect_o |-> beat_valid_o && suspect_sensor_o == beat_o.sensor)
  else $error("ivory_frame_builder: suspect_o without its beat");
  suspect_c :
  cover property (suspect_o);

  assert property (beat_valid_o |-> suspect_o == beat_o.flags[FlagSuspect])
  else $error("ivory_frame_builder: suspect_o differs from the beat's SUSPECT flag");
  beat_c :
  cover property (beat_valid_o);

  // DROP is left clear for the FIFO, and the reserved fields are zero.
  assert property (beat_valid_o |-> !beat_o.flags[FlagDrop])
  else $error("ivory_frame_builder: DROP set by the frame builder");

  assert property (beat_valid_o |-> beat_o.reserved_hi == '0 && beat_o.reserved_lo == '0)
  else $error("ivory_frame_builder: a reserved field is not zero");

  // SUSPECT and the axes follow from the bytes of the frame that made the beat; a copy of
  // those bytes one cycle back keeps the checks independent of the beat register.
  logic [MaxBurstBytes-1:0][7:0] frame_rdata_past;
  always_ff @(posedge clk_i) begin
    frame_rdata_past <= frame_i.rdata;
  end

  assert property (beat_valid_o |-> beat_o.flags[FlagSuspect] == (frame_rdata_past == '1))
  else $error("ivory_frame_builder: SUSPECT does not match the all-0xFF test of the frame");

  assert property (beat_valid_o |->
      beat_o.x[AxisRawW-1:0] == {frame_rdata_past[1], frame_rdata_past[0][7:4]} &&
      beat_o.y[AxisRawW-1:0] == {frame_rdata_past[3], frame_rdata_past[2][7:4]} &&
      beat_o.z[AxisRawW-1:0] == {frame_rdata_past[5], frame_rdata_past[4][7:4]})
  else $error("ivory_frame_builder: an axis is not assembled from DATAx1 and DATAx0[7:4]");

  // Each axis is a sign extension of a 12-bit value.
  assert property (beat_valid_o |-> beat_o.x[AxisW-1:AxisRawW-1] inside {'0, '1} &&
                   beat_o.y[AxisW-1:AxisRawW-1] inside {'0, '1} &&
                   beat_o.z[AxisW-1:AxisRawW-1] inside {'0, '1})
  else $error("ivory_frame_builder: an axis is not a sign-extended 12-bit value");
`endif
`endif

endmodule
