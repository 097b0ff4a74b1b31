// Bound assertions of bv_disp
module bv_disp_chk (
    clk,
    rst_n,
    disp_req_valid,
    disp_req_ready,
    disp_rsp_valid,
    disp_rsp_ready,
    disp_rsp_status,
    disp_rsp_cause,
    disp_rsp_tval,
    disp_rsp_result,
    disp_rsp_vl_valid,
    disp_rsp_vl,
    disp_trap_ack,
    disp_iss_valid,
    seq_iss_ready,
    disp_iss_uop,
    disp_prb_valid,
    lsu_prb_ready,
    lsu_ans_valid,
    xres_valid,
    disp_idle,
    queue_full,
    queue_count,
    cfg_set,
    illegal_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_disp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int QUEUE_COUNT_W = $clog2(BV_DISP_QUEUE_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic disp_req_valid;
  input logic disp_req_ready;
  input logic disp_rsp_valid;
  input logic disp_rsp_ready;
  input logic [BV_RSP_STATUS_W-1:0] disp_rsp_status;
  input logic [BV_CAUSE_W-1:0] disp_rsp_cause;
  input logic [BV_XLEN-1:0] disp_rsp_tval;
  input logic [BV_XLEN-1:0] disp_rsp_result;
  input logic disp_rsp_vl_valid;
  input logic [BV_VL_W-1:0] disp_rsp_vl;
  input logic disp_trap_ack;
  input logic disp_iss_valid;
  input logic seq_iss_ready;
  input logic [BV_UOP_W-1:0] disp_iss_uop;
  input logic disp_prb_valid;
  input logic lsu_prb_ready;
  input logic lsu_ans_valid;
  input logic xres_valid;
  input logic disp_idle;
  input logic queue_full;
  input logic [QUEUE_COUNT_W-1:0] queue_count;
  input logic cfg_set;
  input logic illegal_s1;

  wire req_fire = disp_req_valid && disp_req_ready;
  wire rsp_fire = disp_rsp_valid && disp_rsp_ready;
  wire rsp_trap = rsp_fire && (disp_rsp_status != BV_RSP_ACCEPT);
  wire iss_fire = disp_iss_valid && seq_iss_ready;
  wire prb_fire = disp_prb_valid && lsu_prb_ready;
  wire [BV_UNIT_W-1:0] iss_unit = disp_iss_uop[BV_UOP_UNIT_LSB+:BV_UNIT_W];
  wire iss_mem = (iss_unit == BV_UNIT_LD) || (iss_unit == BV_UNIT_ST);

  // Bookkeeping
  int pending;
  int probes_open;
  int xres_open;
  logic trap_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 0;
      probes_open <= 0;
      xres_open <= 0;
      trap_window <= 1'b0;
    end else begin
      // A trap response discards every request taken after it
      if (rsp_trap) pending <= 0;
      else pending <= pending + int'(req_fire) - int'(rsp_fire);
      probes_open <= probes_open + int'(prb_fire) - int'(lsu_ans_valid);
      xres_open   <= xres_open + int'(iss_fire && disp_iss_uop[BV_UOP_XD_BIT]) - int'(xres_valid);
      if (rsp_trap) trap_window <= 1'b1;
      else if (disp_trap_ack) trap_window <= 1'b0;
    end
  end

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Reset, sampled on the clock on purpose to see the outputs while rst_n is low
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !disp_req_ready && !disp_rsp_valid && !disp_iss_valid
                                             && !disp_prb_valid);
  /* verilator lint_on SYNCASYNCNET */

  // Exactly one response per request, in order
  a_rsp_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> pending > 0);
  a_idle_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) disp_idle |-> pending == 0);
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_rsp_valid && !disp_rsp_ready |=> disp_rsp_valid && $stable(
      disp_rsp_status
  ) && $stable(
      disp_rsp_cause
  ) && $stable(
      disp_rsp_tval
  ) && $stable(
      disp_rsp_result
  ) && $stable(
      disp_rsp_vl_valid
  ) && $stable(
      disp_rsp_vl
  ));
  a_illegal_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_rsp_valid && disp_rsp_status == BV_RSP_ILLEGAL |-> disp_rsp_cause == BV_CAUSE_ILLEGAL_INSN);
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) disp_rsp_valid |-> disp_rsp_status inside {BV_RSP_ACCEPT, BV_RSP_ILLEGAL, BV_RSP_FAULT});

  // Trap window
  a_no_req_in_trap_window :
  assert property (@(posedge clk) disable iff (!rst_n) trap_window |-> !req_fire);
  a_no_req_at_trap_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_trap |-> !req_fire);

  // Queue bound
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full |-> !req_fire);
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= BV_DISP_QUEUE_DEPTH);

  // Memory micro-ops move on both channels together and block later issue
  a_prb_with_iss :
  assert property (@(posedge clk) disable iff (!rst_n) prb_fire == (iss_fire && iss_mem));
  a_no_iss_while_probe :
  assert property (@(posedge clk) disable iff (!rst_n) probes_open > 0 |-> !disp_iss_valid);
  a_no_iss_while_xres :
  assert property (@(posedge clk) disable iff (!rst_n) xres_open > 0 |-> !disp_iss_valid);
  a_ans_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ans_valid |-> probes_open > 0);

  // The issued micro-op does work
  a_iss_has_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_fire |-> {1'b0, disp_iss_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W]}
                   < disp_iss_uop[BV_UOP_VL_LSB+:BV_VL_W]);

  // vtype and vl are written from the encoding check alone
  a_cfg_set_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_set |-> !illegal_s1);

  c_trap_then_req :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_trap ##[1:20] disp_trap_ack ##[1:5] req_fire);

endmodule

bind bv_disp bv_disp_chk u_disp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .disp_req_valid   (disp_req_valid),
    .disp_req_ready   (disp_req_ready),
    .disp_rsp_valid   (disp_rsp_valid),
    .disp_rsp_ready   (disp_rsp_ready),
    .disp_rsp_status  (disp_rsp_status),
    .disp_rsp_cause   (disp_rsp_cause),
    .disp_rsp_tval    (disp_rsp_tval),
    .disp_rsp_result  (disp_rsp_result),
    .disp_rsp_vl_valid(disp_rsp_vl_valid),
    .disp_rsp_vl      (disp_rsp_vl),
    .disp_trap_ack    (disp_trap_ack),
    .disp_iss_valid   (disp_iss_valid),
    .seq_iss_ready    (seq_iss_ready),
    .disp_iss_uop     (disp_iss_uop),
    .disp_prb_valid   (disp_prb_valid),
    .lsu_prb_ready    (lsu_prb_ready),
    .lsu_ans_valid    (lsu_ans_valid),
    .xres_valid       (xres_valid),
    .disp_idle        (disp_idle),
    .queue_full       (queue_full),
    .queue_count      (u_queue.queue_count_q),
    .cfg_set          (cfg_set),
    .illegal_s1       (illegal_s1)
);
