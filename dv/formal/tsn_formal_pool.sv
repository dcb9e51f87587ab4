// Exclusive ownership and conservation of the free cell pool at the formal size, with its scrub
// port idle. A cell is owned from the cycle it is taken until it is pushed back, and the
// environment pushes only owned cells, each once, as the release path does.
module tsn_formal_pool #(
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned CountW = AddrW + 1,
    localparam int unsigned ProgressBound = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             take,
    input logic             push_valid,
    input logic [AddrW-1:0] push_id
);

  logic avail_valid;
  logic [AddrW-1:0] avail_id;
  logic [CountW-1:0] free_count;
  logic err_single;
  logic err_double;

  // the scrub port is not exercised here, because the proof leaves the FIFO RAM unwritten
  // verilator lint_off UNUSEDSIGNAL
  logic scrub_ready;
  logic scrub_done;
  logic scrub_cancel;
  // verilator lint_on UNUSEDSIGNAL

  // the pool takes its default depth here, and the proofs set both depths together
  tsn_bufmgr_pool u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .avail_valid(avail_valid),
      .avail_id   (avail_id),
      .take       (take),
      .walk_we    (1'b0),
      .walk_addr  ('0),
      .push_valid (push_valid),
      .push_id    (push_id),
      .free_count (free_count),
      .scrub_valid(1'b0),
      .scrub_ready(scrub_ready),
      .scrub_addr ('0),
      .scrub_done (scrub_done),
      .scrub_cancel(scrub_cancel),
      .err_single (err_single),
      .err_double (err_double)
  );

  // shadow ownership
  logic [Depth-1:0] owned_q;
  logic [CountW-1:0] owned_count;
  logic [2:0] starve_q;
  logic take_ok;

  assign take_ok = take && avail_valid;

  always_comb begin
    owned_count = '0;
    for (int i = 0; i < Depth; i++) begin
      owned_count += CountW'(owned_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q  <= '0;
      starve_q <= '0;
    end else begin
      if (take_ok) begin
        owned_q[avail_id] <= 1'b1;
      end
      if (push_valid) begin
        owned_q[push_id] <= 1'b0;
      end
      starve_q <= (free_count != '0 && !avail_valid) ? starve_q + 1'b1 : '0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // environment
  always_comb begin
    assume (rst_n == !init_q);
    if (rst_n) begin
      assume (!take || avail_valid);
      assume (!push_valid || owned_q[push_id]);
      assume (!(push_valid && take_ok && push_id == avail_id));
    end
  end

  // properties
  always_comb begin
    if (rst_n && !init_q) begin
      assert (!take_ok || !owned_q[avail_id]);
      assert (free_count + owned_count == CountW'(Depth));
      assert (32'(starve_q) < ProgressBound);
      assert (!err_single && !err_double);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) take_ok |-> !owned_q[avail_id]);
  assert property (@(posedge clk) disable iff (!rst_n) free_count + owned_count == CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(starve_q) < ProgressBound);
  assert property (@(posedge clk) disable iff (!rst_n) !err_single && !err_double);
`endif

endmodule
