+incdir+rtl/include
-f rtl/common/common.f
-f rtl/seq/nkr_seq.f
-f rtl/ing/nkr_ing.f
-f rtl/che/nkr_che.f
-f rtl/wst/nkr_wst.f
-f rtl/gram/nkr_gram.f
-f rtl/inv/nkr_inv.f
-f rtl/wgen/nkr_wgen.f
-f rtl/mac/nkr_mac.f
-f rtl/post/nkr_post.f
-f rtl/dl/nkr_dl.f
-f rtl/link/nkr_link.f
rtl/nkr_top.v
