+incdir+rtl/include
+incdir+rtl/dot
rtl/dot/bv_dot_unpack.v
rtl/dot/bv_dot_align.v
rtl/dot/bv_dot_round.v
rtl/dot/bv_dot_tree.v
rtl/dot/bv_dot_wb.v
rtl/lib/bv_vrf_req.v
rtl/lib/bv_uop_queue.v
rtl/lib/bv_wr_buf.v
rtl/dot/bv_dot.v
