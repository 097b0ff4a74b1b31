rtl/fma/bv_fma_unpack.v
rtl/fma/bv_fma_csa.v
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
rtl/lib/bv_vrf_req.v
rtl/lib/bv_uop_queue.v
rtl/lib/bv_wr_buf.v
rtl/fma/bv_fma.v
