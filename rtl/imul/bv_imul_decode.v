// Operation decode: operand signs, product half, accumulate and divide controls,
// and the scalar operand cut to SEW and extended for widening
module bv_imul_decode (
    op,
    sew,
    wide,
    scalar,
    sgn_a,
    sgn_b,
    high,
    smul,
    neg,
    acc,
    swap,
    div,
    div_sgn,
    div_rem,
    scalar_ext,
    lw
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_UOP_OP_W-1:0] op;
  input wire [BV_SEW_W-1:0] sew;
  input wire wide;
  input wire [BV_XLEN-1:0] scalar;
  output reg sgn_a;
  output reg sgn_b;
  output reg high;
  output reg smul;
  output reg neg;
  output reg acc;
  output reg swap;
  output reg div;
  output reg div_sgn;
  output reg div_rem;
  output reg [BV_LANE_W-1:0] scalar_ext;
  output wire [BV_SEW_W-1:0] lw;

  always @(*) begin
    sgn_a = 1'b0;
    sgn_b = 1'b0;
    high = 1'b0;
    smul = 1'b0;
    neg = 1'b0;
    acc = 1'b0;
    swap = 1'b0;
    div = 1'b0;
    div_sgn = 1'b0;
    div_rem = 1'b0;
    case (op)
      BV_IMUL_MULH: begin
        high  = 1'b1;
        sgn_a = 1'b1;
        sgn_b = 1'b1;
      end
      BV_IMUL_MULHU: high = 1'b1;
      BV_IMUL_MULHSU: begin
        high  = 1'b1;
        sgn_a = 1'b1;
      end
      BV_IMUL_MACC: acc = 1'b1;
      BV_IMUL_NMSAC: begin
        acc = 1'b1;
        neg = 1'b1;
      end
      BV_IMUL_MADD: begin
        acc  = 1'b1;
        swap = 1'b1;
      end
      BV_IMUL_NMSUB: begin
        acc  = 1'b1;
        neg  = 1'b1;
        swap = 1'b1;
      end
      BV_IMUL_WMUL: begin
        sgn_a = 1'b1;
        sgn_b = 1'b1;
      end
      BV_IMUL_WMULSU: sgn_a = 1'b1;
      BV_IMUL_WMACCU: acc = 1'b1;
      BV_IMUL_WMACC: begin
        acc   = 1'b1;
        sgn_a = 1'b1;
        sgn_b = 1'b1;
      end
      BV_IMUL_WMACCSU: begin
        acc   = 1'b1;
        sgn_b = 1'b1;
      end
      BV_IMUL_WMACCUS: begin
        acc   = 1'b1;
        sgn_a = 1'b1;
      end
      BV_IMUL_SMUL: begin
        smul  = 1'b1;
        sgn_a = 1'b1;
        sgn_b = 1'b1;
      end
      BV_IMUL_DIVU: div = 1'b1;
      BV_IMUL_DIV: begin
        div = 1'b1;
        div_sgn = 1'b1;
      end
      BV_IMUL_REMU: begin
        div = 1'b1;
        div_rem = 1'b1;
      end
      BV_IMUL_REM: begin
        div = 1'b1;
        div_sgn = 1'b1;
        div_rem = 1'b1;
      end
      default: ;
    endcase
  end

  assign lw = sew + {1'b0, wide};

  // Scalar operand at SEW, extended for widening and repeated across a lane
  always @(*) begin
    case ({
      sew, wide
    })
      {BV_SEW_8, 1'b0} : scalar_ext = {8{scalar[7:0]}};
      {BV_SEW_8, 1'b1} : scalar_ext = {4{{8{sgn_b & scalar[7]}}, scalar[7:0]}};
      {BV_SEW_16, 1'b0} : scalar_ext = {4{scalar[15:0]}};
      {BV_SEW_16, 1'b1} : scalar_ext = {2{{16{sgn_b & scalar[15]}}, scalar[15:0]}};
      {BV_SEW_32, 1'b0} : scalar_ext = {2{scalar[31:0]}};
      {BV_SEW_32, 1'b1} : scalar_ext = {{32{sgn_b & scalar[31]}}, scalar[31:0]};
      default: scalar_ext = scalar;
    endcase
  end

endmodule
