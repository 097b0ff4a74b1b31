// Scoreboard properties of one slice, instanced by bv_seq_sb_formal

module bv_seq_sb_slice_formal #(
    parameter int TAGS = 16,
    parameter int SLICES = 32,
    parameter int NRDB = 3,
    parameter int NWRB = 2,
    parameter int NCMP = 3,
    localparam int TAG_W = $clog2(TAGS),
    localparam int SLICE_W = $clog2(SLICES)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    SLICE_W-1:0] index,
    input logic [       TAGS-1:0] live,
    input logic [       TAGS-1:0] busy,
    input logic [      TAG_W-1:0] head_tag,
    input logic [  TAGS*TAGS-1:0] older_pair,
    input logic [       TAGS-1:0] prev_alloc,
    input logic                   alloc_valid,
    input logic [      TAG_W-1:0] alloc_tag,
    input logic [     SLICES-1:0] alloc_rdset,
    input logic [     SLICES-1:0] alloc_wrset,
    input logic [       NRDB-1:0] rdb_valid,
    input logic [ NRDB*TAG_W-1:0] rdb_tag,
    input logic [NRDB*SLICES-1:0] rdb_slices,
    input logic [       NWRB-1:0] wrb_valid,
    input logic [ NWRB*TAG_W-1:0] wrb_tag,
    input logic [NWRB*SLICES-1:0] wrb_slices,
    input logic [       NCMP-1:0] cmp_valid,
    input logic [ NCMP*TAG_W-1:0] cmp_tag,
    input logic [TAGS*SLICES-1:0] pend_rd,
    input logic [TAGS*SLICES-1:0] pend_wr,
    input logic [TAGS*SLICES-1:0] rd_ok,
    input logic [TAGS*SLICES-1:0] wr_ok
);

