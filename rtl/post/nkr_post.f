rtl/post/nkr_post_unpack.v
rtl/post/nkr_post_merge.v
rtl/post/nkr_post_scale.v
rtl/post/nkr_post_pack.v
rtl/post/nkr_post.v
