rtl/gram/nkr_gram_read.v
rtl/gram/nkr_gram_cmac.v
rtl/gram/nkr_gram_mac.v
rtl/gram/nkr_gram_child.v
rtl/gram/nkr_gram_merge.v
rtl/gram/nkr_gram_emit.v
rtl/gram/nkr_gram.v
