+incdir+rtl/include
+incdir+rtl/ialu
rtl/ialu/bv_ialu_add.v
rtl/ialu/bv_ialu_shift.v
rtl/ialu/bv_ialu_lane.v
rtl/ialu/bv_ialu_decode.v
formal/mutants/bv_ialu_ctl_lane.v
