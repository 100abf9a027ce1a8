rtl/vrf/kdy_vrf_bank.v
rtl/vrf/kdy_vrf_rrarb.v
rtl/vrf/kdy_vrf_wrarb.v
rtl/vrf/kdy_vrf.v
