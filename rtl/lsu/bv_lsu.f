+incdir+rtl/include
+incdir+rtl/lsu
rtl/lib/bv_ram_1r1w.v
rtl/lsu/bv_lsu_fifo.v
rtl/lsu/bv_lsu_lrb.v
rtl/lsu/bv_lsu_utlb.v
rtl/lsu/bv_lsu_probe.v
rtl/lsu/bv_lsu_ld_drain.v
rtl/lsu/bv_lsu_ld.v
rtl/lsu/bv_lsu_st_seg.v
rtl/lsu/bv_lsu_st_rd.v
rtl/lsu/bv_lsu_st.v
rtl/lsu/bv_lsu_axi.v
rtl/lsu/bv_lsu.v
