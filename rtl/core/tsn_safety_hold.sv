module tsn_safety_hold #(
    parameter  int unsigned Depth  = 1,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                push,
    input  tsn_pkg::fault_rec_t push_rec,
    input  logic                pop,
    output logic                valid,
    output logic                valid_next,
    output tsn_pkg::fault_rec_t head,
    output logic                lost
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  tsn_pkg::fault_rec_t [Depth-1:0] entry_q;
  logic [CountW-1:0] count_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic accept;

  // a full queue still takes an event in the cycle its head leaves
  assign accept     = push && (count_q != CountW'(Depth) || pop);
  assign lost       = push && !accept;
  assign valid      = count_q != '0;
  assign valid_next = push || count_q > CountW'(pop);
  assign head       = entry_q[rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
    end else begin
      count_q <= count_q + CountW'(accept) - CountW'(pop);
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (accept) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      entry_q[wr_ptr_q] <= push_rec;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);
  assert property (@(posedge clk) disable iff (!rst_n) valid_next |=> valid);
  assert property (@(posedge clk) disable iff (!rst_n) !valid_next |=> !valid);

endmodule
