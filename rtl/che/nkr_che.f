rtl/che/nkr_che_recip_rom.v
rtl/che/nkr_che_divmod_rom.v
rtl/che/nkr_che_pilot.v
rtl/che/nkr_che_dsp_lane.v
rtl/che/nkr_che_despread.v
rtl/che/nkr_che_ctrl.v
rtl/che/nkr_che_acc.v
rtl/che/nkr_che_est_comp.v
rtl/che/nkr_che_est.v
rtl/che/nkr_che_resid_scale.v
rtl/che/nkr_che_resid.v
rtl/che/nkr_che.v
