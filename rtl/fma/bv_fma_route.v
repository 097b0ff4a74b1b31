// Operand stage byte routing: whole slice, half slice widened, or scalar
module bv_fma_route (
    slice,
    narrow,
    half,
    lw,
    scalar_en,
    scalar,
    lanes
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SLICE_W-1:0] slice;
  input wire narrow;
  input wire half;
  input wire [FMA_FMT_W-1:0] lw;
  input wire scalar_en;
  input wire [BV_XLEN-1:0] scalar;
  output reg [BV_SLICE_W-1:0] lanes;

  integer j;

  always @(*) begin
    lanes = slice;
    if (scalar_en) begin
      case (lw)
        FMA_FMT_D: lanes = {4{scalar}};
        FMA_FMT_S: lanes = {8{scalar[31:0]}};
        default:   lanes = {16{scalar[15:0]}};
      endcase
    end else if (narrow) begin
      case (lw)
        FMA_FMT_D: begin
          for (j = 0; j < 4; j = j + 1) begin
            lanes[j*64+:64] = {32'd0, slice[(half*4+j)*32+:32]};
          end
        end
        FMA_FMT_S: begin
          for (j = 0; j < 8; j = j + 1) begin
            lanes[j*32+:32] = {16'd0, slice[(half*8+j)*16+:16]};
          end
        end
        default: begin
          for (j = 0; j < 16; j = j + 1) begin
            lanes[j*16+:16] = {8'd0, slice[(half*16+j)*8+:8]};
          end
        end
      endcase
    end
  end

endmodule
