// Carry-save adder tree: ROWS rows of W bits down to OUT_ROWS rows, modulo 2^W
//
// Each level adds the rows in groups of three with full adders and passes one or two
// leftover rows on, then the module instantiates itself for the rows that remain.
// Fewer than OUT_ROWS rows at the input are padded with zero rows.
module bv_fma_csa #(
    parameter integer ROWS = 3,
    parameter integer W = 8,
    parameter integer OUT_ROWS = 2
) (
    input wire [ROWS*W-1:0] csa_rows,
    output wire [OUT_ROWS*W-1:0] csa_out
);

  localparam integer GROUPS = ROWS / 3;
  localparam integer LEFT = ROWS - 3 * GROUPS;
  localparam integer NEXT = 2 * GROUPS + LEFT;

  genvar g;
  generate
    if (ROWS == OUT_ROWS) begin : g_done
      assign csa_out = csa_rows;
    end else if (ROWS < OUT_ROWS) begin : g_pad
      assign csa_out = {{((OUT_ROWS - ROWS) * W) {1'b0}}, csa_rows};
    end else begin : g_level
      wire [NEXT*W-1:0] next_rows;

      for (g = 0; g < GROUPS; g = g + 1) begin : g_adder
        wire [W-1:0] x = csa_rows[3*g*W+:W];
        wire [W-1:0] y = csa_rows[(3*g+1)*W+:W];
        wire [W-1:0] z = csa_rows[(3*g+2)*W+:W];
        // The carry out of the top bit is dropped, the sum being modulo 2^W
        wire [W-2:0] majority = (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0])
            | (y[W-2:0] & z[W-2:0]);

        assign next_rows[2*g*W+:W] = x ^ y ^ z;
        assign next_rows[(2*g+1)*W+:W] = {majority, 1'b0};
      end

      if (LEFT > 0) begin : g_left
        assign next_rows[2*GROUPS*W+:LEFT*W] = csa_rows[3*GROUPS*W+:LEFT*W];
      end

      bv_fma_csa #(
          .ROWS(NEXT),
          .W(W),
          .OUT_ROWS(OUT_ROWS)
      ) u_next (
          .csa_rows(next_rows),
          .csa_out (csa_out)
      );
    end
  endgenerate

endmodule
