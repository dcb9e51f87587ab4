module tsn_cdc_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic           wr_clk,
    input  logic           wr_rst_n,
    input  logic           wr_valid,
    output logic           wr_ready,
    input  T               wr_data,
    output logic [AddrW:0] wr_space,
    input  logic           rd_clk,
    input  logic           rd_rst_n,
    output logic           rd_valid,
    input  logic           rd_ready,
    output T               rd_data,
    output logic [AddrW:0] rd_count
);

  tsn_cdc_fifo_status #(
      .T    (T),
      .Depth(Depth)
  ) u_fifo (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_space  (wr_space),
      // verilator lint_off PINCONNECTEMPTY
      // reset status is only needed where a side counts or drops what a reset discards
      .wr_blocked(),
      .wr_far_rst(),
      // verilator lint_on PINCONNECTEMPTY
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data   (rd_data),
      .rd_count  (rd_count),
      // verilator lint_off PINCONNECTEMPTY
      // reset status is only needed where a side counts or drops what a reset discards
      .rd_blocked(),
      .rd_flush  (),
      .rd_flushed()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
