rtl/common/tkn_rst_sync.v
rtl/common/tkn_ram_1r1w.v
rtl/common/tkn_ram_1p.v
rtl/common/tkn_ram_2p_macro.v
rtl/common/tkn_ram_1p_macro.v
rtl/common/tkn_fifo.v
rtl/common/tkn_rot.v
rtl/common/tkn_scr_lfsr.v
rtl/common/tkn_crc32.v
