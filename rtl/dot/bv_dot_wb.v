// Result assembly and elastic write buffer of bv_dot
//
// Step information travels beside the trees. Results of one destination slice
// are merged into an assembly register and pushed into the write buffer with the
// step that ends the slice, so each slice is written once. A step that ends a
// slice reserves its buffer place at issue, so the trees never stall.
module bv_dot_wb (
    clk,
    rst_n,
    step_valid,
    step_tag,
    step_slice,
    step_pos,
    step_act,
    step_write,
    step_last,
    wb_room,
    tree_res_s6,
    tree_flags_s6,
    dot_wrp_tag,
    seq_wrp_ok,
    dot_wr_valid,
    dot_wr_slice,
    dot_wr_tag,
    dot_wr_data,
    dot_wr_be,
    vrf_wr_grant,
    dot_wrb_valid,
    dot_wrb_tag,
    dot_wrb_slices,
    dot_cmp_valid,
    dot_cmp_tag,
    dot_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RES_BYTES = DOT_ELEM_W / 8;
  localparam integer POS_W = 3;

  input wire clk;
  input wire rst_n;

  // Issued step
  input wire step_valid;
  input wire [BV_TAG_W-1:0] step_tag;
  input wire [BV_SLICE_IDX_W-1:0] step_slice;
  input wire [POS_W-1:0] step_pos;
  input wire [DOT_TREES-1:0] step_act;
  input wire step_write;
  input wire step_last;
  output wire wb_room;

  // Tree results
  input wire [DOT_TREES*DOT_ELEM_W-1:0] tree_res_s6;
  input wire [DOT_TREES*BV_FFLAGS_W-1:0] tree_flags_s6;

  // Register file write
  output wire [BV_TAG_W-1:0] dot_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;
  output wire dot_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] dot_wr_slice;
  output wire [BV_TAG_W-1:0] dot_wr_tag;
  output wire [BV_SLICE_W-1:0] dot_wr_data;
  output wire [BV_SLICE_BYTES-1:0] dot_wr_be;
  input wire vrf_wr_grant;

  // Write broadcast and completion
  output wire dot_wrb_valid;
  output wire [BV_TAG_W-1:0] dot_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] dot_wrb_slices;
  output wire dot_cmp_valid;
  output wire [BV_TAG_W-1:0] dot_cmp_tag;
  output wire [BV_FFLAGS_W-1:0] dot_cmp_fflags;

  localparam integer NSTAGE = 7;
  localparam integer WBUF_DEPTH = 8;

  integer i;
  integer j;

  // Step information beside the trees
  localparam integer M_LAST_BIT = 0;
  localparam integer M_WRITE_BIT = M_LAST_BIT + 1;
  localparam integer M_ACT_LSB = M_WRITE_BIT + 1;
  localparam integer M_POS_LSB = M_ACT_LSB + DOT_TREES;
  localparam integer M_SLICE_LSB = M_POS_LSB + POS_W;
  localparam integer M_TAG_LSB = M_SLICE_LSB + BV_SLICE_IDX_W;
  localparam integer M_VALID_BIT = M_TAG_LSB + BV_TAG_W;
  localparam integer META_W = M_VALID_BIT + 1;

  reg [META_W-1:0] meta[0:NSTAGE-1];
  wire [META_W-1:0] meta_in = {
    step_valid, step_tag, step_slice, step_pos, step_act, step_write, step_last
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NSTAGE; i = i + 1) begin
        meta[i] <= {META_W{1'b0}};
      end
    end else begin
      meta[0] <= meta_in;
      for (i = 1; i < NSTAGE; i = i + 1) begin
        meta[i] <= meta[i-1];
      end
    end
  end

  wire [META_W-1:0] m6 = meta[NSTAGE-1];
  wire m_valid = m6[M_VALID_BIT];
  wire [BV_TAG_W-1:0] m_tag = m6[M_TAG_LSB+:BV_TAG_W];
  wire [BV_SLICE_IDX_W-1:0] m_slice = m6[M_SLICE_LSB+:BV_SLICE_IDX_W];
  wire [POS_W-1:0] m_pos = m6[M_POS_LSB+:POS_W];
  wire [DOT_TREES-1:0] m_act = m6[M_ACT_LSB+:DOT_TREES];
  wire m_write = m6[M_WRITE_BIT];
  wire m_last = m6[M_LAST_BIT];

  // Destination slice assembly
  reg [BV_SLICE_W-1:0] asm_data;
  reg [BV_SLICE_BYTES-1:0] asm_be;
  reg [BV_FFLAGS_W-1:0] flag_acc;
  reg [BV_SLICE_W-1:0] out_data;
  reg [BV_SLICE_BYTES-1:0] out_be;
  reg [BV_FFLAGS_W-1:0] step_flags;
  reg [POS_W-1:0] elem_pos;

  always @(*) begin
    out_data = asm_data;
    out_be = asm_be;
    step_flags = {BV_FFLAGS_W{1'b0}};
    for (j = 0; j < DOT_TREES; j = j + 1) begin
      elem_pos = m_pos + j[POS_W-1:0];
      if (m_act[j]) begin
        out_data[elem_pos*DOT_ELEM_W+:DOT_ELEM_W] = tree_res_s6[j*DOT_ELEM_W+:DOT_ELEM_W];
        out_be[elem_pos*RES_BYTES+:RES_BYTES] = {RES_BYTES{1'b1}};
        step_flags = step_flags | tree_flags_s6[j*BV_FFLAGS_W+:BV_FFLAGS_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_be   <= {BV_SLICE_BYTES{1'b0}};
      flag_acc <= {BV_FFLAGS_W{1'b0}};
    end else if (m_valid) begin
      asm_be   <= m_write ? {BV_SLICE_BYTES{1'b0}} : out_be;
      flag_acc <= m_last ? {BV_FFLAGS_W{1'b0}} : (flag_acc | step_flags);
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      asm_data <= out_data;
    end
  end

  // Elastic write buffer, broadcasts and completion
  bv_wr_buf #(
      .DEPTH (WBUF_DEPTH),
      .STAT_W(BV_FFLAGS_W)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wb_reserve(step_valid & step_write),
      .wb_room(wb_room),
      .wb_push(m_valid & m_write),
      .wb_push_slice(m_slice),
      .wb_push_tag(m_tag),
      .wb_push_data(out_data),
      .wb_push_be(out_be),
      .wb_push_last(m_last),
      .wb_push_stat(flag_acc | step_flags),
      .wb_push_nowr(1'b0),
      .wrp_tag(dot_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .wr_valid(dot_wr_valid),
      .wr_slice(dot_wr_slice),
      .wr_tag(dot_wr_tag),
      .wr_data(dot_wr_data),
      .wr_be(dot_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(dot_wrb_valid),
      .wrb_tag(dot_wrb_tag),
      .wrb_slices(dot_wrb_slices),
      .cmp_valid(dot_cmp_valid),
      .cmp_tag(dot_cmp_tag),
      .cmp_stat(dot_cmp_fflags)
  );

endmodule
