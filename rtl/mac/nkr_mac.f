rtl/mac/nkr_mac_csa.v
rtl/mac/nkr_mac_sat18.v
rtl/mac/nkr_mac_cmac.v
rtl/mac/nkr_mac_array.v
rtl/mac/nkr_mac_wreg.v
rtl/mac/nkr_mac_round.v
rtl/mac/nkr_mac_front.v
rtl/mac/nkr_mac.v
