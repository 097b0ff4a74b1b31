// Source-slice step of vcompress
//
// The selected elements of one vs2 slice are compact to the bottom by their prefix
// count and appended to the pending elements. The caller writes the lower slice
// of the result once it holds a whole destination slice.
module bv_perm_compress (
    sew,
    step,
    vl,
    sel_bits,
    src,
    pending,
    fill,
    appended,
    total
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SEW_W-1:0] sew;
  input wire [3:0] step;
  input wire [BV_VL_W-1:0] vl;
  input wire [2*BV_SLICE_W-1:0] sel_bits;
  input wire [BV_SLICE_W-1:0] src;
  input wire [2*BV_SLICE_W-1:0] pending;
  input wire [5:0] fill;
  output wire [2*BV_SLICE_W-1:0] appended;
  output wire [6:0] total;


  wire [2:0] elem_shift = 3'd5 - {1'b0, sew};
  wire [8:0] base = {5'd0, step} << elem_shift;
  wire [5:0] elems = 6'd32 >> sew;
  // Only the 32 bits from the slice's first element on are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] sel_at = sel_bits >> base;
  /* verilator lint_on UNUSEDSIGNAL */

  // Selected elements and their prefix counts
  reg [31:0] take;
  reg [5:0] prefix[0:BV_SLICE_BYTES-1];
  reg [5:0] count;
  integer j;
  always @(*) begin
    count = 6'd0;
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      take[j] = sel_at[j] && (j[5:0] < elems) && ({1'b0, base} + j[9:0] < vl);
      prefix[j] = count;
      count = count + {5'd0, take[j]};
    end
  end

  // Pack: output element p is the selected element whose prefix count is p
  reg [255:0] compact;
  integer b;
  integer k;
  reg [4:0] out_elem;
  reg [4:0] offset;
  always @(*) begin
    compact = 256'd0;
    for (b = 0; b < BV_SLICE_BYTES; b = b + 1) begin
      out_elem = b[4:0] >> sew;
      offset   = b[4:0] & ((5'd1 << sew) - 5'd1);
      for (k = 0; k < BV_SLICE_BYTES; k = k + 1) begin
        if (take[k] && prefix[k] == {1'b0, out_elem}) begin
          compact[b*8+:8] = compact[b*8+:8] | src[{k[4:0]<<sew|offset, 3'b000}+:8];
        end
      end
    end
  end

  // Append behind the pending elements
  wire [8:0] fill_bytes = {3'd0, fill} << sew;
  assign appended = pending | ({256'd0, compact} << {fill_bytes, 3'b000});
  assign total = {1'b0, fill} + {1'b0, count};

endmodule
