// Operand requester with its slice queue
//
// A job is one operand of one micro-op: a run of absolute slices read in order.
// A request is raised only with a free queue place counted against reads in
// flight and with read permission for the slice (and for v0 when the mask is
// returned with it), and is then held until granted. Six places let the three
// requesters of one micro-op run two slices apart on top of the two-cycle read
// latency, so after a first bank conflict they never meet in one bank again.
module bv_vrf_req #(
    parameter integer DEPTH = 6
) (
    clk,
    rst_n,
    job_valid,
    job_need,
    job_first,
    job_last,
    job_tag,
    job_mask_en,
    job_base,
    job_mask_shift,
    job_v0_set,
    job_done,
    rdp_tag,
    seq_rdp_ok,
    req_valid,
    req_slice,
    req_tag,
    req_mask_en,
    req_mask_idx,
    vrf_grant,
    vrf_valid,
    vrf_data,
    vrf_mask,
    opq_pop,
    opq_data,
    opq_mask,
    opq_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLICE_W = BV_SLICE_IDX_W;
  localparam integer SHIFT_W = 3;
  localparam integer COUNT_W = 3;
  localparam integer V0_W = BV_SLICES_PER_REG;

  input wire clk;
  input wire rst_n;

  // Job
  input wire job_valid;
  input wire job_need;
  input wire [SLICE_W-1:0] job_first;
  input wire [SLICE_W-1:0] job_last;
  input wire [BV_TAG_W-1:0] job_tag;
  input wire job_mask_en;
  input wire [SLICE_W-1:0] job_base;
  input wire [SHIFT_W-1:0] job_mask_shift;
  input wire [V0_W-1:0] job_v0_set;
  output wire job_done;

  // Read permissions of the tag being worked on
  output wire [BV_TAG_W-1:0] rdp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_rdp_ok;

  // Register file read port
  output wire req_valid;
  output wire [SLICE_W-1:0] req_slice;
  output wire [BV_TAG_W-1:0] req_tag;
  output wire req_mask_en;
  output wire [BV_ELEM_IDX_W-1:0] req_mask_idx;
  input wire vrf_grant;
  input wire vrf_valid;
  input wire [BV_SLICE_W-1:0] vrf_data;
  input wire [BV_MASK_BITS_W-1:0] vrf_mask;

  // Queue
  input wire opq_pop;
  output wire [BV_SLICE_W-1:0] opq_data;
  output wire [BV_MASK_BITS_W-1:0] opq_mask;
  output wire [COUNT_W-1:0] opq_count;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W:0] DEPTH_W = DEPTH[COUNT_W:0];

  reg busy;
  reg [SLICE_W-1:0] cur;
  reg [SLICE_W-1:0] last;
  reg [BV_TAG_W-1:0] tag;
  reg mask_en;
  reg [SLICE_W-1:0] base;
  reg [SHIFT_W-1:0] mask_shift;
  reg [V0_W-1:0] v0_set;
  reg hold;
  reg [COUNT_W-1:0] in_flight;
  reg [COUNT_W-1:0] count;
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W-1:0] wr_ptr;
  reg [BV_SLICE_W-1:0] data_q[0:DEPTH-1];
  reg [BV_MASK_BITS_W-1:0] mask_q[0:DEPTH-1];

  // An idle requester works straight from the presented job, so consecutive
  // jobs leave no gap
  wire start = ~busy & job_valid & job_need;
  wire active = busy | start;
  wire [SLICE_W-1:0] cur_now = busy ? cur : job_first;
  wire [SLICE_W-1:0] last_now = busy ? last : job_last;
  wire [BV_TAG_W-1:0] tag_now = busy ? tag : job_tag;
  wire mask_en_now = busy ? mask_en : job_mask_en;
  wire [SLICE_W-1:0] base_now = busy ? base : job_base;
  wire [SHIFT_W-1:0] shift_now = busy ? mask_shift : job_mask_shift;
  wire [V0_W-1:0] v0_set_now = busy ? v0_set : job_v0_set;

  wire [BV_NUM_SLICES-1:0] ok_row = seq_rdp_ok;
  wire v0_ok = (~v0_set_now[0] | ok_row[0]) & (~v0_set_now[1] | ok_row[1]);
  wire room = ({1'b0, count} + {1'b0, in_flight}) < DEPTH_W;
  wire grant = req_valid & vrf_grant;

  assign rdp_tag = tag_now;
  assign req_valid = active & (hold | (room & ok_row[cur_now] & (~mask_en_now | v0_ok)));
  assign req_slice = cur_now;
  assign req_tag = tag_now;
  assign req_mask_en = mask_en_now;
  assign req_mask_idx = {{(BV_ELEM_IDX_W - SLICE_W) {1'b0}}, cur_now - base_now} << shift_now;
  assign job_done = (~busy & job_valid & ~job_need) | (grant & (cur_now == last_now));

  // Job walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      cur <= {SLICE_W{1'b0}};
      last <= {SLICE_W{1'b0}};
      tag <= {BV_TAG_W{1'b0}};
      mask_en <= 1'b0;
      base <= {SLICE_W{1'b0}};
      mask_shift <= {SHIFT_W{1'b0}};
      v0_set <= {V0_W{1'b0}};
      hold <= 1'b0;
    end else begin
      hold <= req_valid & ~vrf_grant;
      if (start) begin
        last <= job_last;
        tag <= job_tag;
        mask_en <= job_mask_en;
        base <= job_base;
        mask_shift <= job_mask_shift;
        v0_set <= job_v0_set;
      end
      if (grant) begin
        cur  <= cur_now + 1'b1;
        busy <= (cur_now != last_now);
      end else if (start) begin
        cur  <= job_first;
        busy <= 1'b1;
      end
    end
  end

  // Slice queue
  // The grant comes late in the cycle, so it only selects between counts formed ahead.
  wire [COUNT_W-1:0] in_flight_less = in_flight - {{(COUNT_W - 1) {1'b0}}, vrf_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= {COUNT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      wr_ptr <= {PTR_W{1'b0}};
    end else begin
      in_flight <= grant ? in_flight_less + 1'b1 : in_flight_less;
      count <= count + {{(COUNT_W - 1) {1'b0}}, vrf_valid} - {{(COUNT_W - 1) {1'b0}}, opq_pop};
      if (vrf_valid) begin
        wr_ptr <= (wr_ptr == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (opq_pop) begin
        rd_ptr <= (rd_ptr == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (vrf_valid) begin
      data_q[wr_ptr] <= vrf_data;
      mask_q[wr_ptr] <= vrf_mask;
    end
  end

  assign opq_data  = data_q[rd_ptr];
  assign opq_mask  = mask_q[rd_ptr];
  assign opq_count = count;

endmodule
