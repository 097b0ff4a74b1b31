// Integer reduction of one source slice to a single 64-bit value
//
// Elements are extended to 64 bits (signed for vredmin, vredmax and vwredsum), so one
// 64-bit operator serves every width and the caller truncates the final value.
// Inactive elements enter as the identity of the operation.
module bv_perm_red (
    input  wire [  5:0] op,
    input  wire [  1:0] sew,
    input  wire [255:0] data,
    input  wire [ 31:0] act,
    output wire [ 63:0] part,
    input  wire [ 63:0] acc,
    input  wire [ 63:0] acc_part,
    output wire [ 63:0] acc_next
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire sign = (op == BV_PERM_REDMIN) || (op == BV_PERM_REDMAX) || (op == BV_PERM_WREDSUM);

  reg [63:0] identity;
  always @(*) begin
    case (op)
      BV_PERM_REDAND, BV_PERM_REDMINU: identity = {64{1'b1}};
      BV_PERM_REDMIN: identity = {1'b0, {63{1'b1}}};
      BV_PERM_REDMAX: identity = {1'b1, 63'd0};
      default: identity = 64'd0;
    endcase
  end

  // Element extraction
  reg [63:0] leaf[0:31];
  integer j;
  always @(*) begin
    for (j = 0; j < 32; j = j + 1) begin
      case (sew)
        2'd0: leaf[j] = {{56{sign & data[j*8+7]}}, data[j*8+:8]};
        2'd1: leaf[j] = {{48{sign & data[(j%16)*16+15]}}, data[(j%16)*16+:16]};
        2'd2: leaf[j] = {{32{sign & data[(j%8)*32+31]}}, data[(j%8)*32+:32]};
        default: leaf[j] = data[(j%4)*64+:64];
      endcase
      if (!act[j] || (j >= (32 >> sew))) leaf[j] = identity;
    end
  end

  function automatic [63:0] combine;
    input [5:0] fop;
    input [63:0] a;
    input [63:0] b;
    begin
      case (fop)
        BV_PERM_REDAND: combine = a & b;
        BV_PERM_REDOR: combine = a | b;
        BV_PERM_REDXOR: combine = a ^ b;
        BV_PERM_REDMINU: combine = (a < b) ? a : b;
        BV_PERM_REDMIN: combine = ($signed(a) < $signed(b)) ? a : b;
        BV_PERM_REDMAXU: combine = (a > b) ? a : b;
        BV_PERM_REDMAX: combine = ($signed(a) > $signed(b)) ? a : b;
        default: combine = a + b;
      endcase
    end
  endfunction

  // Pairwise tree
  reg [63:0] node[0:31];
  integer width;
  integer n;
  always @(*) begin
    for (n = 0; n < 32; n = n + 1) node[n] = leaf[n];
    for (width = 16; width >= 1; width = width / 2) begin
      for (n = 0; n < width; n = n + 1) begin
        node[n] = combine(op, node[2*n], node[2*n+1]);
      end
    end
  end
  assign part = node[0];

  // Accumulator step
  assign acc_next = combine(op, acc, acc_part);

endmodule
