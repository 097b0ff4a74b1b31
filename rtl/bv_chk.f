rtl/disp/bv_disp_chk.sv
rtl/fma/bv_fma_chk.sv
rtl/seq/bv_seq_chk.sv
rtl/seq/bv_seq_sb_chk.sv
rtl/vrf/bv_vrf_chk.sv
