module tsn_cdc_fifo_status #(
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
    output logic           wr_blocked,
    output logic           wr_far_rst,
    input  logic           rd_clk,
    input  logic           rd_rst_n,
    output logic           rd_valid,
    input  logic           rd_ready,
    output T               rd_data,
    output logic [AddrW:0] rd_count,
    output logic           rd_blocked,
    output logic           rd_flush,
    output logic [AddrW:0] rd_flushed
);

  // The pointer synchronizers are one stage longer than the clear path, so a side is blocked
  // before the jump of a pointer reset on the other side reaches its logic.
  localparam int unsigned ClearStages = 2;
  localparam int unsigned PtrStages = ClearStages + 1;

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

  // reset handshake, one end per side
  logic wr_req;
  logic wr_ack;
  logic wr_clear;
  logic wr_block;
  logic rd_req;
  logic rd_ack;
  logic rd_clear;
  logic rd_block;

  tsn_rst_handshake #(
      .Stages(ClearStages)
  ) u_wr_handshake (
      .clk    (wr_clk),
      .rst_n  (wr_rst_n),
      .far_req(rd_req),
      .far_ack(rd_ack),
      .req    (wr_req),
      .ack    (wr_ack),
      .clear  (wr_clear),
      .block  (wr_block)
  );

  tsn_rst_handshake #(
      .Stages(ClearStages)
  ) u_rd_handshake (
      .clk    (rd_clk),
      .rst_n  (rd_rst_n),
      .far_req(wr_req),
      .far_ack(wr_ack),
      .req    (rd_req),
      .ack    (rd_ack),
      .clear  (rd_clear),
      .block  (rd_block)
  );

  assign wr_blocked = wr_block;
  assign rd_blocked = rd_block;

  // the read side's reset as the write side sees it, from its clear until the request is dropped
  assign wr_far_rst = wr_clear;

  // pointers and storage
  logic [PtrW-1:0] wr_bin_q;
  logic [PtrW-1:0] wr_gray_q;
  logic [PtrW-1:0] rd_gray_in_wr;
  logic [PtrW-1:0] rd_bin_in_wr;
  logic [PtrW-1:0] wr_used;
  logic            wr_full;
  logic            wr_push;
  T                storage_q     [Depth];
  logic [PtrW-1:0] rd_bin_q;
  logic [PtrW-1:0] rd_gray_q;
  logic [PtrW-1:0] wr_gray_in_rd;
  logic [PtrW-1:0] wr_bin_in_rd;
  logic [PtrW-1:0] rd_filled;
  logic            rd_pop;

  // write side
  tsn_sync #(
      .Width (PtrW),
      .Stages(PtrStages)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_in_wr)
  );

  assign rd_bin_in_wr = gray_to_bin(rd_gray_in_wr);
  assign wr_used = wr_bin_q - rd_bin_in_wr;
  assign wr_full = (wr_gray_q ^ rd_gray_in_wr) == FullGrayDiff;
  assign wr_ready = !wr_block && !wr_full;
  assign wr_space = wr_block ? '0 : PtrW'(Depth) - wr_used;
  assign wr_push = wr_valid && wr_ready;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_clear) begin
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
      .Stages(PtrStages)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_in_rd)
  );

  assign wr_bin_in_rd = gray_to_bin(wr_gray_in_rd);
  assign rd_filled = wr_bin_in_rd - rd_bin_q;
  assign rd_valid = !rd_block && wr_gray_in_rd != rd_gray_q;
  assign rd_count = rd_block ? '0 : rd_filled;
  assign rd_pop = rd_valid && rd_ready;

  // The data is forced to zero while nothing is valid, because an empty slot can be written at
  // any write clock edge and the read side must only see changes at its own edges.
  assign rd_data = rd_valid ? storage_q[rd_bin_q[AddrW-1:0]] : T'('0);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= bin_to_gray(rd_bin_q + 1'b1);
    end
  end

  // entries discarded by a write side reset
  // The write side keeps a tally of its writes that its own reset does not clear, so a write just
  // before that reset still reaches the read side. The tally is cleared with the pointers when
  // the read side resets, and the read side works with differences only. The count is taken
  // FlushDelay cycles after the clear starts, when the last tally change has passed the
  // synchronizer and before the write side can be open again. Until the first handshake after
  // its own reset has ended, the read side cannot know the tally, and nothing was written anyway.
  localparam int unsigned FlushDelay = PtrStages;

  logic [PtrW-1:0] wr_tally_q;

  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_tally_q <= '0;
    end else if (wr_push) begin
      wr_tally_q <= bin_to_gray(gray_to_bin(wr_tally_q) + 1'b1);
    end
  end

  logic [PtrW-1:0] wr_tally_in_rd;

  tsn_sync #(
      .Width (PtrW),
      .Stages(PtrStages)
  ) u_tally_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_tally_q),
      .q    (wr_tally_in_rd)
  );

  logic [      PtrW-1:0] rd_tally_q;
  logic [      PtrW-1:0] rd_lost_q;
  logic [      PtrW-1:0] rd_lost_now;
  logic                  rd_synced_q;
  logic                  rd_clear_q;
  logic [FlushDelay-1:0] rd_flush_delay_q;
  logic                  rd_flush_q;
  logic [      PtrW-1:0] rd_flushed_q;

  assign rd_lost_now = gray_to_bin(wr_tally_in_rd) - rd_tally_q - rd_lost_q;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_tally_q       <= '0;
      rd_lost_q        <= '0;
      rd_synced_q      <= 1'b0;
      rd_clear_q       <= 1'b0;
      rd_flush_delay_q <= '0;
      rd_flush_q       <= 1'b0;
      rd_flushed_q     <= '0;
    end else begin
      rd_clear_q       <= rd_clear;
      rd_flush_delay_q <= {rd_flush_delay_q[FlushDelay-2:0], rd_clear && !rd_clear_q};
      rd_flush_q       <= rd_flush_delay_q[FlushDelay-1];
      if (rd_pop) begin
        rd_tally_q <= rd_tally_q + 1'b1;
      end
      if (!rd_block) begin
        rd_synced_q <= 1'b1;
      end
      if (rd_flush_delay_q[FlushDelay-1]) begin
        rd_flushed_q <= rd_synced_q ? rd_lost_now : '0;
        if (rd_synced_q) begin
          rd_lost_q <= rd_lost_q + rd_lost_now;
        end
      end
    end
  end

  assign rd_flush   = rd_flush_q;
  assign rd_flushed = rd_flushed_q;

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $error("tsn_cdc_fifo_status depth must be a power of two of at least 2");
  end

  // assertions, kept from the synthesis front end because it rejects them
