rtl/inv/nkr_inv_norm.v
rtl/inv/nkr_inv_renorm.v
rtl/inv/nkr_inv_recip.v
rtl/inv/nkr_inv_upd.v
rtl/inv/nkr_inv_stage.v
rtl/inv/nkr_inv_noise.v
rtl/inv/nkr_inv_in.v
rtl/inv/nkr_inv_dbuf.v
rtl/inv/nkr_inv_rows.v
rtl/inv/nkr_inv_uf16.v
rtl/inv/nkr_inv_scale.v
rtl/inv/nkr_inv_fields.v
rtl/inv/nkr_inv_emit.v
rtl/inv/nkr_inv.v
