module tsn_egress_read_arb #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NC = tsn_pkg::num_sources(Cfg),
    localparam int unsigned CtxIdxW = $clog2(NC),
    localparam int unsigned InflightW = tsn_egress_pkg::InflightW,
    localparam int unsigned BeatCountW = tsn_egress_pkg::BeatCountW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // context state
    input logic [NC-1:0]                            active,
    input logic [NC-1:0]                            flush,
    input logic [NC-1:0]                            outst,
    input logic [NC-1:0]                            known,
    input logic [NC-1:0][                 3:0]      issued,
    input logic [NC-1:0][                 3:0]      cells,
    input logic [NC-1:0][                 3:0]      copies,
    input logic [NC-1:0][tsn_pkg::CellIdW-1:0]      cell_id,
    input logic [NC-1:0][      BeatCountW-1:0]      out_beats,
    input logic [NC-1:0][      BeatCountW-1:0]      resv,
    input logic [NC-1:0][       InflightW-1:0]      inflight,
    input logic [NP-1:0][                 1:0][4:0] space,
    input logic                                     credit_any,

    // read issue
    output logic                                rd_valid,
    input  logic                                rd_ready,
    output tsn_pkg::cell_rd_req_t               rd_req,
    output logic                                load,
    output logic                  [CtxIdxW-1:0] load_ctx,
    output logic                                load_discard,
    output logic                  [        2:0] load_resv
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned CtxW = ContextW;
  localparam int unsigned PrioW = 4;
  localparam int unsigned NumPrio = 1 << PrioW;

  function automatic int unsigned fifo_depth(input int unsigned p);
    return (p < NumXg || p >= NL) ? 16 : 8;
  endfunction

  // the precomputed values trail the state by a cycle, so a context whose frame or read just
  // changed waits for them
  logic [NC-1:0][InflightW:0] free_q;
  logic [NC-1:0][2:0] need_q;
  logic [NC-1:0][NumPrio-1:0] prio_q;
  logic [NC-1:0] calc_ok_q;

  logic [NC-1:0][InflightW:0] free_d;
  logic [NC-1:0][2:0] need_d;
  logic [NC-1:0][NumPrio-1:0] prio_d;
  logic [NC-1:0] calc_ok_d;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      int unsigned p;
      int unsigned m;
      logic [BeatCountW-1:0] rest;
      logic [InflightW:0] buffered;
      logic [InflightW+3:0] scaled;
      logic [1:0] level;
      logic host;
      calc_ok_d[c] = active[c] && !outst[c];
      p = ctx_port(c);
      m = ctx_mac(c);
      host = (c == 2 * NL);
      free_d[c] = {3'b0, space[p][m]} - {1'b0, inflight[c]};
      rest = out_beats[c] - resv[c];
      if (issued[c] + 4'd1 == cells[c] || rest < BeatCountW'(4)) begin
        need_d[c] = 3'(rest);
      end else begin
        need_d[c] = 3'd4;
      end
      buffered = (InflightW + 1)'(fifo_depth(p)) - {3'b0, space[p][m]} + {1'b0, inflight[c]};
      scaled   = (p >= NumXg && p < NL) ? {buffered, 3'b0} : {3'b0, buffered};
      if (flush[c]) begin
        level = 2'd3;
      end else if (scaled < (InflightW + 4)'(4)) begin
        level = 2'd0;
      end else if (scaled < (InflightW + 4)'(8)) begin
        level = 2'd1;
      end else if (scaled < (InflightW + 4)'(12)) begin
        level = 2'd2;
      end else begin
        level = 2'd3;
      end
      prio_d[c] = NumPrio'(1) << {host, level, m[0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
      need_q <= '0;
      prio_q <= '0;
      calc_ok_q <= '0;
    end else begin
      free_q <= free_d;
      need_q <= need_d;
      prio_q <= prio_d;
      calc_ok_q <= calc_ok_d;
    end
  end

  // best priority group on even slots, round robin on odd slots; the round robin looks for the
  // first request above the last winner, else the first request, and is split into a first
  // level per group of contexts, registered with the group, and a second level on odd slots
  localparam int unsigned GroupW = 5;
  localparam int unsigned NumGroups = (NC + GroupW - 1) / GroupW;
  localparam int unsigned PadW = NumGroups * GroupW;

  logic slot_q;
  logic [NC-1:0] elig;
  logic [NC-1:0] masked;
  logic [NC-1:0] grant;
  logic any;
  logic rd_valid_q;
  cell_rd_req_t rd_req_q;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic room;
      room = !free_q[c][InflightW] && (free_q[c] >= (InflightW + 1)'(need_q[c]));
      elig[c] = calc_ok_q[c] && active[c] && known[c] && !outst[c] && (issued[c] < cells[c]) &&
          (flush[c] || (credit_any && room));
    end
  end

  logic [NumPrio-1:0] group_best;

  always_comb begin
    logic [NumPrio-1:0] group_any;
    logic seen;
    group_any = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      group_any = group_any | (elig[c] ? prio_q[c] : '0);
    end
    group_best = '0;
    seen = 1'b0;
    for (int unsigned v = 0; v < NumPrio; v++) begin
      group_best[v] = group_any[v] && !seen;
      seen = seen || group_any[v];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      masked[c] = elig[c] && ((prio_q[c] & group_best) != '0);
    end
  end

  // first level
  logic [NC-1:0] above_q;
  logic [PadW-1:0] request;
  logic [PadW-1:0] upper;
  logic [NumGroups-1:0][GroupW-1:0] upper_pick_d;
  logic [NumGroups-1:0][GroupW-1:0] first_pick_d;
  logic [NumGroups-1:0][CtxIdxW-1:0] upper_ctx_d;
  logic [NumGroups-1:0][CtxIdxW-1:0] first_ctx_d;
  logic [NumGroups-1:0][GroupW-1:0] upper_pick_q;
  logic [NumGroups-1:0][GroupW-1:0] first_pick_q;
  logic [NumGroups-1:0][CtxIdxW-1:0] upper_ctx_q;
  logic [NumGroups-1:0][CtxIdxW-1:0] first_ctx_q;
  logic [NumGroups-1:0] upper_any_q;
  logic [NumGroups-1:0] first_any_q;

  function automatic logic [GroupW-1:0] lowest(input logic [GroupW-1:0] bits);
    return bits & (~bits + GroupW'(1));
  endfunction

  assign request = PadW'(masked);
  assign upper   = PadW'(masked & above_q);

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      upper_pick_d[g] = lowest(upper[g*GroupW+:GroupW]);
      first_pick_d[g] = lowest(request[g*GroupW+:GroupW]);
      upper_ctx_d[g]  = '0;
      first_ctx_d[g]  = '0;
      for (int unsigned i = 0; i < GroupW; i++) begin
        if (upper_pick_d[g][i]) begin
          upper_ctx_d[g] = CtxIdxW'(g * GroupW + i);
        end
        if (first_pick_d[g][i]) begin
          first_ctx_d[g] = CtxIdxW'(g * GroupW + i);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      upper_pick_q <= '0;
      first_pick_q <= '0;
      upper_ctx_q <= '0;
      first_ctx_q <= '0;
      upper_any_q <= '0;
      first_any_q <= '0;
    end else begin
      slot_q <= !slot_q;
      if (!slot_q) begin
        upper_pick_q <= upper_pick_d;
        first_pick_q <= first_pick_d;
        upper_ctx_q  <= upper_ctx_d;
        first_ctx_q  <= first_ctx_d;
        for (int unsigned g = 0; g < NumGroups; g++) begin
          upper_any_q[g] <= |upper[g*GroupW+:GroupW];
          first_any_q[g] <= |request[g*GroupW+:GroupW];
        end
      end
    end
  end

  // second level
  logic use_upper;
  logic [NumGroups-1:0] group_req;
  logic [NumGroups-1:0] group_grant;

  assign use_upper = |upper_any_q;
  assign group_req = use_upper ? upper_any_q : first_any_q;
  assign group_grant = group_req & (~group_req + NumGroups'(1));
  assign any = |first_any_q;
  assign load = slot_q && any && (!rd_valid_q || rd_ready);

  always_comb begin
    load_ctx = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_grant[g]) begin
        load_ctx = load_ctx | (use_upper ? upper_ctx_q[g] : first_ctx_q[g]);
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      grant[c] = group_grant[c/GroupW] &&
          (use_upper ? upper_pick_q[c/GroupW][c%GroupW] : first_pick_q[c/GroupW][c%GroupW]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (load) begin
      above_q <= ~((grant - NC'(1)) | grant);
    end
  end

  // kind of the read about to be issued
  assign load_discard = flush[load_ctx];
  assign load_resv = flush[load_ctx] ? 3'd0 : need_q[load_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_req_q   <= '0;
    end else if (load) begin
      rd_valid_q <= 1'b1;
      rd_req_q.context_id <= CtxW'(load_ctx);
      rd_req_q.cell_id <= cell_id[load_ctx];
      rd_req_q.copy_count <= copies[load_ctx];
      rd_req_q.discard <= load_discard;
      rd_req_q.last <= (issued[load_ctx] + 4'd1 == cells[load_ctx]);
    end else if (rd_ready) begin
      rd_valid_q <= 1'b0;
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_req   = rd_req_q;

  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> $stable(rd_req));
  assert property (@(posedge clk) disable iff (!rst_n) load |-> $onehot(grant));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_grant));
  assert property (@(posedge clk) disable iff (!rst_n) any |-> group_grant != '0);

endmodule
