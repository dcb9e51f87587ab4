rtl/pkg/tsn_pkg.sv
+incdir+rtl/common
rtl/common/tsn_crc32.sv
rtl/common/tsn_crc32_256.sv
rtl/core/tsn_host_rx.sv
rtl/core/tsn_host_tx.sv
dv/unit/host/tb_host.sv
