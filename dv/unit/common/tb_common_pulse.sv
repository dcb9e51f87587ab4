module tb_common_pulse #(
    parameter string Name = "pulse",
    parameter int unsigned SrcPeriod = 1000,
    parameter int unsigned DstPeriod = 1000,
    parameter int unsigned Seed = 1
) (
    input  logic clk_src,
    input  logic clk_dst,
    input  logic start,
    output logic done,
    output int   errors
);

  // monitors and models in this testbench update with blocking assignments on purpose
  // verilator lint_off BLKSEQ

  logic rst_src_n;
  logic rst_dst_n;
  logic pulse_src;
  logic pulse_dst;

  tsn_pulse_sync u_dut (
      .clk_src  (clk_src),
      .rst_src_n(rst_src_n),
      .pulse_src(pulse_src),
      .clk_dst  (clk_dst),
      .rst_dst_n(rst_dst_n),
      .pulse_dst(pulse_dst)
  );

  // spacing that leaves the destination three of its cycles per pulse
  localparam int unsigned MinGap = (3 * DstPeriod + SrcPeriod - 1) / SrcPeriod + 1;

  int unsigned sent;
  int unsigned received;
  int unsigned received_before;
  bit counting;
  bit checking;
  realtime last_sent_time;
  bit pulse_dst_q;

  task automatic fail(input string msg);
    $display("FAIL %s: %s at %0t", Name, msg, $time);
    errors++;
  endtask

  always @(posedge clk_src) begin
    if (pulse_src && counting) begin
      sent++;
      last_sent_time = $realtime;
    end
  end

  // count rising edges of pulse_dst and check the delay after the source edge
  always @(posedge clk_dst) begin
    if (pulse_dst && checking) begin
      received++;
      if ($realtime - last_sent_time > 3.0 * DstPeriod) begin
        fail($sformatf("pulse later than three destination cycles (%0t)", $realtime - last_sent_time
             ));
      end
      if ($realtime - last_sent_time < 2.0 * DstPeriod) begin
        fail($sformatf("pulse earlier than two destination cycles (%0t)", $realtime - last_sent_time
             ));
      end
    end
    if (pulse_dst && pulse_dst_q && checking) begin
      fail("pulse longer than one cycle");
    end
    pulse_dst_q = pulse_dst;
  end

  task automatic send(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      @(posedge clk_src);
      pulse_src <= 1'b1;
      @(posedge clk_src);
      pulse_src <= 1'b0;
      repeat (MinGap + $urandom % 6) @(posedge clk_src);
    end
    repeat (6) @(posedge clk_dst);
  endtask

  task automatic check_counts(input string step);
    if (sent != received) begin
      fail($sformatf("%s: %0d pulses sent, %0d received", step, sent, received));
    end
  endtask

  // a reset with the toggle high must not leave a phantom pulse, and pulses offered during
  // reset are dropped
  task automatic side_reset(input bit source_side);
    send(1);
    check_counts("before reset");
    received_before = received;
    counting = 1'b0;
    @(negedge clk_src);
    if (source_side) rst_src_n = 1'b0;
    else rst_dst_n = 1'b0;
    @(posedge clk_src);
    pulse_src <= 1'b1;
    @(posedge clk_src);
    pulse_src <= 1'b0;
    repeat (5) @(posedge clk_dst);
    if (source_side) begin
      @(posedge clk_src);
      rst_src_n <= 1'b1;
    end else begin
      @(posedge clk_dst);
      rst_dst_n <= 1'b1;
    end
    repeat (8) @(posedge clk_dst);
    repeat (8) @(posedge clk_src);
    if (received != received_before) begin
      fail($sformatf("%0d pulses seen across the reset", received - received_before));
    end
    sent = received;
    counting = 1'b1;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    sent = 0;
    received = 0;
    rst_src_n = 1'b1;
    rst_dst_n = 1'b1;
    pulse_src = 1'b0;
    pulse_dst_q = 1'b0;
    last_sent_time = 0;
    counting = 1'b1;
    #1;
    rst_src_n = 1'b0;
    rst_dst_n = 1'b0;
    checking  = 1'b0;
    wait (start);
    process::self().srandom(Seed);
    repeat (2) @(posedge clk_dst);
    checking = 1'b1;
    repeat (3) @(posedge clk_src);
    rst_src_n <= 1'b1;
    @(posedge clk_dst);
    rst_dst_n <= 1'b1;
    repeat (6) @(posedge clk_src);
    repeat (6) @(posedge clk_dst);
    send(200);
    check_counts("random spacing");
    side_reset(1'b1);
    side_reset(1'b0);
    send(50);
    check_counts("after resets");
    $display("%s: %0d pulses", Name, received);
    done = 1'b1;
  end

endmodule
