// Significand multiplier split over two stages
//
// Stage 1 recodes mul_b_s0 into radix-4 Booth digits, forms one partial product per
// digit and reduces them in a carry-save tree to four rows, which are registered.
// Stage 2 takes the four rows to two and adds them. The last two tree levels and the
// carry-propagate add sit in stage 2 because stage 1 also unpacks the operands
// behind the control input.
module bv_fma_mul #(
    parameter integer MW = 53
) (
    input wire clk,
    input wire [MW-1:0] mul_a_s0,
    input wire [MW-1:0] mul_b_s0,
    output wire [2*MW-1:0] mul_prod_s1
);

  localparam integer PW = 2 * MW;
  localparam integer DIGITS = MW / 2 + 1;
  localparam integer PPW = MW + 2;
  localparam integer ROWS = DIGITS + 1;
  localparam integer SPLIT_ROWS = 4;

  // Sign extension of the partial products is replaced by an inverted sign bit on top
  // of each row and this constant, which subtracts the weight of every such bit.
  function [PW-1:0] sign_offset;
    input integer digits;
    integer k;
    reg [PW-1:0] total;
    begin
      total = {PW{1'b0}};
      for (k = 0; k < digits; k = k + 1) begin
        if (PPW + 2 * k < PW) total = total + ({{(PW - 1) {1'b0}}, 1'b1} << (PPW + 2 * k));
      end
      sign_offset = ~total + 1'b1;
    end
  endfunction

  localparam [PW-1:0] SIGN_OFFSET = sign_offset(DIGITS);

  // Booth digits and partial products
  wire [ 2*DIGITS:0] b_ext = {{(2 * DIGITS - MW) {1'b0}}, mul_b_s0, 1'b0};
  wire [ DIGITS-1:0] digit_neg;
  wire [ROWS*PW-1:0] pp_rows;

  genvar i;
  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_digit
      wire [2:0] triplet = b_ext[2*i+:3];
      wire sel_one = triplet[1] ^ triplet[0];
      wire sel_two = (triplet[2] & ~triplet[1] & ~triplet[0]) | (~triplet[2] & triplet[1] & triplet[0]);
      wire [PPW-1:0] magnitude = ({PPW{sel_one}} & {2'b00, mul_a_s0})
          | ({PPW{sel_two}} & {1'b0, mul_a_s0, 1'b0});
      wire [PPW-1:0] product = magnitude ^ {PPW{triplet[2]}};
      wire [PW-1:0] row = {{(PW - PPW - 1) {1'b0}}, ~product[PPW-1], product};

      assign digit_neg[i] = triplet[2];
      assign pp_rows[i*PW+:PW] = row << (2 * i);
    end

    // The +1 of each negated digit goes into the constant row, below the offset bits
    for (i = 0; i < PW; i = i + 1) begin : g_fix
      if (i % 2 == 0 && i / 2 < DIGITS) begin : g_neg
        assign pp_rows[DIGITS*PW+i] = SIGN_OFFSET[i] | digit_neg[i/2];
      end else begin : g_const
        assign pp_rows[DIGITS*PW+i] = SIGN_OFFSET[i];
      end
    end
  endgenerate

  // Carry-save reduction, first levels
  wire [SPLIT_ROWS*PW-1:0] tree_rows;

  bv_fma_csa #(
      .ROWS(ROWS),
      .W(PW),
      .OUT_ROWS(SPLIT_ROWS)
  ) u_tree (
      .csa_rows(pp_rows),
      .csa_out (tree_rows)
  );

  reg [SPLIT_ROWS*PW-1:0] rows_s1;

  always @(posedge clk) begin
    rows_s1 <= tree_rows;
  end

  // Last levels and final sum, modulo 2^PW as the product fits
  wire [2*PW-1:0] last_rows;

  bv_fma_csa #(
      .ROWS(SPLIT_ROWS),
      .W(PW),
      .OUT_ROWS(2)
  ) u_last (
      .csa_rows(rows_s1),
      .csa_out (last_rows)
  );

  assign mul_prod_s1 = last_rows[PW-1:0] + last_rows[2*PW-1:PW];

endmodule
