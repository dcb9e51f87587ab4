# run by equiv_ts_preempt.sh from the top of the checkout
read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/tsn_pkg.sv -I rtl/common rtl/common/tsn_crc32.sv rtl/common/tsn_crc32_64.sv rtl/port/tsn_mm_rx.sv dv/mutants/equiv_ts_preempt_view.sv --top tsn_mm_rx_ts_view
proc
flatten
async2sync
opt -fast
rename tsn_mm_rx_ts_view gold
design -stash gold

read_slang -D SYNTHESIS --ignore-assertions rtl/pkg/tsn_pkg.sv -I rtl/common rtl/common/tsn_crc32.sv rtl/common/tsn_crc32_64.sv build/mutants/equiv_ts_preempt/tsn_mm_rx.sv build/mutants/equiv_ts_preempt/view.sv --top tsn_mm_rx_ts_view_mutant
proc
flatten
async2sync
opt -fast
rename tsn_mm_rx_ts_view_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# The flop itself differs in the cycle after a reset, so it is left unmatched and only the
# masked output is compared.
equiv_make -blacklist dv/mutants/equiv_ts_preempt.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
