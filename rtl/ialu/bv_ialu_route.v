// Operand routing: a part of a source slice extended to the step element width
module bv_ialu_route (
    input wire [255:0] slice,
    input wire [1:0] ratio,
    input wire [2:0] part,
    input wire [1:0] lw,
    input wire sgn,
    output reg [255:0] lanes
);

  // Elements of 2^from_log bytes at the bottom of src become 2^to_log bytes wide
  function automatic [255:0] extend;
    input [255:0] src;
    input integer from_log;
    input integer to_log;
    input sgn_ext;
    integer ob;
    integer idx;
    integer bi;
    begin
      for (ob = 0; ob < 32; ob = ob + 1) begin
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

  reg [255:0] picked;

  always @(*) begin
    case (ratio)
      2'd1: picked = {128'd0, slice[part[0]*128+:128]};
      2'd2: picked = {192'd0, slice[part[1:0]*64+:64]};
      2'd3: picked = {224'd0, slice[part*32+:32]};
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
