module tsn_pulse_sync (
    input  logic clk_src,
    input  logic rst_src_n,
    input  logic pulse_src,
    input  logic clk_dst,
    input  logic rst_dst_n,
    output logic pulse_dst
);

  // each side is held in reset while either side is
  logic dst_rst_in_src_n;
  logic src_rst_in_dst_n;
  logic src_rst_all_n;
  logic dst_rst_all_n;

  tsn_rst_sync #(
      .Stages(2)
  ) u_dst_rst_in_src (
      .clk    (clk_src),
      .rst_n  (rst_dst_n),
      .rst_n_o(dst_rst_in_src_n)
  );

  tsn_rst_sync #(
      .Stages(2)
  ) u_src_rst_in_dst (
      .clk    (clk_dst),
      .rst_n  (rst_src_n),
      .rst_n_o(src_rst_in_dst_n)
  );

  assign src_rst_all_n = rst_src_n & dst_rst_in_src_n;
  assign dst_rst_all_n = rst_dst_n & src_rst_in_dst_n;

  // source toggle
  logic toggle_q;

  always_ff @(posedge clk_src or negedge src_rst_all_n) begin
    if (!src_rst_all_n) begin
      toggle_q <= 1'b0;
    end else if (pulse_src) begin
      toggle_q <= ~toggle_q;
    end
  end

  // destination edge detect
  logic toggle_dst;
  logic toggle_dst_q;

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_toggle_sync (
      .clk  (clk_dst),
      .rst_n(dst_rst_all_n),
      .d    (toggle_q),
      .q    (toggle_dst)
  );

  always_ff @(posedge clk_dst or negedge dst_rst_all_n) begin
    if (!dst_rst_all_n) begin
      toggle_dst_q <= 1'b0;
    end else begin
      toggle_dst_q <= toggle_dst;
    end
  end

  assign pulse_dst = toggle_dst ^ toggle_dst_q;

  // assertions, kept from the synthesis front end because it rejects them
`ifndef SYNTHESIS
  assert property (@(posedge clk_src) disable iff (!src_rst_all_n) !$isunknown(pulse_src));
`endif

endmodule
