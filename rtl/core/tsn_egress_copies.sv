module tsn_egress_copies #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned Depth = 8,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NC = tsn_pkg::num_sources(Cfg),
    localparam int unsigned CtxIdxW = $clog2(NC)
) (
    input  logic                                              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                              rst_n,
    // verilator lint_on SYNCASYNCNET
    // a context takes a copy
    input  logic                                              load_valid,
    input  logic                  [         CtxIdxW-1:0]      load_ctx,
    input  logic                  [tsn_pkg::CopyIdW-1:0]      load_copy,
    input  logic                  [ tsn_pkg::ClassW-1:0]      load_class,
    input  logic                  [tsn_pkg::CellIdW-1:0]      load_head,
    input  logic                  [                 3:0]      load_cells,
    input  logic                  [                 3:0]      load_copies,
    // reads of the copy a context holds
    input  logic                                              data_valid,
    input  logic                  [         CtxIdxW-1:0]      data_ctx,
    input  logic                                              read_done_valid,
    input  logic                  [         CtxIdxW-1:0]      read_done_ctx,
    // editor output
    input  logic                                              fin_valid,
    input  logic                  [         CtxIdxW-1:0]      fin_ctx,
    input  logic                                              fin_sof_written,
    input  logic                                              sof_valid,
    input  logic                  [         CtxIdxW-1:0]      sof_ctx,
    // transmit MACs
    input  logic                  [              NP-1:0][1:0] report_valid,
    input  tsn_pkg::tx_report_e   [              NP-1:0][1:0] report,
    input  logic                  [              NP-1:0][1:0] lost,
    // contexts whose MAC abandoned a frame and withdraws every frame behind it, and contexts
    // with no copy being dequeued or read
    input  logic                  [              NC-1:0]      recover,
    input  logic                  [              NC-1:0]      idle,
    // release requests to the buffer manager
    output logic                                              release_valid,
    input  logic                                              release_ready,
    output tsn_pkg::release_req_t                             release_req,
    // withdrawn or abandoned copies back to the head of their queue
    output logic                                              requeue_valid,
    input  logic                                              requeue_ready,
    output tsn_pkg::release_req_t                             requeue_req,
    output logic                  [              NC-1:0]      room,
    output logic                  [              NC-1:0]      holding
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned TakeNone = 0;
  localparam int unsigned TakeTail = 1;
  localparam int unsigned TakeHead = 2;
  localparam int unsigned TakeCases = 3;

  typedef struct packed {
    logic [CopyIdW-1:0] copy;
    logic [ClassW-1:0] tclass;
    logic [CellIdW-1:0] head;
    logic [3:0] cells;
    logic [3:0] copies;
    // still being read, data records sent, editor finished, start written, start in the FIFO
    // per the editor, start lost in a transmit reset
    logic reading;
    logic data;
    logic fin;
    logic sof;
    logic fin_sof;
    logic lost;
  } entry_t;

  entry_t [NC-1:0][Depth-1:0] entry_q, entry_d;
  logic [NC-1:0][IdxW-1:0] head_q, head_d;
  logic [NC-1:0][CountW-1:0] count_q, count_d;
  logic [NC-1:0][CountW-1:0] owed_q, owed_d;
  // kind of each report owed, oldest in bit 0: set for a withdrawn frame
  logic [NC-1:0][Depth-1:0] back_q, back_d;
  // slots that hold a copy, kept with head and count so the release pick needs no rotation
  logic [NC-1:0][Depth-1:0] live_q, live_d;

  // context view of the MAC signals; the host context has no MAC and never gets a report
  logic [NC-1:0] ctx_report;
  logic [NC-1:0] ctx_withdrawn;
  logic [NC-1:0] ctx_lost;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      if (ctx_port(c) < line_ports(Cfg)) begin
        ctx_report[c] = report_valid[ctx_port(c)][ctx_mac(c)];
        ctx_withdrawn[c] = report[ctx_port(c)][ctx_mac(c)] == ReportWithdrawn;
        ctx_lost[c] = lost[ctx_port(c)][ctx_mac(c)];
      end else begin
        ctx_report[c] = 1'b0;
        ctx_withdrawn[c] = 1'b0;
        ctx_lost[c] = 1'b1;
      end
    end
  end

  // Heads that can be released. A context in recovery returns its copies from the tail once
  // every frame it wrote has been reported, because copies of one queue must reach the head of
  // that queue newest first to keep their order there.
  logic [NC-1:0] ready;
  logic [NC-1:0] settled;
  logic [NC-1:0] from_tail;
  logic [NC-1:0] head_back;
  logic [NC-1:0] sel_back;
  logic pick_valid;
  logic [CtxIdxW-1:0] pick;
  logic pick_back;
  logic take;

  entry_t [NC-1:0] head_entry;
  entry_t [NC-1:0] tail_entry;
  entry_t [NC-1:0] sel_entry;

  // written frames are counted by an adder tree, because a chain of increments sets the depth
  // of the release pick
  function automatic logic [CountW-1:0] count_ones(input logic [Depth-1:0] bits);
    logic [Depth-1:0][CountW-1:0] sum;
    for (int unsigned k = 0; k < Depth; k++) begin
      sum[k] = CountW'(bits[k]);
    end
    for (int unsigned step = 1; step < Depth; step = 2 * step) begin
      for (int unsigned k = 0; k + step < Depth; k += 2 * step) begin
        sum[k] = sum[k] + sum[k+step];
      end
    end
    return sum[0];
  endfunction

  // slots from head, count entries on, with wrap
  function automatic logic [Depth-1:0] slots_of(input logic [IdxW-1:0] first,
                                                 input logic [CountW-1:0] number);
    logic [Depth-1:0] slots;
    for (int unsigned i = 0; i < Depth; i++) begin
      logic [IdxW-1:0] offset;
      offset = IdxW'(i) - first;
      slots[i] = CountW'(offset) < number;
    end
    return slots;
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      logic [Depth-1:0] written;
      written = '0;
      settled[c] = 1'b1;
      for (int unsigned i = 0; i < Depth; i++) begin
        if (live_q[c][i]) begin
          if (entry_q[c][i].reading || (entry_q[c][i].data && !entry_q[c][i].fin)) begin
            settled[c] = 1'b0;
          end
          written[i] = entry_q[c][i].fin_sof && !entry_q[c][i].lost;
        end
      end
      settled[c] = settled[c] && count_ones(written) == owed_q[c];

      head_entry[c] = entry_q[c][head_q[c]];
      tail_entry[c] = entry_q[c][head_q[c]+IdxW'(count_q[c]-CountW'(1))];
      head_back[c] = head_entry[c].fin_sof && !head_entry[c].lost && owed_q[c] != '0 &&
          back_q[c][0];
      from_tail[c] = recover[c] && idle[c] && settled[c] && count_q[c] != '0 && !ctx_lost[c];
      sel_entry[c] = from_tail[c] ? tail_entry[c] : head_entry[c];
      sel_back[c] = from_tail[c] ? back_q[c][owed_q[c][IdxW-1:0]-IdxW'(1)] : back_q[c][0];
      ready[c] = from_tail[c] || (count_q[c] != '0 && !head_entry[c].reading &&
          (head_entry[c].fin || !head_entry[c].data) &&
          (!head_entry[c].fin_sof || head_entry[c].lost || ctx_lost[c] || owed_q[c] != '0) &&
          !(recover[c] && head_back[c] && !ctx_lost[c]));
    end
  end

  // lowest ready context, selected one-hot
  logic [NC-1:0] ready_below;
  logic [NC-1:0] pick_onehot;
  logic [NC-1:0] ctx_back;
  logic [NC-1:0] ctx_take;
  logic requeue_free;
  logic release_free;
  entry_t pick_entry;

  // prefix OR of the ready contexts below each one
  always_comb begin
    ready_below = ready << 1;
    for (int unsigned step = 1; step < NC; step = 2 * step) begin
      ready_below = ready_below | (ready_below << step);
    end
  end

  assign pick_onehot = ready & ~ready_below;
  assign pick_valid = ready != '0;
  assign requeue_free = !requeue_valid || requeue_ready;
  assign release_free = !release_valid || release_ready;

  // A copy whose report says withdrawn goes back to its queue instead of being released. Each
  // context decides its own take, so the list updates wait for no OR across the contexts.
  always_comb begin
    pick = '0;
    pick_entry = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      ctx_back[c] = sel_entry[c].fin_sof && !sel_entry[c].lost && !ctx_lost[c] &&
          owed_q[c] != '0 && sel_back[c];
      ctx_take[c] = pick_onehot[c] && (ctx_back[c] ? requeue_free : release_free);
      if (pick_onehot[c]) begin
        pick = pick | CtxIdxW'(c);
        pick_entry = pick_entry | sel_entry[c];
      end
    end
  end

  assign pick_back = (pick_onehot & ctx_back) != '0;
  assign take = pick_valid && (pick_back ? requeue_free : release_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requeue_valid <= 1'b0;
      requeue_req   <= '0;
    end else if (take && pick_back) begin
      requeue_valid <= 1'b1;
      requeue_req <= '{
          copy: pick_entry.copy,
          queue: QueueW'({ctx_port(32'(pick)), pick_entry.tclass}),
          head_cell: pick_entry.head,
          num_cells: pick_entry.cells,
          copy_count: pick_entry.copies
      };
    end else if (requeue_ready) begin
      requeue_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_req   <= '0;
    end else if (take && !pick_back) begin
      release_valid <= 1'b1;
      release_req <= '{
          copy: pick_entry.copy,
          queue: QueueW'({ctx_port(32'(pick)), pick_entry.tclass}),
          head_cell: pick_entry.head,
          num_cells: pick_entry.cells,
          copy_count: pick_entry.copies
      };
    end else if (release_ready) begin
      release_valid <= 1'b0;
    end
  end

  // list updates
  logic [NC-1:0] report_error;
  logic [NC-1:0] sof_stray;

  always_comb begin
    entry_d = entry_q;
    head_d = head_q;
    count_d = count_q;
    owed_d = owed_q;
    back_d = back_q;
    live_d = live_q;
    report_error = '0;
    sof_stray = '0;

    for (int unsigned c = 0; c < NC; c++) begin
      logic fin_done;
      logic sof_done;
      logic [IdxW-1:0] tail;
      logic [IdxW-1:0] slot;
      logic [CountW-1:0] count_kept;
      // Reports owed and their kinds are formed for no take, a take from the tail and a take
      // from the head, and the context's take selects one last.
      logic [TakeCases-1:0][CountW-1:0] owed_case;
      logic [TakeCases-1:0][Depth-1:0] back_case;
      logic [TakeCases-1:0] error_case;
      fin_done = 1'b0;
      sof_done = 1'b0;
      tail = head_q[c] + IdxW'(count_q[c] - CountW'(1));
      slot = head_q[c] + IdxW'(count_q[c]);

      // editor finished the oldest frame with data records
      for (int unsigned k = 0; k < Depth; k++) begin
        logic [IdxW-1:0] i;
        i = head_q[c] + IdxW'(k);
        if (fin_valid && fin_ctx == CtxIdxW'(c) && !fin_done && CountW'(k) < count_q[c] &&
            entry_q[c][i].data && !entry_q[c][i].fin) begin
          fin_done = 1'b1;
          entry_d[c][i].fin = 1'b1;
          entry_d[c][i].fin_sof = fin_sof_written;
        end
        if (sof_valid && sof_ctx == CtxIdxW'(c) && !sof_done && CountW'(k) < count_q[c] &&
            entry_q[c][i].data && !entry_q[c][i].sof) begin
          sof_done = 1'b1;
          entry_d[c][i].sof = 1'b1;
        end
      end

      sof_stray[c] = sof_valid && sof_ctx == CtxIdxW'(c) && !sof_done;

      // the copy being read is the newest entry
      if (count_q[c] != '0) begin
        if (data_valid && data_ctx == CtxIdxW'(c)) begin
          entry_d[c][tail].data = 1'b1;
        end
        if (read_done_valid && read_done_ctx == CtxIdxW'(c)) begin
          entry_d[c][tail].reading = 1'b0;
        end
      end

      // released tail in recovery, or released head
      for (int unsigned t = 0; t < TakeCases; t++) begin
        owed_case[t] = owed_q[c];
        back_case[t] = back_q[c];
      end
      if (tail_entry[c].fin_sof && !tail_entry[c].lost) begin
        owed_case[TakeTail] = owed_q[c] - CountW'(1);
        back_case[TakeTail][owed_case[TakeTail][IdxW-1:0]] = 1'b0;
      end
      if (head_entry[c].fin_sof && !head_entry[c].lost && !ctx_lost[c]) begin
        owed_case[TakeHead] = owed_q[c] - CountW'(1);
        back_case[TakeHead] = back_q[c] >> 1;
      end

      for (int unsigned t = 0; t < TakeCases; t++) begin
        error_case[t] = 1'b0;

        // reports
        if (ctx_report[c]) begin
          if (owed_case[t] == CountW'(Depth)) begin
            error_case[t] = 1'b1;
          end else begin
            back_case[t][owed_case[t][IdxW-1:0]] = ctx_withdrawn[c];
            owed_case[t] = owed_case[t] + CountW'(1);
          end
        end

        // frames in the FIFO are gone without a report while its crossing is cleared
        if (ctx_lost[c]) begin
          owed_case[t] = '0;
          back_case[t] = '0;
        end
      end

      if (ctx_lost[c]) begin
        for (int unsigned k = 0; k < Depth; k++) begin
          if (entry_d[c][k].sof) begin
            entry_d[c][k].lost = 1'b1;
          end
        end
      end

      // new copy
      count_kept = count_q[c];
      if (load_valid && load_ctx == CtxIdxW'(c)) begin
        entry_d[c][slot] = '{
            copy: load_copy,
            tclass: load_class,
            head: load_head,
            cells: load_cells,
            copies: load_copies,
            reading: 1'b1,
            data: 1'b0,
            fin: 1'b0,
            sof: 1'b0,
            fin_sof: 1'b0,
            lost: 1'b0
        };
        count_kept = count_q[c] + CountW'(1);
      end

      // take selects the case
      if (ctx_take[c] && from_tail[c]) begin
        owed_d[c] = owed_case[TakeTail];
        back_d[c] = back_case[TakeTail];
        report_error[c] = error_case[TakeTail];
        count_d[c] = count_kept - CountW'(1);
        live_d[c] = slots_of(head_q[c], count_kept - CountW'(1));
      end else if (ctx_take[c]) begin
        owed_d[c] = owed_case[TakeHead];
        back_d[c] = back_case[TakeHead];
        report_error[c] = error_case[TakeHead];
        head_d[c] = head_q[c] + IdxW'(1);
        count_d[c] = count_kept - CountW'(1);
        live_d[c] = slots_of(head_q[c] + IdxW'(1), count_kept - CountW'(1));
      end else begin
        owed_d[c] = owed_case[TakeNone];
        back_d[c] = back_case[TakeNone];
        report_error[c] = error_case[TakeNone];
        count_d[c] = count_kept;
        live_d[c] = slots_of(head_q[c], count_kept);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
      owed_q  <= '0;
      back_q  <= '0;
      live_q  <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
      owed_q  <= owed_d;
      back_q  <= back_d;
      live_q  <= live_d;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry_d;
  end

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      room[c] = count_q[c] != CountW'(Depth);
      holding[c] = count_q[c] != '0;
    end
  end

  // checks
  for (genvar c = 0; c < NC; c++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_valid && load_ctx == CtxIdxW'(c) |-> count_q[c] != CountW'(Depth));
    assert property (@(posedge clk) disable iff (!rst_n) !report_error[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     data_valid && data_ctx == CtxIdxW'(c) |-> count_q[c] != '0 &&
                     entry_q[c][head_q[c]+IdxW'(count_q[c]-CountW'(1))].reading);
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[c] <= count_q[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     live_q[c] == slots_of(head_q[c], count_q[c]));
    // every first beat in a FIFO belongs to a held copy whose cells went to the editor
    assert property (@(posedge clk) disable iff (!rst_n) !sof_stray[c]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid && !release_ready |=> release_valid && $stable(
      release_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   requeue_valid && !requeue_ready |=> requeue_valid && $stable(
      requeue_req
  ));

  initial begin
    assert ((1 << IdxW) == Depth);
  end

endmodule
