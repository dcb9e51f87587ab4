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
    // frames sent per port in a cycle, up to one per MAC, and their bytes
    input  logic            [ NumPorts-1:0][         1:0] tx_frames,
    input  logic            [ NumPorts-1:0][      LenW:0] tx_bytes,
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
  localparam int unsigned AmountW = LenW + 1;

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

  // one RAM word per port and kind; the visit interval is Words cycles
  localparam int unsigned Words = NumPorts * Kinds;
  localparam int unsigned AddrW = $clog2(Words);

  // events, registered once before the counters
  logic rx_valid_q;
  logic [PortW-1:0] rx_port_q;
  logic [LenW-1:0] rx_length_q;
  drop_e rx_drop_q;
  logic [NumPorts-1:0][1:0] tx_frames_q;
  logic [NumPorts-1:0][LenW:0] tx_bytes_q;
  logic [NumPorts-1:0] underrun_q;
  logic [NumPorts-1:0] underrun_edge_q;
  logic [LateKinds-1:0][NumPorts-1:0] late_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      tx_frames_q <= '0;
      underrun_q <= '0;
      underrun_edge_q <= '0;
      late_drop_q <= '0;
    end else begin
      rx_valid_q <= rx_valid;
      tx_frames_q <= tx_frames;
      underrun_q <= tx_underrun;
      underrun_edge_q <= tx_underrun & ~underrun_q;
      late_drop_q <= late_drop;
    end
  end

  always_ff @(posedge clk) begin
    rx_port_q   <= rx_port;
    rx_length_q <= rx_length;
    rx_drop_q   <= rx_drop;
    tx_bytes_q  <= tx_bytes;
  end

  function automatic logic [KindW-1:0] drop_kind(drop_e drop);
    unique case (drop)
      DropRxError: return KindDropRxError;
      DropLength: return KindDropLength;
      DropFilter: return KindDropFilter;
      default: return KindDropAbort;
    endcase
  endfunction

  // table port: select 0, index port * 16 + kind, which is also the counter's RAM address
  logic tbl_hit;
  logic [PortW-1:0] tbl_port;
  logic [KindW-1:0] tbl_kind;

  assign tbl_port = PortW'(tbl_req.index[15:KindW]);
  assign tbl_kind = tbl_req.index[KindW-1:0];
  assign tbl_hit = tbl_req.valid && tbl_req.table_sel == '0 && tbl_req.index[15:KindW+PortW] == '0
      && 32'(tbl_port) < NumPorts && 32'(tbl_kind) < UsedKinds;

  // events by counter
  logic [NumPorts-1:0][Kinds-1:0] bump;
  logic [NumPorts-1:0][Kinds-1:0][AmountW-1:0] amount;

  always_comb begin
    bump   = '0;
    amount = '0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int kind = 0; kind < UsedKinds; kind++) begin
        amount[port][kind] = AmountW'(1);
      end
      if (rx_valid_q && rx_port_q == PortW'(port)) begin
        bump[port][KindFramesIn]  = 1'b1;
        bump[port][KindBytesIn]   = 1'b1;
        amount[port][KindBytesIn] = AmountW'(rx_length_q);
        if (rx_drop_q != DropNone) begin
          bump[port][drop_kind(rx_drop_q)] = 1'b1;
        end
      end
      if (tx_frames_q[port] != '0) begin
        bump[port][KindFramesOut]   = 1'b1;
        bump[port][KindBytesOut]    = 1'b1;
        amount[port][KindFramesOut] = AmountW'(tx_frames_q[port]);
        amount[port][KindBytesOut]  = tx_bytes_q[port];
      end
      bump[port][KindUnderrun] = underrun_edge_q[port];
      for (int late = 0; late < LateKinds; late++) begin
        bump[port][KindLateDrop+late] = late_drop_q[late][port];
      end
    end
  end

  // The receive side gives at most one frame per cycle and the transmit side one per MAC, so an
  // increment register takes at most that many longest frames per cycle of the visit interval.
  typedef logic [Words-1:0][4:0] widths_t;

  function automatic widths_t inc_widths();
    widths_t widths;
    for (int unsigned address = 0; address < Words; address++) begin
      if (address % Kinds >= UsedKinds) begin
        widths[address] = 5'd1;
      end else if (address % Kinds == int'(KindBytesIn)) begin
        widths[address] = 5'($clog2(Words * ((1 << LenW) - 1) + 1));
      end else if (address % Kinds == int'(KindBytesOut)) begin
        widths[address] = 5'($clog2(Words * 2 * ((1 << LenW) - 1) + 1));
      end else if (address % Kinds == int'(KindFramesOut)) begin
        widths[address] = 5'($clog2(Words * 2 + 1));
      end else begin
        widths[address] = 5'($clog2(Words + 1));
      end
    end
    return widths;
  endfunction

  logic acc_done;
  logic acc_error;
  logic [CountW-1:0] acc_rdata;

  tsn_counter_ram #(
      .Words    (Words),
      .Lanes    (1),
      .LaneW    (8'(CountW)),
      .IncW     (inc_widths()),
      .FaultUnit(UnitSafety),
      .FaultBase(16'h0400),
      .AmountW  (AmountW)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .add        (bump),
      .amount     (amount),
      .acc_valid  (tbl_hit),
      .acc_write  (tbl_req.write),
      .acc_addr   (tbl_req.index[AddrW-1:0]),
      .acc_wdata  (tbl_req.wdata[CountW-1:0]),
      .acc_inject (tbl_req.wdata[InjectLsb+:2]),
      .acc_done   (acc_done),
      .acc_error  (acc_error),
      .acc_rdata  (acc_rdata),
      .fault      (fault),
      .fault_taken(1'b1)
  );

  // a request outside the table is answered at once, a counter at its visit
  logic miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= tbl_req.valid && !tbl_hit;
    end
  end

  always_comb begin
    tbl_rsp = '0;
    tbl_rsp.valid = miss_q || acc_done;
    tbl_rsp.error = miss_q || acc_error;
    tbl_rsp.rdata = 128'(acc_rdata);
  end


  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid && !tbl_hit |=> tbl_rsp.valid);
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> 32'(rx_port) < NumPorts);

endmodule
