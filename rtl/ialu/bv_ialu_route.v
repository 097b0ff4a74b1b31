// Operand routing: a part of a source slice extended to the step element width
module bv_ialu_route (
    slice,
    ratio,
    part,
    lw,
    sgn,
    lanes
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SLICE_W-1:0] slice;
  input wire [IALU_RATIO_W-1:0] ratio;
  input wire [IALU_PART_W-1:0] part;
  input wire [BV_SEW_W-1:0] lw;
  input wire sgn;
  output reg [BV_SLICE_W-1:0] lanes;

  // Elements of 2^from_log bytes at the bottom of src become 2^to_log bytes wide
  function automatic [BV_SLICE_W-1:0] extend;
    input [BV_SLICE_W-1:0] src;
    input integer from_log;
    input integer to_log;
    input sgn_ext;
    integer ob;
    integer idx;
    integer bi;
    begin
      for (ob = 0; ob < BV_SLICE_BYTES; ob = ob + 1) begin
        idx = ob >> to_log;
        bi  = ob - (idx << to_log);
        if (bi < (1 << from_log)) begin
          extend[ob*8+:8] = src[((idx<<from_log)+bi)*8+:8];
        end else begin
          extend[ob*8+:8] = {8{sgn_ext & src[((idx<<from_log)+(1<<from_log))*8-1]}};
        end
      end
    end
  endfunction

  reg [BV_SLICE_W-1:0] picked;

  always @(*) begin
    case (ratio)
      2'd1: picked = {{(BV_SLICE_W / 2) {1'b0}}, slice[part[0]*(BV_SLICE_W/2)+:BV_SLICE_W/2]};
      2'd2: picked = {{(BV_SLICE_W * 3 / 4) {1'b0}}, slice[part[1:0]*(BV_SLICE_W/4)+:BV_SLICE_W/4]};
      2'd3: picked = {{(BV_SLICE_W * 7 / 8) {1'b0}}, slice[part*(BV_SLICE_W/8)+:BV_SLICE_W/8]};
      default: picked = slice;
    endcase
    lanes = slice;
    case ({
      lw, ratio
    })
      {2'd1, 2'd1} : lanes = extend(picked, 0, 1, sgn);
      {2'd2, 2'd1} : lanes = extend(picked, 1, 2, sgn);
      {2'd2, 2'd2} : lanes = extend(picked, 0, 2, sgn);
      {2'd3, 2'd1} : lanes = extend(picked, 2, 3, sgn);
      {2'd3, 2'd2} : lanes = extend(picked, 1, 3, sgn);
      {2'd3, 2'd3} : lanes = extend(picked, 0, 3, sgn);
      default: ;
    endcase
  end

endmodule
