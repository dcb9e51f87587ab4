module tsn_cdc_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW = AddrW + 1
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

  // full when the gray pointers differ in exactly their two top bits
  localparam logic [PtrW-1:0] FullGrayDiff = PtrW'(3) << (PtrW - 2);

  function automatic logic [PtrW-1:0] gray_to_bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [PtrW-1:0] bin_to_gray(input logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // pointers and storage
  logic [PtrW-1:0] wr_bin_q;
  logic [PtrW-1:0] wr_gray_q;
  logic [PtrW-1:0] rd_gray_in_wr;
  logic [PtrW-1:0] rd_bin_in_wr;
  logic [PtrW-1:0] wr_used;
  logic            wr_full;
  logic            wr_active;
  logic            wr_push;
  T                storage_q      [Depth];
  logic [PtrW-1:0] rd_bin_q;
  logic [PtrW-1:0] rd_gray_q;
  logic [PtrW-1:0] wr_gray_in_rd;
  logic [PtrW-1:0] wr_bin_in_rd;
  logic            rd_active;
  logic            rd_pop;

  // combined resets
  logic            rd_rst_in_wr_n;
  logic            wr_rst_in_rd_n;
  // verilator lint_off SYNCASYNCNET
  // the combined resets also disable the assertions, which lint counts as a synchronous use
  logic            wr_rst_all_n;
  logic            rd_rst_all_n;
  // verilator lint_on SYNCASYNCNET

  tsn_rst_sync #(
      .Stages(2)
  ) u_rd_rst_in_wr (
      .clk    (wr_clk),
      .rst_n  (rd_rst_n),
      .rst_n_o(rd_rst_in_wr_n)
  );

  tsn_rst_sync #(
      .Stages(2)
  ) u_wr_rst_in_rd (
      .clk    (rd_clk),
      .rst_n  (wr_rst_n),
      .rst_n_o(wr_rst_in_rd_n)
  );

  assign wr_rst_all_n = wr_rst_n & rd_rst_in_wr_n;
  assign rd_rst_all_n = rd_rst_n & wr_rst_in_rd_n;

  // side up flags, each also seen by the other side
  logic wr_up_q;
  logic rd_up_q;
  logic wr_up_in_rd;
  logic rd_up_in_wr;

  always_ff @(posedge wr_clk or negedge wr_rst_all_n) begin
    if (!wr_rst_all_n) begin
      wr_up_q <= 1'b0;
    end else begin
      wr_up_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_all_n) begin
    if (!rd_rst_all_n) begin
      rd_up_q <= 1'b0;
    end else begin
      rd_up_q <= 1'b1;
    end
  end

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_wr_up_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_all_n),
      .d    (wr_up_q),
      .q    (wr_up_in_rd)
  );

  tsn_sync #(
      .Width (1),
      .Stages(2)
  ) u_rd_up_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_all_n),
      .d    (rd_up_q),
      .q    (rd_up_in_wr)
  );

  // write side
  tsn_sync #(
      .Width (PtrW),
      .Stages(2)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_all_n),
      .d    (rd_gray_q),
      .q    (rd_gray_in_wr)
  );

  assign rd_bin_in_wr = gray_to_bin(rd_gray_in_wr);
  assign wr_used = wr_bin_q - rd_bin_in_wr;
  assign wr_full = (wr_gray_q ^ rd_gray_in_wr) == FullGrayDiff;
  assign wr_active = wr_up_q & rd_up_in_wr;
  assign wr_ready = wr_active & ~wr_full;
  assign wr_space = wr_active ? PtrW'(Depth) - wr_used : '0;
  assign wr_push = wr_valid & wr_ready;

  always_ff @(posedge wr_clk or negedge wr_rst_all_n) begin
    if (!wr_rst_all_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_q + 1'b1;
      wr_gray_q <= bin_to_gray(wr_bin_q + 1'b1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_bin_q[AddrW-1:0]] <= wr_data;
    end
  end

  // read side
  tsn_sync #(
      .Width (PtrW),
      .Stages(2)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_all_n),
      .d    (wr_gray_q),
      .q    (wr_gray_in_rd)
  );

  assign wr_bin_in_rd = gray_to_bin(wr_gray_in_rd);
  assign rd_active = rd_up_q & wr_up_in_rd;
  assign rd_valid = rd_active & (wr_gray_in_rd != rd_gray_q);
  assign rd_count = rd_active ? wr_bin_in_rd - rd_bin_q : '0;
  assign rd_data = storage_q[rd_bin_q[AddrW-1:0]];
  assign rd_pop = rd_valid & rd_ready;

  always_ff @(posedge rd_clk or negedge rd_rst_all_n) begin
    if (!rd_rst_all_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= bin_to_gray(rd_bin_q + 1'b1);
    end
  end

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $error("tsn_cdc_fifo depth must be a power of two of at least 2");
  end

  // assertions, kept from the synthesis front end because it rejects them
`ifndef SYNTHESIS
  logic wr_stall;
  logic rd_stall;

  assign wr_stall = wr_valid & ~wr_ready;
  assign rd_stall = rd_valid & ~rd_ready;

  assert property (@(posedge wr_clk) disable iff (!wr_rst_all_n) wr_stall |=> wr_valid);
  assert property (@(posedge wr_clk) disable iff (!wr_rst_all_n) wr_stall |=> $stable(wr_data));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_all_n) wr_used <= PtrW'(Depth));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_all_n) $onehot0(
      wr_gray_q ^ $past(wr_gray_q)
  ));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_all_n) rd_stall |=> rd_valid);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_all_n) rd_stall |=> $stable(rd_data));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_all_n) rd_count <= PtrW'(Depth));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_all_n) rd_valid == (rd_count != '0));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_all_n) $onehot0(
      rd_gray_q ^ $past(rd_gray_q)
  ));
`endif

endmodule
