module tsn_counter_ram #(
    parameter int unsigned Words = 16,
    parameter int unsigned Lanes = 1,
    parameter logic [Lanes-1:0][7:0] LaneW = {Lanes{8'd32}},
    parameter logic [Words*Lanes-1:0][4:0] IncW = {(Words * Lanes) {5'd8}},
    parameter int unsigned AmountW = 1,
    parameter tsn_pkg::unit_e FaultUnit = tsn_pkg::UnitSafety,
    parameter logic [15:0] FaultBase = '0,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned DataW = lane_lsb(Lanes)
) (
    input  logic                                                clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic            [Words-1:0][Lanes-1:0]              add,
    input  logic            [Words-1:0][Lanes-1:0][AmountW-1:0] amount,
    input  logic                                                acc_valid,
    input  logic                                                acc_write,
    input  logic            [AddrW-1:0]                         acc_addr,
    input  logic            [DataW-1:0]                         acc_wdata,
    input  logic            [      1:0]                         acc_inject,
    output logic                                                acc_done,
    output logic                                                acc_error,
    output logic            [DataW-1:0]                         acc_rdata,
    output tsn_pkg::fault_t                                     fault,
    input  logic                                                fault_taken
);

  // word layout: each lane's count with its parity above it, the poison bit on top
  function automatic int unsigned lane_lsb(input int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int unsigned i = 0; i < lane; i++) begin
      offset += int'(LaneW[i]);
    end
    return offset;
  endfunction

  function automatic int unsigned max_inc_w();
    int unsigned width;
    width = 1;
    for (int unsigned i = 0; i < Words * Lanes; i++) begin
      if (int'(IncW[i]) > width) begin
        width = int'(IncW[i]);
      end
    end
    return width;
  endfunction

  localparam int unsigned StoreW = DataW + Lanes + 1;
  localparam int unsigned PoisonBit = StoreW - 1;
  localparam int unsigned MaxIncW = max_inc_w();

  // increment registers
  logic [Words-1:0] take;
  logic [Words-1:0][Lanes-1:0][MaxIncW-1:0] inc_value;
  logic [Words-1:0][Lanes-1:0] inc_parity;

  for (genvar w = 0; w < Words; w++) begin : g_word
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      localparam int unsigned Width = (IncW[w*Lanes+l] > 0) ? int'(IncW[w*Lanes+l]) : 1;
      logic [Width-1:0] value;

      tsn_counter_inc #(
          .AmountW(AmountW),
          .IncW   (Width)
      ) u_inc (
          .clk   (clk),
          .rst_n (rst_n),
          .add   (add[w][l]),
          .amount(amount[w][l]),
          .take  (take[w]),
          .value (value),
          .parity(inc_parity[w][l])
      );

      assign inc_value[w][l] = MaxIncW'(value);
    end
  end

  // Visit pointer. The first pass after reset writes every word from zero and reads none, so
  // no word is read before it has been written.
  logic [AddrW-1:0] ptr_q;
  logic init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q  <= '0;
      init_q <= 1'b1;
    end else begin
      if (ptr_q == AddrW'(Words - 1)) begin
        ptr_q  <= '0;
        init_q <= 1'b0;
      end else begin
        ptr_q <= ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Words; w++) begin
      take[w] = ptr_q == AddrW'(w);
    end
  end

  // pending table access, carried out at the visit of its word
  logic pend_valid_q;
  logic pend_write_q;
  logic [AddrW-1:0] pend_addr_q;
  logic [DataW-1:0] pend_wdata_q;
  logic [1:0] pend_inject_q;
  logic finish;
  logic retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q  <= 1'b0;
      pend_write_q  <= 1'b0;
      pend_addr_q   <= '0;
      pend_inject_q <= '0;
    end else if (acc_valid) begin
      pend_valid_q  <= 1'b1;
      pend_write_q  <= acc_write;
      pend_addr_q   <= acc_addr;
      pend_inject_q <= acc_inject;
    end else if (finish) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      pend_wdata_q <= acc_wdata;
    end
  end

  // stage 1: word read, increments taken
  logic s1_valid_q;
  logic s1_init_q;
  logic s1_op_q;
  logic [AddrW-1:0] s1_addr_q;
  logic [Lanes-1:0][MaxIncW-1:0] s1_inc_q;
  logic [Lanes-1:0] s1_inc_parity_q;
  logic [Lanes-1:0][MaxIncW-1:0] inc_taken;
  logic [Lanes-1:0] inc_parity_taken;

  always_comb begin
    inc_taken = '0;
    inc_parity_taken = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      if (take[w]) begin
        inc_taken = inc_taken | inc_value[w];
        inc_parity_taken = inc_parity_taken | inc_parity[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_init_q  <= 1'b0;
      s1_op_q    <= 1'b0;
      s1_addr_q  <= '0;
    end else begin
      s1_valid_q <= 1'b1;
      s1_init_q  <= init_q;
      s1_op_q    <= pend_valid_q && pend_addr_q == ptr_q;
      s1_addr_q  <= ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_inc_q <= inc_taken;
    s1_inc_parity_q <= inc_parity_taken;
  end

  // stage 2: increment parity
  logic s2_valid_q;
  logic s2_init_q;
  logic s2_op_q;
  logic [AddrW-1:0] s2_addr_q;
  logic [Lanes-1:0][MaxIncW-1:0] s2_inc_q;
  logic s2_inc_bad_q;
  logic [Lanes-1:0] inc_bad;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      inc_bad[l] = ^{s1_inc_q[l], s1_inc_parity_q[l]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_init_q <= 1'b0;
      s2_op_q <= 1'b0;
      s2_addr_q <= '0;
      s2_inc_bad_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_init_q <= s1_init_q;
      s2_op_q <= s1_op_q;
      s2_addr_q <= s1_addr_q;
      s2_inc_bad_q <= s1_valid_q && inc_bad != '0;
    end
  end

  always_ff @(posedge clk) begin
    s2_inc_q <= s1_inc_q;
  end

  // stage 2 also has the word: parity check and one add per lane
  logic ram_rd_valid;
  logic [StoreW-1:0] ram_rdata;
  logic [Lanes-1:0] word_bad;
  logic [DataW-1:0] sum;

  for (genvar l = 0; l < Lanes; l++) begin : g_sum
    localparam int unsigned Lsb = lane_lsb(l);
    localparam int unsigned StoreLsb = Lsb + l;
    localparam int unsigned Width = int'(LaneW[l]);
    logic [Width-1:0] count;
    logic parity;

    // lane 0 parity also covers the poison bit
    assign count  = s2_init_q ? '0 : ram_rdata[StoreLsb+:Width];
    assign parity = ram_rdata[StoreLsb+Width];
    if (l == 0) begin : g_poison
      assign word_bad[l] = ^{ram_rdata[StoreLsb+:Width], parity, ram_rdata[PoisonBit]};
    end else begin : g_plain
      assign word_bad[l] = ^{ram_rdata[StoreLsb+:Width], parity};
    end
    assign sum[Lsb+:Width] = count + Width'(s2_inc_q[l]);
  end

  logic s3_valid_q;
  logic s3_op_q;
  logic [AddrW-1:0] s3_addr_q;
  logic [DataW-1:0] s3_sum_q;
  logic s3_bad_q;
  logic s3_poison_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_op_q     <= 1'b0;
      s3_addr_q   <= '0;
      s3_bad_q    <= 1'b0;
      s3_poison_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_op_q     <= s2_op_q;
      s3_addr_q   <= s2_addr_q;
      s3_bad_q    <= s2_inc_bad_q || (!s2_init_q && word_bad != '0);
      s3_poison_q <= !s2_init_q && ram_rdata[PoisonBit];
    end
  end

  always_ff @(posedge clk) begin
    s3_sum_q <= sum;
  end

  // stage 3: write back. A bad word is poisoned when its fault can be sent. Otherwise it is
  // written with lane 0 parity inverted, so that the next visit finds it again, and a table
  // write waits for that visit.
  logic report;
  logic write_op;
  logic keep_bad;
  logic [DataW-1:0] new_data;
  logic new_poison;
  logic [StoreW-1:0] new_word;

  assign report = s3_valid_q && s3_bad_q && (!fault.valid || fault_taken);
  assign retry = s3_op_q && pend_write_q && s3_bad_q && !report;
  assign write_op = s3_op_q && pend_write_q && !retry;
  assign finish = s3_valid_q && s3_op_q && !retry;
  assign keep_bad = s3_bad_q && !report && !write_op;
  assign new_data = write_op ? pend_wdata_q : s3_sum_q;
  assign new_poison = !write_op && (s3_poison_q || report);

  for (genvar l = 0; l < Lanes; l++) begin : g_store
    localparam int unsigned Lsb = lane_lsb(l);
    localparam int unsigned StoreLsb = Lsb + l;
    localparam int unsigned Width = int'(LaneW[l]);

    // injection flips count bit 0, and bit 1 as well for a double error, after the parity
    if (l == 0) begin : g_first
      assign new_word[StoreLsb+:Width] = new_data[Lsb+:Width] ^
          Width'({write_op && pend_inject_q[1], write_op && pend_inject_q != '0});
      assign new_word[StoreLsb+Width] = ^{new_data[Lsb+:Width], new_poison, keep_bad};
    end else begin : g_other
      assign new_word[StoreLsb+:Width] = new_data[Lsb+:Width];
      assign new_word[StoreLsb+Width]  = ^new_data[Lsb+:Width];
    end
  end

  assign new_word[PoisonBit] = new_poison;

  // counter RAM, with the lane parity in place of the wrapper's check bits
  // verilator lint_off UNUSEDSIGNAL
  logic ram_single;
  logic ram_double;
  // verilator lint_on UNUSEDSIGNAL

  tsn_ram_1r1w #(
      .Depth(Words),
      .Width(StoreW),
      .Ecc  (1'b0)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (s3_valid_q),
      .waddr     (s3_addr_q),
      .wdata     (new_word),
      .inject    (2'b00),
      .re        (!init_q),
      .raddr     (ptr_q),
      .rd_valid  (ram_rd_valid),
      .rdata     (ram_rdata),
      .err_single(ram_single),
      .err_double(ram_double)
  );

  // table answer and fault
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
      acc_error <= 1'b0;
      acc_rdata <= '0;
      fault <= '0;
    end else begin
      acc_done  <= finish;
      acc_error <= finish && !pend_write_q && (s3_bad_q || s3_poison_q);
      acc_rdata <= (finish && !pend_write_q && !s3_bad_q && !s3_poison_q) ? s3_sum_q : '0;
      if (report) begin
        fault.valid <= 1'b1;
        fault.fault_class <= tsn_pkg::FaultUncorrectable;
        fault.unit <= FaultUnit;
        fault.index <= FaultBase | 16'(s3_addr_q);
      end else if (fault_taken) begin
        fault.valid <= 1'b0;
      end
    end
  end

  // assertions
  initial begin
    assert (Words >= 4);
  end

  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !pend_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> 32'(acc_addr) < Words);
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q && !s2_init_q |-> ram_rd_valid);

endmodule
