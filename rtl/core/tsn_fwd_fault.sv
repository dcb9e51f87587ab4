module tsn_fwd_fault #(
    parameter int unsigned Sources = 2
) (
    input  logic                          clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  tsn_pkg::fault_t [Sources-1:0] event_in,
    output tsn_pkg::fault_t               fault
);

  import tsn_pkg::fault_t;
  import tsn_pkg::FaultUncorrectable;

  localparam int unsigned PickW = (Sources > 1) ? $clog2(Sources) : 1;

  fault_t [Sources-1:0] pending;
  logic                 pick_valid;
  logic   [  PickW-1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (pending[s].valid) begin
        pick_valid = 1'b1;
        pick = PickW'(s);
      end
    end
  end

  // One event is held per source. A second event from the same source before the first is
  // reported is dropped, except that an uncorrectable event replaces a corrected one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (event_in[s].valid && (!pending[s].valid || (pick_valid && pick == PickW'(s))
            || (event_in[s].fault_class == FaultUncorrectable
            && pending[s].fault_class != FaultUncorrectable))) begin
          pending[s] <= event_in[s];
        end else if (pick_valid && pick == PickW'(s)) begin
          pending[s].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault <= pick_valid ? pending[pick] : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |=> fault.valid);

  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid |=> !fault.valid);

endmodule
