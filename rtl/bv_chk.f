rtl/disp/bv_disp_chk.sv
rtl/dot/bv_dot_chk.sv
rtl/fdiv/bv_fdiv_chk.sv
rtl/fma/bv_fma_chk.sv
rtl/ialu/bv_ialu_chk.sv
rtl/imul/bv_imul_chk.sv
rtl/lib/bv_uop_queue_chk.sv
rtl/lib/bv_wr_buf_chk.sv
rtl/lsu/bv_lsu_chk.sv
rtl/lsu/bv_lsu_lrb_chk.sv
rtl/seq/bv_seq_chk.sv
rtl/seq/bv_seq_sb_chk.sv
rtl/vrf/bv_vrf_chk.sv
