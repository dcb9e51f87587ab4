module tsn_stats #(
    parameter int unsigned NumPorts = 13,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned PortW = tsn_pkg::PortW,
    localparam int unsigned LenW = tsn_pkg::FrameLenW,
    localparam int unsigned LateKinds = 4
) (
    input  logic                                          clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                          rx_valid,
    input  logic            [    PortW-1:0]               rx_port,
    input  logic            [     LenW-1:0]               rx_length,
    input  tsn_pkg::drop_e                                rx_drop,
    input  logic                                          tx_valid,
    input  logic            [    PortW-1:0]               tx_port,
    input  logic            [     LenW-1:0]               tx_length,
    input  logic            [ NumPorts-1:0]               tx_underrun,
    // drops after the ingress arbiter by ingress port: VLAN filter, admission, recovery, fail-safe
    input  logic            [LateKinds-1:0][NumPorts-1:0] late_drop,
    // verilator lint_off UNUSEDSIGNAL
    // write data above the counter and below the inject field is ignored
    input  req_t                                          tbl_req,
    // verilator lint_on UNUSEDSIGNAL
    output rsp_t                                          tbl_rsp,
    output tsn_pkg::fault_t                               fault
);

  import tsn_pkg::*;

  localparam int unsigned Kinds = 16;
  localparam int unsigned KindW = 4;
  localparam int unsigned CountW = 48;
  localparam int unsigned InjectLsb = 126;

  localparam logic [KindW-1:0] KindFramesIn = 4'd0;
  localparam logic [KindW-1:0] KindBytesIn = 4'd1;
  localparam logic [KindW-1:0] KindFramesOut = 4'd2;
  localparam logic [KindW-1:0] KindBytesOut = 4'd3;
  localparam logic [KindW-1:0] KindDropRxError = 4'd4;
  localparam logic [KindW-1:0] KindDropLength = 4'd5;
  localparam logic [KindW-1:0] KindDropFilter = 4'd6;
  localparam logic [KindW-1:0] KindDropAbort = 4'd7;
  localparam logic [KindW-1:0] KindUnderrun = 4'd8;
  localparam int unsigned KindLateDrop = 9;
  localparam int unsigned UsedKinds = KindLateDrop + LateKinds;

  // events, registered once before the counters
  logic rx_valid_q;
  logic [PortW-1:0] rx_port_q;
  logic [LenW-1:0] rx_length_q;
  drop_e rx_drop_q;
  logic tx_valid_q;
  logic [PortW-1:0] tx_port_q;
  logic [LenW-1:0] tx_length_q;
  logic [NumPorts-1:0] underrun_q;
  logic [NumPorts-1:0] underrun_edge_q;
  logic [LateKinds-1:0][NumPorts-1:0] late_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      tx_valid_q <= 1'b0;
      underrun_q <= '0;
      underrun_edge_q <= '0;
      late_drop_q <= '0;
    end else begin
      rx_valid_q <= rx_valid;
      tx_valid_q <= tx_valid;
      underrun_q <= tx_underrun;
      underrun_edge_q <= tx_underrun & ~underrun_q;
      late_drop_q <= late_drop;
    end
  end

  always_ff @(posedge clk) begin
    rx_port_q   <= rx_port;
    rx_length_q <= rx_length;
    rx_drop_q   <= rx_drop;
    tx_port_q   <= tx_port;
    tx_length_q <= tx_length;
  end

  function automatic logic [KindW-1:0] drop_kind(drop_e drop);
    unique case (drop)
      DropRxError: return KindDropRxError;
      DropLength: return KindDropLength;
      DropFilter: return KindDropFilter;
      default: return KindDropAbort;
    endcase
  endfunction

  // table port: select 0, index port * 16 + kind
  logic tbl_hit;
  logic tbl_write;
  logic [PortW-1:0] tbl_port;
  logic [KindW-1:0] tbl_kind;

  assign tbl_port = PortW'(tbl_req.index[15:KindW]);
  assign tbl_kind = tbl_req.index[KindW-1:0];
  assign tbl_hit = tbl_req.valid && tbl_req.table_sel == '0 && tbl_req.index[15:KindW+PortW] == '0
      && 32'(tbl_port) < NumPorts && 32'(tbl_kind) < UsedKinds;
  assign tbl_write = tbl_hit && tbl_req.write;

  // counters; a table write in the cycle of an event wins
  logic [NumPorts-1:0][UsedKinds-1:0][CountW-1:0] count_q;
  logic [NumPorts-1:0][UsedKinds-1:0] parity_q;
  logic [NumPorts-1:0][UsedKinds-1:0][LenW-1:0] amount;
  logic [NumPorts-1:0][UsedKinds-1:0] bump;
  logic [NumPorts-1:0][UsedKinds-1:0] bad;
  logic [CountW-1:0] wr_count;
  logic wr_parity;

  always_comb begin
    bump   = '0;
    amount = '0;
    for (int port = 0; port < NumPorts; port++) begin
      if (rx_valid_q && rx_port_q == PortW'(port)) begin
        bump[port][KindFramesIn] = 1'b1;
        amount[port][KindFramesIn] = LenW'(1);
        bump[port][KindBytesIn] = 1'b1;
        amount[port][KindBytesIn] = rx_length_q;
        if (rx_drop_q != DropNone) begin
          bump[port][drop_kind(rx_drop_q)]   = 1'b1;
          amount[port][drop_kind(rx_drop_q)] = LenW'(1);
        end
      end
      if (tx_valid_q && tx_port_q == PortW'(port)) begin
        bump[port][KindFramesOut] = 1'b1;
        amount[port][KindFramesOut] = LenW'(1);
        bump[port][KindBytesOut] = 1'b1;
        amount[port][KindBytesOut] = tx_length_q;
      end
      bump[port][KindUnderrun]   = underrun_edge_q[port];
      amount[port][KindUnderrun] = LenW'(1);
      for (int late = 0; late < LateKinds; late++) begin
        bump[port][KindLateDrop+late]   = late_drop_q[late][port];
        amount[port][KindLateDrop+late] = LenW'(1);
      end
      for (int kind = 0; kind < UsedKinds; kind++) begin
        bad[port][kind] = ^{count_q[port][kind], parity_q[port][kind]};
      end
    end
  end

  // The parity after an update is taken from the low part, which adds the amount, and the high
  // part, which adds at most the carry. A carry flips the high part's parity when the high part
  // ends in an even number of ones, so no parity waits for the full-width sum.
  localparam int unsigned HighW = CountW - LenW;

  function automatic logic [HighW-1:0] even_bits();
    logic [HighW-1:0] bits;
    for (int unsigned i = 0; i < HighW; i++) begin
      bits[i] = (i % 2) == 0;
    end
    return bits;
  endfunction

  function automatic logic updated_parity(input logic [CountW-1:0] count,
                                          input logic [LenW-1:0] added);
    logic [LenW:0] low;
    logic [HighW-1:0] high;
    logic [HighW-1:0] first_zero;
    logic carry_flip;
    low = {1'b0, count[LenW-1:0]} + {1'b0, added};
    high = count[CountW-1:LenW];
    first_zero = ~high & (high + 1'b1);
    carry_flip = (first_zero == '0) ? 1'(HighW % 2) : ((first_zero & even_bits()) != '0);
    return (^low[LenW-1:0]) ^ (^high) ^ (low[LenW] & carry_flip);
  endfunction

  // injection flips counter bit 0, and bit 1 as well for a double error
  assign wr_count = tbl_req.wdata[CountW-1:0] ^
      CountW'({tbl_req.wdata[InjectLsb+1], |tbl_req.wdata[InjectLsb+:2]});
  assign wr_parity = ^tbl_req.wdata[CountW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      parity_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int kind = 0; kind < UsedKinds; kind++) begin
          if (tbl_write && tbl_port == PortW'(port) && tbl_kind == KindW'(kind)) begin
            count_q[port][kind]  <= wr_count;
            parity_q[port][kind] <= wr_parity;
          end else if (bump[port][kind]) begin
            count_q[port][kind]  <= count_q[port][kind] + CountW'(amount[port][kind]);
            parity_q[port][kind] <= updated_parity(count_q[port][kind], amount[port][kind]);
          end
        end
      end
    end
  end

  // Parity is checked on every update and every read. The lowest failing counter is found
  // one-hot, because a priority chain over every counter takes more than a cycle.
  logic [NumPorts*UsedKinds-1:0] update_hits;
  logic [NumPorts*UsedKinds-1:0] update_first;
  logic update_bad;
  logic [15:0] update_index;
  logic read_bad;

  assign update_hits  = bump & bad;
  assign update_first = update_hits & (~update_hits + 1'b1);
  assign update_bad   = update_hits != '0;

  always_comb begin
    update_index = '0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int kind = 0; kind < UsedKinds; kind++) begin
        if (update_first[port*UsedKinds+kind]) begin
          update_index = update_index | 16'(port * Kinds + kind);
        end
      end
    end
  end

  assign read_bad = tbl_hit && !tbl_req.write && bad[tbl_port][tbl_kind];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
      fault   <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_req.valid) begin
        tbl_rsp.valid <= 1'b1;
        tbl_rsp.error <= !tbl_hit || read_bad;
        if (tbl_hit && !tbl_req.write) begin
          tbl_rsp.rdata <= 128'(count_q[tbl_port][tbl_kind]);
        end
      end
      fault <= '0;
      fault.unit <= UnitSafety;
      fault.fault_class <= FaultUncorrectable;
      if (read_bad) begin
        fault.valid <= 1'b1;
        fault.index <= 16'h0400 | 16'(tbl_req.index[KindW+PortW-1:0]);
      end else if (update_bad) begin
        fault.valid <= 1'b1;
        fault.index <= 16'h0400 | update_index;
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> tbl_rsp.valid);
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> 32'(rx_port) < NumPorts);
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> 32'(tx_port) < NumPorts);

endmodule
