// Passes of vrgather and vrgatherei16 over the source group
//
// A pass builds one destination slice from every source slice of the group. Its index
// slices are taken beside its first source slice, and each source slice goes through
// the network in the cycle after it leaves the queue, with its own copy of the fields
// because the next micro-op may already have been taken by then.
module bv_perm_gather_pass (
    clk,
    rst_n,
    take,
    run,
    step_go,
    k,
    sew,
    ei16,
    use_scalar,
    scalar,
    vlmax,
    idx_min,
    idx_max,
    src_last,
    idx_ready,
    idx_data,
    idx_pop,
    src_ready,
    src_data,
    src_pop,
    fin,
    result
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Step engine
  input wire take;
  input wire run;
  input wire step_go;
  input wire [3:0] k;
  output wire fin;

  // Current micro-op
  input wire [BV_SEW_W-1:0] sew;
  input wire ei16;
  input wire use_scalar;
  input wire [63:0] scalar;
  input wire [BV_VL_W-1:0] vlmax;
  input wire [4:0] idx_min;
  input wire [4:0] idx_max;
  input wire [3:0] src_last;

  // Index and source slices
  input wire idx_ready;
  input wire [BV_SLICE_W-1:0] idx_data;
  output wire idx_pop;
  input wire src_ready;
  input wire [BV_SLICE_W-1:0] src_data;
  output wire src_pop;

  // Destination slice, valid in the cycle after the pass's last source slice
  output wire [BV_SLICE_W-1:0] result;

  wire [3:0] span_first;
  wire [3:0] span_last;
  wire [4:0] span_offset;
  wire span_clamped;

  bv_perm_span u_span (
      .ei16(ei16),
      .sew(sew),
      .k(k),
      .min_slice(idx_min),
      .max_slice(idx_max),
      .first(span_first),
      .last(span_last),
      .offset(span_offset),
      .clamped(span_clamped)
  );

  // Index slices of the pass, then one source slice a cycle
  wire [1:0] idx_n = use_scalar ? 2'd0 : {1'b0, span_last != span_first} + 2'd1;
  reg [1:0] idx_cnt;
  reg [3:0] src_slice;
  reg [2*BV_SLICE_W-1:0] index_buf;
  assign idx_pop = run && (src_slice == 4'd0) && (idx_cnt != idx_n) && idx_ready;
  wire idx_ok = (idx_cnt == idx_n) || (idx_pop && (idx_cnt + 2'd1 == idx_n));
  wire src_ok = run && src_ready && ((src_slice != 4'd0) || idx_ok);
  assign fin = src_ok && (src_slice == src_last);
  assign src_pop = src_ok && ((src_slice != src_last) || step_go);

  reg net_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_cnt   <= 2'd0;
      src_slice <= 4'd0;
      net_valid <= 1'b0;
    end else begin
      net_valid <= src_pop;
      if (idx_pop) idx_cnt <= idx_cnt + 2'd1;
      if (src_pop) begin
        if (src_slice == src_last) begin
          idx_cnt   <= 2'd0;
          src_slice <= 4'd0;
        end else begin
          src_slice <= src_slice + 4'd1;
        end
      end
      if (take) begin
        idx_cnt   <= 2'd0;
        src_slice <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (idx_pop) begin
      if (span_clamped ^ idx_cnt[0]) index_buf[2*BV_SLICE_W-1:BV_SLICE_W] <= idx_data;
      else index_buf[BV_SLICE_W-1:0] <= idx_data;
    end
  end

  // Network stage
  reg [BV_SLICE_W-1:0] net_src;
  reg [3:0] net_slice;
  reg [4:0] net_offset;
  reg [BV_SEW_W-1:0] net_sew;
  reg net_ei16;
  reg net_scalar_en;
  reg [63:0] net_scalar;
  reg [BV_VL_W-1:0] net_vlmax;
  reg [BV_SLICE_W-1:0] acc;

  always @(posedge clk) begin
    net_src <= src_data;
    net_slice <= src_slice;
    net_offset <= span_offset;
    net_sew <= sew;
    net_ei16 <= ei16;
    net_scalar_en <= use_scalar;
    net_scalar <= scalar;
    net_vlmax <= vlmax;
    if (net_valid) acc <= result;
  end

  bv_perm_gather u_gather (
      .sew(net_sew),
      .ei16(net_ei16),
      .use_scalar(net_scalar_en),
      .scalar(net_scalar),
      .index_buf(index_buf),
      .index_off(net_offset),
      .vlmax(net_vlmax),
      .src_slice(net_slice),
      .src(net_src),
      .acc_in((net_slice == 4'd0) ? {BV_SLICE_W{1'b0}} : acc),
      .acc_out(result)
  );

endmodule
