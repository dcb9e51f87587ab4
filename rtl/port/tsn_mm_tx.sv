module tsn_mm_tx (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // express [0] and preemptable [1] frames from the transmit MAC
    input  logic [                  1:0]                        in_valid,
    output logic [                  1:0]                        in_ready,
    input  logic [                  1:0][tsn_pkg::WordBits-1:0] in_data,
    input  logic [                  1:0][                  2:0] in_last,
    input  logic [                  1:0]                        in_sof,
    input  logic [                  1:0]                        in_eof,
    input  logic [                  1:0]                        in_err,
    // to the encoder, the first word of a frame is its preamble and SFD
    output logic                                                out_valid,
    input  logic                                                out_ready,
    output logic [tsn_pkg::WordBits-1:0]                        out_data,
    output logic [                  2:0]                        out_last,
    output logic                                                out_sof,
    output logic                                                out_eof,
    output logic                                                out_err,
    output logic                                                out_preempt
);

  localparam logic [tsn_pkg::WordBits-1:0] PreambleWord = 64'hD555_5555_5555_5555;

  // output register, and one word held behind it while the preamble goes out
  logic load;
  logic active_q;
  logic sel_q;
  logic hold_valid_q;
  logic [tsn_pkg::WordBits-1:0] hold_data_q;
  logic [2:0] hold_last_q;
  logic hold_eof_q;
  logic hold_err_q;

  logic choose;
  logic choice;
  logic take;
  logic take_sel;

  assign load = !out_valid || out_ready;
  assign choose = load && !active_q && !hold_valid_q && |in_valid;
  assign choice = !in_valid[0];
  assign take_sel = choose ? choice : sel_q;
  assign take = choose || (load && active_q && in_valid[sel_q]);

  always_comb begin
    in_ready = '0;
    in_ready[take_sel] = take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      sel_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_last_q <= '0;
      hold_eof_q <= 1'b0;
      hold_err_q <= 1'b0;
      out_valid <= 1'b0;
      out_last <= '0;
      out_sof <= 1'b0;
      out_eof <= 1'b0;
      out_err <= 1'b0;
      out_preempt <= 1'b0;
    end else if (load) begin
      if (choose) begin
        sel_q <= choice;
        out_valid <= 1'b1;
        out_last <= 3'd7;
        out_sof <= 1'b1;
        out_eof <= 1'b0;
        out_err <= 1'b0;
        out_preempt <= choice;
      end else begin
        out_valid <= hold_valid_q;
        out_last  <= hold_last_q;
        out_sof   <= 1'b0;
        out_eof   <= hold_eof_q;
        out_err   <= hold_err_q;
      end
      if (take) begin
        active_q <= !in_eof[take_sel];
        hold_valid_q <= 1'b1;
        hold_last_q <= in_last[take_sel];
        hold_eof_q <= in_eof[take_sel];
        hold_err_q <= in_err[take_sel];
      end else begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data <= choose ? PreambleWord : hold_data_q;
    end
    if (take) begin
      hold_data_q <= in_data[take_sel];
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) choose |-> in_sof[choice]);
  assert property (@(posedge clk) disable iff (!rst_n) load && active_q |-> in_valid[sel_q]);
  assert property (@(posedge clk) disable iff (!rst_n) take && !choose |-> !in_sof[sel_q]);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
