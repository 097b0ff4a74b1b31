// 1R1W RAM wrapper with a registered read port
//
// A 128-row array whose width is a multiple of 64 maps onto fakeregfile_128x64
// macros side by side, in simulation too (through the macro's model), and any
// other shape onto flops.
// A read of a row in the cycle it is written returns the old contents.
module bv_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  localparam integer MACRO_W = 64;
  localparam integer MACRO_DEPTH = 128;
  localparam integer MACROS = WIDTH / MACRO_W;

  generate
    if (DEPTH == MACRO_DEPTH && ADDR_W == 7 && WIDTH % MACRO_W == 0) begin : g_macro
      genvar m;
      for (m = 0; m < MACROS; m = m + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (ram_rd_en),
            .raddr_in (ram_rd_addr),
            .rdata_out(ram_rd_data[m*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (ram_wr_en),
            .waddr_in (ram_wr_addr),
            .wdata_in (ram_wr_data[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_q;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          ram_mem_q[ram_wr_addr] <= ram_wr_data;
        end
        if (ram_rd_en) begin
          ram_rd_q <= ram_mem_q[ram_rd_addr];
        end
      end

      assign ram_rd_data = ram_rd_q;
    end
  endgenerate

endmodule
