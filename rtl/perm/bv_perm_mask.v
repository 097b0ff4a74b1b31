// Mask-slice step: mask logic, vmsbf/vmsif/vmsof and the counts of vcpop and vfirst
//
// One step handles 256 mask bits. The search of vmsbf, vmsif and vmsof carries a
// found flag from step to step, and the prefix OR is built in eight doubling levels
// rather than as a ripple over the slice. The merged mask slice is registered, so it
// comes out the cycle after its step. vcpop counts 16-bit groups in the step cycle and
// adds the group counts to its total in the next one.
module bv_perm_mask (
    clk,
    rst_n,
    clear,
    step_en,
    count_en,
    search_en,
    slice_sel,
    op,
    vm,
    body,
    v0,
    vs1,
    vs2,
    old,
    res,
    count_busy,
    count_total,
    first_found,
    first_pos
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Step control
  input wire clear;
  input wire step_en;
  input wire count_en;
  input wire search_en;
  input wire slice_sel;

  // Operands and results
  input wire [5:0] op;
  input wire vm;
  input wire [BV_SLICE_W-1:0] body;
  input wire [BV_SLICE_W-1:0] v0;
  input wire [BV_SLICE_W-1:0] vs1;
  input wire [BV_SLICE_W-1:0] vs2;
  input wire [BV_SLICE_W-1:0] old;
  output reg [BV_SLICE_W-1:0] res;
  reg [BV_SLICE_W-1:0] res_next;
  output reg count_busy;
  output reg [BV_ELEM_IDX_W:0] count_total;
  output reg first_found;
  output reg [BV_ELEM_IDX_W-1:0] first_pos;

  reg found_q;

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
  wire [255:0] seen_below = {incl[254:0], 1'b0} | {256{found_q}};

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
      BV_PERM_MSBF: res_next = (~(seen_below | src) & active) | (old & ~active);
      BV_PERM_MSIF: res_next = (~seen_below & active) | (old & ~active);
      BV_PERM_MSOF: res_next = (src & ~seen_below & active) | (old & ~active);
      default: res_next = (logic_res & body) | (old & ~body);
    endcase
  end

  wire found_out = found_q | (|src);

  // Population count of 16-bit groups
  reg [79:0] pop_groups;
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
  wire any = |src;

  // Group counts added in the cycle after the step
  reg [79:0] groups_q;
  reg [8:0] pop_sum;
  integer pg;
  always @(*) begin
    pop_sum = 9'd0;
    for (pg = 0; pg < 16; pg = pg + 1) pop_sum = pop_sum + {4'd0, groups_q[pg*5+:5]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      count_busy <= 1'b0;
      first_found <= 1'b0;
    end else begin
      count_busy <= step_en & count_en;
      if (clear) begin
        found_q <= 1'b0;
        first_found <= 1'b0;
      end else if (step_en) begin
        if (search_en) found_q <= found_out;
        if (count_en && any) first_found <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (clear) count_total <= {(BV_ELEM_IDX_W + 1) {1'b0}};
    if (count_busy) count_total <= count_total + {1'b0, pop_sum};
    if (step_en) res <= res_next;
    if (step_en && count_en) begin
      groups_q <= pop_groups;
      if (any && !first_found) first_pos <= {slice_sel, enc};
    end
  end

endmodule
