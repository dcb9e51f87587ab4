module tsn_scrub #(
    parameter int unsigned NumOwners = 2,
    parameter int unsigned MaxTables = 8,
    parameter logic [NumOwners-1:0] Connected = '1,
    parameter logic [NumOwners-1:0][3:0] LastTable = '0,
    parameter logic [NumOwners-1:0][MaxTables-1:0][15:0] LastIndex = '0,
    localparam int unsigned PassW = 20,
    localparam int unsigned CountW = 16
) (
    input  logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                enable,
    input  logic                [   CountW-1:0] interval,
    output tsn_pkg::scrub_req_t [NumOwners-1:0] scrub_req,
    input  tsn_pkg::scrub_rsp_t [NumOwners-1:0] scrub_rsp,
    input  logic                                clear,
    output logic                [   CountW-1:0] passes,
    output logic                [   CountW-1:0] cancelled,
    output logic                [      PassW:0] last_pass,
    output logic                                overrun,
    output logic                                overrun_event
);

  logic pass_active_q;
  logic [NumOwners-1:0] owner_done_q;
  logic [NumOwners-1:0] waiting_q;
  logic [NumOwners-1:0] holding_q;
  logic [NumOwners-1:0][3:0] table_q;
  logic [NumOwners-1:0][15:0] index_q;
  logic [NumOwners-1:0][CountW-1:0] gap_q;
  logic [PassW:0] pass_cycles_q;
  logic [CountW-1:0] gap_load;
  logic pass_end;
  logic [NumOwners-1:0] taken;
  logic [NumOwners-1:0] table_end;
  logic [NumOwners-1:0] finished;

  // the interval runs from one request to the next, so the owner's answer time is part of it
  assign gap_load = (interval == '0) ? '0 : interval - 1'b1;

  always_comb begin
    for (int owner = 0; owner < NumOwners; owner++) begin
      scrub_req[owner].valid = Connected[owner] && pass_active_q && !owner_done_q[owner] &&
          !waiting_q[owner] && gap_q[owner] == '0 && (enable || holding_q[owner]);
      scrub_req[owner].table_sel = table_q[owner];
      scrub_req[owner].index = index_q[owner];
      taken[owner] = scrub_req[owner].valid && scrub_rsp[owner].ready;
      table_end[owner] = index_q[owner] == LastIndex[owner][table_q[owner][$clog2(MaxTables)-1:0]];
      finished[owner] = scrub_rsp[owner].done && table_end[owner] &&
          table_q[owner] == LastTable[owner];
    end
  end

  // A pass ends when every owner has answered its last index. Requests already taken are
  // answered even after the enable is cleared, and the next pass starts from the first table.
  assign pass_end = pass_active_q && (owner_done_q | finished) == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      owner_done_q <= '0;
      waiting_q <= '0;
      holding_q <= '0;
      table_q <= '0;
      index_q <= '0;
      gap_q <= '0;
      pass_cycles_q <= '0;
    end else begin
      if (!pass_active_q) begin
        pass_active_q <= enable;
        owner_done_q <= ~Connected;
        table_q <= '0;
        index_q <= '0;
        gap_q <= '0;
        pass_cycles_q <= '0;
      end else begin
        if (!pass_cycles_q[PassW]) begin
          pass_cycles_q <= pass_cycles_q + 1'b1;
        end
        holding_q <= '0;
        for (int owner = 0; owner < NumOwners; owner++) begin
          holding_q[owner] <= scrub_req[owner].valid && !taken[owner];
          if (taken[owner]) begin
            waiting_q[owner] <= 1'b1;
            gap_q[owner] <= gap_load;
          end else if (gap_q[owner] != '0) begin
            gap_q[owner] <= gap_q[owner] - 1'b1;
          end
          if (scrub_rsp[owner].done) begin
            waiting_q[owner] <= 1'b0;
            if (finished[owner]) begin
              owner_done_q[owner] <= 1'b1;
            end else if (table_end[owner]) begin
              table_q[owner] <= table_q[owner] + 1'b1;
              index_q[owner] <= '0;
            end else begin
              index_q[owner] <= index_q[owner] + 1'b1;
            end
          end
          if (!enable && !waiting_q[owner] && !scrub_req[owner].valid) begin
            owner_done_q[owner] <= 1'b1;
          end
        end
        if (pass_end) begin
          pass_active_q <= 1'b0;
        end
      end
    end
  end

  // status
  logic [CountW:0] cancel_sum;
  logic [CountW:0] cancel_total;

  always_comb begin
    cancel_sum = '0;
    for (int owner = 0; owner < NumOwners; owner++) begin
      cancel_sum = cancel_sum + (CountW + 1)'(scrub_rsp[owner].done && scrub_rsp[owner].cancelled);
    end
    cancel_total = {1'b0, cancelled} + cancel_sum;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes <= '0;
      cancelled <= '0;
      last_pass <= '0;
      overrun <= 1'b0;
      overrun_event <= 1'b0;
    end else begin
      overrun_event <= pass_active_q && pass_cycles_q == (PassW + 1)'(1 << PassW) - 1'b1;
      if (clear) begin
        passes <= '0;
        cancelled <= '0;
        overrun <= 1'b0;
      end else begin
        if (pass_end && enable && passes != '1) begin
          passes <= passes + 1'b1;
        end
        if (cancel_sum != '0) begin
          cancelled <= (cancel_total[CountW]) ? '1 : cancel_total[CountW-1:0];
        end
        if (overrun_event) begin
          overrun <= 1'b1;
        end
      end
      if (pass_end && enable) begin
        last_pass <= pass_cycles_q + 1'b1;
      end
    end
  end

  // assertions
  initial begin
    assert (MaxTables >= 2 && (1 << $clog2(MaxTables)) == MaxTables);
  end

  for (genvar owner = 0; owner < NumOwners; owner++) begin : g_assert
    initial begin
      assert (32'(LastTable[owner]) < MaxTables);
    end

    assert property (@(posedge clk) disable iff (!rst_n) scrub_req[owner].valid &&
                     !scrub_rsp[owner].ready |=> scrub_req[owner].valid);
    assert property (@(posedge clk) disable iff (!rst_n) scrub_rsp[owner].done &&
                     pass_active_q |-> waiting_q[owner]);
    assert property (@(posedge clk) disable iff (!rst_n) scrub_req[owner].valid |->
                     scrub_req[owner].table_sel <= LastTable[owner]);
    if (!Connected[owner]) begin : g_open
      assert property (@(posedge clk) disable iff (!rst_n) !scrub_req[owner].valid);
    end
  end

endmodule
