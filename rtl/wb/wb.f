rtl/wb/ks_wb_pkg.sv
rtl/wb/ks_wb_crc.sv
rtl/wb/ks_wb_dma.sv
rtl/wb/ks_writeback.sv
