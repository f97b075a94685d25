rtl/common/nkr_crc32.v
rtl/common/nkr_fifo.v
rtl/common/nkr_fifo_ram.v
rtl/common/nkr_lzc.v
rtl/common/nkr_ram_1r1w.v
rtl/common/nkr_ram_sp.v
rtl/common/nkr_recip_rom.v
rtl/common/nkr_reset_sync.v
rtl/common/nkr_rsqrt_rom.v
rtl/common/nkr_sync.v
