+incdir+rtl/include
+incdir+rtl/ialu
rtl/ialu/bv_ialu_add.v
rtl/ialu/bv_ialu_shift.v
rtl/ialu/bv_ialu_lane.v
rtl/ialu/bv_ialu_decode.v
rtl/ialu/bv_ialu_route.v
rtl/lib/bv_vrf_req.v
rtl/ialu/bv_ialu.v
