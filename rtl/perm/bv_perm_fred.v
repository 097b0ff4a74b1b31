// FP reductions on one pipelined FMA slot
//
// The engine walks the elements of vs2 in order and keeps one addition in flight.
// Ordered sums and min/max fold each active element into the accumulator. The
// unordered sums build the fixed pairwise tree with a stack of partial nodes: a
// leaf is pushed per element, two nodes of one level are combined, and what is
// left is folded from the top, which is the tree padded with empty leaves.
// Widened elements stay narrow on the stack, since the slot takes each operand
// in its own format and adds exactly before it rounds to the destination width.
module bv_perm_fred #(
    parameter integer CW = 64
) (
    clk,
    rst_n,
    fred_start,
    fred_kind,
    fred_widen,
    fred_sew,
    fred_rm,
    fred_vl,
    fred_vm,
    fred_init,
    fred_src_valid,
    fred_src_data,
    fred_src_mask,
    fred_src_pop,
    fred_done,
    fred_result,
    fred_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Micro-op
  input wire fred_start;
  input wire [1:0] fred_kind;
  input wire fred_widen;
  input wire [BV_SEW_W-1:0] fred_sew;
  input wire [BV_RM_W-1:0] fred_rm;
  input wire [BV_VL_W-1:0] fred_vl;
  input wire fred_vm;
  input wire [63:0] fred_init;

  // vs2 slices with their mask bits
  input wire fred_src_valid;
  input wire [BV_SLICE_W-1:0] fred_src_data;
  input wire [BV_MASK_BITS_W-1:0] fred_src_mask;
  output wire fred_src_pop;

  // Result
  output wire fred_done;
  output wire [63:0] fred_result;
  output reg [BV_FFLAGS_W-1:0] fred_flags;

  localparam [1:0] KIND_OSUM = 2'd0;
  localparam [1:0] KIND_USUM = 2'd1;
  localparam [1:0] KIND_MIN = 2'd2;

  localparam integer DEPTH = 10;
  localparam integer SP_W = 4;
  localparam integer LEVEL_W = 4;
  localparam integer LATENCY = 5;

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_NEXT = 3'd1;
  localparam [2:0] F_MERGE = 3'd2;
  localparam [2:0] F_FOLD = 3'd3;
  localparam [2:0] F_FINAL = 3'd4;
  localparam [2:0] F_WAIT = 3'd5;
  localparam [2:0] F_DONE = 3'd6;

  reg [2:0] state;
  reg [2:0] resume;
  reg [2:0] wait_cnt;
  reg [1:0] kind;
  reg widen;
  reg [1:0] sew;
  reg [2:0] rm;
  reg [9:0] vl;
  reg vm;
  reg [63:0] acc;
  reg [9:0] index;
  reg [4:0] elem;
  reg have_slice;
  reg [255:0] slice_data;
  reg [31:0] slice_mask;
  reg to_stack;

  // Stack of tree nodes
  reg [63:0] stk_val[0:DEPTH-1];
  reg [LEVEL_W-1:0] stk_level[0:DEPTH-1];
  reg stk_full[0:DEPTH-1];
  reg stk_narrow[0:DEPTH-1];
  reg [SP_W-1:0] sp;

  wire [1:0] dst_fmt = sew + {1'b0, widen};
  wire [4:0] elems_m1 = 5'd31 >> sew;

  // Current element
  // Only the low SEW bits of the shifted slice are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] elem_shifted = slice_data >> ({3'd0, elem} << ({1'b0, sew} + 3'd3));
  /* verilator lint_on UNUSEDSIGNAL */
  reg [63:0] elem_val;
  always @(*) begin
    case (sew)
      BV_SEW_16: elem_val = {48'd0, elem_shifted[15:0]};
      BV_SEW_32: elem_val = {32'd0, elem_shifted[31:0]};
      default:   elem_val = elem_shifted[63:0];
    endcase
  end
  wire elem_act = vm | slice_mask[elem];
  wire last_in_slice = (elem == elems_m1);

  // Top two nodes
  wire [SP_W-1:0] sp_m1 = sp - 1'b1;
  wire [SP_W-1:0] sp_m2 = sp - 4'd2;
  wire two_nodes = (sp >= 4'd2);
  wire top_full = stk_full[sp_m1];
  wire low_full = stk_full[sp_m2];
  wire same_level = (stk_level[sp_m1] == stk_level[sp_m2]);

  // Slot operands. Without FP64 the slot is 32 bits wide and drops the upper halves
  reg issue;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] op_a;
  reg [63:0] op_b;
  reg [63:0] op_c;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [23:0] op_ctl;
  reg [1:0] op_fmt_a;
  reg [1:0] op_fmt_c;
  reg op_minmax;

  always @(*) begin
    issue = 1'b0;
    op_a = stk_val[sp_m2];
    op_b = 64'd0;
    op_c = stk_val[sp_m1];
    op_fmt_a = stk_narrow[sp_m2] ? sew : dst_fmt;
    op_fmt_c = stk_narrow[sp_m1] ? sew : dst_fmt;
    op_minmax = 1'b0;
    case (state)
      F_NEXT: begin
        if (index != vl && have_slice && elem_act && kind != KIND_USUM) begin
          issue = 1'b1;
          op_minmax = kind[1];
          op_a = kind[1] ? acc : elem_val;
          op_b = elem_val;
          op_c = acc;
          op_fmt_a = kind[1] ? dst_fmt : sew;
          op_fmt_c = dst_fmt;
        end
      end
      F_MERGE: issue = two_nodes && same_level && top_full && low_full;
      F_FOLD:  issue = two_nodes && top_full && low_full;
      F_FINAL: begin
        issue = stk_full[0];
        op_a = stk_val[0];
        op_c = acc;
        op_fmt_a = stk_narrow[0] ? sew : dst_fmt;
        op_fmt_c = dst_fmt;
      end
      default: ;
    endcase

    op_ctl = {FMA_CTL_W{1'b0}};
    op_ctl[FMA_CTL_KIND_LSB+:FMA_KIND_W] = op_minmax ? FMA_KIND_MINMAX : FMA_KIND_ARITH;
    op_ctl[FMA_CTL_MODE_LSB+:FMA_MODE_W] = (kind == KIND_MIN) ? FMA_MODE_MIN : FMA_MODE_MAX;
    op_ctl[FMA_CTL_FMT_AB_LSB+:FMA_FMT_W] = op_fmt_a;
    op_ctl[FMA_CTL_FMT_C_LSB+:FMA_FMT_W] = op_fmt_c;
    op_ctl[FMA_CTL_FMT_R_LSB+:FMA_FMT_W] = dst_fmt;
    op_ctl[FMA_CTL_RM_LSB+:BV_RM_W] = rm;
    op_ctl[FMA_CTL_USE_PROD_BIT] = 1'b1;
    op_ctl[FMA_CTL_USE_ADD_BIT] = 1'b1;
    op_ctl[FMA_CTL_B_ONE_BIT] = ~op_minmax;
  end

  wire [CW-1:0] slot_res;
  wire [4:0] slot_flags;
  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_cmp;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_fma_slot #(
      .CW(CW),
      .HAS_H(BV_HAS_FP16),
      .HAS_S(1),
      .HAS_D(BV_HAS_FP64)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .slot_a_s0(op_a[CW-1:0]),
      .slot_b_s0(op_b[CW-1:0]),
      .slot_c_s0(op_c[CW-1:0]),
      .slot_ctl_s0(op_ctl),
      .slot_act_s0(issue),
      .slot_sel_s0(1'b0),
      .slot_res_s5(slot_res),
      .slot_flags_s5(slot_flags),
      .slot_cmp_s5(slot_cmp)
  );

  wire [63:0] slot_value = {{(64 - CW) {1'b0}}, slot_res};

  // Pass-through node of a pair with at most one value
  wire [63:0] pass_val = top_full ? stk_val[sp_m1] : stk_val[sp_m2];
  wire pass_narrow = top_full ? stk_narrow[sp_m1] : stk_narrow[sp_m2];

  assign fred_src_pop = (state == F_NEXT) && (index != vl) && !have_slice && fred_src_valid;
  assign fred_done = (state == F_DONE);
  assign fred_result = acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= F_IDLE;
      resume <= F_IDLE;
      wait_cnt <= 3'd0;
      have_slice <= 1'b0;
      sp <= {SP_W{1'b0}};
      fred_flags <= 5'd0;
      to_stack <= 1'b0;
    end else begin
      case (state)
        F_IDLE: begin
          if (fred_start) begin
            state <= F_NEXT;
            have_slice <= 1'b0;
            sp <= {SP_W{1'b0}};
            fred_flags <= 5'd0;
          end
        end

        F_NEXT: begin
          if (index == vl) begin
            state <= (kind == KIND_USUM) ? F_FOLD : F_DONE;
          end else if (!have_slice) begin
            if (fred_src_valid) have_slice <= 1'b1;
          end else begin
            if (last_in_slice) have_slice <= 1'b0;
            if (kind == KIND_USUM) begin
              sp <= sp + 1'b1;
              state <= F_MERGE;
            end else if (issue) begin
              state <= F_WAIT;
              resume <= F_NEXT;
              to_stack <= 1'b0;
              wait_cnt <= LATENCY[2:0] - 3'd1;
            end
          end
        end

        F_MERGE, F_FOLD: begin
          if (!two_nodes || (state == F_MERGE && !same_level)) begin
            state <= (state == F_MERGE) ? F_NEXT : F_FINAL;
          end else if (issue) begin
            resume <= state;
            state <= F_WAIT;
            to_stack <= 1'b1;
            wait_cnt <= LATENCY[2:0] - 3'd1;
          end else begin
            sp <= sp_m1;
          end
        end

        F_FINAL: begin
          if (issue) begin
            state <= F_WAIT;
            resume <= F_DONE;
            to_stack <= 1'b0;
            wait_cnt <= LATENCY[2:0] - 3'd1;
          end else begin
            state <= F_DONE;
          end
        end

        F_WAIT: begin
          if (wait_cnt == 3'd0) begin
            state <= resume;
            fred_flags <= fred_flags | slot_flags;
            if (to_stack) sp <= sp_m1;
          end else begin
            wait_cnt <= wait_cnt - 3'd1;
          end
        end

        F_DONE: begin
          if (fred_start) begin
            state <= F_NEXT;
            have_slice <= 1'b0;
            sp <= {SP_W{1'b0}};
            fred_flags <= 5'd0;
          end
        end

        default: state <= F_IDLE;
      endcase
    end
  end

  // Data path registers
  always @(posedge clk) begin
    if (fred_start && (state == F_IDLE || state == F_DONE)) begin
      kind <= fred_kind;
      widen <= fred_widen;
      sew <= fred_sew;
      rm <= fred_rm;
      vl <= fred_vl;
      vm <= fred_vm;
      acc <= fred_init;
      index <= 10'd0;
      elem <= 5'd0;
    end

    if (fred_src_pop) begin
      slice_data <= fred_src_data;
      slice_mask <= fred_src_mask;
    end

    // Leaf push and element step
    if (state == F_NEXT && index != vl && have_slice) begin
      index <= index + 10'd1;
      elem  <= last_in_slice ? 5'd0 : elem + 5'd1;
      if (kind == KIND_USUM) begin
        stk_val[sp] <= elem_val;
        stk_level[sp] <= {LEVEL_W{1'b0}};
        stk_full[sp] <= elem_act;
        stk_narrow[sp] <= widen;
      end
    end

    // Pair without an addition
    if ((state == F_MERGE || state == F_FOLD) && two_nodes && !issue &&
        (state == F_FOLD || same_level)) begin
      stk_val[sp_m2] <= pass_val;
      stk_full[sp_m2] <= top_full | low_full;
      stk_narrow[sp_m2] <= pass_narrow;
      stk_level[sp_m2] <= stk_level[sp_m2] + 1'b1;
    end

    // Result of the slot
    if (state == F_WAIT && wait_cnt == 3'd0) begin
      if (to_stack) begin
        stk_val[sp_m2] <= slot_value;
        stk_full[sp_m2] <= 1'b1;
        stk_narrow[sp_m2] <= 1'b0;
        stk_level[sp_m2] <= stk_level[sp_m2] + 1'b1;
      end else begin
        acc <= slot_value;
      end
    end
  end

endmodule
