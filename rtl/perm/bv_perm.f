+incdir+rtl/include
+incdir+rtl/fma
rtl/lib/bv_vrf_req.v
rtl/fma/bv_fma_unpack.v
rtl/fma/bv_fma_mul.v
rtl/fma/bv_fma_misc.v
rtl/fma/bv_fma_align.v
rtl/fma/bv_fma_add.v
rtl/fma/bv_fma_norm.v
rtl/fma/bv_fma_round.v
rtl/fma/bv_fma_slot.v
rtl/perm/bv_perm_mask.v
rtl/perm/bv_perm_elem.v
rtl/perm/bv_perm_red.v
rtl/perm/bv_perm_slide.v
rtl/perm/bv_perm_fred.v
rtl/perm/bv_perm_gather.v
rtl/perm/bv_perm_compress.v
rtl/perm/bv_perm.v
