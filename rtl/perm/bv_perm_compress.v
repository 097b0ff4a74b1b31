// Source-slice step of vcompress, in two stages
//
// The first stage finds the selected elements of one vs2 slice and their prefix counts,
// and the second packs them to the bottom and appends them behind the pending elements.
// The caller writes the lower slice of the result once it holds a whole destination slice.
module bv_perm_compress (
    clk,
    sew,
    live,
    window,
    src,
    fill,
    count,
    total,
    pending,
    appended
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;

  // Selection
  input wire [BV_SEW_W-1:0] sew;
  input wire [BV_SLICE_BYTES-1:0] live;
  input wire [BV_SLICE_BYTES-1:0] window;
  input wire [BV_SLICE_W-1:0] src;
  input wire [5:0] fill;
  output wire [5:0] count;
  output wire [6:0] total;

  // Packing, a cycle later
  input wire [2*BV_SLICE_W-1:0] pending;
  output wire [2*BV_SLICE_W-1:0] appended;

  // Selected elements of the slice below vl
  reg [31:0] take;
  integer j;
  always @(*) begin
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      take[j] = window[j] && live[j];
    end
  end

  // Prefix counts in five doubling levels
  reg [5:0] level[0:5][0:BV_SLICE_BYTES-1];
  integer lv;
  always @(*) begin
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) level[0][j] = {5'd0, take[j]};
    for (lv = 0; lv < 5; lv = lv + 1) begin
      for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
        level[lv+1][j] = (j >= (1 << lv)) ? level[lv][j] + level[lv][j-(1<<lv)] : level[lv][j];
      end
    end
  end
  assign count = level[5][BV_SLICE_BYTES-1];
  assign total = {1'b0, fill} + {1'b0, count};

  // Stage register
  reg [31:0] take_q;
  reg [5:0] prefix_q[0:BV_SLICE_BYTES-1];
  reg [BV_SLICE_W-1:0] src_q;
  reg [BV_SEW_W-1:0] sew_q;
  reg [5:0] fill_q;
  always @(posedge clk) begin
    take_q <= take;
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      prefix_q[j] <= (j == 0) ? 6'd0 : level[5][j-1];
    end
    src_q  <= src;
    sew_q  <= sew;
    fill_q <= fill;
  end

  // Pack: output element p is the selected element whose prefix count is p
  reg [255:0] compact;
  integer b;
  integer k;
  reg [4:0] out_elem;
  reg [4:0] offset;
  always @(*) begin
    compact = 256'd0;
    for (b = 0; b < BV_SLICE_BYTES; b = b + 1) begin
      out_elem = b[4:0] >> sew_q;
      offset   = b[4:0] & ((5'd1 << sew_q) - 5'd1);
      for (k = 0; k < BV_SLICE_BYTES; k = k + 1) begin
        if (take_q[k] && prefix_q[k] == {1'b0, out_elem}) begin
          compact[b*8+:8] = compact[b*8+:8] | src_q[{k[4:0]<<sew_q|offset, 3'b000}+:8];
        end
      end
    end
  end

  // Append behind the pending elements
  wire [8:0] fill_bytes = {3'd0, fill_q} << sew_q;
  assign appended = pending | ({256'd0, compact} << {fill_bytes, 3'b000});

endmodule
