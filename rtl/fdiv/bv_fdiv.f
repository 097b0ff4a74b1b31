+incdir+rtl/include
+incdir+rtl/fdiv
rtl/fdiv/bv_fdiv_unpack.v
rtl/fdiv/bv_fdiv_core.v
rtl/fdiv/bv_fdiv_lane.v
rtl/lib/bv_vrf_req.v
rtl/lib/bv_uop_queue.v
rtl/lib/bv_wr_buf.v
rtl/fdiv/bv_fdiv.v
