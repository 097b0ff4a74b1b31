// Source operand routing: a whole slice, or for widening one half of it with
// every element extended to twice its width
module bv_imul_route (
    slice,
    wide,
    part,
    sew,
    sgn,
    lanes
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SLICE_W-1:0] slice;
  input wire wide;
  input wire part;
  input wire [BV_SEW_W-1:0] sew;
  input wire sgn;
  output reg [BV_SLICE_W-1:0] lanes;

  always @(*) begin : route
    integer l;
    integer e;
    reg [BV_SLICE_W/2-1:0] half;
    reg [BV_LANE_W/2-1:0] src;
    half  = slice[part*(BV_SLICE_W/2)+:BV_SLICE_W/2];
    lanes = slice;
    if (wide) begin
      lanes = {BV_SLICE_W{1'b0}};
      for (l = 0; l < BV_LANES; l = l + 1) begin
        src = half[l*(BV_LANE_W/2)+:BV_LANE_W/2];
        case (sew)
          BV_SEW_8: begin
            for (e = 0; e < 4; e = e + 1) begin
              lanes[l*BV_LANE_W+e*16+:16] = {{8{sgn & src[e*8+7]}}, src[e*8+:8]};
            end
          end
          BV_SEW_16: begin
            for (e = 0; e < 2; e = e + 1) begin
              lanes[l*BV_LANE_W+e*32+:32] = {{16{sgn & src[e*16+15]}}, src[e*16+:16]};
            end
          end
          default:
          lanes[l*BV_LANE_W+:BV_LANE_W] = {{(BV_LANE_W / 2) {sgn & src[BV_LANE_W/2-1]}}, src};
        endcase
      end
    end
  end

endmodule
