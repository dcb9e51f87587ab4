module tsn_gate_list
  import tsn_gate_pkg::*;
#(
    parameter  int unsigned Entries = PortEntries,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned AddrW   = IndexW + 1
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  gtime_t                      now,
    input  logic                        step,
    input  gtime_t                      resume_time,
    input  list_param_t                 admin,
    input  logic                        swap_req,
    // list ram, the read data belongs to the read two cycles earlier
    output logic                        rd_req,
    output logic        [    AddrW-1:0] rd_addr,
    input  gate_entry_t                 rd_data,
    // shared arithmetic
    output logic                        change_req,
    output logic                        realign_req,
    input  logic                        change_grant,
    input  logic                        realign_grant,
    input  logic                        arith_done,
    input  logic                        arith_realign,
    input  gtime_t                      arith_time,
    input  logic                        arith_moved,
    input  logic        [IntervalW-1:0] arith_offset,
    output list_param_t                 oper_param,
    output list_param_t                 pend_param,
    // state
    output logic                        bank,
    output gtime_t                      change_time,
    output logic        [          7:0] change_errors,
    output list_view_t                  view
);

  typedef enum logic [2:0] {
    RaIdle,
    RaArith,
    RaWalk,
    RaSettle,
    RaResume
  } realign_e;

  typedef enum logic [1:0] {
    ReadNone,
    ReadNext,
    ReadFirst,
    ReadWalk
  } read_e;

  // operational list
  logic running_q;
  logic bank_q;
  list_param_t oper_q;
  gate_entry_t first_q;
  logic [IndexW-1:0] index_q;
  // verilator lint_off UNUSEDSIGNAL
  // the current entry's interval is already part of its end time
  gate_entry_t cur_q;
  // verilator lint_on UNUSEDSIGNAL
  logic hold_q;
  logic last_q;
  logic extend_q;
  gtime_t cur_end_q;
  gtime_t cyc_end_q;
  gate_entry_t next_q;
  logic next_valid_q;
  logic want_next_q;

  // pending swap
  logic pending_q;
  list_param_t pend_q;
  logic ct_valid_q;
  gtime_t ct_q;
  gate_entry_t pend_first_q;
  logic pend_first_valid_q;
  logic want_first_q;
  logic change_req_q;
  logic [7:0] errors_q;

  // realignment
  realign_e ra_q;
  logic realign_req_q;
  logic [IntervalW-1:0] ra_offset_q;
  logic [IntervalW-1:0] ra_cyc_off_q;
  logic [IntervalW-1:0] ra_cur_off_q;
  logic [IndexW:0] walk_addr_q;
  logic [IndexW+IntervalW-1:0] walk_sum_q;
  gate_entry_t walk_entry_q;
  logic [IndexW-1:0] walk_index_q;
  logic walk_check_q;
  logic walk_hold_q;

  // outstanding reads
  read_e [1:0] read_kind_q;
  logic [1:0][IndexW-1:0] read_index_q;

  // derived times
  gtime_t next_end;
  gtime_t first_end;
  gtime_t cyc_end2;
  gtime_t cyc_ext;
  gtime_t ct_first_end;
  gtime_t ct_cyc_end;
  gtime_t ra_cyc_end;
  gtime_t ra_cur_end;
  logic next_end_ready;
  logic first_end_ready;
  logic cyc_end2_ready;
  logic cyc_ext_ready;
  logic ct_first_ready;
  logic ct_cyc_ready;
  logic ra_cyc_ready;
  logic ra_cur_ready;
  logic clear_cur;
  logic clear_cyc;
  logic clear_ct;
  logic clear_ra;

  logic ct_ok;
  logic cyc_ok;
  logic do_swap;
  logic do_cycle;
  logic do_advance;
  logic extend_now;
  logic walk_found;
  logic walk_issue;
  logic issue_next;
  logic issue_first;
  logic walk_resp;
  logic next_resp;
  logic first_resp;
  logic [IndexW-1:0] next_index;
  logic last_index_next;

  // derived times
  tsn_gate_add u_next_end (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_cur),
      .time_in(cur_end_q),
      .offset (next_q.interval),
      .sum    (next_end),
      .ready  (next_end_ready)
  );

  tsn_gate_add u_first_end (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_cyc),
      .time_in(cyc_end_q),
      .offset (first_q.interval),
      .sum    (first_end),
      .ready  (first_end_ready)
  );

  tsn_gate_add u_cyc_end2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_cyc),
      .time_in(cyc_end_q),
      .offset (oper_q.cycle),
      .sum    (cyc_end2),
      .ready  (cyc_end2_ready)
  );

  tsn_gate_add u_cyc_ext (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_cyc),
      .time_in(cyc_end_q),
      .offset (oper_q.extension),
      .sum    (cyc_ext),
      .ready  (cyc_ext_ready)
  );

  tsn_gate_add u_ct_first (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_ct),
      .time_in(ct_q),
      .offset (pend_first_q.interval),
      .sum    (ct_first_end),
      .ready  (ct_first_ready)
  );

  tsn_gate_add u_ct_cyc (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_ct),
      .time_in(ct_q),
      .offset (pend_q.cycle),
      .sum    (ct_cyc_end),
      .ready  (ct_cyc_ready)
  );

  tsn_gate_add u_ra_cyc (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_ra),
      .time_in(resume_time),
      .offset (ra_cyc_off_q),
      .sum    (ra_cyc_end),
      .ready  (ra_cyc_ready)
  );

  tsn_gate_add u_ra_cur (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_ra),
      .time_in(resume_time),
      .offset (ra_cur_off_q),
      .sum    (ra_cur_end),
      .ready  (ra_cur_ready)
  );

  // list events
  assign ct_ok = pending_q && ct_valid_q && pend_first_valid_q && ct_first_ready && ct_cyc_ready;
  assign cyc_ok = first_end_ready && cyc_end2_ready && cyc_ext_ready;
  assign do_swap = ct_ok && time_ge(now, ct_q);
  assign do_cycle = !do_swap && running_q && ra_q == RaIdle && !extend_q && cyc_ok && time_ge(
      now, cyc_end_q
  );
  assign do_advance = !do_swap && !do_cycle && running_q && ra_q == RaIdle && !extend_q &&
      !last_q && next_valid_q && next_end_ready && time_ge(
      now, cur_end_q
  );
  assign extend_now = pending_q && ct_valid_q && !time_ge(ct_q, cyc_ext);

  assign next_index = index_q + 1'b1;
  assign last_index_next = LengthW'(next_index) == oper_q.length - 1'b1;

  // reads
  assign walk_issue = ra_q == RaWalk && !walk_found && LengthW'(walk_addr_q) < oper_q.length;
  assign walk_resp = read_kind_q[1] == ReadWalk;
  assign next_resp = read_kind_q[1] == ReadNext;
  assign first_resp = read_kind_q[1] == ReadFirst;
  assign walk_found = ra_q == RaWalk && walk_check_q &&
      (walk_sum_q > (IndexW + IntervalW)'(ra_offset_q) ||
       LengthW'(walk_index_q) == oper_q.length - 1'b1);

  assign issue_next = want_next_q && !walk_issue && !do_swap && !do_cycle && !do_advance && !step;
  assign issue_first = want_first_q && !walk_issue && !issue_next;
  assign rd_req = walk_issue || issue_next || issue_first;

  always_comb begin
    rd_addr = {!bank_q, IndexW'(0)};
    if (walk_issue) begin
      rd_addr = {bank_q, IndexW'(walk_addr_q)};
    end else if (issue_next) begin
      rd_addr = {bank_q, next_index};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q  <= {ReadNone, ReadNone};
      read_index_q <= '0;
    end else begin
      read_kind_q[1]  <= read_kind_q[0];
      read_index_q[1] <= read_index_q[0];
      read_kind_q[0]  <= ReadNone;
      read_index_q[0] <= '0;
      if (walk_issue) begin
        read_kind_q[0]  <= ReadWalk;
        read_index_q[0] <= IndexW'(walk_addr_q);
      end else if (issue_next) begin
        read_kind_q[0] <= ReadNext;
      end else if (issue_first) begin
        read_kind_q[0] <= ReadFirst;
      end
      // reads of a list position that an event or a step has left behind are dropped
      if (step || do_swap || do_cycle || do_advance || walk_found) begin
        read_kind_q[1] <= (read_kind_q[0] == ReadFirst) ? ReadFirst : ReadNone;
        read_kind_q[0] <= issue_first ? ReadFirst : ReadNone;
      end
    end
  end

  // adders restart when their inputs change
  assign clear_cur = do_swap || do_cycle || do_advance || next_resp || ra_q == RaSettle;
  assign clear_cyc = do_swap || do_cycle || ra_q == RaSettle;
  assign clear_ct  = swap_req || (arith_done && !arith_realign) || first_resp;
  assign clear_ra  = walk_found || (arith_done && arith_realign);

  // list state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q          <= 1'b0;
      bank_q             <= 1'b0;
      oper_q             <= '0;
      first_q            <= '0;
      index_q            <= '0;
      cur_q              <= '0;
      hold_q             <= 1'b0;
      last_q             <= 1'b0;
      extend_q           <= 1'b0;
      cur_end_q          <= '0;
      cyc_end_q          <= '0;
      next_q             <= '0;
      next_valid_q       <= 1'b0;
      want_next_q        <= 1'b0;
      pending_q          <= 1'b0;
      pend_q             <= '0;
      ct_valid_q         <= 1'b0;
      ct_q               <= '0;
      pend_first_q       <= '0;
      pend_first_valid_q <= 1'b0;
      want_first_q       <= 1'b0;
      change_req_q       <= 1'b0;
      errors_q           <= '0;
      ra_q               <= RaIdle;
      realign_req_q      <= 1'b0;
      ra_offset_q        <= '0;
      ra_cyc_off_q       <= '0;
      ra_cur_off_q       <= '0;
      walk_addr_q        <= '0;
      walk_sum_q         <= '0;
      walk_entry_q       <= '0;
      walk_index_q       <= '0;
      walk_check_q       <= 1'b0;
      walk_hold_q        <= 1'b0;
    end else begin
      // swap request
      if (swap_req) begin
        pending_q          <= 1'b1;
        pend_q             <= admin;
        ct_valid_q         <= 1'b0;
        change_req_q       <= 1'b1;
        pend_first_valid_q <= 1'b0;
        want_first_q       <= 1'b1;
      end
      if (change_grant) begin
        change_req_q <= 1'b0;
      end
      if (realign_grant) begin
        realign_req_q <= 1'b0;
      end
      if (issue_first) begin
        want_first_q <= 1'b0;
      end
      if (first_resp) begin
        pend_first_q       <= rd_data;
        pend_first_valid_q <= 1'b1;
      end
      if (arith_done && !arith_realign && pending_q) begin
        ct_q       <= arith_time;
        ct_valid_q <= 1'b1;
        if (arith_moved && errors_q != '1) begin
          errors_q <= errors_q + 8'd1;
        end
      end

      // next entry
      if (issue_next) begin
        want_next_q <= 1'b0;
      end
      if (next_resp) begin
        next_q       <= rd_data;
        next_valid_q <= 1'b1;
      end

      // events
      if (do_swap) begin
        running_q     <= 1'b1;
        bank_q        <= !bank_q;
        oper_q        <= pend_q;
        first_q       <= pend_first_q;
        index_q       <= '0;
        cur_q         <= pend_first_q;
        hold_q        <= hold_after(hold_q, pend_first_q.op);
        cur_end_q     <= ct_first_end;
        cyc_end_q     <= ct_cyc_end;
        last_q        <= pend_q.length == LengthW'(1);
        extend_q      <= 1'b0;
        pending_q     <= 1'b0;
        ct_valid_q    <= 1'b0;
        ra_q          <= RaIdle;
        realign_req_q <= 1'b0;
        next_valid_q  <= 1'b0;
        want_next_q   <= pend_q.length != LengthW'(1);
      end else if (do_cycle && extend_now) begin
        extend_q <= 1'b1;
      end else if (do_cycle) begin
        index_q      <= '0;
        cur_q        <= first_q;
        hold_q       <= hold_after(hold_q, first_q.op);
        cur_end_q    <= first_end;
        cyc_end_q    <= cyc_end2;
        last_q       <= oper_q.length == LengthW'(1);
        next_valid_q <= 1'b0;
        want_next_q  <= oper_q.length != LengthW'(1);
      end else if (do_advance) begin
        index_q      <= next_index;
        cur_q        <= next_q;
        hold_q       <= hold_after(hold_q, next_q.op);
        cur_end_q    <= next_end;
        last_q       <= last_index_next;
        next_valid_q <= 1'b0;
        want_next_q  <= !last_index_next;
      end

      // realignment
      if (step && !do_swap) begin
        if (running_q) begin
          ra_q          <= RaArith;
          realign_req_q <= 1'b1;
          next_valid_q  <= 1'b0;
          want_next_q   <= 1'b0;
        end
        if (pending_q) begin
          ct_valid_q   <= 1'b0;
          change_req_q <= 1'b1;
        end
      end else begin
        case (ra_q)
          RaArith: begin
            if (arith_done && arith_realign) begin
              ra_offset_q  <= arith_offset;
              ra_cyc_off_q <= oper_q.cycle - arith_offset;
              walk_addr_q  <= '0;
              walk_sum_q   <= '0;
              walk_check_q <= 1'b0;
              walk_hold_q  <= 1'b0;
              ra_q         <= RaWalk;
            end
          end

          RaWalk: begin
            if (walk_issue) begin
              walk_addr_q <= walk_addr_q + 1'b1;
            end
            if (walk_found) begin
              index_q      <= walk_index_q;
              cur_q        <= walk_entry_q;
              hold_q       <= walk_hold_q;
              last_q       <= LengthW'(walk_index_q) == oper_q.length - 1'b1;
              ra_cur_off_q <= IntervalW'(walk_sum_q - (IndexW + IntervalW)'(ra_offset_q));
              want_next_q  <= LengthW'(walk_index_q) != oper_q.length - 1'b1;
              next_valid_q <= 1'b0;
              ra_q         <= RaSettle;
            end else if (walk_resp) begin
              walk_sum_q   <= walk_sum_q + (IndexW + IntervalW)'(rd_data.interval);
              walk_entry_q <= rd_data;
              walk_index_q <= read_index_q[1];
              walk_check_q <= 1'b1;
              walk_hold_q  <= hold_after(walk_hold_q, rd_data.op);
            end else begin
              walk_check_q <= 1'b0;
            end
          end

          RaSettle: begin
            if (ra_cyc_ready && ra_cur_ready) begin
              cyc_end_q <= ra_cyc_end;
              cur_end_q <= ra_cur_end;
              extend_q  <= 1'b0;
              ra_q      <= RaResume;
            end
          end

          RaResume: begin
            if (time_ge(now, resume_time)) begin
              ra_q <= RaIdle;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // views
  logic ct_event;
  logic cyc_event;
  logic cur_event;
  gtime_t next_time;
  logic [7:0] next_open;
  logic next_known;
  logic active;

  assign active = running_q && ra_q == RaIdle;
  assign ct_event = ct_ok;
  assign cyc_event = active && !extend_q;
  assign cur_event = active && !extend_q && !last_q;

  // The change time is compared with both earlier events side by side instead of with the
  // earlier pick, so the next time waits for one compare only.
  logic take_cyc;
  logic take_ct;
  logic cur_ge_ct;
  logic cyc_ge_ct;
  logic earlier_ge_ct;

  assign take_cyc = cyc_event && !(cur_event && !time_ge(cur_end_q, cyc_end_q));
  assign cur_ge_ct = time_ge(cur_end_q, ct_q);
  assign cyc_ge_ct = time_ge(cyc_end_q, ct_q);
  assign earlier_ge_ct = take_cyc ? cyc_ge_ct : cur_ge_ct;
  assign take_ct = ct_event && !((cur_event || cyc_event) && !earlier_ge_ct);

  always_comb begin
    next_time  = '1;
    next_open  = cur_q.states;
    next_known = 1'b1;
    if (cur_event) begin
      next_time  = cur_end_q;
      next_open  = next_q.states;
      next_known = next_valid_q;
    end
    if (take_cyc) begin
      next_time  = cyc_end_q;
      next_open  = extend_now ? cur_q.states : first_q.states;
      next_known = 1'b1;
    end
    if (take_ct) begin
      next_time  = ct_q;
      next_open  = pend_first_q.states;
      next_known = 1'b1;
    end
  end

  always_comb begin
    view = '0;
    view.open = !running_q ? '1 : (ra_q != RaIdle ? '0 : cur_q.states);
    view.hold = running_q && (ra_q != RaIdle || hold_q);
    view.ipv = active ? cur_q.ipv : '0;
    view.running = running_q;
    view.realigning = running_q && ra_q != RaIdle;
    view.pending = pending_q;
    view.change_valid = ct_valid_q;
    view.next_valid = ct_event || cyc_event;
    view.next_known = next_known;
    view.next_time = next_time;
    view.next_open = next_open;
    view.later_valid = {
      ct_event,
      ct_event,
      ct_event,
      cyc_event,
      cyc_event,
      cyc_event,
      cur_event && next_valid_q,
      cur_event
    };
    view.later_time = {
      ct_q, ct_first_end, ct_cyc_end, cyc_end_q, first_end, cyc_end2, next_end, cur_end_q
    };
  end

  assign change_req = change_req_q;
  assign realign_req = realign_req_q;
  assign oper_param = oper_q;
  assign pend_param = pend_q;
  assign bank = bank_q;
  assign change_time = ct_q;
  assign change_errors = errors_q;

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !pending_q);
  assert property (@(posedge clk) disable iff (!rst_n) do_advance |-> !do_cycle && !do_swap);
  assert property (@(posedge clk) disable iff (!rst_n) change_grant |-> change_req_q);
  assert property (@(posedge clk) disable iff (!rst_n) realign_grant |-> realign_req_q);
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> oper_q.length != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_q == RaWalk |-> LengthW'(walk_addr_q) <= oper_q.length);
  assert property (@(posedge clk) disable iff (!rst_n) cur_event |-> time_ge(cur_end_q, next_time));
  assert property (@(posedge clk) disable iff (!rst_n) cyc_event |-> time_ge(cyc_end_q, next_time));
  assert property (@(posedge clk) disable iff (!rst_n) ct_event |-> time_ge(ct_q, next_time));

endmodule
