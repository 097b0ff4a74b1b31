// Destination-slice step of viota and vid
//
// Slice k of the group holds elements k*E to k*E+E-1, E = 32 >> SEW. viota adds the
// running count of active set bits to a prefix count within the slice, vid writes
// the element index. Inactive elements keep their bytes through the byte enables.
module bv_perm_elem (
    sew,
    iota,
    vm,
    step,
    vstart,
    vl,
    v0,
    src,
    cnt_in,
    data,
    be,
    cnt_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SEW_W-1:0] sew;
  input wire iota;
  input wire vm;
  input wire [3:0] step;
  input wire [BV_VSTART_W-1:0] vstart;
  input wire [BV_VL_W-1:0] vl;
  input wire [2*BV_SLICE_W-1:0] v0;
  input wire [2*BV_SLICE_W-1:0] src;
  input wire [BV_VL_W-1:0] cnt_in;
  output reg [BV_SLICE_W-1:0] data;
  output reg [31:0] be;
  output wire [BV_VL_W-1:0] cnt_out;

  wire [2:0] elem_shift = 3'd5 - {1'b0, sew};
  wire [8:0] base = {5'd0, step} << elem_shift;
  wire [5:0] elems = 6'd32 >> sew;
  // Only the 32 bits from the slice's first element on are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] src_at = src >> base;
  wire [511:0] v0_at = v0 >> base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] in_range = (elems == 6'd32) ? 32'hffff_ffff : ((32'd1 << elems) - 32'd1);
  wire [31:0] bits = src_at[31:0] & (vm ? 32'hffff_ffff : v0_at[31:0]) & in_range;

  // Counts of the set bits below each element, in five doubling levels
  reg [5:0] level[0:5][0:31];
  integer j;
  integer lv;
  always @(*) begin
    for (j = 0; j < 32; j = j + 1) level[0][j] = {5'd0, bits[j]};
    for (lv = 0; lv < 5; lv = lv + 1) begin
      for (j = 0; j < 32; j = j + 1) begin
        level[lv+1][j] = (j >= (1 << lv)) ? level[lv][j] + level[lv][j-(1<<lv)] : level[lv][j];
      end
    end
  end

  // Element values and activity
  reg [ 9:0] value [0:31];
  reg [31:0] act;
  reg [ 9:0] index;
  always @(*) begin
    for (j = 0; j < 32; j = j + 1) begin
      index = {1'b0, base} + j[9:0];
      value[j] = iota ? cnt_in + ((j == 0) ? 10'd0 : {4'd0, level[5][j-1]}) : index;
      act[j] = in_range[j] && (index >= {1'b0, vstart}) && (index < vl) && (vm || v0_at[j]);
    end
  end
  assign cnt_out = cnt_in + {4'd0, level[5][31]};

  // Pack at SEW
  integer byte_idx;
  reg [4:0] elem;
  reg [2:0] offset;
  reg [63:0] wide;
  always @(*) begin
    for (byte_idx = 0; byte_idx < 32; byte_idx = byte_idx + 1) begin
      elem = byte_idx[4:0] >> sew;
      offset = byte_idx[2:0] & ((3'd1 << sew) - 3'd1);
      wide = {54'd0, value[elem]};
      data[byte_idx*8+:8] = wide[{offset, 3'b000}+:8];
      be[byte_idx] = act[elem];
    end
  end

endmodule
