// Two-entry micro-op queue of an execution unit, with its operand requesters
//
// A launched micro-op takes the entry at the write pointer with the slice run of
// each operand. Every requester walks the entries in order and fetches its run
// into its own slice queue, while the issue stage steps through the entry at the
// issue pointer. A read broadcast goes out when no requester of the entry still
// has the slice to read (v0 goes with the last slice of the mask requester), and
// the head entry is freed once it has issued and every broadcast is out. The entry
// also keeps the unit's own issue fields (launch_data). A unit without a mask
// requester sets MASK_REQ to NREQ.
//
// With RELEASE set the unit frees the head itself (head_release), and the read set
// given at launch is broadcast in the next cycle. With PASSES set a requester marked
// in launch_repeat walks its run once per pass of the entry, and one of RUN_REQ takes
// the run of every pass after the first from run_first and run_last. PASSES needs
// RELEASE, because a run read more than once has no last use of a slice.
module bv_uop_queue #(
    parameter integer NREQ = 3,
    parameter integer REQ_DEPTH = 6,
    parameter integer STEP_W = 5,
    parameter integer MASK_REQ = 1,
    parameter integer DATA_W = 1,
    parameter integer RELEASE = 0,
    parameter integer PASSES = 0,
    parameter integer PASS_W = 4,
    parameter integer RUN_REQ = 0
) (
    clk,
    rst_n,
    launch_valid,
    launch_ready,
    launch_ptr,
    launch_tag,
    launch_need,
    launch_first,
    launch_last,
    launch_base,
    launch_mask_shift,
    launch_mask_en,
    launch_v0_set,
    launch_step_first,
    launch_step_last,
    launch_data,
    launch_rdset,
    launch_pass_last,
    launch_repeat,
    rdp_tag,
    seq_rdp_ok,
    rd_valid,
    rd_mask_en,
    rd_slice,
    rd_tag,
    rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    opq_pop,
    opq_data,
    opq_mask,
    opq_count,
    rdb_valid,
    rdb_tag,
    rdb_slices,
    head_release,
    head_done,
    head_done_now,
    run_pass,
    run_data,
    run_first,
    run_last,
    iss_fire,
    iss_valid,
    iss_ptr,
    iss_tag,
    iss_step,
    iss_first,
    iss_last,
    iss_data,
    entry_valid,
    entry_issued
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer SLICE_W = BV_SLICE_IDX_W;
  localparam integer SHIFT_W = 3;
  localparam integer COUNT_W = 3;
  localparam integer V0_W = BV_SLICES_PER_REG;
  localparam integer LAST_SLICE = BV_NUM_SLICES - 1;
  localparam HAS_MASK = (MASK_REQ < NREQ);
  localparam integer MASK_IDX = HAS_MASK ? MASK_REQ : 0;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire launch_valid;
  output wire launch_ready;
  output wire launch_ptr;
  input wire [BV_TAG_W-1:0] launch_tag;
  input wire [NREQ-1:0] launch_need;
  input wire [NREQ*SLICE_W-1:0] launch_first;
  input wire [NREQ*SLICE_W-1:0] launch_last;
  input wire [NREQ*SLICE_W-1:0] launch_base;
  input wire [NREQ*SHIFT_W-1:0] launch_mask_shift;
  input wire launch_mask_en;
  input wire [V0_W-1:0] launch_v0_set;
  input wire [STEP_W-1:0] launch_step_first;
  input wire [STEP_W-1:0] launch_step_last;
  input wire [DATA_W-1:0] launch_data;
  // Read set and passes, used only with RELEASE or PASSES
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BV_NUM_SLICES-1:0] launch_rdset;
  input wire [PASS_W-1:0] launch_pass_last;
  input wire [NREQ-1:0] launch_repeat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read permissions, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;

  // Register file reads
  output wire [NREQ-1:0] rd_valid;
  output wire [NREQ-1:0] rd_mask_en;
  output wire [NREQ*SLICE_W-1:0] rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Operand queues
  input wire [NREQ-1:0] opq_pop;
  output wire [NREQ*BV_SLICE_W-1:0] opq_data;
  output wire [NREQ*BV_MASK_BITS_W-1:0] opq_mask;
  output wire [NREQ*COUNT_W-1:0] opq_count;

  // Read broadcast
  output wire rdb_valid;
  output wire [BV_TAG_W-1:0] rdb_tag;
  output wire [BV_NUM_SLICES-1:0] rdb_slices;

  // Head release and requester progress on the head
  // The release input is read only with RELEASE, the pass runs only for RUN_REQ
  /* verilator lint_off UNUSEDSIGNAL */
  input wire head_release;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [NREQ-1:0] head_done;
  output reg [NREQ-1:0] head_done_now;

  // Runs of later passes
  output wire [NREQ*PASS_W-1:0] run_pass;
  output wire [NREQ*DATA_W-1:0] run_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NREQ*SLICE_W-1:0] run_first;
  input wire [NREQ*SLICE_W-1:0] run_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue
  input wire iss_fire;
  output wire iss_valid;
  output reg iss_ptr;
  output wire [BV_TAG_W-1:0] iss_tag;
  output wire [STEP_W-1:0] iss_step;
  output wire iss_first;
  output wire iss_last;
  output wire [DATA_W-1:0] iss_data;

  // Entry state
  output reg [NQ-1:0] entry_valid;
  output reg [NQ-1:0] entry_issued;

  // Entries
  reg [NREQ-1:0] q_req_done[0:NQ-1];
  reg [BV_TAG_W-1:0] q_tag[0:NQ-1];
  reg [STEP_W-1:0] q_step_first[0:NQ-1];
  reg [STEP_W-1:0] q_step_last[0:NQ-1];
  reg [NREQ-1:0] q_need[0:NQ-1];
  reg [NREQ*SLICE_W-1:0] q_first[0:NQ-1];
  reg [NREQ*SLICE_W-1:0] q_last[0:NQ-1];
  reg [NREQ*SLICE_W-1:0] q_base[0:NQ-1];
  reg [NREQ*SHIFT_W-1:0] q_mask_shift[0:NQ-1];
  reg q_mask_en[0:NQ-1];
  reg [V0_W-1:0] q_v0_set[0:NQ-1];
  reg [DATA_W-1:0] q_data[0:NQ-1];
  // Left unread by a unit without RELEASE or PASSES
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BV_NUM_SLICES-1:0] q_rdset[0:NQ-1];
  reg [PASS_W-1:0] q_pass_last[0:NQ-1];
  reg [NREQ-1:0] q_repeat[0:NQ-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg q_wr_ptr;
  reg q_head;
  reg out_of_reset;

  wire launch = launch_valid & launch_ready;
  assign launch_ready = out_of_reset & ~(entry_valid[0] & entry_valid[1]);
  assign launch_ptr   = q_wr_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Requesters walk the entries in order
  reg  [NREQ-1:0] req_ptr;
  wire [NREQ-1:0] job_done;
  wire [NREQ-1:0] req_fin;

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      wire p = req_ptr[g];
      wire [SLICE_W-1:0] job_first;
      wire [SLICE_W-1:0] job_last;

      if (PASSES != 0) begin : g_pass
        reg [PASS_W-1:0] pass;
        reg [SLICE_W-1:0] pass_first;
        reg [SLICE_W-1:0] pass_last;
        wire more = q_repeat[p][g] & (pass != q_pass_last[p]);
        wire own_run = (((RUN_REQ >> g) & 1) != 0) && (pass != {PASS_W{1'b0}});

        assign req_fin[g] = job_done[g] & ~more;
        assign job_first = own_run ? pass_first : q_first[p][g*SLICE_W+:SLICE_W];
        assign job_last = own_run ? pass_last : q_last[p][g*SLICE_W+:SLICE_W];
        assign run_pass[g*PASS_W+:PASS_W] = pass + 1'b1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pass <= {PASS_W{1'b0}};
          end else if (job_done[g]) begin
            pass <= more ? pass + 1'b1 : {PASS_W{1'b0}};
          end
        end

        // The grant only enables the load of a run formed from registers
        always @(posedge clk) begin
          if (job_done[g] && more) begin
            pass_first <= run_first[g*SLICE_W+:SLICE_W];
            pass_last  <= run_last[g*SLICE_W+:SLICE_W];
          end
        end
      end else begin : g_once
        assign req_fin[g] = job_done[g];
        assign job_first = q_first[p][g*SLICE_W+:SLICE_W];
        assign job_last = q_last[p][g*SLICE_W+:SLICE_W];
        assign run_pass[g*PASS_W+:PASS_W] = {PASS_W{1'b0}};
      end

      assign run_data[g*DATA_W+:DATA_W] = q_data[p];

      bv_vrf_req #(
          .DEPTH(REQ_DEPTH)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(entry_valid[p] & ~q_req_done[p][g]),
          .job_need(q_need[p][g]),
          .job_first(job_first),
          .job_last(job_last),
          .job_tag(q_tag[p]),
          .job_mask_en((g == MASK_REQ) ? q_mask_en[p] : 1'b0),
          .job_base(q_base[p][g*SLICE_W+:SLICE_W]),
          .job_mask_shift(q_mask_shift[p][g*SHIFT_W+:SHIFT_W]),
          .job_v0_set((g == MASK_REQ) ? q_v0_set[p] : {V0_W{1'b0}}),
          .job_done(job_done[g]),
          .rdp_tag(rdp_tag[g*BV_TAG_W+:BV_TAG_W]),
          .seq_rdp_ok(seq_rdp_ok[g*BV_NUM_SLICES+:BV_NUM_SLICES]),
          .req_valid(rd_valid[g]),
          .req_slice(rd_slice[g*SLICE_W+:SLICE_W]),
          .req_tag(rd_tag[g*BV_TAG_W+:BV_TAG_W]),
          .req_mask_en(rd_mask_en[g]),
          .req_mask_idx(rd_mask_idx[g*BV_ELEM_IDX_W+:BV_ELEM_IDX_W]),
          .vrf_grant(vrf_rd_grant[g]),
          .vrf_valid(vrf_rd_valid[g]),
          .vrf_data(vrf_rd_data[g*BV_SLICE_W+:BV_SLICE_W]),
          .vrf_mask(vrf_rd_mask[g*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
          .opq_pop(opq_pop[g]),
          .opq_data(opq_data[g*BV_SLICE_W+:BV_SLICE_W]),
          .opq_mask(opq_mask[g*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
          .opq_count(opq_count[g*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // Requester progress on the head: done in an earlier cycle, or also this cycle for a
  // run that needs no read. A last grant of this cycle is left out, because it comes
  // too late in the cycle for the decisions that the unit makes on it.
  assign head_done = q_req_done[q_head];

  always @(*) begin : head_progress
    integer r;
    for (r = 0; r < NREQ; r = r + 1) begin
      head_done_now[r] = q_req_done[q_head][r] | (entry_valid[q_head] & ~q_need[q_head][r] &
          (req_ptr[r] == q_head));
    end
  end

  // Read broadcasts and the release of the head
  // The bound checker reads head_rdb_new
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_rdb_new;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_free;

  generate
    if (RELEASE == 0) begin : g_slice_rdb
      // Broadcast at the last use of each slice
      reg [BV_NUM_SLICES-1:0] rem[0:NQ-1][0:NREQ-1];
      reg [BV_NUM_SLICES-1:0] rem_next[0:NQ-1][0:NREQ-1];
      reg [BV_NUM_SLICES-1:0] v0_rem[0:NQ-1];
      reg [BV_NUM_SLICES-1:0] v0_rem_next[0:NQ-1];
      reg [BV_NUM_SLICES-1:0] rdb_pend[0:NQ-1];
      reg [BV_NUM_SLICES-1:0] rdb_new[0:NQ-1];
      wire rdb_sel = (rdb_pend[q_head] != {BV_NUM_SLICES{1'b0}}) ? q_head : ~q_head;
      wire [NREQ-1:0] rd_grant = rd_valid & vrf_rd_grant;

      always @(*) begin : rdb_form
        integer e;
        integer r;
        reg [BV_NUM_SLICES-1:0] union_now;
        reg [BV_NUM_SLICES-1:0] union_next;
        for (e = 0; e < NQ; e = e + 1) begin
          v0_rem_next[e] = v0_rem[e];
          if (HAS_MASK && req_fin[MASK_IDX] && req_ptr[MASK_IDX] == e[0]) begin
            v0_rem_next[e] = {BV_NUM_SLICES{1'b0}};
          end
          union_now  = v0_rem[e];
          union_next = v0_rem_next[e];
          for (r = 0; r < NREQ; r = r + 1) begin
            rem_next[e][r] = rem[e][r];
            if (rd_grant[r] && req_ptr[r] == e[0]) begin
              rem_next[e][r][rd_slice[r*SLICE_W+:SLICE_W]] = 1'b0;
            end
            union_now  = union_now | rem[e][r];
            union_next = union_next | rem_next[e][r];
          end
          rdb_new[e] = union_now & ~union_next;
        end
      end

      assign rdb_valid = (rdb_pend[0] != {BV_NUM_SLICES{1'b0}}) |
          (rdb_pend[1] != {BV_NUM_SLICES{1'b0}});
      assign rdb_tag = q_tag[rdb_sel];
      assign rdb_slices = rdb_pend[rdb_sel];
      assign head_rdb_new = (rdb_new[q_head] != {BV_NUM_SLICES{1'b0}});

      // Once every requester is done with the head, no grant of this cycle can belong
      // to it, so it has no new broadcast either. We leave rdb_new out of the check to
      // keep the register-file grant away from entry_valid and q_head.
      assign head_free = entry_valid[q_head] & entry_issued[q_head] & (&q_req_done[q_head]) &
          (rdb_pend[q_head] == {BV_NUM_SLICES{1'b0}});

      always @(posedge clk or negedge rst_n) begin : rdb_progress
        integer e;
        integer r;
        if (!rst_n) begin
          for (e = 0; e < NQ; e = e + 1) begin
            rdb_pend[e] <= {BV_NUM_SLICES{1'b0}};
            v0_rem[e]   <= {BV_NUM_SLICES{1'b0}};
            for (r = 0; r < NREQ; r = r + 1) begin
              rem[e][r] <= {BV_NUM_SLICES{1'b0}};
            end
          end
        end else begin
          for (e = 0; e < NQ; e = e + 1) begin
            for (r = 0; r < NREQ; r = r + 1) begin
              rem[e][r] <= rem_next[e][r];
            end
            v0_rem[e] <= v0_rem_next[e];
            rdb_pend[e] <= ((rdb_valid && rdb_sel == e[0]) ? {BV_NUM_SLICES{1'b0}} :
                rdb_pend[e]) | rdb_new[e];
          end
          if (launch) begin
            for (r = 0; r < NREQ; r = r + 1) begin
              rem[q_wr_ptr][r] <= launch_need[r] ?
                  range_mask(launch_first[r*SLICE_W+:SLICE_W], launch_last[r*SLICE_W+:SLICE_W]) :
                  {BV_NUM_SLICES{1'b0}};
            end
            v0_rem[q_wr_ptr] <= {{(BV_NUM_SLICES - V0_W) {1'b0}}, launch_v0_set};
          end
        end
      end
    end else begin : g_release_rdb
      // Broadcast of the whole read set one cycle after the unit releases the head
      reg rel_valid;
      reg [BV_TAG_W-1:0] rel_tag;
      reg [BV_NUM_SLICES-1:0] rel_slices;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rel_valid  <= 1'b0;
          rel_tag    <= {BV_TAG_W{1'b0}};
          rel_slices <= {BV_NUM_SLICES{1'b0}};
        end else begin
          rel_valid <= head_release && (q_rdset[q_head] != {BV_NUM_SLICES{1'b0}});
          if (head_release) begin
            rel_tag <= q_tag[q_head];
            rel_slices <= q_rdset[q_head];
          end
        end
      end

      assign rdb_valid = rel_valid;
      assign rdb_tag = rel_tag;
      assign rdb_slices = rel_slices;
      assign head_rdb_new = 1'b0;
      assign head_free = head_release;
    end
  endgenerate

  function automatic [BV_NUM_SLICES-1:0] range_mask;
    input [SLICE_W-1:0] first;
    input [SLICE_W-1:0] last;
    begin
      range_mask = ({BV_NUM_SLICES{1'b1}} << first) &
          ({BV_NUM_SLICES{1'b1}} >> (LAST_SLICE[SLICE_W-1:0] - last));
    end
  endfunction

  // Issue pointer and step
  reg iss_started;
  reg [STEP_W-1:0] iss_step_q;

  assign iss_valid = entry_valid[iss_ptr] & ~entry_issued[iss_ptr];
  assign iss_tag   = q_tag[iss_ptr];
  assign iss_step  = iss_started ? iss_step_q : q_step_first[iss_ptr];
  assign iss_first = (iss_step == q_step_first[iss_ptr]);
  assign iss_last  = (iss_step == q_step_last[iss_ptr]);
  assign iss_data  = q_data[iss_ptr];

  // Queue control
  always @(posedge clk or negedge rst_n) begin : queue_ctl
    integer e;
    integer r;
    if (!rst_n) begin
      entry_valid  <= {NQ{1'b0}};
      entry_issued <= {NQ{1'b0}};
      for (e = 0; e < NQ; e = e + 1) begin
        q_req_done[e] <= {NREQ{1'b0}};
      end
      req_ptr <= {NREQ{1'b0}};
      q_wr_ptr <= 1'b0;
      q_head <= 1'b0;
      iss_ptr <= 1'b0;
      iss_started <= 1'b0;
      iss_step_q <= {STEP_W{1'b0}};
    end else begin
      // Read progress
      for (r = 0; r < NREQ; r = r + 1) begin
        if (req_fin[r]) begin
          q_req_done[req_ptr[r]][r] <= 1'b1;
          req_ptr[r] <= ~req_ptr[r];
        end
      end

      // Issue progress
      if (iss_fire) begin
        if (iss_last) begin
          entry_issued[iss_ptr] <= 1'b1;
          iss_ptr <= ~iss_ptr;
          iss_started <= 1'b0;
        end else begin
          iss_started <= 1'b1;
          iss_step_q  <= iss_step + 1'b1;
        end
      end

      // Free the head, then take a launch
      if (head_free) begin
        entry_valid[q_head] <= 1'b0;
        q_head <= ~q_head;
      end
      if (launch) begin
        entry_valid[q_wr_ptr] <= 1'b1;
        entry_issued[q_wr_ptr] <= 1'b0;
        q_req_done[q_wr_ptr] <= {NREQ{1'b0}};
        q_wr_ptr <= ~q_wr_ptr;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= launch_tag;
      q_step_first[q_wr_ptr] <= launch_step_first;
      q_step_last[q_wr_ptr] <= launch_step_last;
      q_need[q_wr_ptr] <= launch_need;
      q_first[q_wr_ptr] <= launch_first;
      q_last[q_wr_ptr] <= launch_last;
      q_base[q_wr_ptr] <= launch_base;
      q_mask_shift[q_wr_ptr] <= launch_mask_shift;
      q_mask_en[q_wr_ptr] <= launch_mask_en;
      q_v0_set[q_wr_ptr] <= launch_v0_set;
      q_data[q_wr_ptr] <= launch_data;
      q_rdset[q_wr_ptr] <= launch_rdset;
      q_pass_last[q_wr_ptr] <= launch_pass_last;
      q_repeat[q_wr_ptr] <= launch_repeat;
    end
  end

endmodule
