// Normalize and round the window sum to FP32, nearest-even
//
// The sum magnitude is shifted left into a 124-bit frame whose top bit is the FP32
// leading one. The shift is capped so that the exponent never drops below the
// smallest normal, which yields subnormal results, and the frame keeps 25 bits below
// the sum so that a capped shift can also move it right.
module bv_dot_round (
    rnd_mag,
    rnd_lzc,
    rnd_neg,
    rnd_anchor,
    rnd_sticky,
    rnd_res,
    rnd_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [DOT_MAG_W-1:0] rnd_mag;
  input wire [DOT_SHIFT_W-1:0] rnd_lzc;
  input wire rnd_neg;
  input signed [DOT_EXP_W-1:0] rnd_anchor;
  input wire rnd_sticky;
  output wire [DOT_ELEM_W-1:0] rnd_res;
  output wire [BV_FFLAGS_W-1:0] rnd_flags;

  // Shift, capped at the smallest normal exponent
  wire signed [10:0] cap = $signed({rnd_anchor[9], rnd_anchor}) + 11'sd129;
  wire signed [10:0] lzc_s = $signed({4'd0, rnd_lzc});
  wire signed [10:0] shift = (lzc_s <= cap) ? lzc_s : cap;
  // The shift stays below 100 and a normal exponent below 385, so the upper bits of
  // the frame shift and of the exponent carry no information
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [10:0] frame_shift = shift + 11'sd25;
  wire signed [10:0] exp_norm = $signed({rnd_anchor[9], rnd_anchor}) + 11'sd130 - shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] amount = frame_shift[10] ? 7'd0 : frame_shift[6:0];

  // Values past 124 bits only come with a zero magnitude, which is handled outside
  /* verilator lint_off UNUSEDSIGNAL */
  wire [123:0] frame = {25'd0, rnd_mag} << amount;
  /* verilator lint_on UNUSEDSIGNAL */

  wire lead = frame[123];
  wire guard = frame[99];
  wire rest = |frame[98:0];
  wire up = guard & (rest | frame[100]);
  wire [9:0] exp_field = lead ? exp_norm[9:0] : 10'd0;
  wire [32:0] packed_sum = {exp_field, frame[122:100]} + {32'd0, up};
  wire overflow = packed_sum[32:23] >= 10'd255;

  // Tiny after rounding unless the unbounded-range rounding reaches 2^-126
  wire tiny = ~lead & ~(&frame[122:98]);
  wire inexact = guard | rest | rnd_sticky;

  reg [DOT_ELEM_W-1:0] res;
  reg [BV_FFLAGS_W-1:0] flags;

  always @(*) begin
    flags = 5'd0;
    if (overflow) begin
      res = {rnd_neg, 8'hff, 23'd0};
      flags[BV_FLAG_OF] = 1'b1;
      flags[BV_FLAG_NX] = 1'b1;
    end else begin
      res = {rnd_neg, packed_sum[30:0]};
      flags[BV_FLAG_NX] = inexact;
      flags[BV_FLAG_UF] = inexact & tiny;
    end
  end

  assign rnd_res   = res;
  assign rnd_flags = flags;

endmodule
