rtl/pkg/tsn_pkg.sv
-y rtl/macros
rtl/common/tsn_ram_1r1w.sv
rtl/common/tsn_counter_inc.sv
rtl/common/tsn_counter_ram.sv
rtl/core/tsn_stats.sv
rtl/core/tsn_ingress_counters.sv
rtl/core/tsn_egress_counters.sv
dv/unit/counter/tb_counter.sv
