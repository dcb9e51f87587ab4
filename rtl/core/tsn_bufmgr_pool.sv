module tsn_bufmgr_pool #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Prefetch = 4,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned CountW = AddrW + 1
) (
    input  logic              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    // next free identifier, registered
    output logic              avail_valid,
    output logic [ AddrW-1:0] avail_id,
    input  logic              take,
    // post-reset walk of the FIFO RAM
    input  logic              walk_we,
    input  logic [ AddrW-1:0] walk_addr,
    // return of an identifier
    input  logic              push_valid,
    input  logic [ AddrW-1:0] push_id,
    output logic [CountW-1:0] free_count,
    // scrub of one FIFO word
    input  logic              scrub_valid,
    output logic              scrub_ready,
    input  logic [ AddrW-1:0] scrub_addr,
    output logic              scrub_done,
    output logic              scrub_cancel,
    output logic              err_single,
    output logic              err_double,
    output logic [ AddrW-1:0] err_addr
);

  localparam int unsigned PrefetchW = $clog2(Prefetch + 1);

  // never-used counter and FIFO pointers
  logic [CountW-1:0] fresh_q;
  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic [CountW-1:0] fifo_count_q;
  logic [PrefetchW-1:0] pending_q;
  logic [PrefetchW-1:0] held_q;
  logic [Prefetch-1:0][AddrW-1:0] held_id_q;
  logic [CountW-1:0] free_q;

  logic fresh_left;
  logic fill_fresh;
  logic fill_read;
  logic arrive;
  logic [AddrW-1:0] arrive_id;
  logic [AddrW-1:0] read_addr;
  logic take_ok;
  logic [PrefetchW-1:0] held_after_take;
  logic read_valid;
  logic [1:0] fill_q;
  logic scrub_re;
  logic [AddrW-1:0] scrub_raddr;
  logic [AddrW-1:0] scrub_word;
  logic scrub_we;
  logic [AddrW-1:0] scrub_waddr;
  logic [AddrW-1:0] scrub_wdata;

  assign fresh_left = fresh_q < CountW'(Depth);
  assign take_ok = take && avail_valid;
  assign held_after_take = held_q - PrefetchW'(take_ok);

  // refill: the never-used counter first, then the FIFO; one per cycle
  assign fill_fresh = fresh_left && (held_q + pending_q < PrefetchW'(Prefetch));
  assign fill_read = !fresh_left && (fifo_count_q != '0) &&
      (held_q + pending_q < PrefetchW'(Prefetch));
  assign read_addr = rd_ptr_q;

  tsn_ram_1r1w #(
      .Depth(Depth),
      .Width(AddrW),
      .Ecc  (1'b1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (push_valid || walk_we || scrub_we),
      .waddr     (walk_we ? walk_addr : (push_valid ? wr_ptr_q : scrub_waddr)),
      .wdata     (walk_we ? '0 : (push_valid ? push_id : scrub_wdata)),
      .inject    (2'b00),
      .re        (fill_read || scrub_re),
      .raddr     (fill_read ? read_addr : scrub_raddr),
      .rd_valid  (read_valid),
      .rdata     (arrive_id),
      .err_single(err_single),
      .err_double(err_double)
  );

  // scrub reads leave the prefetch alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      fill_q <= {fill_q[0], fill_read};
    end
  end

  assign arrive = read_valid && fill_q[1];

  // word of the read that the error flags belong to
  logic [AddrW-1:0] raddr_q;

  always_ff @(posedge clk) begin
    if (fill_read || scrub_re) begin
      raddr_q <= fill_read ? read_addr : scrub_raddr;
    end
    err_addr <= raddr_q;
  end

  // scrub
  tsn_bufmgr_scrub #(
      .AddrW(AddrW),
      .Width(AddrW)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (scrub_valid),
      .req_ready   (scrub_ready),
      .req_addr    (scrub_addr),
      .done        (scrub_done),
      .cancel      (scrub_cancel),
      .read_free   (!fill_read && !walk_we),
      .re          (scrub_re),
      .raddr       (scrub_raddr),
      .rdata       (arrive_id),
      .rdata_double(err_double),
      .addr        (scrub_word),
      .written     (push_valid && wr_ptr_q == scrub_word),
      .write_free  (!push_valid && !walk_we),
      .we          (scrub_we),
      .waddr       (scrub_waddr),
      .wdata       (scrub_wdata)
  );

  // prefetch shift register, entry 0 is the registered output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fifo_count_q <= '0;
      pending_q <= '0;
      held_q <= '0;
      free_q <= CountW'(Depth);
    end else begin
      if (fill_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (push_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fill_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CountW'(push_valid) - CountW'(fill_read);
      pending_q <= pending_q + PrefetchW'(fill_read) - PrefetchW'(arrive);
      held_q <= held_after_take + PrefetchW'(fill_fresh) + PrefetchW'(arrive);
      free_q <= free_q + CountW'(push_valid) - CountW'(take_ok);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < Prefetch; i++) begin
      if (take_ok && i + 1 < Prefetch) begin
        held_id_q[i] <= held_id_q[i+1];
      end
      if ((fill_fresh || arrive) && PrefetchW'(i) == held_after_take) begin
        held_id_q[i] <= fill_fresh ? fresh_q[AddrW-1:0] : arrive_id;
      end
    end
  end

  assign avail_valid = held_q != '0;
  assign avail_id = held_id_q[0];
  assign free_count = free_q;

  // checks
  initial begin
    assert (Depth >= 2 && (1 << AddrW) == Depth);
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_q ==
                   (CountW'(Depth) - fresh_q) + fifo_count_q + CountW'(pending_q) +
                   CountW'(held_q));
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> fifo_count_q < CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) take |-> avail_valid);
  assert property (@(posedge clk) disable iff (!rst_n) walk_we |-> !push_valid && !fill_read);
  assert property (@(posedge clk) disable iff (!rst_n) fill_q[1] |-> read_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_fresh && arrive));
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= PrefetchW'(Prefetch));

endmodule
