// Table and accuracy checks of the floating-point reference functions

module tb_ref_fp;

  `include "bv_ref_fp.svh"

  localparam int MAX_REPORTS = 20;
  localparam int DOT_GROUPS = 100000;
  localparam int EXACT_WIDTH = 768;
  // Exact sums count in units of 2^-298, the LSB of an FP32 product
  localparam int EXACT_LSB = -298;

  typedef logic [EXACT_WIDTH-1:0] exact_t;

  int passed;
  int failed;
  int reported;
  int dot_rounding_differs;
  string case_dir;

  function automatic void record(input logic ok, input string name, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < MAX_REPORTS) $display("FAIL fpref/%s %s", name, what);
      reported++;
    end
  endfunction

  // One table line
  function automatic void check_line(input string name, input string line);
    string op;
    logic [1:0] fmt;
    logic [2:0] aux;
    logic [2:0] rm;
    logic [127:0] a, b;
    logic [63:0] c;
    logic [63:0] expected;
    logic [4:0] expected_flags;
    logic [63:0] result;
    logic [4:0] flags;
    int fields;

    fields = $sscanf(line, "%s %h %h %h %h %h %h %h %h", op, fmt, aux, rm, a, b, c, expected,
                     expected_flags);
    if (fields != 9) begin
      record(1'b0, name, {"unreadable line: ", line});
      return;
    end

    flags  = '0;
    result = '0;
    case (op)
      "fma": result = bv_fp_fma(fmt, a[63:0], b[63:0], c, rm, flags);
      "add": result = bv_fp_add(fmt, a[63:0], b[63:0], rm, flags);
      "sub": result = bv_fp_sub(fmt, a[63:0], b[63:0], rm, flags);
      "mul": result = bv_fp_mul(fmt, a[63:0], b[63:0], rm, flags);
      "div": result = bv_fp_div(fmt, a[63:0], b[63:0], rm, flags);
      "sqrt": result = bv_fp_sqrt(fmt, a[63:0], rm, flags);
      "min": result = bv_fp_min(fmt, a[63:0], b[63:0], flags);
      "max": result = bv_fp_max(fmt, a[63:0], b[63:0], flags);
      "sgnj": result = bv_fp_sgnj(fmt, a[63:0], b[63:0]);
      "sgnjn": result = bv_fp_sgnjn(fmt, a[63:0], b[63:0]);
      "sgnjx": result = bv_fp_sgnjx(fmt, a[63:0], b[63:0]);
      "class": result = {54'd0, bv_fp_class(fmt, a[63:0])};
      "eq": result = {63'd0, bv_fp_eq(fmt, a[63:0], b[63:0], flags)};
      "lt": result = {63'd0, bv_fp_lt(fmt, a[63:0], b[63:0], flags)};
      "le": result = {63'd0, bv_fp_le(fmt, a[63:0], b[63:0], flags)};
      "unbox": result = bv_fp_nanbox_unbox(fmt, a[63:0]);
      "box": result = bv_fp_nanbox(fmt, a[63:0]);
      "cvtff": result = bv_fp_cvt_f_f(fmt, aux[1:0], a[63:0], rm, flags);
      "cvtffrod": result = bv_fp_cvt_f_f_rod(fmt, aux[1:0], a[63:0], flags);
      "cvtxf": result = bv_fp_cvt_x_f(fmt, aux[1:0], aux[2], a[63:0], rm, flags);
      "cvtfx": result = bv_fp_cvt_f_x(fmt, aux[1:0], aux[2], a[63:0], rm, flags);
      "dot4": begin
        result = {32'd0, bv_fp_dot4_fp32(aux[1:0], a, b, flags)};
        if (c[31:0] != expected[31:0]) dot_rounding_differs++;
      end
      default: begin
        record(1'b0, name, {"unknown operation: ", line});
        return;
      end
    endcase

    record(result == expected && flags == expected_flags, name, $sformatf(
           "%s got %h flags %b", line, result, flags));
  endfunction

  task automatic run_table(input string name);
    int fd;
    int lines;
    int line_number;
    string line;

    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) begin
      record(1'b0, name, {"missing table in ", case_dir});
      return;
    end
    lines = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      lines++;
      check_line($sformatf("%s:%0d", name, line_number), line);
    end
    $fclose(fd);
    $display("fpref: %s %0d vectors", name, lines);
    if (lines == 0) record(1'b0, name, "empty table");
  endtask

  // Exact value of one element, the groups here are finite
  // verilator lint_off UNUSEDSIGNAL
  function automatic void element_exact(input logic [1:0] src_fmt, input logic [31:0] x,
                                        output logic sign, output int exp,
                                        output logic [63:0] mant);
    int ebits;
    int mbits;
    logic zero, infinite, nan, snan;

    case (src_fmt)
      BV_DOT_FP16: begin
        ebits = 5;
        mbits = 10;
      end
      BV_DOT_BF16: begin
        ebits = 8;
        mbits = 7;
      end
      default: begin
        ebits = 8;
        mbits = 23;
      end
    endcase
    bv_fp_unpack(ebits, mbits, {32'd0, x}, sign, exp, mant, zero, infinite, nan, snan);
    if (zero) mant = '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bound of the dot product: |R - S| <= ulp(R)/2 + 2^-93 * max|p|
  function automatic logic dot_within_bound(input logic [1:0] src_fmt, input logic [127:0] a,
                                            input logic [127:0] b, input logic [31:0] result);
    logic sa, sb;
    int ea, eb;
    logic [63:0] ma, mb;
    exact_t prod;
    exact_t pos_sum;
    exact_t neg_sum;
    exact_t largest;
    exact_t result_mag;
    exact_t error;
    exact_t allowed;
    exact_t ulp;
    logic   exact_neg;
    logic [31:0] xa, xb;
    int result_exp;

    pos_sum = '0;
    neg_sum = '0;
    largest = '0;
    for (int k = 0; k < 4; k++) begin
      xa = (src_fmt == BV_DOT_FP32) ? a[32*k+:32] : {16'd0, a[16*k+:16]};
      xb = (src_fmt == BV_DOT_FP32) ? b[32*k+:32] : {16'd0, b[16*k+:16]};
      element_exact(src_fmt, xa, sa, ea, ma);
      element_exact(src_fmt, xb, sb, eb, mb);
      prod = (exact_t'(ma) * exact_t'(mb)) << (ea + eb - EXACT_LSB);
      if (prod > largest) largest = prod;
      if (sa ^ sb) neg_sum = neg_sum + prod;
      else pos_sum = pos_sum + prod;
    end

    // Exact sum against the result
    exact_neg  = neg_sum > pos_sum;
    result_exp = int'(result[30:23]);
    if (result_exp == 255) begin
      // Overflow is allowed once the exact sum reaches the RNE threshold
      allowed = (exact_t'(32'hffff_ff80) << (96 - EXACT_LSB)) - (largest >> 93);
      return (result[31] == exact_neg) && ((exact_neg ? neg_sum - pos_sum : pos_sum - neg_sum)
                                           >= allowed);
    end
    result_mag = (result_exp == 0) ? exact_t'(result[22:0]) << (-149 - EXACT_LSB)
                                   : exact_t'({1'b1, result[22:0]})
                                     << (result_exp - 150 - EXACT_LSB);
    ulp = exact_t'(1) << (((result_exp == 0) ? 1 : result_exp) - 150 - EXACT_LSB);
    if (result[31] == exact_neg || result_mag == '0) begin
      if (exact_neg)
        error = (neg_sum - pos_sum > result_mag) ? neg_sum - pos_sum - result_mag
                                                              : result_mag - (neg_sum - pos_sum);
      else
        error = (pos_sum - neg_sum > result_mag) ? pos_sum - neg_sum - result_mag
                                                   : result_mag - (pos_sum - neg_sum);
    end else begin
      error = result_mag + (exact_neg ? neg_sum - pos_sum : pos_sum - neg_sum);
    end
    allowed = (ulp << 92) + largest;
    return (error << 93) <= allowed;
  endfunction

  function automatic logic [31:0] random_element(input logic [1:0] src_fmt, input int lo,
                                                 input int hi);
    int ebits;
    int mbits;
    int bias;
    int exp;
    logic [31:0] bits;

    ebits = (src_fmt == BV_DOT_FP16) ? 5 : 8;
    mbits = (src_fmt == BV_DOT_FP32) ? 23 : (src_fmt == BV_DOT_FP16) ? 10 : 7;
    bias  = (1 << (ebits - 1)) - 1;
    exp   = bias + lo + int'($urandom_range(hi - lo));
    if (exp < 0) exp = 0;
    if (exp > (1 << ebits) - 2) exp = (1 << ebits) - 2;
    bits = $urandom & ((32'd1 << mbits) - 1);
    bits = bits | (32'(exp) << mbits) | (32'($urandom_range(1)) << (ebits + mbits));
    return bits;
  endfunction

  // Random and adversarial groups against the exact sum
  task automatic run_dot_bound();
    logic [1:0] src_fmt;
    logic [31:0] ea[4];
    logic [31:0] eb[4];
    logic [127:0] a, b;
    logic [31:0] result;
    logic [4:0] flags;
    logic [31:0] sign;
    int kind;
    int misses;
    int range_lo;

    misses = 0;
    for (int group = 0; group < DOT_GROUPS; group++) begin
      src_fmt = 2'(group % 3);
      sign = (src_fmt == BV_DOT_FP32) ? 32'h8000_0000 : 32'h8000;
      kind = int'($urandom_range(5));
      range_lo = (src_fmt == BV_DOT_FP16) ? -14 : -100;
      for (int k = 0; k < 4; k++) begin
        ea[k] = random_element(src_fmt, range_lo, -range_lo);
        eb[k] = random_element(src_fmt, range_lo, -range_lo);
      end
      case (kind)
        // Exact pair cancellation, the rest far below
        0: begin
          ea[1] = ea[0] ^ sign;
          eb[1] = eb[0];
          for (int k = 2; k < 4; k++) begin
            ea[k] = random_element(src_fmt, range_lo / 2, range_lo / 4);
            eb[k] = random_element(src_fmt, range_lo / 2, 0);
          end
        end
        // Near cancellation
        1: begin
          ea[1] = (ea[0] ^ sign) + (($urandom_range(1) != 0) ? 32'd1 : -32'd1);
          eb[1] = eb[0];
          ea[2] = random_element(src_fmt, range_lo / 2, range_lo / 3);
        end
        // Two equal products cancel a third, the fourth near the window edge
        2: begin
          ea[1] = ea[0] ^ sign;
          eb[1] = eb[0];
          ea[2] = ea[0];
          eb[2] = eb[0];
          ea[3] = random_element(src_fmt, range_lo / 2, range_lo / 3);
          eb[3] = random_element(src_fmt, range_lo / 2, range_lo / 3);
        end
        // Subnormal operands
        3: begin
          for (int k = 0; k < 4; k++) ea[k] = random_element(src_fmt, -200, -127);
        end
        default: ;
      endcase
      a = '0;
      b = '0;
      for (int k = 0; k < 4; k++) begin
        if (src_fmt == BV_DOT_FP32) begin
          a[32*k+:32] = ea[k];
          b[32*k+:32] = eb[k];
        end else begin
          a[16*k+:16] = ea[k][15:0];
          b[16*k+:16] = eb[k][15:0];
        end
      end
      result = bv_fp_dot4_fp32(src_fmt, a, b, flags);
      if ((result[30:23] == 8'hff && result[22:0] != 0) || flags[BV_FLAG_NV] || flags[BV_FLAG_DZ])
      begin
        record(1'b0, $sformatf("dot4_bound:%0d", group), $sformatf(
               "NaN, NV or DZ from finite group %h %h", a, b));
      end else if (!dot_within_bound(src_fmt, a, b, result)) begin
        misses++;
        record(1'b0, $sformatf("dot4_bound:%0d", group), $sformatf(
               "fmt %0d a %h b %h result %h", src_fmt, a, b, result));
      end else begin
        passed++;
      end
    end
    $display("fpref: dot4 bound %0d groups, %0d outside", DOT_GROUPS, misses);
  endtask

  // Cancellation case of the reference documents
  task automatic run_dot_cancellation();
    logic [ 4:0] flags;
    logic [31:0] result;
    result = bv_fp_dot4_fp32(
        BV_DOT_FP32,
        {
          32'h0000_0000, 32'h3f80_0000, 32'hc000_0000, 32'h4000_0000
        },
        {4{32'h3f80_0000}},
        flags
    );
    record(result == 32'h3f80_0000 && flags == 5'd0, "dot4_cancellation", $sformatf(
           "products 2, -2, 1, 0 gave %h flags %b", result, flags));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    reported = 0;
    dot_rounding_differs = 0;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases/fp";
    void'($urandom(32'd20261220));

    run_table("arith_h.txt");
    run_table("arith_s.txt");
    run_table("arith_d.txt");
    run_table("misc_h.txt");
    run_table("misc_s.txt");
    run_table("misc_d.txt");
    run_table("cvt.txt");
    run_table("dot4.txt");
    $display("fpref: dot4 table lines where the window result differs from the exact rounding: %0d",
             dot_rounding_differs);
    run_dot_cancellation();
    run_dot_bound();

    $display("fpref: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fpref: failures");
    $finish;
  end

endmodule
