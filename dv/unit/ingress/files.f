rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/common/tsn_secded_enc.sv
rtl/common/tsn_secded_dec.sv
rtl/common/tsn_ram_1r1w.sv
rtl/common/tsn_counter_inc.sv
rtl/common/tsn_counter_ram.sv
rtl/core/tsn_parser.sv
rtl/core/tsn_ingress_rr.sv
rtl/core/tsn_ingress_counters.sv
rtl/core/tsn_ingress_arb.sv
rtl/core/tsn_stream_id_hash.sv
rtl/core/tsn_stream_id_cam.sv
rtl/core/tsn_fwd_fault.sv
rtl/core/tsn_fwd_scrub.sv
rtl/core/tsn_stream_id.sv
dv/unit/ingress/tb_ingress.sv
