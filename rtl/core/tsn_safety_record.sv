module tsn_safety_record #(
    parameter  int unsigned Depth  = 64,
    localparam int unsigned LevelW = $clog2(Depth) + 1,
    localparam int unsigned AddrW  = $clog2(Depth)
) (
    input  logic                             clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                [       1:0] wr_valid,
    input  tsn_pkg::fault_rec_t [       1:0] wr_rec,
    input  logic                [       1:0] wr_inject,
    output logic                             wr_first,
    output logic                [       1:0] wr_lost,
    output logic                [LevelW-1:0] level,
    output logic                             rec_valid,
    input  logic                             rec_ready,
    output tsn_pkg::fault_rec_t              rec,
    output logic                             read_single,
    output logic                             read_double,
    output logic                [ AddrW-1:0] read_addr
);

  localparam int unsigned RecW = $bits(tsn_pkg::fault_rec_t);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned BankAddrW = AddrW - 1;

  logic [LevelW-1:0] wr_ptr_q;
  logic [LevelW-1:0] wr_next;
  logic [LevelW-1:0] rd_ptr_q;
  logic full;
  logic ram_read;
  logic ram_valid;
  logic [RecW-1:0] ram_rdata;
  logic [1:0][AddrW-1:0] addr_pipe_q;

  // up to two writes a cycle, the first at the write pointer
  logic first_valid;
  logic second_valid;
  tsn_pkg::fault_rec_t first_rec;
  logic second_ok;

  // even and odd positions in two banks
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_waddr;
  logic [NumBanks-1:0][RecW-1:0] bank_wdata;
  logic [NumBanks-1:0][1:0] bank_inject;
  logic [NumBanks-1:0] bank_re;
  logic [NumBanks-1:0] bank_valid;
  logic [NumBanks-1:0][RecW-1:0] bank_rdata;
  logic [NumBanks-1:0] bank_single;
  logic [NumBanks-1:0] bank_double;

  // output buffer, refilled from the ram with two reads in flight at most
  logic [OutDepth-1:0][RecW-1:0] out_q;
  logic out_head_q;
  logic [1:0] out_count_q;
  logic [1:0] inflight_q;
  logic out_pop;

  assign level = wr_ptr_q - rd_ptr_q;
  assign full = level == LevelW'(Depth);
  assign out_pop = rec_valid && rec_ready;
  assign ram_read = level != '0 && (3'(out_count_q) + 3'(inflight_q)) < 3'(OutDepth);

  assign first_valid = |wr_valid;
  assign second_valid = &wr_valid;
  assign first_rec = wr_valid[0] ? wr_rec[0] : wr_rec[1];
  assign wr_first = first_valid && !full;
  assign second_ok = second_valid && level < LevelW'(Depth - 1);
  assign wr_lost = 2'(first_valid && !wr_first) + 2'(second_valid && !second_ok);
  assign wr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (second_ok) begin
        wr_ptr_q <= wr_ptr_q + LevelW'(2);
      end else if (wr_first) begin
        wr_ptr_q <= wr_next;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic first_here;

    assign first_here = wr_ptr_q[0] == 1'(b);
    assign bank_we[b] = first_here ? wr_first : second_ok;
    assign bank_waddr[b] = first_here ? wr_ptr_q[AddrW-1:1] : wr_next[AddrW-1:1];
    assign bank_wdata[b] = first_here ? first_rec : wr_rec[1];
    assign bank_inject[b] = first_here ? wr_inject : 2'b00;
    assign bank_re[b] = ram_read && rd_ptr_q[0] == 1'(b);

    tsn_ram_1r1w #(
        .Depth(BankDepth),
        .Width(RecW),
        .Ecc  (1'b1)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (bank_we[b]),
        .waddr     (bank_waddr[b]),
        .wdata     (bank_wdata[b]),
        .inject    (bank_inject[b]),
        .re        (bank_re[b]),
        .raddr     (rd_ptr_q[AddrW-1:1]),
        .rd_valid  (bank_valid[b]),
        .rdata     (bank_rdata[b]),
        .err_single(bank_single[b]),
        .err_double(bank_double[b])
    );
  end

  // one bank reads in a cycle
  assign ram_valid = |bank_valid;
  assign ram_rdata = bank_valid[1] ? bank_rdata[1] : bank_rdata[0];
  assign read_single = |bank_single;
  assign read_double = |bank_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_pipe_q <= '0;
      inflight_q  <= '0;
      out_head_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      addr_pipe_q <= {addr_pipe_q[0], rd_ptr_q[AddrW-1:0]};
      inflight_q  <= inflight_q + 2'(ram_read) - 2'(ram_valid);
      out_count_q <= out_count_q + 2'(ram_valid) - 2'(out_pop);
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  assign read_addr = addr_pipe_q[1];

  always_ff @(posedge clk) begin
    if (ram_valid) begin
      out_q[out_head_q^out_count_q[0]] <= ram_rdata;
    end
  end

  assign rec_valid = out_count_q != '0;
  assign rec = out_q[out_head_q];

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q + inflight_q <= 2'(OutDepth));
  assert property (@(posedge clk) disable iff (!rst_n) ram_valid |-> out_count_q < 2'(OutDepth));
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> $stable(
      rec
  ) && rec_valid);
  assert property (@(posedge clk) disable iff (!rst_n) level <= LevelW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_valid));

endmodule
