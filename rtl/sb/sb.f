rtl/sb/wk_sb_crc.sv
rtl/sb/wk_sb_addr.sv
rtl/sb/wk_sb_read.sv
rtl/sb/wk_sb_write.sv
rtl/sb/wk_softbuf.sv