`ifndef BV_PROVE
`ifdef FORMAL
  `define BV_PROVE(name, expr) always_comb if (rst_n) name: assert (expr);
`else
  `define BV_PROVE(name, expr) name: assert property (@(posedge clk) disable iff (!rst_n) expr);
`endif
`endif

  // This slice of every tag and port
  // The vectors are regrouped by slice first, so that the variable index picks one word
  // instead of shifting each tag's bits.
  logic [SLICES-1:0][TAGS-1:0] slice_pend_rd;
  logic [SLICES-1:0][TAGS-1:0] slice_pend_wr;
  logic [SLICES-1:0][TAGS-1:0] slice_rd_ok;
  logic [SLICES-1:0][TAGS-1:0] slice_wr_ok;
  logic [SLICES-1:0][NRDB-1:0] slice_rdb;
  logic [SLICES-1:0][NWRB-1:0] slice_wrb;
  logic [SLICES-1:0][     1:0] slice_alloc;

  always_comb begin
    for (int a = 0; a < SLICES; a++) begin
      for (int t = 0; t < TAGS; t++) begin
        slice_pend_rd[a][t] = pend_rd[t*SLICES+a];
        slice_pend_wr[a][t] = pend_wr[t*SLICES+a];
        slice_rd_ok[a][t]   = rd_ok[t*SLICES+a];
        slice_wr_ok[a][t]   = wr_ok[t*SLICES+a];
      end
      for (int k = 0; k < NRDB; k++) slice_rdb[a][k] = rdb_valid[k] && rdb_slices[k*SLICES+a];
      for (int k = 0; k < NWRB; k++) slice_wrb[a][k] = wrb_valid[k] && wrb_slices[k*SLICES+a];
      slice_alloc[a] = {alloc_wrset[a], alloc_rdset[a]};
    end
  end

  logic [TAGS-1:0] tag_pend_rd;
  logic [TAGS-1:0] tag_pend_wr;
  logic [TAGS-1:0] tag_rd_ok;
  logic [TAGS-1:0] tag_wr_ok;
  logic [NRDB-1:0] rdb_hit;
  logic [NWRB-1:0] wrb_hit;
  logic [     1:0] alloc_bits;

  assign tag_pend_rd = slice_pend_rd[index];
  assign tag_pend_wr = slice_pend_wr[index];
  assign tag_rd_ok   = slice_rd_ok[index];
  assign tag_wr_ok   = slice_wr_ok[index];
  assign rdb_hit     = slice_rdb[index];
  assign wrb_hit     = slice_wrb[index];
  assign alloc_bits  = slice_alloc[index];

  // Reference pending bits: loaded at allocation, cleared by a broadcast of this slice
  // or by completion
  logic [TAGS-1:0] ref_rd_q;
  logic [TAGS-1:0] ref_wr_q;
  logic [TAGS-1:0] ref_rd_next;
  logic [TAGS-1:0] ref_wr_next;

  always_comb begin
    ref_rd_next = ref_rd_q;
    ref_wr_next = ref_wr_q;
    for (int k = 0; k < NRDB; k++) begin
      if (rdb_hit[k]) begin
        ref_rd_next[rdb_tag[k*TAG_W+:TAG_W]] = 1'b0;
      end
    end
    for (int k = 0; k < NWRB; k++) begin
      if (wrb_hit[k]) begin
        ref_wr_next[wrb_tag[k*TAG_W+:TAG_W]] = 1'b0;
      end
    end
    for (int k = 0; k < NCMP; k++) begin
      if (cmp_valid[k]) begin
        ref_rd_next[cmp_tag[k*TAG_W+:TAG_W]] = 1'b0;
        ref_wr_next[cmp_tag[k*TAG_W+:TAG_W]] = 1'b0;
      end
    end
    if (alloc_valid) begin
      ref_rd_next[alloc_tag] = alloc_bits[0];
      ref_wr_next[alloc_tag] = alloc_bits[1];
    end
  end

  // Older live writers (older_rd) and older live accesses (older_wr) of every tag
  logic [TAGS-1:0] older_rd;
  logic [TAGS-1:0] older_wr;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      older_rd[t] = 1'b0;
      older_wr[t] = 1'b0;
      for (int x = 0; x < TAGS; x++) begin
        if (older_pair[x*TAGS+t]) begin
          older_rd[t] = older_rd[t] | ref_wr_q[x];
          older_wr[t] = older_wr[t] | ref_wr_q[x] | ref_rd_q[x];
        end
      end
    end
  end

  logic [TAGS-1:0] prev_pend_rd_q;
  logic [TAGS-1:0] prev_pend_wr_q;
  logic [TAGS-1:0] exp_rd_ok_q;
  logic [TAGS-1:0] exp_wr_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rd_q       <= '0;
      ref_wr_q       <= '0;
      prev_pend_rd_q <= '0;
      prev_pend_wr_q <= '0;
      exp_rd_ok_q    <= '0;
      exp_wr_ok_q    <= '0;
    end else begin
      ref_rd_q       <= ref_rd_next;
      ref_wr_q       <= ref_wr_next;
      prev_pend_rd_q <= tag_pend_rd;
      prev_pend_wr_q <= tag_pend_wr;
      exp_rd_ok_q    <= ~older_rd;
      exp_wr_ok_q    <= ~older_wr;
    end
  end

  // No read permission for a slice that an older live tag still has to write
  `BV_PROVE(sb_raw_safe, (tag_rd_ok & live & older_rd) == '0)

  // No write permission past an older pending reader or writer
  `BV_PROVE(sb_war_waw_safe, (tag_wr_ok & live & older_wr) == '0)

  // Pending sets only shrink, except for the tag allocated at the last edge
  `BV_PROVE(
      sb_pend_shrink,
      (((tag_pend_rd & ~prev_pend_rd_q) | (tag_pend_wr & ~prev_pend_wr_q)) & ~prev_alloc) == '0)

  // The oldest live tag may read and write
  `BV_PROVE(sb_progress, !live[head_tag] || (tag_rd_ok[head_tag] && tag_wr_ok[head_tag]))

  // Nothing is left pending from the cycle after completion until the tag is reused
  `BV_PROVE(sb_cmp_empty, ((tag_pend_rd | tag_pend_wr) & ~busy) == '0)

  // Every broadcast clears its own tag and nothing else clears a bit
  `BV_PROVE(sb_pend_match, tag_pend_rd == ref_rd_q && tag_pend_wr == ref_wr_q)

  // Permissions are last cycle's blocking sets, so nothing waits without an older live
  // access behind it
  `BV_PROVE(sb_ok_exact, tag_rd_ok == exp_rd_ok_q && tag_wr_ok == exp_wr_ok_q)

endmodule
