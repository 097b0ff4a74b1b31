// Occupancy checks of bv_wr_buf, bound into every instance
module bv_wr_buf_chk #(
    parameter int DEPTH   = 8,
    parameter int COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic wb_push,
    input logic wb_pop,
    input logic [COUNT_W-1:0] wb_count,
    input logic [COUNT_W-1:0] wres
);

  // A result always finds the place its step reserved
  assert property (@(posedge clk) disable iff (!rst_n) wres <= COUNT_W'(DEPTH))
  else $error("wr_buf: %0d places reserved in a buffer of %0d", wres, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) wb_count <= wres)
  else $error("wr_buf: %0d results held against %0d reservations", wb_count, wres);

  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> wb_count < COUNT_W'(DEPTH) ||
                   wb_pop)
  else $error("wr_buf: push into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n) wb_pop |-> wb_count != '0)
  else $error("wr_buf: pop from an empty buffer");

endmodule

bind bv_wr_buf bv_wr_buf_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_wr_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wb_push(wb_push),
    .wb_pop(wb_pop),
    .wb_count(wb_count),
    .wres(wres)
);
