+incdir+rtl/include
+incdir+rtl/fma
+incdir+rtl/lsu
+define+BV_NO_FP16
rtl/lib/bv_rst_sync.v
rtl/lib/bv_ram_1r1w.v
rtl/disp/bv_disp_queue.v
rtl/disp/bv_disp_vcfg.v
rtl/disp/bv_disp_decode.v
rtl/disp/bv_disp_group.v
rtl/disp/bv_disp_resp.v
rtl/disp/bv_disp.v
rtl/seq/bv_seq_queue.v
rtl/seq/bv_seq_older.v
rtl/seq/bv_seq_sb.v
rtl/seq/bv_seq.v
rtl/vrf/bv_vrf_bank.v
rtl/vrf/bv_vrf.v
rtl/fma/bv_fma_unpack.v
rtl/fma/bv_fma_mul.v
rtl/fma/bv_fma_misc.v
rtl/fma/bv_fma_align.v
rtl/fma/bv_fma_add.v
rtl/fma/bv_fma_norm.v
rtl/fma/bv_fma_round.v
rtl/fma/bv_fma_slot.v
rtl/fma/bv_fma_lane.v
rtl/fma/bv_fma_decode.v
rtl/fma/bv_fma_route.v
rtl/fma/bv_fma_req.v
rtl/fma/bv_fma.v
rtl/lsu/bv_lsu_fifo.v
rtl/lsu/bv_lsu_lrb.v
rtl/lsu/bv_lsu_utlb.v
rtl/lsu/bv_lsu_probe.v
rtl/lsu/bv_lsu_ld_drain.v
rtl/lsu/bv_lsu_ld.v
rtl/lsu/bv_lsu_st.v
rtl/lsu/bv_lsu_axi.v
rtl/lsu/bv_lsu.v
rtl/top/bv_top.v
