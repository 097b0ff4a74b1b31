// Integer reduction of one source slice a cycle, pipelined one tree level a stage
//
// Elements are extended to 64 bits (signed for vredmin, vredmax and vwredsum), so one
// 64-bit operator serves every width and the caller truncates the final value.
// Inactive elements enter as the identity of the operation. Each of the five tree
// levels has its own register, so a stage holds one 64-bit add or compare, and the
// slice's value is folded into the accumulator after the last level.
module bv_perm_red (
    clk,
    rst_n,
    op,
    sew,
    in_valid,
    data,
    act,
    acc_load,
    acc_init,
    acc,
    busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [5:0] op;
  input wire [BV_SEW_W-1:0] sew;
  input wire in_valid;
  input wire [BV_SLICE_W-1:0] data;
  input wire [31:0] act;
  input wire acc_load;
  input wire [63:0] acc_init;
  output reg [63:0] acc;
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
  reg [LEVELS:1] valid;
  integer n;

  always @(posedge clk) begin
    for (n = 0; n < 16; n = n + 1) level1[n] <= combine(op, leaf[2*n], leaf[2*n+1]);
    for (n = 0; n < 8; n = n + 1) level2[n] <= combine(op, level1[2*n], level1[2*n+1]);
    for (n = 0; n < 4; n = n + 1) level3[n] <= combine(op, level2[2*n], level2[2*n+1]);
    for (n = 0; n < 2; n = n + 1) level4[n] <= combine(op, level3[2*n], level3[2*n+1]);
    level5 <= combine(op, level4[0], level4[1]);
    if (acc_load) acc <= acc_init;
    else if (valid[LEVELS]) acc <= combine(op, acc, level5);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= {LEVELS{1'b0}};
    end else begin
      valid <= {valid[LEVELS-1:1], in_valid};
    end
  end

  assign busy = |valid;

endmodule
