rtl/vrf/bv_vrf_bank.v
rtl/vrf/bv_vrf.v
