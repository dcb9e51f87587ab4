module tsn_gate_core
  import tsn_gate_pkg::*;
#(
    parameter int unsigned NumPortLists = 13,
    parameter int unsigned NumStreamLists = NumStreamGates,
    localparam int unsigned NumLists = NumPortLists + NumStreamLists,
    localparam int unsigned AddrW = $clog2(PortEntries) + 1,
    localparam int unsigned ListW = $clog2(NumLists)
) (
    input  logic                                  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  gtime_t      [NumLists-1:0]            now,
    input  logic                                  step,
    input  logic                                  arith_hold,
    input  gtime_t      [NumLists-1:0]            resume_time,
    input  list_param_t [NumLists-1:0]            admin,
    input  logic        [NumLists-1:0]            swap_req,
    output logic        [NumLists-1:0]            rd_req,
    output logic        [NumLists-1:0][AddrW-1:0] rd_addr,
    input  gate_entry_t [NumLists-1:0]            rd_data,
    output logic        [NumLists-1:0]            bank,
    output gtime_t      [NumLists-1:0]            change_time,
    output logic        [NumLists-1:0][      7:0] change_errors,
    output list_param_t [NumLists-1:0]            oper_param,
    output list_view_t  [NumLists-1:0]            view
);

  typedef enum logic [1:0] {
    ArithIdle,
    ArithTarget,
    ArithStart,
    ArithBusy
  } arith_e;

  logic [NumLists-1:0] change_req;
  logic [NumLists-1:0] realign_req;
  logic [NumLists-1:0] change_grant;
  logic [NumLists-1:0] realign_grant;
  list_param_t [NumLists-1:0] pend_param;

  arith_e arith_q;
  logic [ListW-1:0] owner_q;
  logic owner_realign_q;
  gtime_sum_t target_sum_q;
  gtime_t target_q;
  gtime_t base_q;
  logic [IntervalW-1:0] cycle_q;

  logic pick_valid;
  logic pick_realign;
  logic [ListW-1:0] pick;
  logic unit_busy;
  logic unit_done;
  logic unit_realign;
  gtime_t unit_time;
  logic unit_moved;
  logic [IntervalW-1:0] unit_offset;

  // lists
  for (genvar l = 0; l < NumLists; l++) begin : g_list
    localparam int unsigned Entries = (l < NumPortLists) ? PortEntries : StreamEntries;
    localparam int unsigned ListAddrW = $clog2(Entries) + 1;

    logic [ListAddrW-1:0] list_addr;

    tsn_gate_list #(
        .Entries(Entries)
    ) u_list (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (now[l]),
        .step         (step),
        .resume_time  (resume_time[l]),
        .admin        (admin[l]),
        .swap_req     (swap_req[l]),
        .rd_req       (rd_req[l]),
        .rd_addr      (list_addr),
        .rd_data      (rd_data[l]),
        .change_req   (change_req[l]),
        .realign_req  (realign_req[l]),
        .change_grant (change_grant[l]),
        .realign_grant(realign_grant[l]),
        .arith_done   (unit_done && owner_q == ListW'(l)),
        .arith_realign(unit_realign),
        .arith_time   (unit_time),
        .arith_moved  (unit_moved),
        .arith_offset (unit_offset),
        .oper_param   (oper_param[l]),
        .pend_param   (pend_param[l]),
        .bank         (bank[l]),
        .change_time  (change_time[l]),
        .change_errors(change_errors[l]),
        .view         (view[l])
    );

    assign rd_addr[l] = AddrW'(list_addr);
  end

  // realignments go first, because they all have to finish before their common resume time
  always_comb begin
    pick_valid   = 1'b0;
    pick_realign = 1'b0;
    pick         = '0;
    for (int l = NumLists - 1; l >= 0; l--) begin
      if (change_req[l]) begin
        pick_valid = 1'b1;
        pick       = ListW'(l);
      end
    end
    for (int l = NumLists - 1; l >= 0; l--) begin
      if (realign_req[l]) begin
        pick_valid   = 1'b1;
        pick_realign = 1'b1;
        pick         = ListW'(l);
      end
    end
  end

  always_comb begin
    change_grant  = '0;
    realign_grant = '0;
    if (arith_q == ArithIdle && pick_valid && !step && !arith_hold) begin
      if (pick_realign) begin
        realign_grant[pick] = 1'b1;
      end else begin
        change_grant[pick] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arith_q         <= ArithIdle;
      owner_q         <= '0;
      owner_realign_q <= 1'b0;
      target_sum_q    <= '0;
      target_q        <= '0;
      base_q          <= '0;
      cycle_q         <= '0;
    end else if (step) begin
      arith_q <= ArithIdle;
    end else begin
      case (arith_q)
        ArithIdle: begin
          if (pick_valid && !arith_hold) begin
            owner_q         <= pick;
            owner_realign_q <= pick_realign;
            arith_q         <= ArithTarget;
          end
        end

        ArithTarget: begin
          target_sum_q <= time_add_start(now[owner_q], LookaheadNs);
          base_q       <= owner_realign_q ? oper_param[owner_q].base : pend_param[owner_q].base;
          cycle_q      <= owner_realign_q ? oper_param[owner_q].cycle : pend_param[owner_q].cycle;
          arith_q      <= ArithStart;
        end

        ArithStart: begin
          target_q <= owner_realign_q ? resume_time[owner_q] : time_add_finish(target_sum_q);
          arith_q  <= ArithBusy;
        end

        ArithBusy: begin
          if (unit_done) begin
            arith_q <= ArithIdle;
          end
        end

        default: begin
          arith_q <= ArithIdle;
        end
      endcase
    end
  end

  // the unit starts the cycle after its operands are registered
  logic start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= arith_q == ArithStart && !step;
    end
  end

  tsn_time_cycle u_cycle (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (step),
      .start       (start_q),
      .realign     (owner_realign_q),
      .target      (target_q),
      .base        (base_q),
      .cycle       (cycle_q),
      .busy        (unit_busy),
      .done        (unit_done),
      .done_realign(unit_realign),
      .change_time (unit_time),
      .moved       (unit_moved),
      .offset      (unit_offset)
  );

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(change_grant | realign_grant));
  assert property (@(posedge clk) disable iff (!rst_n) unit_done |-> arith_q == ArithBusy);
  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> !unit_busy);

endmodule
