// The three operand requesters of bv_perm and their jobs
//
// Each requester walks the queue in order. It works on the current micro-op until its
// operand is read, then on the next one, whose finished jobs wait in nx_done until the
// step engine takes it. The job that a requester presents is held in its own registers,
// loaded a cycle ahead from the decoded entry or from the next gather pass, so the read
// requests leave bv_perm from registers. Gathers repeat the jobs of requesters 1 and 2
// once per destination slice.
module bv_perm_req (
    clk,
    rst_n,
    take,
    dec_valid,
    dec_tag,
    dec_need,
    dec_first,
    dec_last,
    dec_mask_en,
    dec_base,
    dec_shift,
    dec_v0_set,
    dec_gather,
    dec_ei16,
    dec_sew,
    dec_off_first,
    dec_off_last,
    dec_idx_min,
    dec_idx_max,
    dec_vs1,
    cur_fin,
    fin_q,
    seq_rd_ok,
    perm_rd_valid,
    perm_rd_mask_en,
    perm_rd_slice,
    perm_rd_tag,
    perm_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    opq_pop,
    opq_data,
    opq_mask,
    opq_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;
  localparam integer SLICE_W = BV_SLICE_IDX_W;

  input wire clk;
  input wire rst_n;

  // Decoded entry and hand-over
  input wire take;
  input wire dec_valid;
  input wire [BV_TAG_W-1:0] dec_tag;
  input wire [NREQ-1:0] dec_need;
  input wire [NREQ*SLICE_W-1:0] dec_first;
  input wire [NREQ*SLICE_W-1:0] dec_last;
  input wire dec_mask_en;
  input wire [SLICE_W-1:0] dec_base;
  input wire [2:0] dec_shift;
  input wire [1:0] dec_v0_set;
  input wire dec_gather;
  input wire dec_ei16;
  input wire [BV_SEW_W-1:0] dec_sew;
  input wire [3:0] dec_off_first;
  input wire [3:0] dec_off_last;
  input wire [4:0] dec_idx_min;
  input wire [4:0] dec_idx_max;
  input wire [4:0] dec_vs1;
  output wire [NREQ-1:0] cur_fin;
  output wire [NREQ-1:0] fin_q;

  // Register file reads
  input wire [BV_NUM_TAGS*BV_NUM_SLICES-1:0] seq_rd_ok;
  output wire [NREQ-1:0] perm_rd_valid;
  output wire [NREQ-1:0] perm_rd_mask_en;
  output wire [NREQ*SLICE_W-1:0] perm_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] perm_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] perm_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Operand queues
  input wire [NREQ-1:0] opq_pop;
  output wire [NREQ*BV_SLICE_W-1:0] opq_data;
  output wire [NREQ*BV_MASK_BITS_W-1:0] opq_mask;
  output wire [NREQ*3-1:0] opq_count;

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req

      // Presented job
      reg job_valid;
      reg job_need;
      reg [SLICE_W-1:0] job_first;
      reg [SLICE_W-1:0] job_last;
      reg [BV_TAG_W-1:0] job_tag;
      reg job_mask_en;
      reg [SLICE_W-1:0] job_base;
      reg [2:0] job_shift;
      reg [1:0] job_v0_set;

      // Gather passes of the presented job
      reg job_gather;
      reg job_ei16;
      reg [BV_SEW_W-1:0] job_sew;
      reg [3:0] job_off_first;
      reg [3:0] job_k;
      reg [3:0] job_k_last;
      reg [4:0] job_idx_min;
      reg [4:0] job_idx_max;
      reg [4:0] job_vs1;
      reg [3:0] pass;

      // Micro-op of the presented job: current (on_nx clear) or next
      reg on_nx;
      reg nx_done;
      wire job_done;

      wire repeat_pass = (g != 0) && job_gather && (job_k != job_k_last);
      wire fin_now = job_done & ~repeat_pass;
      wire nx_fin = nx_done | (fin_now & on_nx);
      assign cur_fin[g] = on_nx | fin_now;
      assign fin_q[g]   = on_nx;
      wire on_nx_next = take ? nx_fin : cur_fin[g];
      wire load = take | on_nx_next;
      wire [3:0] pass_next = !job_done ? pass : repeat_pass ? pass + 4'd1 : 4'd0;

      // Next job, from the decoded entry or from the job held
      wire next_gather = load ? dec_gather : job_gather;
      wire next_ei16 = load ? dec_ei16 : job_ei16;
      wire [BV_SEW_W-1:0] next_sew = load ? dec_sew : job_sew;
      wire [3:0] next_off_first = load ? dec_off_first : job_off_first;
      wire [4:0] next_idx_min = load ? dec_idx_min : job_idx_min;
      wire [4:0] next_idx_max = load ? dec_idx_max : job_idx_max;
      wire [4:0] next_vs1 = load ? dec_vs1 : job_vs1;
      wire [3:0] next_k = next_off_first + pass_next;
      wire [3:0] span_first;
      wire [3:0] span_last;
      // Only the slices of a pass are requested here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [4:0] span_offset;
      wire span_clamped;
      /* verilator lint_on UNUSEDSIGNAL */

      bv_perm_span u_span (
          .ei16(next_ei16),
          .sew(next_sew),
          .k(next_k),
          .min_slice(next_idx_min),
          .max_slice(next_idx_max),
          .first(span_first),
          .last(span_last),
          .offset(span_offset),
          .clamped(span_clamped)
      );

      wire use_span = (g == 2) && next_gather;
      wire [SLICE_W-1:0] hold_first = load ? dec_first[g*SLICE_W+:SLICE_W] : job_first;
      wire [SLICE_W-1:0] hold_last = load ? dec_last[g*SLICE_W+:SLICE_W] : job_last;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          on_nx <= 1'b1;
          nx_done <= 1'b0;
          pass <= 4'd0;
          job_valid <= 1'b0;
          job_need <= 1'b0;
          job_gather <= 1'b0;
          job_k <= 4'd0;
          job_k_last <= 4'd0;
        end else begin
          on_nx <= on_nx_next;
          nx_done <= ~take & nx_fin;
          pass <= pass_next;
          job_valid <= ~on_nx_next | (dec_valid & ~take & ~nx_fin);
          job_k <= next_k;
          if (load) begin
            job_need   <= dec_need[g];
            job_gather <= dec_gather;
            job_k_last <= dec_off_last;
          end
        end
      end

      always @(posedge clk) begin
        if (load) begin
          job_tag <= dec_tag;
          job_mask_en <= (g == 1) & dec_mask_en;
          job_base <= dec_base;
          job_shift <= dec_shift;
          job_v0_set <= (g == 1) ? dec_v0_set : 2'd0;
          job_ei16 <= dec_ei16;
          job_sew <= dec_sew;
          job_off_first <= dec_off_first;
          job_idx_min <= dec_idx_min;
          job_idx_max <= dec_idx_max;
          job_vs1 <= dec_vs1;
        end
        job_first <= use_span ? {next_vs1, 1'b0} + {2'd0, span_first} : hold_first;
        job_last  <= use_span ? {next_vs1, 1'b0} + {2'd0, span_last} : hold_last;
      end

      bv_vrf_req #(
          .DEPTH(6)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(job_valid),
          .job_need(job_need),
          .job_first(job_first),
          .job_last(job_last),
          .job_tag(job_tag),
          .job_mask_en(job_mask_en),
          .job_base(job_base),
          .job_mask_shift(job_shift),
          .job_v0_set(job_v0_set),
          .job_done(job_done),
          .seq_rd_ok(seq_rd_ok),
          .req_valid(perm_rd_valid[g]),
          .req_slice(perm_rd_slice[g*SLICE_W+:SLICE_W]),
          .req_tag(perm_rd_tag[g*BV_TAG_W+:BV_TAG_W]),
          .req_mask_en(perm_rd_mask_en[g]),
          .req_mask_idx(perm_rd_mask_idx[g*BV_ELEM_IDX_W+:BV_ELEM_IDX_W]),
          .vrf_grant(vrf_rd_grant[g]),
          .vrf_valid(vrf_rd_valid[g]),
          .vrf_data(vrf_rd_data[g*BV_SLICE_W+:BV_SLICE_W]),
          .vrf_mask(vrf_rd_mask[g*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
          .opq_pop(opq_pop[g]),
          .opq_data(opq_data[g*BV_SLICE_W+:BV_SLICE_W]),
          .opq_mask(opq_mask[g*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
          .opq_count(opq_count[g*3+:3])
      );
    end
  endgenerate

endmodule
