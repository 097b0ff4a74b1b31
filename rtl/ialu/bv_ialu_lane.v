// One 64-bit integer lane: eight 8-bit, four 16-bit, two 32-bit or one 64-bit element
//
// Stage A adds, shifts and applies logic, keeping per-element carry, overflow,
// equality and rounding bits at the byte where each element starts. Stage B
// adds the vxrm rounding increment and then saturates, clips, picks min/max and
// forms compare and carry-out mask bits.
module bv_ialu_lane (
    clk,
    rst_n,
    lane_a_s1,
    lane_b_s1,
    lane_vbit_s1,
    lane_ctl_s1,
    lane_res_s3,
    lane_bits_s3,
    lane_sat_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BV_LANE_W-1:0] lane_a_s1;
  input wire [BV_LANE_W-1:0] lane_b_s1;
  input wire [BV_LANE_BYTES-1:0] lane_vbit_s1;
  input wire [IALU_CTL_W-1:0] lane_ctl_s1;
  output reg [BV_LANE_W-1:0] lane_res_s3;
  output reg [BV_LANE_BYTES-1:0] lane_bits_s3;
  output reg [BV_LANE_BYTES-1:0] lane_sat_s3;

  // Stage A controls
  wire [IALU_CLS_W-1:0] cls_s1 = lane_ctl_s1[IALU_CTL_CLS_LSB+:IALU_CLS_W];
  wire [IALU_SUB_W-1:0] sub_s1 = lane_ctl_s1[IALU_CTL_SUB_LSB+:IALU_SUB_W];
  wire [IALU_CIN_W-1:0] cin_s1 = lane_ctl_s1[IALU_CTL_CIN_LSB+:IALU_CIN_W];
  wire [BV_SEW_W-1:0] lw_s1 = lane_ctl_s1[IALU_CTL_LW_LSB+:BV_SEW_W];
  wire sgn_s1 = lane_ctl_s1[IALU_CTL_SGN_BIT];
  wire inv_s1 = lane_ctl_s1[IALU_CTL_INV_BIT];
  wire swap_s1 = lane_ctl_s1[IALU_CTL_SWAP_BIT];
  wire all_s1 = lane_ctl_s1[IALU_CTL_ALL_BIT];

  wire [2:0] wmask_s1 = (3'd1 << lw_s1) - 3'd1;
  reg [BV_LANE_BYTES-1:0] start_s1;

  always @(*) begin : start_form
    integer b;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      start_s1[b] = (b[2:0] & wmask_s1) == 3'd0;
    end
  end

  // Adder
  wire [BV_LANE_W-1:0] add_x = swap_s1 ? lane_b_s1 : lane_a_s1;
  wire [BV_LANE_W-1:0] add_y0 = swap_s1 ? lane_a_s1 : lane_b_s1;
  wire [BV_LANE_W-1:0] add_y = inv_s1 ? ~add_y0 : add_y0;
  reg [BV_LANE_BYTES-1:0] add_cin;
  wire [BV_LANE_W-1:0] add_sum;
  wire [BV_LANE_BYTES-1:0] add_cout;

  always @(*) begin
    case (cin_s1)
      IALU_CIN_ZERO: add_cin = {BV_LANE_BYTES{1'b0}};
      IALU_CIN_ONE: add_cin = {BV_LANE_BYTES{1'b1}};
      IALU_CIN_V0: add_cin = lane_vbit_s1;
      default: add_cin = ~lane_vbit_s1;
    endcase
  end

  bv_ialu_add u_add (
      .add_x(add_x),
      .add_y(add_y),
      .add_start(start_s1),
      .add_cin(add_cin),
      .add_sum(add_sum),
      .add_cout(add_cout)
  );

  // Shifter
  wire [BV_LANE_W-1:0] sh_res;
  wire [BV_LANE_BYTES-1:0] sh_guard;
  wire [BV_LANE_BYTES-1:0] sh_sticky;

  bv_ialu_shift u_shift (
      .sh_a(lane_a_s1),
      .sh_amount(lane_b_s1),
      .sh_lw(lw_s1),
      .sh_left(sub_s1 == IALU_SUB_LEFT && cls_s1 == IALU_CLS_SHIFT),
      .sh_arith(sgn_s1),
      .sh_res(sh_res),
      .sh_guard(sh_guard),
      .sh_sticky(sh_sticky)
  );

  // Per-element flags at the start byte
  reg [BV_LANE_BYTES-1:0] cout_a;
  reg [BV_LANE_BYTES-1:0] ext_a;
  reg [BV_LANE_BYTES-1:0] ovf_a;
  reg [BV_LANE_BYTES-1:0] eq_a;
  reg [BV_LANE_BYTES-1:0] xmsb_a;
  reg [BV_LANE_BYTES-1:0] byte_eq;

  always @(*) begin : flag_form
    integer b;
    integer c;
    reg [7:0] top;
    reg x_msb;
    reg y_msb;
    reg s_msb;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      byte_eq[b] = lane_a_s1[8*b+:8] == lane_b_s1[8*b+:8];
    end
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      top = {5'd0, b[2:0] | wmask_s1};
      x_msb = add_x[8*top+7];
      y_msb = add_y[8*top+7];
      s_msb = add_sum[8*top+7];
      cout_a[b] = add_cout[top[2:0]];
      ext_a[b] = (sgn_s1 & x_msb) ^ (sgn_s1 ? y_msb : inv_s1) ^ add_cout[top[2:0]];
      ovf_a[b] = (x_msb == y_msb) & (s_msb != x_msb);
      xmsb_a[b] = x_msb;
      eq_a[b] = 1'b1;
      for (c = 0; c < BV_LANE_BYTES; c = c + 1) begin
        if (c >= b && c <= top) eq_a[b] = eq_a[b] & byte_eq[c];
      end
    end
  end

  // Averaging halves the sum with its extra top bit
  reg [BV_LANE_W-1:0] avg_val;

  always @(*) begin : avg_form
    integer b;
    reg [7:0] avg_top;
    avg_val = add_sum >> 1;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      avg_top = {5'd0, b[2:0] | wmask_s1};
      if (start_s1[b]) avg_val[8*avg_top+7] = ext_a[b];
    end
  end

  // Stage A result
  reg [BV_LANE_W-1:0] val_a;
  reg [BV_LANE_BYTES-1:0] guard_a;
  reg [BV_LANE_BYTES-1:0] sticky_a;
  reg [BV_LANE_W-1:0] merge_val;

  always @(*) begin : val_form
    integer b;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      merge_val[8*b+:8] = (all_s1 | lane_vbit_s1[b[2:0]&~wmask_s1]) ?
          lane_b_s1[8*b+:8] : lane_a_s1[8*b+:8];
    end
    guard_a  = sh_guard;
    sticky_a = sh_sticky;
    case (cls_s1)
      IALU_CLS_AVG: begin
        val_a = avg_val;
        for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
          guard_a[b] = add_sum[8*b];
        end
        sticky_a = {BV_LANE_BYTES{1'b0}};
      end
      IALU_CLS_LOGIC: begin
        case (sub_s1)
          IALU_SUB_AND: val_a = lane_a_s1 & lane_b_s1;
          IALU_SUB_OR: val_a = lane_a_s1 | lane_b_s1;
          default: val_a = lane_a_s1 ^ lane_b_s1;
        endcase
      end
      IALU_CLS_SHIFT, IALU_CLS_SSHIFT, IALU_CLS_NARROW: val_a = sh_res;
      IALU_CLS_MINMAX, IALU_CLS_MOVE: val_a = lane_a_s1;
      IALU_CLS_MERGE: val_a = merge_val;
      default: val_a = add_sum;
    endcase
  end

  // Stage A to B registers
  reg [BV_LANE_W-1:0] val_s2;
  reg [BV_LANE_W-1:0] alt_s2;
  reg [BV_LANE_BYTES-1:0] guard_s2;
  reg [BV_LANE_BYTES-1:0] sticky_s2;
  reg [BV_LANE_BYTES-1:0] cout_s2;
  reg [BV_LANE_BYTES-1:0] ext_s2;
  reg [BV_LANE_BYTES-1:0] ovf_s2;
  reg [BV_LANE_BYTES-1:0] eq_s2;
  reg [BV_LANE_BYTES-1:0] xmsb_s2;
  reg [IALU_CTL_W-1:0] ctl_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s2 <= {IALU_CTL_W{1'b0}};
    end else begin
      ctl_s2 <= lane_ctl_s1;
    end
  end

  always @(posedge clk) begin
    val_s2 <= val_a;
    alt_s2 <= lane_b_s1;
    guard_s2 <= guard_a;
    sticky_s2 <= sticky_a;
    cout_s2 <= cout_a;
    ext_s2 <= ext_a;
    ovf_s2 <= ovf_a;
    eq_s2 <= eq_a;
    xmsb_s2 <= xmsb_a;
  end

  // Stage B controls
  wire [IALU_CLS_W-1:0] cls_s2 = ctl_s2[IALU_CTL_CLS_LSB+:IALU_CLS_W];
  wire [IALU_SUB_W-1:0] sub_s2 = ctl_s2[IALU_CTL_SUB_LSB+:IALU_SUB_W];
  wire [BV_SEW_W-1:0] lw_s2 = ctl_s2[IALU_CTL_LW_LSB+:BV_SEW_W];
  wire [BV_VXRM_W-1:0] vxrm_s2 = ctl_s2[IALU_CTL_VXRM_LSB+:BV_VXRM_W];
  wire sgn_s2 = ctl_s2[IALU_CTL_SGN_BIT];
  wire inv_s2 = ctl_s2[IALU_CTL_INV_BIT];
  wire rnd_s2 = ctl_s2[IALU_CTL_RND_BIT];
  wire clip_s2 = ctl_s2[IALU_CTL_CLIP_BIT];
  wire [2:0] wmask_s2 = (3'd1 << lw_s2) - 3'd1;
  reg [BV_LANE_BYTES-1:0] start_s2;
  reg [BV_LANE_BYTES-1:0] round_inc;

  // Rounding increment
  always @(*) begin : round_form
    integer b;
    reg lsb;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      start_s2[b] = (b[2:0] & wmask_s2) == 3'd0;
      lsb = val_s2[8*b];
      case (vxrm_s2)
        IALU_RM_RNU: round_inc[b] = guard_s2[b];
        IALU_RM_RNE: round_inc[b] = guard_s2[b] & (sticky_s2[b] | lsb);
        IALU_RM_RDN: round_inc[b] = 1'b0;
        default: round_inc[b] = ~lsb & (guard_s2[b] | sticky_s2[b]);
      endcase
      round_inc[b] = round_inc[b] & rnd_s2 & start_s2[b];
    end
  end

  wire [BV_LANE_W-1:0] inc_val;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BV_LANE_BYTES-1:0] inc_cout;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_ialu_add u_round (
      .add_x(val_s2),
      .add_y({BV_LANE_W{1'b0}}),
      .add_start(start_s2),
      .add_cin(round_inc),
      .add_sum(inc_val),
      .add_cout(inc_cout)
  );

  // Narrowing clip: the low half of each wide element takes the result
  reg [BV_LANE_W-1:0] clip_val;
  reg [BV_LANE_BYTES-1:0] clip_sat;
  reg [BV_LANE_BYTES-1:0] hi_zero;
  reg [BV_LANE_BYTES-1:0] hi_ones;
  reg [BV_LANE_BYTES-1:0] byte_zero;
  reg [BV_LANE_BYTES-1:0] byte_ones;

  always @(*) begin : clip_form
    integer b;
    integer c;
    reg [7:0] top;
    reg [7:0] ntop;
    reg wide_msb;
    reg narrow_msb;
    reg over;
    clip_val = inc_val;
    clip_sat = {BV_LANE_BYTES{1'b0}};
    wide_msb = 1'b0;
    narrow_msb = 1'b0;
    over = 1'b0;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      byte_zero[b] = inc_val[8*b+:8] == 8'h00;
      byte_ones[b] = inc_val[8*b+:8] == 8'hff;
    end
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      hi_zero[b] = 1'b1;
      hi_ones[b] = 1'b1;
      top = {5'd0, b[2:0] | wmask_s2};
      ntop = {5'd0, b[2:0]} + {6'd0, wmask_s2[2:1]};
      for (c = 0; c < BV_LANE_BYTES; c = c + 1) begin
        if (c > ntop && c <= top) begin
          hi_zero[b] = hi_zero[b] & byte_zero[c];
          hi_ones[b] = hi_ones[b] & byte_ones[c];
        end
      end
      if (start_s2[b] && clip_s2) begin
        wide_msb   = inc_val[8*top+7];
        narrow_msb = inc_val[8*ntop+7];
        if (sgn_s2) over = ~((hi_zero[b] & ~narrow_msb) | (hi_ones[b] & narrow_msb));
        else over = ~hi_zero[b];
        clip_sat[b] = over;
        for (c = 0; c < BV_LANE_BYTES; c = c + 1) begin
          if (over && c >= b && c <= ntop) begin
            if (!sgn_s2) clip_val[8*c+:8] = 8'hff;
            else if (c[7:0] == ntop) clip_val[8*c+:8] = wide_msb ? 8'h80 : 8'h7f;
            else clip_val[8*c+:8] = wide_msb ? 8'h00 : 8'hff;
          end
        end
      end
    end
  end

  // Result selection and mask bits
  reg [BV_LANE_W-1:0] res_b;
  reg [BV_LANE_BYTES-1:0] bits_b;
  reg [BV_LANE_BYTES-1:0] sat_b;

  always @(*) begin : result_form
    integer b;
    reg [7:0] top;
    reg [2:0] st;
    reg lt;
    reg sat_hit;
    res_b = val_s2;
    bits_b = {BV_LANE_BYTES{1'b0}};
    sat_b = {BV_LANE_BYTES{1'b0}};
    sat_hit = 1'b0;
    st = 3'd0;
    for (b = 0; b < BV_LANE_BYTES; b = b + 1) begin
      st  = b[2:0] & ~wmask_s2;
      top = {5'd0, b[2:0] | wmask_s2};
      lt  = sgn_s2 ? ext_s2[st] : ~cout_s2[st];
      case (cls_s2)
        IALU_CLS_SAT: begin
          sat_hit = sgn_s2 ? ovf_s2[st] : (inv_s2 ? ~cout_s2[st] : cout_s2[st]);
          if (sat_hit) begin
            if (!sgn_s2) res_b[8*b+:8] = inv_s2 ? 8'h00 : 8'hff;
            else if (b[7:0] == top) res_b[8*b+:8] = xmsb_s2[st] ? 8'h80 : 8'h7f;
            else res_b[8*b+:8] = xmsb_s2[st] ? 8'h00 : 8'hff;
          end
          sat_b[b] = sat_hit & start_s2[b];
        end
        IALU_CLS_AVG, IALU_CLS_SSHIFT: res_b[8*b+:8] = inc_val[8*b+:8];
        IALU_CLS_NARROW: begin
          res_b[8*b+:8] = clip_val[8*b+:8];
          sat_b[b] = clip_sat[b];
        end
        IALU_CLS_MINMAX: begin
          if (lt ^ (sub_s2 == IALU_SUB_MAX)) res_b[8*b+:8] = val_s2[8*b+:8];
          else res_b[8*b+:8] = alt_s2[8*b+:8];
        end
        default: ;
      endcase
      case (sub_s2)
        IALU_SUB_EQ: bits_b[b] = eq_s2[st];
        IALU_SUB_NE: bits_b[b] = ~eq_s2[st];
        IALU_SUB_LT: bits_b[b] = lt;
        IALU_SUB_LE: bits_b[b] = lt | eq_s2[st];
        default: bits_b[b] = ~(lt | eq_s2[st]);
      endcase
      if (cls_s2 == IALU_CLS_CARRY) bits_b[b] = inv_s2 ? ~cout_s2[st] : cout_s2[st];
    end
  end

  // Stage B to output registers
  always @(posedge clk) begin
    lane_res_s3  <= res_b;
    lane_bits_s3 <= bits_b;
    lane_sat_s3  <= sat_b;
  end

endmodule
