// SIMD barrel shifter with the guard and sticky bits of a right shift
module bv_ialu_shift (
    sh_a,
    sh_amount,
    sh_lw,
    sh_left,
    sh_arith,
    sh_res,
    sh_guard,
    sh_sticky
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_LANE_W-1:0] sh_a;
  // Only the low log2(element bits) bits of each amount element count
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BV_LANE_W-1:0] sh_amount;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BV_SEW_W-1:0] sh_lw;
  input wire sh_left;
  input wire sh_arith;
  output reg [BV_LANE_W-1:0] sh_res;
  output reg [BV_LANE_BYTES-1:0] sh_guard;
  output reg [BV_LANE_BYTES-1:0] sh_sticky;

  integer e;

  reg [7:0] a8;
  reg [15:0] a16;
  reg [31:0] a32;
  reg [7:0] low8;
  reg [15:0] low16;
  reg [31:0] low32;
  reg [BV_LANE_W-1:0] low64;
  reg [2:0] d8;
  reg [3:0] d16;
  reg [4:0] d32;
  reg [5:0] d64;

  // The low mask covers the bits shifted out: the guard is its top bit and
  // the sticky is the rest
  always @(*) begin
    sh_res = {BV_LANE_W{1'b0}};
    sh_guard = {BV_LANE_BYTES{1'b0}};
    sh_sticky = {BV_LANE_BYTES{1'b0}};
    a8 = 8'd0;
    a16 = 16'd0;
    a32 = 32'd0;
    low8 = 8'd0;
    low16 = 16'd0;
    low32 = 32'd0;
    low64 = {BV_LANE_W{1'b0}};
    d8 = 3'd0;
    d16 = 4'd0;
    d32 = 5'd0;
    d64 = 6'd0;
    case (sh_lw)
      2'd0: begin
        for (e = 0; e < BV_LANE_BYTES; e = e + 1) begin
          a8   = sh_a[8*e+:8];
          d8   = sh_amount[8*e+:3];
          low8 = ~(8'hff << d8);
          if (sh_left) sh_res[8*e+:8] = a8 << d8;
          else if (sh_arith) sh_res[8*e+:8] = $signed(a8) >>> d8;
          else sh_res[8*e+:8] = a8 >> d8;
          sh_guard[e]  = |(a8 & low8 & ~(low8 >> 1));
          sh_sticky[e] = |(a8 & (low8 >> 1));
        end
      end
      2'd1: begin
        for (e = 0; e < 4; e = e + 1) begin
          a16   = sh_a[16*e+:16];
          d16   = sh_amount[16*e+:4];
          low16 = ~(16'hffff << d16);
          if (sh_left) sh_res[16*e+:16] = a16 << d16;
          else if (sh_arith) sh_res[16*e+:16] = $signed(a16) >>> d16;
          else sh_res[16*e+:16] = a16 >> d16;
          sh_guard[2*e]  = |(a16 & low16 & ~(low16 >> 1));
          sh_sticky[2*e] = |(a16 & (low16 >> 1));
        end
      end
      2'd2: begin
        for (e = 0; e < 2; e = e + 1) begin
          a32   = sh_a[32*e+:32];
          d32   = sh_amount[32*e+:5];
          low32 = ~(32'hffff_ffff << d32);
          if (sh_left) sh_res[32*e+:32] = a32 << d32;
          else if (sh_arith) sh_res[32*e+:32] = $signed(a32) >>> d32;
          else sh_res[32*e+:32] = a32 >> d32;
          sh_guard[4*e]  = |(a32 & low32 & ~(low32 >> 1));
          sh_sticky[4*e] = |(a32 & (low32 >> 1));
        end
      end
      default: begin
        d64   = sh_amount[5:0];
        low64 = ~({64{1'b1}} << d64);
        if (sh_left) sh_res = sh_a << d64;
        else if (sh_arith) sh_res = $signed(sh_a) >>> d64;
        else sh_res = sh_a >> d64;
        sh_guard[0]  = |(sh_a & low64 & ~(low64 >> 1));
        sh_sticky[0] = |(sh_a & (low64 >> 1));
      end
    endcase
  end

endmodule
