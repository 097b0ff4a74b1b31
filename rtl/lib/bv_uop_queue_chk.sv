// Queue and operand-queue checks of bv_uop_queue, bound into every instance
module bv_uop_queue_chk #(
    parameter int NREQ = 3,
    parameter int REQ_DEPTH = 6,
    parameter int COUNT_W = 3,
    parameter int RELEASE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic launch_valid,
    input logic launch_ready,
    input logic [1:0] entry_valid,
    input logic iss_fire,
    input logic iss_valid,
    input logic [NREQ-1:0] opq_pop,
    input logic [NREQ*COUNT_W-1:0] opq_count,
    input logic rdb_valid,
    input logic head_valid,
    input logic head_req_done,
    input logic head_rdb_new,
    input logic head_release,
    input logic head_issued,
    input logic [NREQ-1:0] head_done_now
);

  // Launch only into a free entry, issue only from a launched and unissued one
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid && launch_ready |->
                   !(entry_valid[0] && entry_valid[1]))
  else $error("uop_queue: launch into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) iss_fire |-> iss_valid)
  else $error("uop_queue: issue without a micro-op");

  // Operand queues never pop empty nor hold more than their depth
  for (genvar r = 0; r < NREQ; r++) begin : g_opq
    wire [COUNT_W-1:0] count = opq_count[r*COUNT_W+:COUNT_W];

    assert property (@(posedge clk) disable iff (!rst_n) opq_pop[r] |-> count != '0)
    else $error("uop_queue: requester %0d queue popped while empty", r);

    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(REQ_DEPTH))
    else $error("uop_queue: requester %0d queue holds %0d slices", r, count);
  end

  // A read broadcast belongs to a queued micro-op, or with RELEASE to the head released
  // in the cycle before
  if (RELEASE == 0) begin : g_rdb_own
    assert property (@(posedge clk) disable iff (!rst_n) rdb_valid |-> entry_valid != 2'b00)
    else $error("uop_queue: read broadcast with an empty queue");
  end else begin : g_rdb_release
    assert property (@(posedge clk) disable iff (!rst_n) rdb_valid |-> $past(head_release))
    else $error("uop_queue: read broadcast without a release");
  end

  // The head is freed without looking at this cycle's broadcasts, which is safe only
  // while a head that every requester is done with has none
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_req_done |->
                   !head_rdb_new)
  else $error("uop_queue: read broadcast for a head that every requester is done with");

  // A unit that frees the head itself does so only after issue and its last read
  assert property (@(posedge clk) disable iff (!rst_n) head_release |->
                   head_valid && head_issued && (&head_done_now))
  else $error("uop_queue: head released before issue or before its reads");

endmodule

bind bv_uop_queue bv_uop_queue_chk #(
    .NREQ(NREQ),
    .REQ_DEPTH(REQ_DEPTH),
    .COUNT_W(COUNT_W),
    .RELEASE(RELEASE)
) u_uop_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .launch_valid(launch_valid),
    .launch_ready(launch_ready),
    .entry_valid(entry_valid),
    .iss_fire(iss_fire),
    .iss_valid(iss_valid),
    .opq_pop(opq_pop),
    .opq_count(opq_count),
    .rdb_valid(rdb_valid),
    .head_valid(entry_valid[q_head]),
    .head_req_done(&q_req_done[q_head]),
    .head_rdb_new(head_rdb_new),
    .head_release(RELEASE != 0 && head_release),
    .head_issued(entry_issued[q_head]),
    .head_done_now(head_done_now)
);
