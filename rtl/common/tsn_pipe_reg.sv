module tsn_pipe_reg #(
    parameter type T = logic [7:0]
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  // output register and skid register, so both sides are registered at full rate
  logic main_valid_q;
  logic skid_valid_q;
  T     main_q;
  T     skid_q;

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || out_ready) begin
        main_valid_q <= skid_valid_q || in_valid;
        skid_valid_q <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // data registers
  always_ff @(posedge clk) begin
    if (!main_valid_q || out_ready) begin
      main_q <= skid_valid_q ? skid_q : in_data;
    end
    if (in_ready) begin
      skid_q <= in_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q);

endmodule
