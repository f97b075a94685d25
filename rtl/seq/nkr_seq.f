rtl/seq/nkr_seq_apb.v
rtl/seq/nkr_seq_host.v
rtl/seq/nkr_seq_cfg.v
rtl/seq/nkr_seq_stat.v
rtl/seq/nkr_seq.v
