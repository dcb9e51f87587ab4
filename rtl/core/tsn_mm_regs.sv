module tsn_mm_regs #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NL = tsn_pkg::line_ports(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  req_t tbl_req,
    output rsp_t tbl_rsp,

    output tsn_pkg::mm_cfg_t       [NL-1:0]                          mm_cfg,
    output logic                   [NL-1:0][tsn_pkg::NumClasses-1:0] class_preempt,
    input  tsn_pkg::verify_state_e [NL-1:0]                          mm_state,
    input  logic                   [NL-1:0]                          mm_active,
    // verilator lint_off UNUSEDSIGNAL
    // voter mismatches go to the port fault unit
    input  tsn_pkg::mm_events_t    [NL-1:0]                          mm_events,
    // verilator lint_on UNUSEDSIGNAL

    output tsn_pkg::fault_t fault
);

  import tsn_pkg::*;

  localparam logic [3:0] SelConfig = 4'd0;
  localparam logic [3:0] SelReceive = 4'd1;
  localparam logic [3:0] SelTransmit = 4'd2;
  localparam int unsigned DataW = 20;
  localparam int unsigned CheckW = $clog2(DataW + $clog2(DataW) + 1) + 1;
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CountW = 32;
  localparam int unsigned InjectLsb = 126;
  localparam int unsigned PortIdxW = $clog2(NL);
  localparam logic [7:0] VerifyTimeMax = 8'd128;
  localparam logic [15:0] CounterFaultBase = 16'h0100;

  // counter numbers, receive side first
  localparam int unsigned CntAssembly = 0;
  localparam int unsigned CntSmd = 1;
  localparam int unsigned CntReassembled = 2;
  localparam int unsigned CntFragmentsIn = 3;
  localparam int unsigned CntFragmentsOut = 4;
  localparam int unsigned CntHolds = 5;
  localparam int unsigned CntAbandoned = 6;

  typedef struct packed {
    logic [7:0] classes;
    logic [1:0] add_frag_size;
    logic [7:0] verify_time;
    logic verify_disable;
    logic preempt_enable;
  } config_t;

  typedef struct packed {
    logic [95:0] unused;
    logic [7:0] classes;
    logic [5:0] reserved_high;
    logic [1:0] add_frag_size;
    logic [7:0] verify_time;
    logic [5:0] reserved_low;
    logic verify_disable;
    logic preempt_enable;
  } config_entry_t;

  localparam config_t ConfigReset = '{
      classes: '0,
      add_frag_size: '0,
      verify_time: 8'd10,
      verify_disable: 1'b0,
      preempt_enable: 1'b0
  };

  // request decode
  // write data outside the configuration fields and the inject field is ignored
  // verilator lint_off UNUSEDSIGNAL
  config_entry_t entry_wr;
  // verilator lint_on UNUSEDSIGNAL
  config_t config_wr;
  logic [PortIdxW-1:0] entry_port;
  logic index_ok;
  logic time_ok;
  logic hit;
  logic config_write;
  logic counter_read;
  logic [CodeW-1:0] inject;

  assign entry_wr = config_entry_t'(tbl_req.wdata);
  assign config_wr = '{
          classes: entry_wr.classes,
          add_frag_size: entry_wr.add_frag_size,
          verify_time: entry_wr.verify_time,
          verify_disable: entry_wr.verify_disable,
          preempt_enable: entry_wr.preempt_enable
      };
  assign entry_port = PortIdxW'(tbl_req.index);
  assign index_ok = tbl_req.index < 16'(NL);
  assign time_ok = entry_wr.verify_time != '0 && entry_wr.verify_time <= VerifyTimeMax;

  always_comb begin
    hit = 1'b0;
    unique case (tbl_req.table_sel)
      SelConfig: hit = index_ok && (!tbl_req.write || time_ok);
      SelReceive, SelTransmit: hit = index_ok && !tbl_req.write;
      default: hit = 1'b0;
    endcase
  end

  assign config_write = tbl_req.valid && tbl_req.write && hit;
  assign counter_read = tbl_req.valid && !tbl_req.write && hit && tbl_req.table_sel != SelConfig;

  // injection flips data bit 0, and bit 1 as well for a double error
  assign inject = CodeW'({tbl_req.wdata[InjectLsb+1], |tbl_req.wdata[InjectLsb+:2]});

  // configuration registers
  // The codewords reset to zero and take their reset values in the first cycle after reset,
  // as in the CSR block, so that no reset value depends on the encoder at elaboration.
  logic loaded_q;
  logic [NL-1:0][CodeW-1:0] code_q;
  logic [NL-1:0][CodeW-1:0] code_d;
  logic [NL-1:0][DataW-1:0] encode_in;
  logic [NL-1:0][DataW-1:0] decoded;
  config_t [NL-1:0] value_q;
  logic [NL-1:0] write_hit;
  logic [NL-1:0] single;
  logic [NL-1:0] double;
  logic [NL-1:0] code_we;
  logic [NL-1:0] repair_q;
  logic [NL-1:0] double_seen_q;
  logic [NL-1:0] corrected;
  logic [NL-1:0] uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < NL; p++) begin : g_config
    assign write_hit[p] = config_write && entry_port == PortIdxW'(p);
    assign code_we[p]   = !loaded_q || write_hit[p] || repair_q[p];

    always_comb begin
      if (!loaded_q) begin
        encode_in[p] = ConfigReset;
      end else if (write_hit[p]) begin
        encode_in[p] = config_wr;
      end else begin
        encode_in[p] = value_q[p];
      end
    end

    tsn_secded_enc #(
        .DataW(DataW)
    ) u_enc (
        .data(encode_in[p]),
        .code(code_d[p])
    );

    tsn_secded_dec #(
        .DataW(DataW)
    ) u_dec (
        .code      (code_q[p]),
        .data      (decoded[p]),
        .single_err(single[p]),
        .double_err(double[p])
    );

    // a corrected word is written back in the next cycle from the decoded register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q[p] <= '0;
        value_q[p] <= ConfigReset;
        repair_q[p] <= 1'b0;
        double_seen_q[p] <= 1'b0;
      end else begin
        if (code_we[p]) begin
          code_q[p] <= code_d[p] ^ (write_hit[p] ? inject : '0);
        end
        if (loaded_q) begin
          value_q[p] <= config_t'(decoded[p]);
        end
        repair_q[p] <= loaded_q && single[p] && !code_we[p];
        if (code_we[p]) begin
          double_seen_q[p] <= 1'b0;
        end else if (loaded_q && double[p]) begin
          double_seen_q[p] <= 1'b1;
        end
      end
    end

    assign corrected[p] = loaded_q && single[p] && !code_we[p];
    assign uncorrectable[p] = loaded_q && double[p] && !code_we[p] && !double_seen_q[p];

    assign mm_cfg[p] = '{
            preempt_enable: value_q[p].preempt_enable,
            verify_disable: value_q[p].verify_disable,
            verify_time: value_q[p].verify_time,
            add_frag_size: value_q[p].add_frag_size
        };
    assign class_preempt[p] = value_q[p].classes;
  end

  // counters, each with one parity bit
  logic [NL-1:0][NumCounters-1:0] bump_q;
  logic [NL-1:0][NumCounters-1:0][CountW-1:0] count_q;
  logic [NL-1:0][NumCounters-1:0] parity_q;
  logic [NL-1:0][NumCounters-1:0] bad;
  logic [NL-1:0][NumCounters-1:0] read_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NL; p++) begin
        bump_q[p][CntAssembly] <= mm_events[p].assembly_error;
        bump_q[p][CntSmd] <= mm_events[p].smd_error;
        bump_q[p][CntReassembled] <= mm_events[p].reassembled;
        bump_q[p][CntFragmentsIn] <= mm_events[p].fragment_received;
        bump_q[p][CntFragmentsOut] <= mm_events[p].fragment_sent;
        bump_q[p][CntHolds] <= mm_events[p].hold_rise;
        bump_q[p][CntAbandoned] <= mm_events[p].abandoned;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      parity_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NL; p++) begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          if (bump_q[p][c]) begin
            count_q[p][c]  <= count_q[p][c] + CountW'(1);
            parity_q[p][c] <= ^(count_q[p][c] + CountW'(1));
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      for (int unsigned c = 0; c < NumCounters; c++) begin
        bad[p][c] = ^{count_q[p][c], parity_q[p][c]};
        read_sel[p][c] = counter_read && entry_port == PortIdxW'(p) &&
            ((tbl_req.table_sel == SelReceive) == (c < CntFragmentsOut));
      end
    end
  end

  // responses
  config_entry_t entry_rd;
  logic [127:0] receive_rd;
  logic [127:0] transmit_rd;
  logic read_bad;

  always_comb begin
    entry_rd = '0;
    entry_rd.classes = value_q[entry_port].classes;
    entry_rd.add_frag_size = value_q[entry_port].add_frag_size;
    entry_rd.verify_time = value_q[entry_port].verify_time;
    entry_rd.verify_disable = value_q[entry_port].verify_disable;
    entry_rd.preempt_enable = value_q[entry_port].preempt_enable;
    receive_rd = {
      count_q[entry_port][CntFragmentsIn],
      count_q[entry_port][CntReassembled],
      count_q[entry_port][CntSmd],
      count_q[entry_port][CntAssembly]
    };
    transmit_rd = {
      28'd0,
      mm_active[entry_port],
      mm_state[entry_port],
      count_q[entry_port][CntAbandoned],
      count_q[entry_port][CntHolds],
      count_q[entry_port][CntFragmentsOut]
    };
  end

  assign read_bad = |(read_sel & bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_req.valid) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= !hit || read_bad;
        if (hit && !tbl_req.write && !read_bad) begin
          unique case (tbl_req.table_sel)
            SelConfig: tbl_rsp.rdata <= 128'(entry_rd);
            SelReceive: tbl_rsp.rdata <= receive_rd;
            default: tbl_rsp.rdata <= transmit_rd;
          endcase
        end
      end
    end
  end

  // faults, uncorrectable first and the lowest port first within a kind
  logic [NL-1:0] uncorrectable_pend_q;
  logic [NL-1:0] corrected_pend_q;
  logic [NL-1:0][NumCounters-1:0] parity_pend_q;
  logic [NL-1:0] uncorrectable_take;
  logic [NL-1:0] corrected_take;
  logic [NL-1:0][NumCounters-1:0] parity_take;
  logic [15:0] fault_index;
  fault_class_e fault_class;
  logic fault_any;
  logic [PortIdxW-1:0] corrected_port;
  logic [PortIdxW-1:0] parity_port;
  logic [2:0] parity_counter;
  logic [PortIdxW-1:0] uncorrectable_port;

  always_comb begin
    corrected_port = '0;
    parity_port = '0;
    parity_counter = '0;
    uncorrectable_port = '0;
    for (int p = NL - 1; p >= 0; p--) begin
      if (corrected_pend_q[p]) begin
        corrected_port = PortIdxW'(p);
      end
      if (uncorrectable_pend_q[p]) begin
        uncorrectable_port = PortIdxW'(p);
      end
      for (int c = NumCounters - 1; c >= 0; c--) begin
        if (parity_pend_q[p][c]) begin
          parity_port = PortIdxW'(p);
          parity_counter = 3'(c);
        end
      end
    end

    uncorrectable_take = '0;
    corrected_take = '0;
    parity_take = '0;
    fault_any = 1'b1;
    fault_class = FaultUncorrectable;
    fault_index = '0;
    if (uncorrectable_pend_q != '0) begin
      uncorrectable_take[uncorrectable_port] = 1'b1;
      fault_index = 16'(uncorrectable_port);
    end else if (parity_pend_q != '0) begin
      parity_take[parity_port][parity_counter] = 1'b1;
      fault_index = CounterFaultBase | 16'({parity_port, parity_counter});
    end else if (corrected_pend_q != '0) begin
      corrected_take[corrected_port] = 1'b1;
      fault_class = FaultCorrected;
      fault_index = 16'(corrected_port);
    end else begin
      fault_any = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_pend_q <= '0;
      corrected_pend_q <= '0;
      parity_pend_q <= '0;
      fault <= '0;
    end else begin
      uncorrectable_pend_q <= (uncorrectable_pend_q & ~uncorrectable_take) | uncorrectable;
      corrected_pend_q <= (corrected_pend_q & ~corrected_take) | corrected;
      parity_pend_q <= (parity_pend_q & ~parity_take) | ((bump_q | read_sel) & bad);
      fault <= '0;
      fault.unit <= UnitMerge;
      fault.valid <= fault_any;
      fault.fault_class <= fault_class;
      fault.index <= fault_index;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> tbl_rsp.valid);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_hit));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {uncorrectable_take, corrected_take, parity_take}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fault_any |-> $onehot(
      {uncorrectable_take, corrected_take, parity_take}
  ));

endmodule
