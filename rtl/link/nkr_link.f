+incdir+rtl/link
rtl/link/nkr_link_crc_tree.v
rtl/link/nkr_link_crc_step.v
rtl/link/nkr_link_txq.v
rtl/link/nkr_link_rxq.v
rtl/link/nkr_link_rx.v
rtl/link/nkr_link_tx.v
rtl/link/nkr_link_ctl.v
rtl/link/nkr_link_port.v
rtl/link/nkr_link.v
