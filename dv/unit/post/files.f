+incdir+rtl/include
-f rtl/common/common.f
-f rtl/post/nkr_post.f
dv/checkers/nkr_post_chk.sv
