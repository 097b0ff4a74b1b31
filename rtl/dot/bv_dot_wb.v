// Result assembly and elastic write buffer of bv_dot
//
// Step information travels beside the trees. Results of one destination slice
// are merged into an assembly register and pushed into the write buffer with the
// step that ends the slice, so each slice is written once. A step that ends a
// slice reserves its buffer place at issue, so the trees never stall.
module bv_dot_wb (
    input wire clk,
    input wire rst_n,

    // Issued step
    input wire step_valid,
    input wire [3:0] step_tag,
    input wire [5:0] step_slice,
    input wire [2:0] step_pos,
    input wire [3:0] step_act,
    input wire step_write,
    input wire step_last,
    output wire wb_room,

    // Tree results
    input wire [4*32-1:0] tree_res_s6,
    input wire [ 4*5-1:0] tree_flags_s6,

    // Register file write
    input wire [16*64-1:0] seq_wr_ok,
    output wire dot_wr_valid,
    output wire [5:0] dot_wr_slice,
    output wire [3:0] dot_wr_tag,
    output wire [255:0] dot_wr_data,
    output wire [31:0] dot_wr_be,
    input wire vrf_wr_grant,

    // Write broadcast and completion
    output reg dot_wrb_valid,
    output reg [3:0] dot_wrb_tag,
    output reg [63:0] dot_wrb_slices,
    output reg dot_cmp_valid,
    output reg [3:0] dot_cmp_tag,
    output reg [4:0] dot_cmp_fflags
);

  localparam integer NTREE = 4;
  localparam integer NSTAGE = 7;
  localparam integer WBUF_DEPTH = 8;
  localparam [3:0] WBUF_LIMIT = 4'd8;

  integer i;
  integer j;

  reg [3:0] wres;
  assign wb_room = (wres < WBUF_LIMIT);

  // Step information beside the trees
  localparam integer META_W = 1 + 4 + 6 + 3 + NTREE + 1 + 1;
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
  wire m_valid = m6[META_W-1];
  wire [3:0] m_tag = m6[META_W-2-:4];
  wire [5:0] m_slice = m6[META_W-6-:6];
  wire [2:0] m_pos = m6[META_W-12-:3];
  wire [NTREE-1:0] m_act = m6[2+:NTREE];
  wire m_write = m6[1];
  wire m_last = m6[0];

  // Destination slice assembly
  reg [255:0] asm_data;
  reg [31:0] asm_be;
  reg [4:0] flag_acc;
  reg [255:0] out_data;
  reg [31:0] out_be;
  reg [4:0] step_flags;
  reg [2:0] elem_pos;

  always @(*) begin
    out_data = asm_data;
    out_be = asm_be;
    step_flags = 5'd0;
    for (j = 0; j < NTREE; j = j + 1) begin
      elem_pos = m_pos + j[2:0];
      if (m_act[j]) begin
        out_data[elem_pos*32+:32] = tree_res_s6[j*32+:32];
        out_be[elem_pos*4+:4] = 4'hf;
        step_flags = step_flags | tree_flags_s6[j*5+:5];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_be   <= 32'd0;
      flag_acc <= 5'd0;
    end else if (m_valid) begin
      asm_be   <= m_write ? 32'd0 : out_be;
      flag_acc <= m_last ? 5'd0 : (flag_acc | step_flags);
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      asm_data <= out_data;
    end
  end

  // Elastic write buffer
  localparam integer WB_W = 6 + 256 + 32 + 4 + 1 + 5;
  reg [WB_W-1:0] wbuf[0:WBUF_DEPTH-1];
  reg [2:0] wb_rd;
  reg [2:0] wb_wr;
  reg [3:0] wb_count;
  reg wr_hold;
  wire [WB_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[5];
  wire [4:0] wb_flags = wb_head[4:0];
  wire wb_push = m_valid & m_write;
  wire wb_pop = dot_wr_valid & vrf_wr_grant;

  assign dot_wr_slice = wb_head[WB_W-1-:6];
  assign dot_wr_data = wb_head[WB_W-7-:256];
  assign dot_wr_be = wb_head[WB_W-263-:32];
  assign dot_wr_tag = wb_head[WB_W-295-:4];
  assign dot_wr_valid = (wb_count != 4'd0) & (wr_hold | seq_wr_ok[{dot_wr_tag, dot_wr_slice}]);

  always @(posedge clk) begin
    if (wb_push) begin
      wbuf[wb_wr] <= {m_slice, out_data, out_be, m_tag, m_last, flag_acc | step_flags};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd <= 3'd0;
      wb_wr <= 3'd0;
      wb_count <= 4'd0;
      wr_hold <= 1'b0;
      wres <= 4'd0;
    end else begin
      wr_hold <= dot_wr_valid & ~vrf_wr_grant;
      if (wb_push) begin
        wb_wr <= wb_wr + 3'd1;
      end
      if (wb_pop) begin
        wb_rd <= wb_rd + 3'd1;
      end
      wb_count <= wb_count + {3'd0, wb_push} - {3'd0, wb_pop};
      wres <= wres + {3'd0, step_valid & step_write} - {3'd0, wb_pop};
    end
  end

  // Write broadcast, then completion
  reg cmp_pend;
  reg [3:0] cmp_pend_tag;
  reg [4:0] cmp_pend_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_wrb_valid <= 1'b0;
      dot_wrb_tag <= 4'd0;
      dot_wrb_slices <= 64'd0;
      cmp_pend <= 1'b0;
      cmp_pend_tag <= 4'd0;
      cmp_pend_flags <= 5'd0;
      dot_cmp_valid <= 1'b0;
      dot_cmp_tag <= 4'd0;
      dot_cmp_fflags <= 5'd0;
    end else begin
      dot_wrb_valid <= wb_pop;
      dot_wrb_tag <= dot_wr_tag;
      dot_wrb_slices <= 64'd1 << dot_wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= dot_wr_tag;
      cmp_pend_flags <= wb_flags;
      dot_cmp_valid <= cmp_pend;
      dot_cmp_tag <= cmp_pend_tag;
      dot_cmp_fflags <= cmp_pend_flags;
    end
  end

endmodule
