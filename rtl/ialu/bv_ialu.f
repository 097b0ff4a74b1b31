+incdir+rtl/include
+incdir+rtl/ialu
rtl/ialu/bv_ialu_add.v
rtl/ialu/bv_ialu_shift.v
rtl/ialu/bv_ialu_lane.v
rtl/ialu/bv_ialu_decode.v
rtl/ialu/bv_ialu_route.v
rtl/lib/bv_vrf_req.v
rtl/lib/bv_uop_queue.v
rtl/lib/bv_wr_buf.v
rtl/ialu/bv_ialu.v
