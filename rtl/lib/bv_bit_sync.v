// Level synchronizer for one bit from another reset domain
module bv_bit_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire sync_in,
    output wire sync_out
);

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], sync_in};
    end
  end

  assign sync_out = sync_q[STAGES-1];

endmodule
