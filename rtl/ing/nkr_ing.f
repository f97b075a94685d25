rtl/ing/nkr_ing_frame.v
rtl/ing/nkr_ing_align.v
rtl/ing/nkr_ing_bundle.v
rtl/ing/nkr_ing_power.v
rtl/ing/nkr_ing_fifo.v
rtl/ing/nkr_ing.v
