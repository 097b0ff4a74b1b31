// Index slices of one gather pass
//
// SEW-wide indices of destination slice k sit in slice k of vs1, 16-bit ones in the
// 64 >> SEW bytes from byte k x (64 >> SEW) of the index group, clamped to the slices
// that the index group holds.
module bv_perm_span (
    ei16,
    sew,
    k,
    min_slice,
    max_slice,
    first,
    last,
    offset,
    clamped
);

  input wire ei16;
  input wire [1:0] sew;
  input wire [3:0] k;
  input wire [4:0] min_slice;
  input wire [4:0] max_slice;
  output wire [3:0] first;
  output wire [3:0] last;
  output wire [4:0] offset;
  output wire clamped;

  wire [9:0] first_byte = {6'd0, k} << (3'd6 - {1'b0, sew});
  // Only the slice bits of the last byte are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] last_byte = first_byte + (10'd64 >> sew) - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] low = ei16 ? first_byte[9:5] : {1'b0, k};
  // A group has at most 16 slices
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] low_clamped = (ei16 && low < min_slice) ? min_slice : low;
  wire [4:0] high_clamped = (ei16 && last_byte[9:5] > max_slice) ? max_slice : last_byte[9:5];
  /* verilator lint_on UNUSEDSIGNAL */

  assign first = low_clamped[3:0];
  assign last = ei16 ? high_clamped[3:0] : k;
  assign offset = ei16 ? first_byte[4:0] : 5'd0;
  assign clamped = (low_clamped != low);

endmodule
