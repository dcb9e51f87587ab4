module tsn_csr_regs #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NumPorts = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NumRegs = 10 + NumPorts
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    // write, applied at the end of the cycle
    input  logic                                    wr_valid,
    input  logic                [       13:0]       wr_word,
    input  logic                [       31:0]       wr_data,
    input  logic                [        3:0]       wr_strb,
    output logic                                    wr_hit,
    // read, combinational from the decoded registers
    input  logic                [       13:0]       rd_word,
    output logic                                    rd_hit,
    output logic                [       31:0]       rd_data,
    output tsn_pkg::csr_cfg_t                       csr_cfg,
    output logic                [NumRegs-1:0]       corrected,
    output logic                [NumRegs-1:0]       uncorrectable,
    output logic                [NumRegs-1:0][15:0] reg_addr,
    input  tsn_pkg::scrub_req_t                     scrub_req,
    output tsn_pkg::scrub_rsp_t                     scrub_rsp
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = $clog2(DataW + $clog2(DataW) + 1) + 1;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned MaxPorts = tsn_pkg::MaxPorts;
  localparam int unsigned HostPort = tsn_pkg::host_port(Cfg);
  localparam int unsigned FirstPortReg = 10;
  localparam int unsigned TotalCellReset = (Cfg.num_cells > 400) ? Cfg.num_cells - 400 :
      Cfg.num_cells / 2;

  typedef logic [NumRegs-1:0][31:0] words_t;
  typedef logic [NumRegs-1:0][15:0] addrs_t;

  function automatic addrs_t reg_addrs();
    addrs_t addrs;
    addrs[0] = 16'h0008;
    addrs[1] = 16'h0100;
    addrs[2] = 16'h0104;
    addrs[3] = 16'h0108;
    addrs[4] = 16'h0200;
    addrs[5] = 16'h0204;
    addrs[6] = 16'h0208;
    addrs[7] = 16'h020C;
    addrs[8] = 16'h0300;
    addrs[9] = 16'h0304;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      addrs[FirstPortReg+port] = 16'(16'h0400 + 4 * port);
    end
    return addrs;
  endfunction

  function automatic words_t reg_masks();
    words_t masks;
    masks[0] = 32'hFFFF_FFFF;
    masks[1] = 32'h0000_0003;
    masks[2] = 32'h00FF_FFFF;
    masks[3] = 32'hFFFF_FFFF;
    masks[4] = 32'h0000_3FFF;
    masks[5] = 32'h0000_3FFF;
    masks[6] = 32'h0000_3FFF;
    masks[7] = 32'h0000_7FFF;
    masks[8] = 32'h0000_00FF;
    masks[9] = 32'hFFFF_FFFF;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      masks[FirstPortReg+port] = 32'h0FFF_0077;
    end
    return masks;
  endfunction

  function automatic words_t reg_resets();
    words_t resets;
    resets[0] = 32'h0000_0000;
    resets[1] = 32'h0000_0002;
    // pcp n to class n
    resets[2] = 32'h00FA_C688;
    resets[3] = 32'd533_333;
    resets[4] = 32'd2048;
    resets[5] = 32'd4096;
    resets[6] = 32'(TotalCellReset);
    resets[7] = 32'd16;
    resets[8] = 32'd1;
    resets[9] = 32'hE000_0000;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      resets[FirstPortReg+port] = (port == HostPort) ? 32'h0001_0002 : 32'h0001_0003;
    end
    return resets;
  endfunction

  localparam addrs_t Addrs = reg_addrs();
  localparam words_t Masks = reg_masks();
  localparam words_t Resets = reg_resets();

  logic loaded_q;
  logic [NumRegs-1:0][CodeW-1:0] code_q;
  logic [NumRegs-1:0][CodeW-1:0] code_d;
  logic [NumRegs-1:0][31:0] encode_in;
  logic [NumRegs-1:0][31:0] decoded;
  logic [NumRegs-1:0][31:0] value_q;
  logic [NumRegs-1:0] single;
  logic [NumRegs-1:0] double;
  logic [NumRegs-1:0] write_hit;
  logic [NumRegs-1:0] repair_q;
  logic [NumRegs-1:0] double_seen_q;
  logic [NumRegs-1:0] code_we;
  logic [31:0] byte_mask;

  assign reg_addr  = Addrs;
  assign byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  always_comb begin
    for (int unsigned i = 0; i < NumRegs; i++) begin
      write_hit[i] = wr_valid && wr_word == Addrs[i][15:2];
    end
  end

  assign wr_hit = |write_hit;

  // The codewords reset to zero and take their reset values in the first cycle after reset,
  // so that no reset value depends on the encoder at elaboration.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  for (genvar i = 0; i < NumRegs; i++) begin : g_reg
    always_comb begin
      if (!loaded_q) begin
        encode_in[i] = Resets[i];
      end else if (write_hit[i]) begin
        encode_in[i] = ((value_q[i] & ~byte_mask) | (wr_data & byte_mask)) & Masks[i];
      end else begin
        encode_in[i] = value_q[i];
      end
    end

    tsn_secded_enc #(
        .DataW(DataW)
    ) u_enc (
        .data(encode_in[i]),
        .code(code_d[i])
    );

    tsn_secded_dec #(
        .DataW(DataW)
    ) u_dec (
        .code      (code_q[i]),
        .data      (decoded[i]),
        .single_err(single[i]),
        .double_err(double[i])
    );
  end

  // scrub of one register
  // The request is taken in cycle t and the word is rewritten from the decoded register in
  // t + 1, because that register shows the codeword of t only when nothing wrote it in t. A
  // write or repair in t or t + 1 cancels the rewrite, and a double error is never rewritten.
  logic [NumRegs-1:0] scrub_sel;
  logic [NumRegs-1:0] scrub_sel_q;
  logic [NumRegs-1:0] scrub_spoiled_q;
  logic [NumRegs-1:0] scrub_we;
  logic [NumRegs-1:0] code_we_other;
  logic scrub_take;
  logic scrub_pending_q;

  assign scrub_rsp.ready = loaded_q && !scrub_pending_q;
  assign scrub_take = scrub_req.valid && scrub_rsp.ready;

  always_comb begin
    for (int unsigned i = 0; i < NumRegs; i++) begin
      scrub_sel[i] = scrub_take && scrub_req.table_sel == 4'd0 && 32'(scrub_req.index) == i;
    end
  end

  assign code_we_other = {NumRegs{!loaded_q}} | write_hit | repair_q;
  assign scrub_we = scrub_sel_q & ~scrub_spoiled_q & ~code_we_other & ~double & ~double_seen_q;
  assign code_we = code_we_other | scrub_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pending_q <= 1'b0;
      scrub_sel_q <= '0;
      scrub_spoiled_q <= '0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      scrub_pending_q <= scrub_take;
      scrub_sel_q <= scrub_sel;
      scrub_spoiled_q <= scrub_sel & code_we_other;
      scrub_rsp.done <= scrub_pending_q;
      scrub_rsp.cancelled <= |(scrub_sel_q & ~scrub_we);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumRegs; i++) begin
        if (code_we[i]) begin
          code_q[i] <= code_d[i];
        end
      end
    end
  end

  // A corrected word is written back in the next cycle from the decoded register. The check
  // is masked in the cycle a codeword is rewritten, because it still shows the old word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q       <= Resets;
      repair_q      <= '0;
      double_seen_q <= '0;
      corrected     <= '0;
      uncorrectable <= '0;
    end else begin
      for (int unsigned i = 0; i < NumRegs; i++) begin
        if (loaded_q) begin
          value_q[i] <= decoded[i];
        end
        // a scrub rewrite keeps the data, so what the decoder found is still reported
        repair_q[i] <= loaded_q && single[i] && !code_we[i];
        corrected[i] <= loaded_q && single[i] && !code_we_other[i];
        uncorrectable[i] <= loaded_q && double[i] && !code_we[i] && !double_seen_q[i];
        if (code_we[i]) begin
          double_seen_q[i] <= 1'b0;
        end else if (loaded_q && double[i]) begin
          double_seen_q[i] <= 1'b1;
        end
      end
    end
  end

  // read mux
  always_comb begin
    rd_hit  = 1'b0;
    rd_data = '0;
    for (int unsigned i = 0; i < NumRegs; i++) begin
      if (rd_word == Addrs[i][15:2]) begin
        rd_hit  = 1'b1;
        rd_data = value_q[i];
      end
    end
  end

  // configuration fields
  always_comb begin
    csr_cfg = '0;
    csr_cfg.vlan_aware = value_q[1][0];
    csr_cfg.age_enable = value_q[1][1];
    for (int unsigned class_pcp = 0; class_pcp < tsn_pkg::NumClasses; class_pcp++) begin
      csr_cfg.pcp_class[class_pcp] = value_q[2][3*class_pcp+:3];
    end
    csr_cfg.age_period = value_q[3];
    csr_cfg.queue_cell_limit = value_q[4][tsn_pkg::CellCountW-1:0];
    csr_cfg.port_cell_limit = value_q[5][tsn_pkg::CellCountW-1:0];
    csr_cfg.total_cell_limit = value_q[6][tsn_pkg::CellCountW-1:0];
    csr_cfg.copy_reserve = value_q[7][tsn_pkg::CopyIdW:0];
    csr_cfg.time_incr_ns = value_q[8][7:0];
    csr_cfg.time_incr_frac = value_q[9];
    for (int unsigned port = 0; port < MaxPorts; port++) begin
      if (port < NumPorts) begin
        csr_cfg.port_enable[port] = value_q[FirstPortReg+port][0];
        csr_cfg.learn_enable[port] = value_q[FirstPortReg+port][1];
        csr_cfg.ingress_filter[port] = value_q[FirstPortReg+port][2];
        csr_cfg.default_pcp[port] = value_q[FirstPortReg+port][6:4];
        csr_cfg.pvid[port] = value_q[FirstPortReg+port][27:16];
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_hit));
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_we & code_we_other) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !$isunknown(
      {wr_word, wr_strb}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |=> (value_q & ~Masks) == '0 ||
                   $past(
      |double
  ));

endmodule
