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

  // two events held per source
  fault_t [Sources-1:0] head_q;
  fault_t [Sources-1:0] tail_q;
  logic   [  PickW-1:0] last_q;
  logic                 pick_valid;
  logic   [  PickW-1:0] pick;

  // round robin from the source after the last one reported
  always_comb begin
    int unsigned source;
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned step = Sources; step >= 1; step--) begin
      source = 32'(last_q) + step;
      if (source >= Sources) begin
        source -= Sources;
      end
      if (head_q[source].valid) begin
        pick_valid = 1'b1;
        pick = PickW'(source);
      end
    end
  end

  // A repeat of the newest held event is merged, because a word read again before its record
  // leaves must not fill the queue. With both entries full, an uncorrectable event replaces a
  // corrected tail and any other event is dropped.
  logic [Sources-1:0] popped;
  logic [Sources-1:0] repeated;

  always_comb begin
    for (int unsigned s = 0; s < Sources; s++) begin
      popped[s]   = pick_valid && pick == PickW'(s);
      repeated[s] = tail_q[s].valid ? tail_q[s] == event_in[s] : head_q[s] == event_in[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      last_q <= '0;
    end else begin
      if (pick_valid) begin
        last_q <= pick;
      end
      for (int unsigned s = 0; s < Sources; s++) begin
        if (popped[s]) begin
          head_q[s] <= tail_q[s];
          tail_q[s].valid <= 1'b0;
          if (event_in[s].valid) begin
            if (!tail_q[s].valid) begin
              head_q[s] <= event_in[s];
            end else if (!repeated[s]) begin
              tail_q[s] <= event_in[s];
            end
          end
        end else if (event_in[s].valid && !repeated[s]) begin
          if (!head_q[s].valid) begin
            head_q[s] <= event_in[s];
          end else if (!tail_q[s].valid || (event_in[s].fault_class == FaultUncorrectable
              && tail_q[s].fault_class != FaultUncorrectable)) begin
            tail_q[s] <= event_in[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault <= pick_valid ? head_q[pick] : '0;
    end
  end

  // assertions
  for (genvar s = 0; s < Sources; s++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) tail_q[s].valid |-> head_q[s].valid);
  end

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |=> fault.valid);

  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid |=> !fault.valid);

endmodule