`ifndef SYNTHESIS
  logic wr_stall;
  logic rd_stall;

  assign wr_stall = wr_valid && !wr_ready;
  assign rd_stall = rd_valid && !rd_ready;

  // blocking while a reset of either side is handled
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_block |-> !wr_ready && wr_space == '0);
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_far_rst |-> wr_block);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_block |-> !rd_valid && rd_count == '0);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_valid |-> rd_data == T'('0));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_clear |=> wr_bin_q == '0);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_clear |=> rd_bin_q == '0);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_flush |-> rd_flushed <= PtrW'(Depth));

  // write side
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_stall |=> wr_valid);
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_stall |=> $stable(wr_data));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_block) wr_used <= PtrW'(Depth));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push |=> $onehot(
      wr_gray_q ^ $past(wr_gray_q)
  ));
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_push && !wr_clear |=> $stable(
      wr_gray_q
  ));

  // read side
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_stall |=> rd_valid || rd_block);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_stall |=> $stable(
      rd_data
  ) || rd_block);
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_block) rd_count <= PtrW'(Depth));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid == (rd_count != '0));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |=> $onehot(
      rd_gray_q ^ $past(rd_gray_q)
  ));
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_pop && !rd_clear |=> $stable(
      rd_gray_q
  ));
`endif

endmodule
