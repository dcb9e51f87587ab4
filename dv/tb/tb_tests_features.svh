`include "tb_tests_faults.svh"
`include "tb_tests_closed_gate.svh"
`include "tb_tests_preempt_stop.svh"
`include "tb_tests_abandon_eof.svh"
`include "tb_tests_preempt_enable.svh"
`include "tb_tests_preempt_rx.svh"
`include "tb_tests_regress.svh"
`include "tb_tests_respond_gate.svh"

task automatic run_feature_test(string name);
  bit handled = 1'b0;
  run_preempt_test(name, handled);
  if (!handled) run_preempt_rx_test(name, handled);
  if (!handled) run_gate_test(name, handled);
  if (!handled) run_closed_gate_test(name, handled);
  if (!handled) run_preempt_stop_test(name, handled);
  if (!handled) run_abandon_eof_test(name, handled);
  if (!handled) run_preempt_enable_test(name, handled);
  if (!handled) run_respond_gate_test(name, handled);
  if (!handled) run_release_test(name, handled);
  if (!handled) run_psfp_test(name, handled);
  if (!handled) run_frer_test(name, handled);
  if (!handled) run_safety_test(name, handled);
  if (!handled) run_host_test(name, handled);
  if (!handled) run_ts_test(name, handled);
  if (!handled) run_faults_test(name, handled);
  if (!handled) run_rate_test(name);
endtask
