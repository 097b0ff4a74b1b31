# Write buffer with its default parameters, both copies started from reset. Registers
# without a reset start at zero, because undefined start values can leave the SAT
# base case vacuous.
[gold]
read_slang --top bv_wr_buf -I @GOLD@/rtl/include @GOLD@/rtl/lib/bv_wr_buf.v
prep -top bv_wr_buf
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w bv_wr_buf
setundef -zero -init

[gate]
read_slang --top bv_wr_buf -I @GATE@/rtl/include @GATE@/rtl/lib/bv_wr_buf.v
prep -top bv_wr_buf
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w bv_wr_buf
setundef -zero -init

# The hold flag and the entry count are proved together with wr_valid, because the
# hold only matters while the count is nonzero
[match *]
gold-nomatch wr_hold
gold-nomatch wb_count
gate-nomatch wr_hold
gate-nomatch wb_count

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
