module tsn_gate_left
  import tsn_gate_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  gtime_t                          now,
    // verilator lint_off UNUSEDSIGNAL
    // hold, ipv and the list flags go to the outputs elsewhere
    input  list_view_t                      view,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [7:0]                never_close,
    input  logic       [7:0]                never_open,
    output logic       [7:0][GateLeftW-1:0] gate_left,
    output logic       [7:0][GateLeftW-1:0] gate_until_open
);

  // the result is four cycles old when it is used, so it is made that much shorter
  localparam logic [GateLeftW-1:0] MarginNs = 16;

  gtime_t now_q;
  logic [7:0] open_q;
  logic [7:0] next_open_q;
  logic next_valid_q;
  logic next_known_q;
  gtime_t next_time_q;
  logic [7:0] later_q;
  gtime_t [7:0] later_time_q;

  gtime_t second;
  logic second_valid;
  gtime_t second_q;
  logic second_valid_q;
  gtime_t now2_q;
  logic [7:0] open2_q;
  logic [7:0] next_open2_q;
  logic next_valid2_q;
  logic next_known2_q;
  gtime_t next_time2_q;

  logic [GateLeftW-1:0] first_left_q;
  logic [GateLeftW-1:0] second_left_q;
  logic [7:0] open3_q;
  logic [7:0] next_open3_q;
  logic next_valid3_q;
  logic next_known3_q;

  function automatic logic [GateLeftW-1:0] shorten(input logic [GateLeftW-1:0] value);
    if (value == '1) begin
      return value;
    end
    return (value > MarginNs) ? value - MarginNs : '0;
  endfunction

  // candidates after the next event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      open_q       <= '0;
      next_open_q  <= '0;
      next_valid_q <= 1'b0;
      next_known_q <= 1'b0;
      next_time_q  <= '0;
      later_q      <= '0;
      later_time_q <= '0;
    end else begin
      now_q        <= now;
      open_q       <= view.open;
      next_open_q  <= view.next_open;
      next_valid_q <= view.next_valid;
      next_known_q <= view.next_known;
      next_time_q  <= view.next_time;
      later_time_q <= view.later_time;
      for (int i = 0; i < 8; i++) begin
        later_q[i] <= view.later_valid[i] && !time_ge(view.next_time, view.later_time[i]);
      end
    end
  end

  // earliest candidate
  // Every pair is compared at once and the winner is selected one-hot, because a chain of
  // compares through the running minimum takes several clock periods. Of equal times the
  // lowest candidate wins.
  logic [7:0][7:0] ahead;
  logic [7:0] earliest;

  always_comb begin
    ahead = '0;
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        ahead[i][j] = time_ge(later_time_q[j], later_time_q[i]);
        ahead[j][i] = !ahead[i][j];
      end
    end
  end

  always_comb begin
    second = '0;
    for (int i = 0; i < 8; i++) begin
      earliest[i] = later_q[i];
      for (int j = 0; j < 8; j++) begin
        if (j != i && later_q[j] && !ahead[i][j]) begin
          earliest[i] = 1'b0;
        end
      end
      if (earliest[i]) begin
        second = second | later_time_q[i];
      end
    end
    second_valid = later_q != '0;
    if (!second_valid) begin
      second = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q       <= '0;
      second_valid_q <= 1'b0;
      now2_q         <= '0;
      open2_q        <= '0;
      next_open2_q   <= '0;
      next_valid2_q  <= 1'b0;
      next_known2_q  <= 1'b0;
      next_time2_q   <= '0;
    end else begin
      second_q       <= second;
      second_valid_q <= second_valid;
      now2_q         <= now_q;
      open2_q        <= open_q;
      next_open2_q   <= next_open_q;
      next_valid2_q  <= next_valid_q;
      next_known2_q  <= next_known_q;
      next_time2_q   <= next_time_q;
    end
  end

  // distances
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_left_q  <= '0;
      second_left_q <= '0;
      open3_q       <= '0;
      next_open3_q  <= '0;
      next_valid3_q <= 1'b0;
      next_known3_q <= 1'b0;
    end else begin
      first_left_q  <= next_valid2_q ? time_left(next_time2_q, now2_q) : '1;
      second_left_q <= second_valid_q ? time_left(second_q, now2_q) : '1;
      open3_q       <= open2_q;
      next_open3_q  <= next_open2_q;
      next_valid3_q <= next_valid2_q;
      next_known3_q <= next_known2_q;
    end
  end

  // a class whose next state is not fetched yet counts as closing at the next event for the
  // time left, and as opening there for the time until open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_left       <= '0;
      gate_until_open <= '0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        if (!open3_q[c]) begin
          gate_left[c] <= '0;
        end else if (!next_valid3_q || never_close[c]) begin
          gate_left[c] <= '1;
        end else if (next_known3_q && next_open3_q[c]) begin
          gate_left[c] <= shorten(second_left_q);
        end else begin
          gate_left[c] <= shorten(first_left_q);
        end

        if (open3_q[c] || !next_valid3_q) begin
          gate_until_open[c] <= '0;
        end else if (never_open[c]) begin
          gate_until_open[c] <= '1;
        end else if (next_known3_q && !next_open3_q[c]) begin
          gate_until_open[c] <= shorten(second_left_q);
        end else begin
          gate_until_open[c] <= shorten(first_left_q);
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> next_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(earliest));
  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> $onehot(earliest));
  for (genvar i = 0; i < 8; i++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) later_q[i] |-> time_ge(
        later_time_q[i], second
    ));
  end

endmodule
