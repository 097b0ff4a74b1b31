// Source operand routing: a whole slice, or for widening one half of it with
// every element extended to twice its width
module bv_imul_route (
    input wire [255:0] slice,
    input wire wide,
    input wire part,
    input wire [1:0] sew,
    input wire sgn,
    output reg [255:0] lanes
);

  always @(*) begin : route
    integer l;
    integer e;
    reg [127:0] half;
    reg [31:0] src;
    half  = part ? slice[255:128] : slice[127:0];
    lanes = slice;
    if (wide) begin
      lanes = 256'd0;
      for (l = 0; l < 4; l = l + 1) begin
        src = half[l*32+:32];
        case (sew)
          2'd0: begin
            for (e = 0; e < 4; e = e + 1) begin
              lanes[l*64+e*16+:16] = {{8{sgn & src[e*8+7]}}, src[e*8+:8]};
            end
          end
          2'd1: begin
            for (e = 0; e < 2; e = e + 1) begin
              lanes[l*64+e*32+:32] = {{16{sgn & src[e*16+15]}}, src[e*16+:16]};
            end
          end
          default: lanes[l*64+:64] = {{32{sgn & src[31]}}, src};
        endcase
      end
    end
  end

endmodule
