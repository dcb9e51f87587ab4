module tsn_gate_walk
  import tsn_gate_pkg::*;
#(
    parameter int unsigned NumPortLists = 13,
    parameter int unsigned NumLists = NumPortLists + NumStreamGates,
    localparam int unsigned ListW = $clog2(NumLists),
    localparam int unsigned AddrW = $clog2(PortEntries) + 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // list state
    // verilator lint_off UNUSEDSIGNAL
    // stream gate lists and the base times are not walked
    input list_param_t [    NumLists-1:0] admin,
    input logic        [    NumLists-1:0] swap_req,
    input logic        [    NumLists-1:0] bank,
    input gate_entry_t [    NumLists-1:0] rd_data,
    input logic        [    NumLists-1:0] rd_double,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NumPortLists-1:0] pending,

    // ram reads in the cycles the list engines and table reads leave free
    input  logic [NumPortLists-1:0] read_busy,
    output logic                    read_valid,
    output logic [       ListW-1:0] read_list,
    output logic [       AddrW-1:0] read_addr,

    output walk_result_t [NumPortLists-1:0] oper,
    output walk_result_t [NumPortLists-1:0] admin_result,
    // swapped lists whose operational result is taken over in this cycle
    output logic         [NumPortLists-1:0] swapping
);

  localparam int unsigned PortW = $clog2(NumPortLists);
  localparam int unsigned IndexW = $clog2(PortEntries);
  localparam int unsigned RestW = IntervalW + 1;
  localparam int unsigned SumW = GateLeftW + 1;
  localparam logic [GateLeftW-1:0] Unbounded = '1;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkRun,
    WalkPair,
    WalkMax,
    WalkWrap,
    WalkDone
  } walk_e;

  function automatic logic [GateLeftW-1:0] clip(input logic [RestW-1:0] value);
    return (value > RestW'(Unbounded)) ? Unbounded : GateLeftW'(value);
  endfunction

  function automatic logic [GateLeftW-1:0] add_clip(input logic [GateLeftW-1:0] a,
                                                    input logic [GateLeftW-1:0] b);
    logic [SumW-1:0] sum;
    sum = SumW'(a) + SumW'(b);
    return sum[GateLeftW] ? Unbounded : sum[GateLeftW-1:0];
  endfunction

  function automatic logic [GateLeftW-1:0] max2(input logic [GateLeftW-1:0] a,
                                                input logic [GateLeftW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // port lists only
  logic [NumPortLists-1:0] port_bank;
  logic [NumPortLists-1:0] port_swap;
  logic [NumPortLists-1:0] port_double;
  gate_entry_t [NumPortLists-1:0] port_data;

  assign port_bank   = bank[NumPortLists-1:0];
  assign port_swap   = swap_req[NumPortLists-1:0];
  assign port_double = rd_double[NumPortLists-1:0];
  assign port_data   = rd_data[NumPortLists-1:0];

  // requests, served lowest list first
  logic [NumPortLists-1:0] want_q;
  logic [NumPortLists-1:0] start;
  logic [PortW-1:0] start_list;
  logic start_any;

  always_comb begin
    start_any  = 1'b0;
    start_list = '0;
    for (int l = NumPortLists - 1; l >= 0; l--) begin
      if (want_q[l]) begin
        start_any  = 1'b1;
        start_list = PortW'(l);
      end
    end
  end

  walk_e state_q;
  logic [PortW-1:0] list_q;
  logic bank_q;
  logic [LengthW-1:0] length_q;
  logic [IndexW:0] issue_q;
  logic [1:0] pipe_valid_q;
  logic [1:0][IndexW-1:0] pipe_index_q;
  logic abort;
  logic error_q;

  assign start = (state_q == WalkIdle && start_any) ? (NumPortLists'(1) << start_list) : '0;

  // a swap of the list under walk, or a new request for it, makes the walk useless
  assign abort = state_q != WalkIdle && state_q != WalkDone &&
      (port_bank[list_q] != bank_q || port_swap[list_q]);

  // reads
  logic seg_last;
  logic seg_valid_q;
  logic seg_last_q;
  logic entry_valid;

  assign read_valid = state_q == WalkRun && LengthW'(issue_q) < length_q && !read_busy[list_q] &&
      !abort && !(seg_valid_q && seg_last_q);
  assign read_list = ListW'(list_q);
  assign read_addr = {!bank_q, IndexW'(issue_q)};

  // segment of the executed cycle from each entry read back
  // verilator lint_off UNUSEDSIGNAL
  // port lists have no internal priority value
  gate_entry_t entry;
  // verilator lint_on UNUSEDSIGNAL
  logic entry_error;
  logic signed [RestW-1:0] rest_q;
  logic signed [RestW-1:0] diff;
  logic seg_first_q;
  logic [GateLeftW-1:0] seg_length_q;
  logic [GateLeftW-1:0] seg_seen_q;
  logic [7:0] seg_open_q;
  gate_op_e seg_op_q;

  assign entry = port_data[list_q];
  // reads still in flight behind the last segment are dropped
  assign entry_valid = pipe_valid_q[1] && state_q == WalkRun && !abort && !(seg_valid_q && seg_last_q);
  assign entry_error = entry_valid && port_double[list_q];
  assign diff = rest_q - RestW'(entry.interval);
  assign seg_last = diff <= 0 || LengthW'(pipe_index_q[1]) == length_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_q       <= '0;
      seg_valid_q  <= 1'b0;
      seg_first_q  <= 1'b0;
      seg_last_q   <= 1'b0;
      seg_length_q <= '0;
      seg_seen_q   <= '0;
      seg_open_q   <= '0;
      seg_op_q     <= OpSet;
    end else begin
      seg_valid_q <= entry_valid;
      if (start_any && state_q == WalkIdle) begin
        rest_q <= RestW'(admin[start_list].cycle);
      end else if (entry_valid) begin
        rest_q <= diff;
      end
      if (entry_valid) begin
        seg_first_q  <= pipe_index_q[1] == '0;
        seg_last_q   <= seg_last;
        seg_length_q <= seg_last ? clip(rest_q) : clip(RestW'(entry.interval));
        seg_seen_q   <= (diff <= 0) ? clip(rest_q) : clip(RestW'(entry.interval));
        seg_open_q   <= entry.states;
        seg_op_q     <= entry.op;
      end
    end
  end

  // Pairs of segments give the usable time. The hold at the start of the cycle is not known
  // until the last hold operation has been seen, so the preemptable runs are followed for both
  // starting holds and picked at the end.
  logic [7:0] prev_open_q;
  logic [GateLeftW-1:0] prev_length_q;
  logic have_prev_q;
  logic [7:0] first_open_q;
  logic [GateLeftW-1:0] first_seen_q;
  logic [7:0] first_open;
  logic [GateLeftW-1:0] first_seen;
  logic [7:0] always_q;
  logic [1:0] hold_q;
  logic [1:0] hold_now;
  logic end_hold_q;
  logic [7:0][GateLeftW-1:0] pair_q;
  logic [7:0][GateLeftW-1:0] wrap_pair_q;
  logic [7:0][GateLeftW-1:0] usable_q;
  logic [1:0][7:0][GateLeftW-1:0] run_q;
  logic [1:0][7:0][GateLeftW-1:0] first_run_q;
  logic [1:0][7:0] broken_q;
  logic [1:0][7:0][GateLeftW-1:0] best_run_q;
  logic pair_valid_q;

  assign first_open = seg_first_q ? seg_open_q : first_open_q;
  assign first_seen = seg_first_q ? seg_seen_q : first_seen_q;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      hold_now[h] = hold_after(seg_first_q ? 1'(h) : hold_q[h], seg_op_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_open_q   <= '0;
      prev_length_q <= '0;
      have_prev_q   <= 1'b0;
      first_open_q  <= '0;
      first_seen_q  <= '0;
      always_q      <= '0;
      hold_q        <= '0;
      end_hold_q    <= 1'b0;
      pair_q        <= '0;
      wrap_pair_q   <= '0;
      run_q         <= '0;
      first_run_q   <= '0;
      broken_q      <= '0;
      pair_valid_q  <= 1'b0;
    end else begin
      pair_valid_q <= seg_valid_q;
      if (seg_valid_q) begin
        prev_open_q   <= seg_open_q;
        prev_length_q <= seg_length_q;
        have_prev_q   <= 1'b1;
        first_open_q  <= first_open;
        first_seen_q  <= first_seen;
        always_q      <= (seg_first_q ? '1 : always_q) & seg_open_q;
        hold_q        <= hold_now;
        if (seg_first_q) begin
          end_hold_q <= 1'b0;
        end
        if (seg_op_q != OpSet) begin
          end_hold_q <= seg_op_q == OpSetHold;
        end

        for (int c = 0; c < 8; c++) begin
          // the segment before this one, up to the end of this one
          pair_q[c] <= '0;
          if (have_prev_q && !seg_first_q && prev_open_q[c]) begin
            pair_q[c] <= add_clip(prev_length_q, seg_open_q[c] ? seg_seen_q : '0);
          end
          // the last segment, up to the end of the first one of the next cycle
          wrap_pair_q[c] <= '0;
          if (seg_last_q && seg_open_q[c]) begin
            wrap_pair_q[c] <= add_clip(seg_length_q, first_open[c] ? first_seen : '0);
          end

          for (int h = 0; h < 2; h++) begin
            if (seg_open_q[c] && !hold_now[h]) begin
              run_q[h][c] <= add_clip(seg_first_q ? '0 : run_q[h][c], seg_length_q);
              if (seg_first_q || !broken_q[h][c]) begin
                first_run_q[h][c] <= add_clip(seg_first_q ? '0 : first_run_q[h][c], seg_length_q);
              end
              if (seg_first_q) begin
                broken_q[h][c] <= 1'b0;
              end
            end else begin
              run_q[h][c] <= '0;
              broken_q[h][c] <= 1'b1;
              if (seg_first_q) begin
                first_run_q[h][c] <= '0;
              end
            end
          end
        end
      end else if (state_q == WalkIdle) begin
        have_prev_q <= 1'b0;
      end
    end
  end

  // running maxima
  logic [1:0][7:0][GateLeftW-1:0] wrap_run;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < 8; c++) begin
        wrap_run[h][c] = broken_q[h][c] ? add_clip(run_q[h][c], first_run_q[h][c]) : Unbounded;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_q   <= '0;
      best_run_q <= '0;
    end else if (state_q == WalkIdle) begin
      usable_q   <= '0;
      best_run_q <= '0;
    end else if (pair_valid_q) begin
      for (int c = 0; c < 8; c++) begin
        usable_q[c] <= max2(usable_q[c], max2(pair_q[c], wrap_pair_q[c]));
        for (int h = 0; h < 2; h++) begin
          best_run_q[h][c] <= max2(best_run_q[h][c], run_q[h][c]);
        end
      end
    end else if (state_q == WalkWrap) begin
      for (int c = 0; c < 8; c++) begin
        for (int h = 0; h < 2; h++) begin
          best_run_q[h][c] <= max2(best_run_q[h][c], wrap_run[h][c]);
        end
      end
    end
  end

  // walk control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= WalkIdle;
      list_q       <= '0;
      bank_q       <= 1'b0;
      length_q     <= '0;
      issue_q      <= '0;
      pipe_valid_q <= '0;
      pipe_index_q <= '0;
      error_q      <= 1'b0;
    end else begin
      pipe_valid_q    <= {pipe_valid_q[0], read_valid};
      pipe_index_q[1] <= pipe_index_q[0];
      pipe_index_q[0] <= IndexW'(issue_q);
      if (read_valid) begin
        issue_q <= issue_q + 1'b1;
      end
      if (entry_error) begin
        error_q <= 1'b1;
      end

      case (state_q)
        WalkIdle: begin
          if (start_any) begin
            list_q   <= start_list;
            bank_q   <= port_bank[start_list];
            length_q <= admin[start_list].length;
            issue_q  <= '0;
            error_q  <= 1'b0;
            state_q  <= WalkRun;
          end
        end

        WalkRun: begin
          if (seg_valid_q && seg_last_q) begin
            state_q <= WalkPair;
          end
        end

        WalkPair: state_q <= WalkMax;

        WalkMax: state_q <= WalkWrap;

        WalkWrap: state_q <= WalkDone;

        default: state_q <= WalkIdle;
      endcase

      if (abort) begin
        state_q <= WalkIdle;
      end
    end
  end

  // results: the admin result waits for the change time and then becomes the operational one
  logic [NumPortLists-1:0] bank_last_q;
  logic [NumPortLists-1:0] swapped;
  walk_result_t done_result;

  assign swapped  = port_bank ^ bank_last_q;
  assign swapping = swapped;

  always_comb begin
    done_result = '0;
    done_result.valid = !error_q;
    done_result.always_open = always_q;
    for (int c = 0; c < 8; c++) begin
      done_result.usable[c]  = always_q[c] ? Unbounded : usable_q[c];
      done_result.preempt[c] = best_run_q[end_hold_q][c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q       <= '0;
      bank_last_q  <= '0;
      oper         <= '0;
      admin_result <= '0;
    end else begin
      bank_last_q <= port_bank;
      want_q <= (want_q & ~start & ~swapped) | port_swap;
      for (int l = 0; l < NumPortLists; l++) begin
        if (swapped[l]) begin
          oper[l] <= admin_result[l];
          admin_result[l].valid <= 1'b0;
        end
        if (port_swap[l]) begin
          admin_result[l].valid <= 1'b0;
        end
      end
      if (state_q == WalkDone && pending[list_q] && port_bank[list_q] == bank_q) begin
        admin_result[list_q] <= done_result;
      end
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !read_busy[list_q]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start));
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid_q |-> state_q == WalkRun);

endmodule
