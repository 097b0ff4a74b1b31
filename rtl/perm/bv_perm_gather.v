// Source-slice step of vrgather and vrgatherei16
//
// Every destination element decodes its index into a source slice and an element
// within it. While the source slices of the group stream past, the elements whose
// slice is the current one take their bytes, so a destination slice is complete
// after one pass. Indices at or past VLMAX never match and leave the zero start.
module bv_perm_gather (
    sew,
    ei16,
    use_scalar,
    scalar,
    index_buf,
    index_off,
    vlmax,
    src_slice,
    src,
    acc_in,
    acc_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SEW_W-1:0] sew;
  input wire ei16;
  input wire use_scalar;
  input wire [63:0] scalar;
  input wire [2*BV_SLICE_W-1:0] index_buf;
  input wire [4:0] index_off;
  input wire [BV_VL_W-1:0] vlmax;
  input wire [3:0] src_slice;
  input wire [BV_SLICE_W-1:0] src;
  input wire [BV_SLICE_W-1:0] acc_in;
  output reg [BV_SLICE_W-1:0] acc_out;


  // Index of each destination element
  reg [63:0] index[0:BV_SLICE_BYTES-1];
  reg hit[0:BV_SLICE_BYTES-1];
  reg [4:0] byte_in_slice[0:BV_SLICE_BYTES-1];
  // An index below VLMAX is below 512 bytes
  /* verilator lint_off UNUSEDSIGNAL */
  reg [12:0] byte_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the low SEW bits of a shifted word hold an index
  /* verilator lint_off UNUSEDSIGNAL */
  reg [511:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer j;
  always @(*) begin
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      shifted = ei16 ? index_buf >> ({4'd0, index_off, 3'b000} + j[11:0] * 12'd16)
                     : index_buf >> (j << ({1'b0, sew} + 3'd3));
      // vrgather.vx compares the whole of x[rs1] with VLMAX, never its low SEW bits
      if (use_scalar) begin
        index[j] = scalar;
      end else begin
        case (ei16 ? BV_SEW_16 : sew)
          BV_SEW_8:  index[j] = {56'd0, shifted[7:0]};
          BV_SEW_16: index[j] = {48'd0, shifted[15:0]};
          BV_SEW_32: index[j] = {32'd0, shifted[31:0]};
          default:   index[j] = shifted[63:0];
        endcase
      end
      byte_pos = index[j][12:0] << sew;
      hit[j] = (index[j] < {54'd0, vlmax}) && (byte_pos[8:5] == src_slice);
      byte_in_slice[j] = byte_pos[4:0];
    end
  end

  // Byte selection
  integer b;
  reg [4:0] elem;
  reg [4:0] offset;
  always @(*) begin
    for (b = 0; b < BV_SLICE_BYTES; b = b + 1) begin
      elem = b[4:0] >> sew;
      offset = b[4:0] & ((5'd1 << sew) - 5'd1);
      acc_out[b*8+:8] = hit[elem] ? src[{byte_in_slice[elem]+offset, 3'b000}+:8] : acc_in[b*8+:8];
    end
  end

endmodule
