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
    input  logic                             wr_valid,
    input  tsn_pkg::fault_rec_t              wr_rec,
    input  logic                [       1:0] wr_inject,
    output logic                             full,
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

  logic [LevelW-1:0] wr_ptr_q;
  logic [LevelW-1:0] rd_ptr_q;
  logic ram_read;
  logic ram_valid;
  logic [RecW-1:0] ram_rdata;
  logic [1:0][AddrW-1:0] addr_pipe_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (wr_valid && !full) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  tsn_ram_1r1w #(
      .Depth(Depth),
      .Width(RecW),
      .Ecc  (1'b1)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (wr_valid && !full),
      .waddr     (wr_ptr_q[AddrW-1:0]),
      .wdata     (wr_rec),
      .inject    (wr_inject),
      .re        (ram_read),
      .raddr     (rd_ptr_q[AddrW-1:0]),
      .rd_valid  (ram_valid),
      .rdata     (ram_rdata),
      .err_single(read_single),
      .err_double(read_double)
  );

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

endmodule
