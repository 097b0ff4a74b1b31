// Mask-slice step: mask logic, vmsbf/vmsif/vmsof and the counts of vcpop and vfirst
//
// One step handles 256 mask bits. The search of vmsbf, vmsif and vmsof carries a
// found flag from the step seen_below, and the prefix OR is built in eight doubling
// levels rather than as a ripple over the slice.
module bv_perm_mask (
    op,
    vm,
    body,
    v0,
    vs1,
    vs2,
    old,
    found_in,
    res,
    found_out,
    pop_groups,
    any,
    first_idx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [5:0] op;
  input wire vm;
  input wire [BV_SLICE_W-1:0] body;
  input wire [BV_SLICE_W-1:0] v0;
  input wire [BV_SLICE_W-1:0] vs1;
  input wire [BV_SLICE_W-1:0] vs2;
  input wire [BV_SLICE_W-1:0] old;
  input wire found_in;
  output reg [BV_SLICE_W-1:0] res;
  output wire found_out;
  output reg [79:0] pop_groups;
  output wire any;
  output wire [7:0] first_idx;

  wire [255:0] active = body & (vm ? {256{1'b1}} : v0);
  wire [255:0] src = vs2 & active;

  // Inclusive prefix OR
  reg [255:0] incl;
  integer d;
  always @(*) begin
    incl = src;
    for (d = 1; d < 256; d = d * 2) begin
      incl = incl | (incl << d);
    end
  end
  wire [255:0] seen_below = {incl[254:0], 1'b0} | {256{found_in}};

  // Logic result
  reg  [255:0] logic_res;
  always @(*) begin
    case (op)
      BV_PERM_MANDN: logic_res = vs2 & ~vs1;
      BV_PERM_MAND:  logic_res = vs2 & vs1;
      BV_PERM_MOR:   logic_res = vs2 | vs1;
      BV_PERM_MXOR:  logic_res = vs2 ^ vs1;
      BV_PERM_MORN:  logic_res = vs2 | ~vs1;
      BV_PERM_MNAND: logic_res = ~(vs2 & vs1);
      BV_PERM_MNOR:  logic_res = ~(vs2 | vs1);
      default:       logic_res = ~(vs2 ^ vs1);
    endcase
  end

  // Merge into the old destination
  always @(*) begin
    case (op)
      BV_PERM_MSBF: res = (~(seen_below | src) & active) | (old & ~active);
      BV_PERM_MSIF: res = (~seen_below & active) | (old & ~active);
      BV_PERM_MSOF: res = (src & ~seen_below & active) | (old & ~active);
      default: res = (logic_res & body) | (old & ~body);
    endcase
  end

  assign found_out = found_in | (|src);

  // Population count of 16-bit groups; the caller adds the groups in the next cycle
  reg [4:0] group_cnt;
  integer g;
  integer b;
  always @(*) begin
    for (g = 0; g < 16; g = g + 1) begin
      group_cnt = 5'd0;
      for (b = 0; b < 16; b = b + 1) begin
        group_cnt = group_cnt + {4'd0, src[g*16+b]};
      end
      pop_groups[g*5+:5] = group_cnt;
    end
  end

  // Lowest set bit, from the prefix OR rather than a 256-bit increment
  wire [255:0] lowest = src & ~{incl[254:0], 1'b0};
  reg [7:0] enc;
  integer k;
  always @(*) begin
    enc = 8'd0;
    for (k = 0; k < 256; k = k + 1) begin
      if (lowest[k]) enc = enc | k[7:0];
    end
  end
  assign any = |src;
  assign first_idx = enc;

endmodule
