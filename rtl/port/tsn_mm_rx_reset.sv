module tsn_mm_rx_reset (
    input  logic clk_rx,
    input  logic assembly_start,
    input  logic assembly_end,
    input  logic clk_core,
    // verilator lint_off SYNCASYNCNET
    // rst_core_n also disables the assertions, which lint counts as a synchronous use
    input  logic rst_core_n,
    // verilator lint_on SYNCASYNCNET
    input  logic rx_in_reset,
    input  logic assembly_error_in,
    output logic assembly_error
);

  localparam int unsigned TallyStages = 3;
  localparam int unsigned FlushDelay = TallyStages + 1;

  // assembly tallies in the receive domain
  // The receive reset does not clear the tallies, so a frame that it discards in assembly is
  // still open when the core reads them. A core reset clears them, and an assembly already open
  // at that time is not tracked, so its end cannot unbalance them.
  logic rst_tally_n;
  logic tracked_q;
  logic opened_q;
  logic closed_q;

  tsn_rst_sync #(
      .Stages(2)
  ) u_tally_rst (
      .clk    (clk_rx),
      .rst_n  (rst_core_n),
      .rst_n_o(rst_tally_n)
  );

  always_ff @(posedge clk_rx or negedge rst_tally_n) begin
    if (!rst_tally_n) begin
      tracked_q <= 1'b0;
      opened_q  <= 1'b0;
      closed_q  <= 1'b0;
    end else if (assembly_start) begin
      tracked_q <= 1'b1;
      opened_q  <= !opened_q;
    end else if (assembly_end && tracked_q) begin
      tracked_q <= 1'b0;
      closed_q  <= !closed_q;
    end
  end

  // core side
  logic opened_core;
  logic closed_core;

  tsn_sync #(
      .Width (2),
      .Stages(TallyStages)
  ) u_tally_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    ({opened_q, closed_q}),
      .q    ({opened_core, closed_core})
  );

  // The tallies are read FlushDelay cycles after the crossing reports the receive reset. They
  // stopped at the reset, which reaches the crossing status through four stages at the least,
  // and a new assembly needs a whole mPacket after the release.
  logic blocked_q;
  logic [FlushDelay-1:0] flush_q;
  logic base_q;
  logic pending_q;
  logic open_now;

  assign open_now = opened_core ^ closed_core ^ base_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      blocked_q <= 1'b1;
      flush_q   <= '0;
      base_q    <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      blocked_q <= rx_in_reset;
      flush_q   <= {flush_q[FlushDelay-2:0], rx_in_reset && !blocked_q};
      if (flush_q[FlushDelay-1] && open_now) begin
        base_q    <= !base_q;
        pending_q <= 1'b1;
      end else if (!assembly_error_in) begin
        pending_q <= 1'b0;
      end
    end
  end

  // a pulse of the receiver in the same cycle is sent first
  assign assembly_error = assembly_error_in || pending_q;

  // assertions
  assert property (@(posedge clk_rx) disable iff (!rst_tally_n) !(assembly_start && assembly_end));
  assert property (@(posedge clk_core) disable iff (!rst_core_n) flush_q[FlushDelay-1] |-> rx_in_reset);

endmodule
