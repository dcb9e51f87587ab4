module tb_bufmgr;

  import tsn_pkg::*;

  logic [1:0] done;
  int errors[2];

  tb_bufmgr_env #(
      .Cfg(CfgFormal),
      .Seed(11),
      .RandomFrames(2500),
      .MaxCells(4),
      .Name("formal")
  ) u_formal (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_bufmgr_env #(
      .Cfg(CfgLayout),
      .Seed(33),
      .RandomFrames(800),
      .MaxCells(MaxFrameCells),
      .Name("layout")
  ) u_layout (
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    wait (&done);
    if (errors[0] + errors[1] == 0) begin
      $display("PASS tb_bufmgr");
    end else begin
      $display("FAIL tb_bufmgr: %0d errors", errors[0] + errors[1]);
    end
    $finish;
  end

endmodule
