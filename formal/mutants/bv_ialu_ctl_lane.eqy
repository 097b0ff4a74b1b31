# Decoder feeding one integer lane, both copies started from reset. Data registers
# without a reset start at zero in both copies.
[gold]
read_slang --top bv_ialu_ctl_lane -I @GOLD@/rtl/include -I @GOLD@/rtl/ialu @GOLD@/rtl/ialu/bv_ialu_add.v @GOLD@/rtl/ialu/bv_ialu_shift.v @GOLD@/rtl/ialu/bv_ialu_lane.v @GOLD@/rtl/ialu/bv_ialu_decode.v @GOLD@/formal/mutants/bv_ialu_ctl_lane.v
prep -top bv_ialu_ctl_lane
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w bv_ialu_ctl_lane
setundef -zero -init

[gate]
read_slang --top bv_ialu_ctl_lane -I @GATE@/rtl/include -I @GATE@/rtl/ialu @GATE@/rtl/ialu/bv_ialu_add.v @GATE@/rtl/ialu/bv_ialu_shift.v @GATE@/rtl/ialu/bv_ialu_lane.v @GATE@/rtl/ialu/bv_ialu_decode.v @GATE@/formal/mutants/bv_ialu_ctl_lane.v
prep -top bv_ialu_ctl_lane
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w bv_ialu_ctl_lane
setundef -zero -init

# Only the ports are matched. A decode field that reaches the lane is only compared
# where the lane uses it, so the control word and everything inside the decoder and
# the lane stay unmatched, and all outputs are proved as one partition.
[match *]
gold-nomatch ctl
gold-nomatch u_lane.*
gold-nomatch u_decode.*
gate-nomatch ctl
gate-nomatch u_lane.*
gate-nomatch u_decode.*

[partition *]
merge *

[strategy sat]
use sat
depth 3
