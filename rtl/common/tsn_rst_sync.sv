module tsn_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_o
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_o = stage_q[Stages-1];

  if (Stages < 2) begin : g_bad_stages
    $error("tsn_rst_sync needs at least two stages");
  end

endmodule
