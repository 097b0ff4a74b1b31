// Integer reduction of one source slice a cycle, pipelined one tree level a stage
//
// Elements are extended to 64 bits, so one 64-bit operator serves every width, and
// inactive elements enter as the identity of the operation. The operation and start
// value travel beside each slice, so one reduction follows another without a gap.
module bv_perm_red #(
    parameter integer META_W = 1
) (
    clk,
    rst_n,
    op,
    sew,
    in_valid,
    in_first,
    in_last,
    in_init,
    in_meta,
    data,
    act,
    out_valid,
    out_acc,
    out_meta,
    busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OP_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [OP_W-1:0] op;
  input wire [BV_SEW_W-1:0] sew;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [BV_ELEN-1:0] in_init;
  input wire [META_W-1:0] in_meta;
  input wire [BV_SLICE_W-1:0] data;
  input wire [BV_SLICE_BYTES-1:0] act;
  output wire out_valid;
  output wire [BV_ELEN-1:0] out_acc;
  output wire [META_W-1:0] out_meta;
  output wire busy;

  localparam integer LEAVES = 32;
  localparam integer LEVELS = 5;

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

  // Element extraction
  reg [63:0] leaf[0:LEAVES-1];
  integer j;
  always @(*) begin
    for (j = 0; j < LEAVES; j = j + 1) begin
      case (sew)
        2'd0: leaf[j] = {{56{sign & data[j*8+7]}}, data[j*8+:8]};
        2'd1: leaf[j] = {{48{sign & data[(j%16)*16+15]}}, data[(j%16)*16+:16]};
        2'd2: leaf[j] = {{32{sign & data[(j%8)*32+31]}}, data[(j%8)*32+:32]};
        default: leaf[j] = data[(j%4)*64+:64];
      endcase
      if (!act[j] || (j >= (LEAVES >> sew))) leaf[j] = identity;
    end
  end

  // Tree levels: level L holds LEAVES >> L nodes
  reg [63:0] level1[0:15];
  reg [63:0] level2[0:7];
  reg [63:0] level3[0:3];
  reg [63:0] level4[0:1];
  reg [63:0] level5;
  reg [63:0] acc;
  integer n;

  // Fields beside each level
  reg [LEVELS:1] valid;
  reg [LEVELS:1] first;
  reg [LEVELS:1] last;
  reg [OP_W-1:0] op_s[1:LEVELS];
  reg [BV_ELEN-1:0] init_s[1:LEVELS];
  reg [META_W-1:0] meta_s[1:LEVELS];
  integer st;

  wire [63:0] acc_in = first[LEVELS] ? init_s[LEVELS] : acc;
  wire [63:0] acc_next = combine(op_s[LEVELS], acc_in, level5);

  always @(posedge clk) begin
    for (n = 0; n < 16; n = n + 1) level1[n] <= combine(op, leaf[2*n], leaf[2*n+1]);
    for (n = 0; n < 8; n = n + 1) level2[n] <= combine(op_s[1], level1[2*n], level1[2*n+1]);
    for (n = 0; n < 4; n = n + 1) level3[n] <= combine(op_s[2], level2[2*n], level2[2*n+1]);
    for (n = 0; n < 2; n = n + 1) level4[n] <= combine(op_s[3], level3[2*n], level3[2*n+1]);
    level5 <= combine(op_s[4], level4[0], level4[1]);
    if (valid[LEVELS]) acc <= acc_next;

    op_s[1]   <= op;
    init_s[1] <= in_init;
    meta_s[1] <= in_meta;
    for (st = 2; st <= LEVELS; st = st + 1) begin
      op_s[st]   <= op_s[st-1];
      init_s[st] <= init_s[st-1];
      meta_s[st] <= meta_s[st-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= {LEVELS{1'b0}};
      first <= {LEVELS{1'b0}};
      last  <= {LEVELS{1'b0}};
    end else begin
      valid <= {valid[LEVELS-1:1], in_valid};
      first <= {first[LEVELS-1:1], in_valid & in_first};
      last  <= {last[LEVELS-1:1], in_valid & in_last};
    end
  end

  assign out_valid = valid[LEVELS] & last[LEVELS];
  assign out_acc = acc_next;
  assign out_meta = meta_s[LEVELS];
  assign busy = |valid;

endmodule
