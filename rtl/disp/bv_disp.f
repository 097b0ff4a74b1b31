+incdir+rtl/include
+incdir+rtl/disp
rtl/disp/bv_disp_queue.v
rtl/disp/bv_disp_vcfg.v
rtl/disp/bv_disp_decode_int.v
rtl/disp/bv_disp_decode_fp.v
rtl/disp/bv_disp_decode.v
rtl/disp/bv_disp_group.v
rtl/disp/bv_disp_resp.v
rtl/disp/bv_disp.v
