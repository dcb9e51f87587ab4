module tb_common_fifo #(
    parameter int unsigned Depth = 8,
    parameter string Name = "fifo",
    parameter int unsigned Seed = 1
) (
    input  logic wr_clk,
    input  logic rd_clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // monitors and models in this testbench update with blocking assignments on purpose
  // verilator lint_off BLKSEQ

  typedef struct packed {
    logic [23:0] seq;
    logic [7:0]  tag;
  } item_t;

  localparam int unsigned CountW = $clog2(Depth) + 1;

  // verilator lint_off SYNCASYNCNET
  // the testbench watches the resets it drives
  logic wr_rst_n;
  logic rd_rst_n;
  // verilator lint_on SYNCASYNCNET
  logic wr_valid;
  logic wr_ready;
  item_t wr_data;
  logic [CountW-1:0] wr_space;
  logic rd_valid;
  logic rd_ready;
  item_t rd_data;
  logic [CountW-1:0] rd_count;

  tsn_cdc_fifo #(
      .T    (item_t),
      .Depth(Depth)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .wr_space(wr_space),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .rd_count(rd_count)
  );

  // scoreboard
  item_t model[$];
  int unsigned next_seq;
  int unsigned writes;
  int unsigned reads;
  int unsigned wr_percent;
  int unsigned rd_percent;
  bit traffic;
  bit in_reset;
  bit checking;
  int unsigned first_seq_after_reset;
  bit check_first;
  int unsigned reads_after_reset;

  task automatic fail(input string msg);
    $display("FAIL %s: %s at %0t", Name, msg, $time);
    errors++;
  endtask

  function automatic item_t make_item(input logic [23:0] seq);
    item_t item;
    item.seq = seq;
    item.tag = seq[7:0] ^ 8'h5a;
    return item;
  endfunction

  // write driver and push side of the model
  always @(posedge wr_clk) begin
    if (checking) begin
      if (wr_space > Depth[CountW-1:0]) begin
        fail($sformatf("wr_space %0d above depth", wr_space));
      end
      if (wr_rst_n && int'(wr_space) + model.size() > Depth) begin
        fail($sformatf("wr_space %0d overstates room, %0d held", wr_space, model.size()));
      end
      if ((in_reset || !u_dut.rd_rst_all_n) && wr_ready) begin
        fail("wr_ready while a side is in reset");
      end
    end
    if (wr_valid && wr_ready) begin
      model.push_back(wr_data);
      writes++;
    end
    if (!wr_valid || wr_ready) begin
      if (traffic && ($urandom % 100) < wr_percent) begin
        wr_valid <= 1'b1;
        wr_data  <= make_item(24'(next_seq));
        next_seq++;
      end else begin
        wr_valid <= 1'b0;
        wr_data  <= item_t'($urandom);
      end
    end
  end

  // read driver and checker
  always @(posedge rd_clk) begin
    if (checking) begin
      if (rd_count > Depth[CountW-1:0]) begin
        fail($sformatf("rd_count %0d above depth", rd_count));
      end
      if (rd_rst_n && int'(rd_count) > model.size()) begin
        fail($sformatf("rd_count %0d above %0d written", rd_count, model.size()));
      end
      if ((in_reset || !u_dut.wr_rst_all_n) && rd_valid) begin
        fail("rd_valid while a side is in reset");
      end
    end
    if (rd_valid && rd_ready) begin
      if (model.size() == 0) begin
        fail($sformatf("read seq %0d with nothing written", rd_data.seq));
      end else begin
        if (rd_data != model[0]) begin
          fail($sformatf(
               "read seq %0d tag %02x, expected seq %0d", rd_data.seq, rd_data.tag, model[0].seq));
        end
        void'(model.pop_front());
      end
      if (check_first) begin
        if (rd_data.seq != first_seq_after_reset[23:0]) begin
          fail($sformatf(
               "first read after reset seq %0d, expected %0d", rd_data.seq, first_seq_after_reset));
        end
        check_first = 1'b0;
      end
      reads++;
      reads_after_reset++;
    end
    rd_ready <= ($urandom % 100) < rd_percent;
  end

  task automatic run_reads(input int unsigned count, input int unsigned wr_pct,
                           input int unsigned rd_pct);
    int unsigned target;
    wr_percent = wr_pct;
    rd_percent = rd_pct;
    target = reads + count;
    while (reads < target) @(posedge rd_clk);
  endtask

  // one side is reset in mid traffic, which loses everything still in the fifo, so the model is
  // cleared at the same instant and the first write accepted afterwards must be the first read
  task automatic side_reset(input bit write_side);
    repeat (3 + $urandom % 5) @(posedge wr_clk);
    while (model.size() < 2) @(posedge wr_clk);
    @(negedge (write_side ? wr_clk : rd_clk));
    #(37);
    if (model.size() == 0) begin
      fail("reset test started with an empty FIFO");
    end
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    in_reset = 1'b1;
    model.delete();
    first_seq_after_reset = wr_valid ? int'(wr_data.seq) : next_seq;
    repeat (6) @(posedge rd_clk);
    repeat (6) @(posedge wr_clk);
    in_reset = 1'b0;
    if (write_side) begin
      @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end else begin
      @(posedge rd_clk);
      rd_rst_n <= 1'b1;
    end
    check_first = 1'b1;
    reads_after_reset = 0;
    fork
      begin
        while (reads_after_reset < 40) @(posedge rd_clk);
      end
      begin
        repeat (2000) @(posedge rd_clk);
        fail("no traffic after reset");
      end
    join_any
    disable fork;
    if (check_first) begin
      fail("first transfer after reset missing");
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    traffic = 1'b0;
    in_reset = 1'b0;
    check_first = 1'b0;
    next_seq = 0;
    writes = 0;
    reads = 0;
    wr_percent = 0;
    rd_percent = 0;
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    checking = 1'b0;
    wait (start);
    process::self().srandom(Seed);
    repeat (2) @(posedge wr_clk);
    repeat (2) @(posedge rd_clk);
    checking = 1'b1;
    repeat (4) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    repeat (3) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    repeat (10) @(posedge wr_clk);
    repeat (10) @(posedge rd_clk);
    if (rd_valid || !wr_ready || wr_space != Depth[CountW-1:0]) begin
      fail("not empty and ready after reset");
    end
    traffic = 1'b1;

    // mixed rates, then writer bound and reader bound
    run_reads(600, 50, 50);
    run_reads(400, 90, 20);
    run_reads(400, 20, 95);
    run_reads(400, 100, 100);

    // one-sided resets with a full FIFO
    wr_percent = 100;
    rd_percent = 5;
    side_reset(1'b1);
    run_reads(200, 70, 60);
    wr_percent = 100;
    rd_percent = 5;
    side_reset(1'b0);
    run_reads(200, 60, 70);

    // drain
    traffic = 1'b0;
    rd_percent = 100;
    repeat (4 * Depth + 20) @(posedge rd_clk);
    repeat (4 * Depth + 20) @(posedge wr_clk);
    if (model.size() != 0) begin
      fail($sformatf("%0d entries lost", model.size()));
    end
    if (rd_valid || rd_count != 0 || wr_space != Depth[CountW-1:0]) begin
      fail("not empty after drain");
    end
    $display("%s: %0d writes, %0d reads", Name, writes, reads);
    done = 1'b1;
  end

endmodule
