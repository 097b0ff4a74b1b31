+incdir+rtl/include
rtl/lib/bv_vrf_req.v
rtl/lib/bv_uop_queue.v
rtl/lib/bv_wr_buf.v
rtl/perm/bv_perm_mask.v
rtl/perm/bv_perm_elem.v
rtl/perm/bv_perm_red.v
rtl/perm/bv_perm_slide.v
rtl/perm/bv_perm_fadd.v
rtl/perm/bv_perm_fred.v
rtl/perm/bv_perm_gather.v
rtl/perm/bv_perm_gather_pass.v
rtl/perm/bv_perm_compress.v
rtl/perm/bv_perm_span.v
rtl/perm/bv_perm_dec.v
rtl/perm/bv_perm.v
