// Register-group checks and slice sets of one decoded instruction
//
// Each operand is a range of absolute slices: the register number doubled, plus the
// first and last slice that hold its elements between vstart and vl. The same operand
// descriptors give the alignment, segment-span and overlap verdicts of RVV 1.0.
module bv_disp_group (
    grp_vd,
    grp_vs1,
    grp_vs2,
    grp_vstart,
    cfg_vl_m1,
    dec_vs1_en,
    dec_vs2_en,
    dec_vd_rd,
    dec_vd_wr,
    dec_masked,
    dec_vd_kind,
    dec_vs1_kind,
    dec_vs2_kind,
    dec_vd_u,
    dec_vs1_u,
    dec_vs2_u,
    dec_vd_emul,
    dec_vs1_emul,
    dec_vs2_emul,
    dec_vd_ewb,
    dec_vs1_ewb,
    dec_vs2_ewb,
    dec_vd_fields,
    dec_ovl_none1,
    dec_ovl_none2,
    dec_v0_check,
    grp_bad,
    grp_rdset,
    grp_wrset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_disp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_VREG_IDX_W-1:0] grp_vd;
  input wire [BV_VREG_IDX_W-1:0] grp_vs1;
  input wire [BV_VREG_IDX_W-1:0] grp_vs2;
  input wire [BV_VSTART_W-1:0] grp_vstart;
  input wire [BV_VL_W-1:0] cfg_vl_m1;
  input wire dec_vs1_en;
  input wire dec_vs2_en;
  input wire dec_vd_rd;
  input wire dec_vd_wr;
  input wire dec_masked;
  input wire [BV_RANGE_W-1:0] dec_vd_kind;
  input wire [BV_RANGE_W-1:0] dec_vs1_kind;
  input wire [BV_RANGE_W-1:0] dec_vs2_kind;
  input wire [BV_DESC_U_W-1:0] dec_vd_u;
  input wire [BV_DESC_U_W-1:0] dec_vs1_u;
  input wire [BV_DESC_U_W-1:0] dec_vs2_u;
  input signed [BV_DESC_EMUL_W-1:0] dec_vd_emul;
  input signed [BV_DESC_EMUL_W-1:0] dec_vs1_emul;
  input signed [BV_DESC_EMUL_W-1:0] dec_vs2_emul;
  input wire [BV_DESC_EWB_W-1:0] dec_vd_ewb;
  input wire [BV_DESC_EWB_W-1:0] dec_vs1_ewb;
  input wire [BV_DESC_EWB_W-1:0] dec_vs2_ewb;
  input wire [BV_DESC_FIELDS_W-1:0] dec_vd_fields;
  input wire dec_ovl_none1;
  input wire dec_ovl_none2;
  input wire dec_v0_check;
  output wire grp_bad;
  output wire [BV_NUM_SLICES-1:0] grp_rdset;
  output wire [BV_NUM_SLICES-1:0] grp_wrset;

  // Slice of element or mask bit INDEX, relative to the group. The functions serve every
  // element width, so no width uses all index bits.
  localparam [BV_DESC_U_W-1:0] U_SLICE = BV_DISP_SLICE_BYTES_LOG2[BV_DESC_U_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  function [BV_DISP_OFF_W-1:0] slice_of;
    input [BV_DESC_U_W-1:0] u;
    input [BV_ELEM_IDX_W-1:0] index;
    reg [BV_ELEM_IDX_W-1:0] shifted;
    begin
      if (u >= BV_DISP_U_MASK) shifted = index >> BV_DISP_SLICE_BITS_LOG2;
      else shifted = index >> (U_SLICE - u);
      slice_of = shifted[BV_DISP_OFF_W-1:0];
    end
  endfunction

  // First slice of element vstart
  function [BV_DISP_OFF_W-1:0] first_off;
    input [BV_DESC_U_W-1:0] u;
    input [BV_VSTART_W-1:0] vstart;
    begin
      first_off = slice_of(u, vstart);
    end
  endfunction

  // Last slice of element vl-1; vl = 0 never issues, so its wrapped value is unused
  function [BV_DISP_OFF_W-1:0] last_off;
    input [BV_DESC_U_W-1:0] u;
    input [BV_VL_W-1:0] vl_m1;
    begin
      last_off = slice_of(u, vl_m1[BV_ELEM_IDX_W-1:0]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // log2 of the registers in a group, 0 for a fractional group
  function [BV_DISP_OFF_W-2:0] group_log2;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    begin
      if (emul > 0 && emul <= BV_DISP_EMUL_MAX) group_log2 = emul[BV_DISP_OFF_W-2:0];
      else group_log2 = {(BV_DISP_OFF_W - 1) {1'b0}};
    end
  endfunction

  // Last slice of the whole group. A fractional group holds VLEN x EMUL bits, at least
  // one slice.
  localparam [BV_DISP_OFF_W:0] REG_SLICES = BV_SLICES_PER_REG[BV_DISP_OFF_W:0];
  localparam [BV_DISP_OFF_W:0] ONE_SLICE = 1;

  function [BV_DISP_OFF_W-1:0] group_end;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    reg [BV_DISP_OFF_W:0] slices;
    begin
      if (emul < BV_DISP_EMUL_MIN || emul > BV_DISP_EMUL_MAX) slices = ONE_SLICE;
      else if (emul < 0) slices = REG_SLICES >> (-emul);
      else slices = REG_SLICES << emul;
      if (slices == {(BV_DISP_OFF_W + 1) {1'b0}}) slices = ONE_SLICE;
      group_end = slices[BV_DISP_OFF_W-1:0] - 1'b1;
    end
  endfunction

  // First and last slice of one field group, relative to its first register
  localparam [BV_DISP_OFF_W-1:0] OFF_ZERO = {BV_DISP_OFF_W{1'b0}};
  localparam [BV_DISP_OFF_W-1:0] OFF_ONE = 1;
  localparam [BV_DISP_OFF_W-1:0] OFF_REG_LAST = BV_SLICES_PER_REG[BV_DISP_OFF_W-1:0] - 1'b1;

  function [BV_DISP_OFFS_W-1:0] slice_offsets;
    input [BV_RANGE_W-1:0] kind;
    input [BV_DESC_U_W-1:0] u;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    input [BV_VSTART_W-1:0] vstart;
    input [BV_VL_W-1:0] vl_m1;
    begin
      case (kind)
        BV_RANGE_GROUP: slice_offsets = {first_off(u, vstart), last_off(u, vl_m1)};
        BV_RANGE_PREFIX: slice_offsets = {OFF_ZERO, last_off(u, vl_m1)};
        BV_RANGE_ALL: slice_offsets = {OFF_ZERO, group_end(emul)};
        BV_RANGE_WHOLE: slice_offsets = {first_off(u, vstart), group_end(emul)};
        BV_RANGE_MASK:
        slice_offsets = {first_off(BV_DISP_U_MASK, vstart), last_off(BV_DISP_U_MASK, vl_m1)};
        BV_RANGE_MASKLS:
        slice_offsets = {first_off(BV_DISP_U_8, vstart), last_off(BV_DISP_U_MASK, vl_m1)};
        BV_RANGE_REG: slice_offsets = {OFF_ZERO, OFF_REG_LAST};
        default: slice_offsets = {BV_DISP_OFFS_W{1'b0}};
      endcase
    end
  endfunction

  // Slices of every field group. The groups of a segment access repeat every
  // 2^field_log2 slices, and each holds its slices first to last.
  function [BV_NUM_SLICES-1:0] field_set;
    input [BV_VREG_IDX_W-1:0] reg_num;
    input [BV_DISP_OFFS_W-1:0] offsets;
    input [BV_DISP_OFF_W-2:0] field_log2;
    input [BV_DESC_FIELDS_W-1:0] fields;
    integer a;
    reg [BV_SLICE_IDX_W:0] rel;
    reg [BV_DISP_OFF_W-1:0] inner;
    reg [BV_SLICE_IDX_W:0] index;
    begin
      for (a = 0; a < BV_NUM_SLICES; a = a + 1) begin
        rel = a[BV_SLICE_IDX_W:0]
            - ({{(BV_SLICE_IDX_W + 1 - BV_VREG_IDX_W) {1'b0}}, reg_num} << BV_DISP_REG_SLICES_LOG2);
        inner = rel[BV_DISP_OFF_W-1:0] & ((OFF_ONE << field_log2) - OFF_ONE);
        index = rel >> field_log2;
        field_set[a] = !rel[BV_SLICE_IDX_W]
            && (index < {{(BV_SLICE_IDX_W + 1 - BV_DESC_FIELDS_W) {1'b0}}, fields})
            && (inner >= offsets[BV_DISP_OFFS_W-1:BV_DISP_OFF_W])
            && (inner <= offsets[BV_DISP_OFF_W-1:0]);
      end
    end
  endfunction

  localparam [BV_DISP_REGS_W-1:0] REGS_ONE = 1;

  function [BV_DISP_REGS_W-1:0] group_regs;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    begin
      group_regs = REGS_ONE << group_log2(emul);
    end
  endfunction

  // Register group counts and the segment span of vd
  wire [BV_DISP_REGS_W-1:0] vd_regs = group_regs(dec_vd_emul);
  wire [BV_DISP_REGS_W-1:0] vs1_regs = group_regs(dec_vs1_emul);
  wire [BV_DISP_REGS_W-1:0] vs2_regs = group_regs(dec_vs2_emul);
  wire [BV_DISP_SPAN_W-1:0] vd_span = {{(BV_DISP_SPAN_W - BV_DESC_FIELDS_W) {1'b0}}, dec_vd_fields}
      * {{(BV_DISP_SPAN_W - BV_DISP_REGS_W) {1'b0}}, vd_regs};

  // EMUL range and alignment
  function group_fail;
    input [BV_DISP_REGS_W-1:0] reg_num;
    input [BV_RANGE_W-1:0] kind;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    input [BV_DISP_REGS_W-1:0] nregs;
    begin
      group_fail = 1'b0;
      if (kind <= BV_RANGE_WHOLE) begin
        if (emul < BV_DISP_EMUL_MIN || emul > BV_DISP_EMUL_MAX) group_fail = 1'b1;
        if ((reg_num & (nregs - REGS_ONE)) != {BV_DISP_REGS_W{1'b0}}) group_fail = 1'b1;
      end
    end
  endfunction

  function [BV_DISP_SPAN_W-1:0] span_of;
    input [BV_VREG_IDX_W-1:0] reg_num;
    begin
      span_of = {{(BV_DISP_SPAN_W - BV_VREG_IDX_W) {1'b0}}, reg_num};
    end
  endfunction

  // Two register groups share a register
  function regs_meet;
    input [BV_VREG_IDX_W-1:0] first_a;
    input [BV_DISP_SPAN_W-1:0] count_a;
    input [BV_VREG_IDX_W-1:0] first_b;
    input [BV_DISP_SPAN_W-1:0] count_b;
    begin
      regs_meet = (span_of(first_a) < span_of(first_b) + count_b) &&
          (span_of(first_b) < span_of(first_a) + count_a);
    end
  endfunction

  // Overlap of vd with one source under the RVV 1.0 rules
  function overlap_fail;
    input [BV_VREG_IDX_W-1:0] dst;
    input [BV_DISP_SPAN_W-1:0] dst_regs;
    input [BV_DESC_EWB_W-1:0] dst_ewb;
    input [BV_VREG_IDX_W-1:0] src;
    input [BV_DISP_REGS_W-1:0] src_regs;
    input [BV_DESC_EWB_W-1:0] src_ewb;
    input signed [BV_DESC_EMUL_W-1:0] src_emul;
    input none;
    reg [BV_DISP_SPAN_W-1:0] src_count;
    begin
      src_count = {{(BV_DISP_SPAN_W - BV_DISP_REGS_W) {1'b0}}, src_regs};
      if (!regs_meet(dst, dst_regs, src, src_count)) overlap_fail = 1'b0;
      else if (none) overlap_fail = 1'b1;
      else if (dst_ewb == src_ewb) overlap_fail = 1'b0;
      else if (dst_ewb < src_ewb) overlap_fail = (dst != src);
      else overlap_fail = (src_emul < 0) || (span_of(src) + src_count != span_of(dst) + dst_regs);
    end
  endfunction

  wire vd_used = dec_vd_rd || dec_vd_wr;
  wire vd_dest = dec_vd_wr && (dec_vd_kind != BV_RANGE_ELEM0);
  wire vs1_grp = dec_vs1_en && (dec_vs1_kind != BV_RANGE_ELEM0);
  wire vs2_grp = dec_vs2_en && (dec_vs2_kind != BV_RANGE_ELEM0);

  wire fail_align = (vd_used && group_fail(
      grp_vd[BV_DISP_REGS_W-1:0], dec_vd_kind, dec_vd_emul, vd_regs
  )) || (dec_vs1_en && group_fail(
      grp_vs1[BV_DISP_REGS_W-1:0], dec_vs1_kind, dec_vs1_emul, vs1_regs
  )) || (dec_vs2_en && group_fail(
      grp_vs2[BV_DISP_REGS_W-1:0], dec_vs2_kind, dec_vs2_emul, vs2_regs
  ));
  wire fail_span = vd_used && ((vd_span > BV_DISP_GROUP_MAX[BV_DISP_SPAN_W-1:0]) || (span_of(
      grp_vd
  ) + vd_span > BV_NUM_VREGS[BV_DISP_SPAN_W-1:0]));
  wire fail_overlap = vd_dest && ((vs1_grp && overlap_fail(
      grp_vd, vd_span, dec_vd_ewb, grp_vs1, vs1_regs, dec_vs1_ewb, dec_vs1_emul, dec_ovl_none1
  )) || (vs2_grp && overlap_fail(
      grp_vd, vd_span, dec_vd_ewb, grp_vs2, vs2_regs, dec_vs2_ewb, dec_vs2_emul, dec_ovl_none2
  )));
  wire fail_v0 = dec_v0_check && (grp_vd == {BV_VREG_IDX_W{1'b0}});

  // v0 read as data beside the mask, which RVV 1.0 reserves. Groups are aligned, so a
  // group holds v0 only when it starts there.
  wire fail_v0_src = dec_masked && (
      (dec_vs1_en && grp_vs1 == {BV_VREG_IDX_W{1'b0}} && dec_vs1_ewb != BV_DISP_EWB_MASK)
      || (dec_vs2_en && grp_vs2 == {BV_VREG_IDX_W{1'b0}} && dec_vs2_ewb != BV_DISP_EWB_MASK)
      || (dec_vd_rd && grp_vd == {BV_VREG_IDX_W{1'b0}} && dec_vd_ewb != BV_DISP_EWB_MASK));

  // One register read at two element widths, which RVV 1.0 reserves, also when it lies
  // at different places in two source groups. A mask source counts as EEW 1, and vd
  // counts where it is read as data (multiply-adds and store data), not where a mask
  // destination is merged.
  wire [BV_DISP_SPAN_W-1:0] vs1_count = {{(BV_DISP_SPAN_W - BV_DISP_REGS_W) {1'b0}}, vs1_regs};
  wire [BV_DISP_SPAN_W-1:0] vs2_count = {{(BV_DISP_SPAN_W - BV_DISP_REGS_W) {1'b0}}, vs2_regs};
  wire vd_src = dec_vd_rd && (dec_vd_kind != BV_RANGE_MASK);

  wire eew_vs1_vs2 = dec_vs1_en && dec_vs2_en && (dec_vs1_ewb != dec_vs2_ewb) && regs_meet(
      grp_vs1, vs1_count, grp_vs2, vs2_count
  );
  wire eew_vd_vs1 = vd_src && dec_vs1_en && (dec_vd_ewb != dec_vs1_ewb) && regs_meet(
      grp_vd, vd_span, grp_vs1, vs1_count
  );
  wire eew_vd_vs2 = vd_src && dec_vs2_en && (dec_vd_ewb != dec_vs2_ewb) && regs_meet(
      grp_vd, vd_span, grp_vs2, vs2_count
  );
  wire fail_src_eew = eew_vs1_vs2 || eew_vd_vs1 || eew_vd_vs2;

  assign grp_bad = fail_align || fail_span || fail_overlap || fail_v0 || fail_v0_src
      || fail_src_eew;

  // Slice sets
  function [BV_DISP_OFF_W-2:0] field_log2;
    input signed [BV_DESC_EMUL_W-1:0] emul;
    begin
      field_log2 = group_log2(emul) + BV_DISP_REG_SLICES_LOG2[BV_DISP_OFF_W-2:0];
    end
  endfunction

  localparam [BV_DESC_FIELDS_W-1:0] ONE_FIELD = 1;
  localparam signed [BV_DESC_EMUL_W-1:0] EMUL_ONE = 0;

  wire [BV_NUM_SLICES-1:0] set_vd = field_set(
      grp_vd,
      slice_offsets(
          dec_vd_kind, dec_vd_u, dec_vd_emul, grp_vstart, cfg_vl_m1
      ),
      field_log2(
          dec_vd_emul
      ),
      dec_vd_fields
  );
  wire [BV_NUM_SLICES-1:0] set_vs1 = field_set(
      grp_vs1,
      slice_offsets(
          dec_vs1_kind, dec_vs1_u, dec_vs1_emul, grp_vstart, cfg_vl_m1
      ),
      field_log2(
          dec_vs1_emul
      ),
      ONE_FIELD
  );
  wire [BV_NUM_SLICES-1:0] set_vs2 = field_set(
      grp_vs2,
      slice_offsets(
          dec_vs2_kind, dec_vs2_u, dec_vs2_emul, grp_vstart, cfg_vl_m1
      ),
      field_log2(
          dec_vs2_emul
      ),
      ONE_FIELD
  );
  wire [BV_NUM_SLICES-1:0] set_v0 = field_set(
      {BV_VREG_IDX_W{1'b0}},
      slice_offsets(
          BV_RANGE_MASK, BV_DISP_U_MASK, EMUL_ONE, grp_vstart, cfg_vl_m1
      ),
      field_log2(
          EMUL_ONE
      ),
      ONE_FIELD
  );

  assign grp_rdset = ({BV_NUM_SLICES{dec_vs1_en}} & set_vs1) | ({BV_NUM_SLICES{dec_vs2_en}} & set_vs2)
      | ({BV_NUM_SLICES{dec_vd_rd}} & set_vd) | ({BV_NUM_SLICES{dec_masked}} & set_v0);
  assign grp_wrset = {BV_NUM_SLICES{dec_vd_wr}} & set_vd;

endmodule
