task automatic run_release_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    default: handled = 1'b0;
  endcase
endtask
