rtl/pkg/tsn_pkg.sv
+incdir+rtl/common
rtl/common/tsn_rst_sync.sv
rtl/common/tsn_rst_handshake.sv
rtl/common/tsn_rst_status.sv
rtl/common/tsn_sync.sv
rtl/common/tsn_pulse_sync.sv
rtl/common/tsn_cdc_fifo_status.sv
rtl/common/tsn_cdc_fifo.sv
rtl/common/tsn_crc32.sv
rtl/common/tsn_crc32_64.sv
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/core/tsn_csr_tmr.sv
rtl/core/tsn_mm_regs.sv
rtl/port/tsn_xgmii_rx.sv
rtl/port/tsn_gmii_rx.sv
rtl/port/tsn_mm_rx.sv
rtl/port/tsn_mm_rx_reset.sv
rtl/port/tsn_rx_mac.sv
rtl/port/tsn_tx_mac.sv
rtl/port/tsn_mm_verify.sv
rtl/port/tsn_mm_tx_pack.sv
rtl/port/tsn_tx_tags.sv
rtl/port/tsn_mm_tx.sv
rtl/port/tsn_xgmii_tx.sv
rtl/port/tsn_gmii_tx.sv
rtl/port/tsn_port_xg.sv
rtl/port/tsn_port_g.sv
+incdir+dv/tb
+incdir+dv/unit/mac
dv/unit/mac/tb_mac_pkg.sv
dv/unit/mac/tb_mac.sv
