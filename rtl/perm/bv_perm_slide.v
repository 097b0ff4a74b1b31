// Destination-slice step of the slides
//
// A destination slice is a byte window of two consecutive source slices, so one funnel
// shift of {src_hi, src_lo} gives it for every slide. The scalar of vslide1up and
// vslide1down replaces one element, and the byte enables keep elements outside
// [first, vl) and inactive elements.
module bv_perm_slide (
    sew,
    step,
    first,
    vl,
    vm,
    v0,
    src_hi,
    src_lo,
    shift,
    ins_en,
    ins_idx,
    ins_val,
    data,
    be
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SEW_W-1:0] sew;
  input wire [3:0] step;
  input wire [BV_VSTART_W-1:0] first;
  input wire [BV_VL_W-1:0] vl;
  input wire vm;
  input wire [2*BV_SLICE_W-1:0] v0;
  input wire [BV_SLICE_W-1:0] src_hi;
  input wire [BV_SLICE_W-1:0] src_lo;
  input wire [5:0] shift;
  input wire ins_en;
  input wire [BV_VSTART_W-1:0] ins_idx;
  input wire [63:0] ins_val;
  output reg [BV_SLICE_W-1:0] data;
  output reg [BV_SLICE_BYTES-1:0] be;


  wire [2:0] elem_shift = 3'd5 - {1'b0, sew};
  wire [8:0] base = {5'd0, step} << elem_shift;
  // Only the 32 bits from the slice's first element on are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] v0_at = v0 >> base;
  wire [511:0] window = {src_hi, src_lo} >> {shift, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] v0_bits = v0_at[31:0];

  // Per-byte element, insertion and enable
  integer byte_idx;
  reg [4:0] elem;
  reg [2:0] offset;
  reg [9:0] index;
  always @(*) begin
    for (byte_idx = 0; byte_idx < BV_SLICE_BYTES; byte_idx = byte_idx + 1) begin
      elem = byte_idx[4:0] >> sew;
      offset = byte_idx[2:0] & ((3'd1 << sew) - 3'd1);
      index = {1'b0, base} + {5'd0, elem};
      data[byte_idx*8+:8] = window[byte_idx*8+:8];
      if (ins_en && index == {1'b0, ins_idx}) data[byte_idx*8+:8] = ins_val[{offset, 3'b000}+:8];
      be[byte_idx] = (index >= {1'b0, first}) && (index < vl) && (vm || v0_bits[elem]);
    end
  end

endmodule
