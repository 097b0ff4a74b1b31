+incdir+rtl/include
rtl/imul/bv_imul_fin.v
rtl/imul/bv_imul_lane.v
rtl/imul/bv_imul_div_elem.v
rtl/imul/bv_imul_div.v
rtl/imul/bv_imul_route.v
rtl/imul/bv_imul_decode.v
rtl/lib/bv_vrf_req.v
rtl/imul/bv_imul.v
