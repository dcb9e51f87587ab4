module tsn_ingress_rr #(
    parameter int unsigned Width = 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] req,
    input  logic             advance,
    output logic [Width-1:0] grant,
    output logic             any
);

  // requests above the last winner go first
  logic [Width-1:0] above_q;
  logic [Width-1:0] masked;
  logic [Width-1:0] pick_from;

  assign masked = req & above_q;
  assign pick_from = (|masked) ? masked : req;
  assign grant = pick_from & (~pick_from + Width'(1));
  assign any = |req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (advance && any) begin
      above_q <= ~((grant - Width'(1)) | grant);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) any |-> $onehot(grant & req));

endmodule
