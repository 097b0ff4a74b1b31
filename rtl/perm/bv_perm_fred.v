// FP reductions: an adder tree for the unordered sums, a compare-select tree for
// vfredmin and vfredmax, and one adder looped on itself for the ordered sums
//
// The unordered forms take one vs2 slice a cycle through the fixed pairwise tree, with
// cross-slice adders pairing the slice nodes. Every node carries the flags raised below
// it, so one reduction can follow another without a gap.
module bv_perm_fred #(
    parameter integer META_W = 1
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
    fred_init_valid,
    fred_meta,
    fred_ready,
    fred_busy,
    fred_in_done,
    fred_in_last,
    fred_src_valid,
    fred_src_data,
    fred_src_mask,
    fred_src_pop,
    fred_res_valid,
    fred_res_meta,
    fred_result,
    fred_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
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
  input wire fred_init_valid;
  input wire [META_W-1:0] fred_meta;
  output wire fred_ready;
  output wire fred_busy;
  output wire fred_in_done;
  output wire fred_in_last;

  // vs2 slices with their mask bits
  input wire fred_src_valid;
  input wire [BV_SLICE_W-1:0] fred_src_data;
  input wire [BV_MASK_BITS_W-1:0] fred_src_mask;
  output wire fred_src_pop;

  // Result
  output reg fred_res_valid;
  output wire [META_W-1:0] fred_res_meta;
  output reg [63:0] fred_result;
  output reg [BV_FFLAGS_W-1:0] fred_flags;

  localparam integer DW = (BV_HAS_FP64 != 0) ? 64 : 32;
  localparam integer LEVELS = (BV_HAS_FP16 != 0) ? 4 : 3;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES;
  localparam integer CROSS = 3;
  localparam integer FL_W = BV_FFLAGS_W;
  localparam integer NTAG_W = 2 + FL_W;
  localparam integer INIT_DEPTH = 4;
  localparam integer INIT_PTR_W = 2;

  localparam [1:0] KIND_OSUM = 2'd0;
  localparam [1:0] KIND_USUM = 2'd1;

  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_RUN = 2'd1;
  localparam [1:0] F_DONE = 2'd2;

  localparam [1:0] TAG_ORD = 2'd0;
  localparam [1:0] TAG_PAIR = 2'd1;
  localparam [1:0] TAG_FINAL = 2'd2;

  reg [1:0] state;
  reg [1:0] kind;
  reg widen;
  reg [1:0] sew;
  reg [2:0] rm;
  reg [9:0] vl;
  reg vm;
  reg [DW-1:0] acc;
  reg [BV_FFLAGS_W-1:0] ord_flags;

  reg [1:0] dst_fmt;
  wire tree_kind = (kind != KIND_OSUM);
  wire usum = (kind == KIND_USUM);
  wire is_max = kind[0];
  wire start = fred_start;

  // Value at the destination width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [DW-1:0] fit;
    input [63:0] x;
    input [1:0] fmt;
    begin
      case (fmt)
        BV_SEW_16: fit = {{(DW - 16) {1'b0}}, x[15:0]};
        BV_SEW_32: fit = {{(DW - 32) {1'b0}}, x[31:0]};
        default:   fit = x[DW-1:0];
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slice intake of the tree forms
  wire [2:0] elem_shift = 3'd5 - {1'b0, sew};
  // Only the slice bits of the last element are used
  wire [9:0] vl_m1 = vl - 10'd1;
  // A group has at most 16 slices
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] last_elem_slice = vl_m1 >> elem_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] last_slice = last_elem_slice[3:0];
  reg [3:0] slice_cnt;
  reg intake_on;
  wire tree_pop = intake_on && fred_src_valid;
  wire [9:0] slice_base = {6'd0, slice_cnt} << elem_shift;
  wire [5:0] elems = 6'd32 >> sew;

  reg lf_valid;
  reg lf_first;
  reg lf_last;
  reg [BV_SLICE_W-1:0] lf_data;
  reg [LEAVES-1:0] lf_full;
  integer j;

  always @(posedge clk) begin
    if (tree_pop) begin
      lf_data  <= fred_src_data;
      lf_first <= (slice_cnt == 4'd0);
      lf_last  <= (slice_cnt == last_slice);
      for (j = 0; j < LEAVES; j = j + 1) begin
        lf_full[j] <= (j < elems) && ((slice_base + j[9:0]) < vl) && (vm || fred_src_mask[j]);
      end
    end
  end

  // Tree nodes in heap order: node 1 is the slice root, nodes LEAVES and up the leaves
  wire [DW-1:0] node_val[1:NODES-1];
  wire node_full[1:NODES-1];
  wire node_valid[1:NODES-1];
  wire [NTAG_W-1:0] node_tag[1:NODES-1];
  wire [BV_FFLAGS_W-1:0] node_flags[1:LEAVES-1];
  // Flags raised at and below a node
  wire [FL_W-1:0] node_below[1:NODES-1];

  genvar g;
  genvar d;
  genvar k;
  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_leaf
      wire [31:0] single;
      // Without FP64 the upper half is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [63:0] double;
      /* verilator lint_on UNUSEDSIGNAL */
      if (g < 8) begin : g_s
        assign single = lf_data[32*g+:32];
      end else begin : g_ns
        assign single = 32'd0;
      end
      if (g < 4) begin : g_d
        assign double = lf_data[64*g+:64];
      end else begin : g_nd
        assign double = 64'd0;
      end
      assign node_val[LEAVES+g] = (sew == BV_SEW_16) ? {{(DW - 16) {1'b0}}, lf_data[16*g+:16]} :
          (sew == BV_SEW_32) ? {{(DW - 32) {1'b0}}, single} : double[DW-1:0];
      assign node_full[LEAVES+g] = lf_full[g];
      assign node_valid[LEAVES+g] = lf_valid & usum;
      assign node_tag[LEAVES+g] = {lf_first, lf_last, {FL_W{1'b0}}};
      assign node_below[LEAVES+g] = {FL_W{1'b0}};
    end

    // Adder k of depth d; only the low ones ever see an FP64 result
    for (d = 0; d < LEVELS; d = d + 1) begin : g_level
      for (k = 0; k < (1 << d); k = k + 1) begin : g_node
        localparam integer N = (1 << d) + k;
        localparam integer FROM_TOP = LEVELS - d;
        localparam integer D_NODES = ((8 >> FROM_TOP) > 1) ? (8 >> FROM_TOP) : 1;
        localparam integer HAS_D = ((BV_HAS_FP64 != 0) && (k < D_NODES)) ? 1 : 0;
        localparam integer AW = (HAS_D != 0) ? 64 : 32;
        wire [AW-1:0] res;
        bv_perm_fadd #(
            .HAS_D(HAS_D),
            .TAG_W(NTAG_W)
        ) u_add (
            .clk(clk),
            .rst_n(rst_n),
            .add_valid_s0(node_valid[2*N]),
            .add_a_s0(node_val[2*N][AW-1:0]),
            .add_a_full_s0(node_full[2*N]),
            .add_b_s0(node_val[2*N+1][AW-1:0]),
            .add_b_full_s0(node_full[2*N+1]),
            .add_src_fmt_s0((FROM_TOP == 1) ? sew : dst_fmt),
            .add_dst_fmt_s0(dst_fmt),
            .add_rm_s0(rm),
            .add_tag_s0({node_tag[2*N][NTAG_W-1-:2], node_below[2*N] | node_below[2*N+1]}),
            .add_valid_s5(node_valid[N]),
            .add_res_s5(res),
            .add_full_s5(node_full[N]),
            .add_flags_s5(node_flags[N]),
            .add_tag_s5(node_tag[N])
        );
        assign node_below[N] = node_tag[N][FL_W-1:0] | node_flags[N];
        if (AW < DW) begin : g_ext
          assign node_val[N] = {{(DW - AW) {1'b0}}, res};
        end else begin : g_same
          assign node_val[N] = res[DW-1:0];
        end
      end
    end
  endgenerate

  // Streams of nodes: stream 0 carries slice nodes, stream c the pairs of stream c - 1
  wire str_valid[0:CROSS];
  wire [DW-1:0] str_val[0:CROSS];
  wire str_full[0:CROSS];
  wire str_first[0:CROSS];
  wire str_last[0:CROSS];
  wire [BV_FFLAGS_W-1:0] str_flags[1:CROSS];
  wire [FL_W-1:0] str_below[0:CROSS];
  wire [CROSS:0] str_root;

  assign str_valid[0] = node_valid[1];
  assign str_val[0]   = node_val[1];
  assign str_full[0]  = node_full[1];
  assign str_first[0] = node_tag[1][NTAG_W-1];
  assign str_last[0]  = node_tag[1][NTAG_W-2];
  assign str_below[0] = node_below[1];

  // The only node of a stream is the root
  genvar c;
  generate
    for (c = 0; c <= CROSS; c = c + 1) begin : g_root
      assign str_root[c] = str_valid[c] & str_first[c] & str_last[c];
    end

    for (c = 1; c <= CROSS; c = c + 1) begin : g_cross
      reg hold_valid;
      reg [DW-1:0] hold_val;
      reg hold_full;
      reg [FL_W-1:0] hold_below;
      reg issued;
      wire take = str_valid[c-1] & ~str_root[c-1];
      wire pair = take & (hold_valid | str_last[c-1]);
      wire [NTAG_W-1:0] res_tag;

      // A stream ends with a pair that holds its last node, which leaves the holding
      // register empty and the next stream's first pair to come
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_valid <= 1'b0;
          issued <= 1'b0;
        end else if (take) begin
          hold_valid <= ~pair;
          if (pair) issued <= ~str_last[c-1];
        end
      end

      always @(posedge clk) begin
        if (take && !pair) begin
          hold_val   <= str_val[c-1];
          hold_full  <= str_full[c-1];
          hold_below <= str_below[c-1];
        end
      end

      bv_perm_fadd #(
          .HAS_D(BV_HAS_FP64),
          .TAG_W(NTAG_W)
      ) u_add (
          .clk(clk),
          .rst_n(rst_n),
          .add_valid_s0(pair),
          .add_a_s0(hold_valid ? hold_val : str_val[c-1]),
          .add_a_full_s0(hold_valid ? hold_full : str_full[c-1]),
          .add_b_s0(str_val[c-1]),
          .add_b_full_s0(hold_valid & str_full[c-1]),
          .add_src_fmt_s0(dst_fmt),
          .add_dst_fmt_s0(dst_fmt),
          .add_rm_s0(rm),
          .add_tag_s0({
            ~issued, str_last[c-1], (hold_valid ? hold_below : {FL_W{1'b0}}) | str_below[c-1]
          }),
          .add_valid_s5(str_valid[c]),
          .add_res_s5(str_val[c]),
          .add_full_s5(str_full[c]),
          .add_flags_s5(str_flags[c]),
          .add_tag_s5(res_tag)
      );
      assign str_first[c] = res_tag[NTAG_W-1];
      assign str_last[c]  = res_tag[NTAG_W-2];
      assign str_below[c] = res_tag[FL_W-1:0] | str_flags[c];
    end
  endgenerate

  // Start values and caller fields of the reductions in flight, oldest first. A tree
  // sum takes its start value when its root is issued, vfredmin and vfredmax when
  // their last slice is folded, the others at their result.
  reg [DW-1:0] init_q[0:INIT_DEPTH-1];
  reg [META_W-1:0] meta_q[0:INIT_DEPTH-1];
  reg [INIT_PTR_W-1:0] init_rd;
  reg [INIT_PTR_W-1:0] init_wr;
  reg [INIT_PTR_W-1:0] meta_rd;
  reg [INIT_PTR_W:0] inflight;
  wire [DW-1:0] init_head = init_q[init_rd];
  wire init_pop;

  always @(posedge clk) begin
    if (fred_init_valid) begin
      init_q[init_wr] <= fit(fred_init, fred_sew + {1'b0, fred_widen});
      meta_q[init_wr] <= fred_meta;
    end
  end

  assign fred_res_meta = meta_q[meta_rd];
  assign fred_ready = (inflight < INIT_DEPTH[INIT_PTR_W:0]);
  assign fred_busy = (inflight != {(INIT_PTR_W + 1) {1'b0}});

  // Shared adder: the fourth pairing, vs1[0] + root, and the ordered sums
  reg last_hold_valid;
  reg [DW-1:0] last_hold_val;
  reg last_hold_full;
  reg [FL_W-1:0] last_hold_below;
  reg root_valid;
  reg [DW-1:0] root_val;
  reg root_full;
  reg [FL_W-1:0] root_below;
  reg ord_busy;
  reg ord_next_valid;
  reg [DW-1:0] ord_next;

  wire last_take = str_valid[CROSS] & ~str_root[CROSS];
  wire last_pair = last_take & (last_hold_valid | str_last[CROSS]);

  wire fin_valid;
  wire [DW-1:0] fin_res;
  wire fin_full;
  wire [BV_FFLAGS_W-1:0] fin_flags;
  wire [NTAG_W-1:0] fin_tag;
  wire [1:0] fin_kind = fin_tag[NTAG_W-1-:2];
  wire ord_back = fin_valid && (fin_kind == TAG_ORD);
  wire [DW-1:0] acc_now = ord_back ? fin_res : acc;
  wire ord_issue = (state == F_RUN) && (kind == KIND_OSUM) && ord_next_valid && (!ord_busy || ord_back);
  // The root waits while the adder is busy with a pairing
  wire final_issue = root_valid && !ord_issue && !last_pair;

  reg fin_go;
  reg [DW-1:0] fin_a;
  reg fin_a_full;
  reg [DW-1:0] fin_b;
  reg fin_b_full;
  reg [NTAG_W-1:0] fin_issue_tag;
  always @(*) begin
    fin_go = 1'b0;
    fin_a = acc_now;
    fin_a_full = 1'b1;
    fin_b = ord_next;
    fin_b_full = 1'b1;
    fin_issue_tag = {TAG_ORD, {FL_W{1'b0}}};
    if (ord_issue) begin
      fin_go = 1'b1;
    end else if (last_pair) begin
      fin_go = 1'b1;
      fin_a = last_hold_valid ? last_hold_val : str_val[CROSS];
      fin_a_full = last_hold_valid ? last_hold_full : str_full[CROSS];
      fin_b = str_val[CROSS];
      fin_b_full = last_hold_valid & str_full[CROSS];
      fin_issue_tag = {
        TAG_PAIR, (last_hold_valid ? last_hold_below : {FL_W{1'b0}}) | str_below[CROSS]
      };
    end else if (final_issue && root_full) begin
      fin_go = 1'b1;
      fin_a = init_head;
      fin_b = root_val;
      fin_issue_tag = {TAG_FINAL, root_below};
    end
  end

  bv_perm_fadd #(
      .HAS_D(BV_HAS_FP64),
      .TAG_W(NTAG_W)
  ) u_fin (
      .clk(clk),
      .rst_n(rst_n),
      .add_valid_s0(fin_go),
      .add_a_s0(fin_a),
      .add_a_full_s0(fin_a_full),
      .add_b_s0(fin_b),
      .add_b_full_s0(fin_b_full),
      .add_src_fmt_s0(dst_fmt),
      .add_dst_fmt_s0(dst_fmt),
      .add_rm_s0(rm),
      .add_tag_s0(fin_issue_tag),
      .add_valid_s5(fin_valid),
      .add_res_s5(fin_res),
      .add_full_s5(fin_full),
      .add_flags_s5(fin_flags),
      .add_tag_s5(fin_tag)
  );

  // An empty root gives vs1[0] unchanged. It goes down a delay line as long as the
  // adder, so the results leave in the order of their roots.
  localparam integer FIN_STAGES = 5;
  reg [FIN_STAGES-1:0] empty_valid;
  reg [DW-1:0] empty_val[0:FIN_STAGES-1];
  reg [FL_W-1:0] empty_below[0:FIN_STAGES-1];
  wire empty_issue = final_issue && !root_full;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) empty_valid <= {FIN_STAGES{1'b0}};
    else empty_valid <= {empty_valid[FIN_STAGES-2:0], empty_issue};
  end

  always @(posedge clk) begin
    empty_val[0]   <= init_head;
    empty_below[0] <= root_below;
    for (e = 1; e < FIN_STAGES; e = e + 1) begin
      empty_val[e]   <= empty_val[e-1];
      empty_below[e] <= empty_below[e-1];
    end
  end

  // Root of the tree, from whichever stream holds it alone
  reg root_hit;
  reg [DW-1:0] root_hit_val;
  reg root_hit_full;
  reg [FL_W-1:0] root_hit_below;
  integer s;
  always @(*) begin
    root_hit = fin_valid && (fin_kind == TAG_PAIR);
    root_hit_val = fin_res;
    root_hit_full = fin_full;
    root_hit_below = fin_tag[FL_W-1:0] | fin_flags;
    for (s = 0; s <= CROSS; s = s + 1) begin
      if (str_root[s]) begin
        root_hit = 1'b1;
        root_hit_val = str_val[s];
        root_hit_full = str_full[s];
        root_hit_below = str_below[s];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Compare-select for vfredmin and vfredmax: NV for a signaling NaN, a NaN loses to
  // a number, two NaNs give the canonical NaN and -0 is below +0
  function automatic [DW:0] select;
    input [DW-1:0] a;
    input a_full;
    input [DW-1:0] b;
    input b_full;
    input [1:0] fmt;
    input want_max;
    reg a_sign;
    reg b_sign;
    reg [62:0] a_mag;
    reg [62:0] b_mag;
    reg a_nan;
    reg b_nan;
    reg a_snan;
    reg b_snan;
    reg [63:0] qnan;
    reg [63:0] wa;
    reg [63:0] wb;
    reg a_below;
    begin
      wa = {{(64 - DW) {1'b0}}, a};
      wb = {{(64 - DW) {1'b0}}, b};
      case (fmt)
        BV_SEW_16: begin
          a_sign = wa[15];
          b_sign = wb[15];
          a_mag  = {48'd0, wa[14:0]};
          b_mag  = {48'd0, wb[14:0]};
          a_nan  = (wa[14:10] == 5'h1f) && (wa[9:0] != 10'd0);
          b_nan  = (wb[14:10] == 5'h1f) && (wb[9:0] != 10'd0);
          a_snan = a_nan && !wa[9];
          b_snan = b_nan && !wb[9];
          qnan   = 64'h7e00;
        end
        BV_SEW_32: begin
          a_sign = wa[31];
          b_sign = wb[31];
          a_mag  = {32'd0, wa[30:0]};
          b_mag  = {32'd0, wb[30:0]};
          a_nan  = (wa[30:23] == 8'hff) && (wa[22:0] != 23'd0);
          b_nan  = (wb[30:23] == 8'hff) && (wb[22:0] != 23'd0);
          a_snan = a_nan && !wa[22];
          b_snan = b_nan && !wb[22];
          qnan   = 64'h7fc0_0000;
        end
        default: begin
          a_sign = wa[63];
          b_sign = wb[63];
          a_mag  = wa[62:0];
          b_mag  = wb[62:0];
          a_nan  = (wa[62:52] == 11'h7ff) && (wa[51:0] != 52'd0);
          b_nan  = (wb[62:52] == 11'h7ff) && (wb[51:0] != 52'd0);
          a_snan = a_nan && !wa[51];
          b_snan = b_nan && !wb[51];
          qnan   = 64'h7ff8_0000_0000_0000;
        end
      endcase
      a_below = (a_sign != b_sign) ? a_sign : (a_sign ? (a_mag > b_mag) : (a_mag < b_mag));
      if (!b_full) select = {1'b0, a};
      else if (!a_full) select = {1'b0, b};
      else if (a_nan && b_nan) select = {a_snan | b_snan, qnan[DW-1:0]};
      else if (a_nan) select = {a_snan, b};
      else if (b_nan) select = {b_snan, a};
      else select = {1'b0, (a_below ^ want_max) ? a : b};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare-select tree, one level a cycle
  reg [DW-1:0] mm_val[1:LEAVES-1];
  reg mm_full[1:LEAVES-1];
  reg mm_below[1:LEAVES-1];
  reg [LEVELS:1] mm_valid;
  reg [LEVELS:1] mm_first;
  reg [LEVELS:1] mm_last;
  wire [DW-1:0] mm_child_val[1:NODES-1];
  wire mm_child_full[1:NODES-1];
  wire mm_child_below[1:NODES-1];

  generate
    for (g = 1; g < NODES; g = g + 1) begin : g_mm_child
      if (g < LEAVES) begin : g_inner
        assign mm_child_val[g]   = mm_val[g];
        assign mm_child_full[g]  = mm_full[g];
        assign mm_child_below[g] = mm_below[g];
      end else begin : g_leafs
        assign mm_child_val[g]   = node_val[g];
        assign mm_child_full[g]  = node_full[g];
        assign mm_child_below[g] = 1'b0;
      end
    end
  endgenerate

  integer n;
  reg [DW:0] mm_sel[1:LEAVES-1];
  always @(*) begin
    for (n = 1; n < LEAVES; n = n + 1) begin
      mm_sel[n] = select(
        mm_child_val[2*n],
        mm_child_full[2*n],
        mm_child_val[2*n+1],
        mm_child_full[2*n+1],
        sew,
        is_max
      );
    end
  end

  always @(posedge clk) begin
    for (n = 1; n < LEAVES; n = n + 1) begin
      mm_val[n]   <= mm_sel[n][DW-1:0];
      mm_below[n] <= mm_sel[n][DW] | mm_child_below[2*n] | mm_child_below[2*n+1];
      mm_full[n]  <= mm_child_full[2*n] | mm_child_full[2*n+1];
    end
    mm_first <= {mm_first[LEVELS-1:1], lf_first};
    mm_last  <= {mm_last[LEVELS-1:1], lf_last};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_valid <= {LEVELS{1'b0}};
    else mm_valid <= {mm_valid[LEVELS-1:1], lf_valid & tree_kind & ~usum};
  end


  // Fold of each slice's root; the first slice of a reduction folds into vs1[0]
  wire mm_root = mm_valid[LEVELS];
  wire [DW-1:0] mm_acc_in = mm_first[LEVELS] ? init_head : acc;
  wire [DW:0] fold = select(mm_acc_in, 1'b1, mm_val[1], mm_full[1], sew, is_max);
  wire mm_nv_now = mm_below[1] | fold[DW];
  reg mm_nv_acc;
  wire mm_nv_total = (mm_nv_acc & ~mm_first[LEVELS]) | mm_nv_now;

  // Ordered sums: the next active element, widened exactly to the destination width.
  // A signaling NaN stays signaling, so the addition raises NV as the widening would.
  reg have_slice;
  reg [BV_SLICE_W-1:0] slice_data;
  reg [31:0] slice_mask;
  reg [4:0] elem;
  reg [9:0] index;
  wire [4:0] elems_m1 = 5'd31 >> sew;
  wire last_in_slice = (elem == elems_m1);
  // Only the low SEW bits of the shifted slice are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] elem_shifted = slice_data >> ({3'd0, elem} << ({1'b0, sew} + 3'd3));
  /* verilator lint_on UNUSEDSIGNAL */
  wire elem_act = vm | slice_mask[elem];
  wire ord_step = (state == F_RUN) && (kind == KIND_OSUM) && have_slice && (index != vl) &&
      (!ord_next_valid || ord_issue);
  wire ord_pop = (state == F_RUN) && (kind == KIND_OSUM) && !have_slice && (index != vl) &&
      fred_src_valid;

  function automatic [63:0] widen_elem;
    input [63:0] x;
    input [1:0] from;
    reg [4:0] lz16;
    reg [4:0] lz32;
    reg [9:0] f16;
    reg [22:0] f32;
    integer b;
    begin
      lz16 = 5'd0;
      for (b = 0; b < 10; b = b + 1) if (x[b]) lz16 = 5'd9 - b[4:0];
      lz32 = 5'd0;
      for (b = 0; b < 23; b = b + 1) if (x[b]) lz32 = 5'd22 - b[4:0];
      f16 = x[9:0] << (lz16 + 5'd1);
      f32 = x[22:0] << (lz32 + 5'd1);
      if (from == BV_SEW_16) begin
        if (x[14:10] == 5'h1f) begin
          widen_elem = {32'd0, x[15], 8'hff, (x[9:0] == 10'd0) ? 23'd0 : {x[9], 21'd0, 1'b1}};
        end else if (x[14:10] == 5'd0) begin
          widen_elem = (x[9:0] == 10'd0) ? {32'd0, x[15], 31'd0} :
              {32'd0, x[15], 8'd112 - {3'd0, lz16}, f16, 13'd0};
        end else begin
          widen_elem = {32'd0, x[15], {3'd0, x[14:10]} + 8'd112, x[9:0], 13'd0};
        end
      end else begin
        if (x[30:23] == 8'hff) begin
          widen_elem = {x[31], 11'h7ff, (x[22:0] == 23'd0) ? 52'd0 : {x[22], 50'd0, 1'b1}};
        end else if (x[30:23] == 8'd0) begin
          widen_elem = (x[22:0] == 23'd0) ? {x[31], 63'd0} :
              {x[31], 11'd896 - {6'd0, lz32}, f32, 29'd0};
        end else begin
          widen_elem = {x[31], {3'd0, x[30:23]} + 11'd896, x[22:0], 29'd0};
        end
      end
    end
  endfunction

  wire [63:0] elem_raw = {{(64 - DW) {1'b0}}, fit(elem_shifted[63:0], sew)};
  // Without FP64 the upper half is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] elem_dst = widen ? widen_elem(elem_raw, sew) : elem_raw;
  /* verilator lint_on UNUSEDSIGNAL */


  // Results, in order: a tree sum from the adder or the delay line, vfredmin and
  // vfredmax at their last fold, the ordered sums and vl = 0 when they finish
  reg ord_done;
  wire sum_res = fin_valid && (fin_kind == TAG_FINAL);
  wire empty_res = empty_valid[FIN_STAGES-1];
  wire mm_res = mm_root && mm_last[LEVELS];
  assign init_pop = (final_issue && root_full) || empty_issue || mm_res || ord_done;

  always @(*) begin
    fred_res_valid = sum_res | empty_res | mm_res | ord_done;
    fred_result = {{(64 - DW) {1'b0}}, acc};
    fred_flags = ord_flags;
    if (sum_res) begin
      fred_result = {{(64 - DW) {1'b0}}, fin_res};
      fred_flags  = fin_tag[FL_W-1:0] | fin_flags;
    end else if (empty_res) begin
      fred_result = {{(64 - DW) {1'b0}}, empty_val[FIN_STAGES-1]};
      fred_flags  = empty_below[FIN_STAGES-1];
    end else if (mm_res) begin
      fred_result = {{(64 - DW) {1'b0}}, fold[DW-1:0]};
      fred_flags  = {mm_nv_total, {(BV_FFLAGS_W - 1) {1'b0}}};
    end
  end

  assign fred_src_pop = tree_pop | ord_pop;
  wire in_last = tree_pop && (slice_cnt == last_slice);
  assign fred_in_done = !intake_on && (state != F_RUN);
  assign fred_in_last = in_last;

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= F_IDLE;
      lf_valid <= 1'b0;
      intake_on <= 1'b0;
      slice_cnt <= 4'd0;
      last_hold_valid <= 1'b0;
      root_valid <= 1'b0;
      ord_busy <= 1'b0;
      ord_next_valid <= 1'b0;
      have_slice <= 1'b0;
      ord_done <= 1'b0;
      init_rd <= {INIT_PTR_W{1'b0}};
      init_wr <= {INIT_PTR_W{1'b0}};
      meta_rd <= {INIT_PTR_W{1'b0}};
      inflight <= {(INIT_PTR_W + 1) {1'b0}};
    end else begin
      lf_valid <= tree_pop;
      ord_done <= 1'b0;
      inflight <= inflight + {{INIT_PTR_W{1'b0}}, start} - {{INIT_PTR_W{1'b0}}, fred_res_valid};
      if (fred_init_valid) init_wr <= init_wr + 1'b1;
      if (init_pop) init_rd <= init_rd + 1'b1;
      if (fred_res_valid) meta_rd <= meta_rd + 1'b1;

      // Tree intake
      if (tree_pop) slice_cnt <= slice_cnt + 4'd1;
      if (in_last) intake_on <= 1'b0;

      // Fourth pairing and root
      if (last_take) last_hold_valid <= ~last_pair;
      if (root_hit) root_valid <= 1'b1;
      else if (final_issue) root_valid <= 1'b0;

      // Ordered sums
      if (ord_pop) have_slice <= 1'b1;
      if (ord_step && last_in_slice) have_slice <= 1'b0;
      if (ord_issue) ord_busy <= 1'b1;
      else if (ord_back) ord_busy <= 1'b0;
      if (ord_step && elem_act) ord_next_valid <= 1'b1;
      else if (ord_issue) ord_next_valid <= 1'b0;
      if (state == F_RUN && kind == KIND_OSUM && index == vl && !ord_next_valid && !ord_busy) begin
        state <= F_DONE;
        ord_done <= 1'b1;
      end

      if (start) begin
        slice_cnt <= 4'd0;
        intake_on <= (fred_kind != KIND_OSUM) && (fred_vl != 10'd0);
        state <= (fred_vl == 10'd0) ? F_DONE : (fred_kind == KIND_OSUM) ? F_RUN : F_IDLE;
        ord_done <= (fred_vl == 10'd0);
        ord_busy <= 1'b0;
        ord_next_valid <= 1'b0;
        have_slice <= 1'b0;
      end
    end
  end

  // Data path registers
  always @(posedge clk) begin
    if (state == F_RUN && kind == KIND_OSUM && fin_valid) ord_flags <= ord_flags | fin_flags;
    if (last_take && !last_pair) begin
      last_hold_val   <= str_val[CROSS];
      last_hold_full  <= str_full[CROSS];
      last_hold_below <= str_below[CROSS];
    end
    if (root_hit) begin
      root_val   <= root_hit_val;
      root_full  <= root_hit_full;
      root_below <= root_hit_below;
    end
    if (ord_back) acc <= fin_res;
    if (mm_root) begin
      acc <= fold[DW-1:0];
      mm_nv_acc <= mm_nv_total;
    end

    if (ord_pop) begin
      slice_data <= fred_src_data;
      slice_mask <= fred_src_mask;
    end
    if (ord_step) begin
      index <= index + 10'd1;
      elem  <= last_in_slice ? 5'd0 : elem + 5'd1;
      if (elem_act) ord_next <= elem_dst[DW-1:0];
    end

    // A tree reduction that follows another one keeps the format and rounding mode,
    // so only the intake fields change under the nodes still in flight
    if (start) begin
      kind <= fred_kind;
      widen <= fred_widen;
      sew <= fred_sew;
      dst_fmt <= fred_sew + {1'b0, fred_widen};
      rm <= fred_rm;
      vl <= fred_vl;
      vm <= fred_vm;
      if (fred_kind == KIND_OSUM || fred_vl == 10'd0) begin
        acc <= fit(fred_init, fred_sew + {1'b0, fred_widen});
        ord_flags <= {BV_FFLAGS_W{1'b0}};
      end
      index <= 10'd0;
      elem  <= 5'd0;
    end
  end

endmodule
