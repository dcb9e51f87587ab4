module tsn_stream_id_cam #(
    parameter int unsigned Entries = 16,
    parameter int unsigned EntryW = 376,
    parameter int unsigned HandleW = 10,
    parameter logic [EntryW-1:0] MacCare = '0,
    parameter logic [EntryW-1:0] IpCare = '0,
    localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CheckW = (EntryW < 3) ? EntryW + 2 : $clog2(
        EntryW + $clog2(EntryW) + 1
    ) + 1,
    localparam int unsigned CodeW = EntryW + CheckW
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // table port
    input  logic                           wr_valid,
    input  logic [IndexW-1:0]              wr_index,
    input  logic [EntryW-1:0]              wr_data,
    input  logic [       1:0]              wr_inject,
    input  logic [IndexW-1:0]              rd_index,
    output logic [EntryW-1:0]              rd_data,
    // lookup, result one cycle later
    input  logic                           key_valid,
    input  logic [EntryW-1:0]              key_da,
    input  logic [EntryW-1:0]              key_sa,
    input  logic [EntryW-1:0]              key_ip,
    input  logic                           key_ip_valid,
    output logic [       2:0]              hit,
    output logic [       2:0][HandleW-1:0] handle,
    // background check
    output logic                           err_valid,
    output logic                           err_double,
    output logic [IndexW-1:0]              err_index,
    // every entry visited, cancelled when a found error was not written back
    output logic                           visit_valid,
    output logic [IndexW-1:0]              visit_index,
    output logic                           visit_cancel
);

  localparam logic [1:0] KindNull = 2'd0;
  localparam logic [1:0] KindSource = 2'd1;
  localparam logic [1:0] KindDest = 2'd2;
  localparam logic [1:0] KindIp = 2'd3;
  localparam int unsigned HandleLsb = 4;

  logic [CodeW-1:0] code_q[Entries];

  // lookup: each entry compares against the key of its own identification type
  logic [Entries-1:0] match_da;
  logic [Entries-1:0] match_sa;
  logic [Entries-1:0] match_ip;

  always_comb begin
    for (int unsigned n = 0; n < Entries; n++) begin
      logic [EntryW-1:0] entry;
      logic [1:0] kind;
      entry = code_q[n][EntryW-1:0];
      kind = entry[2:1];
      match_da[n] = entry[0] && (kind == KindNull || kind == KindDest) &&
          ((entry ^ key_da) & MacCare) == '0;
      match_sa[n] = entry[0] && kind == KindSource && ((entry ^ key_sa) & MacCare) == '0;
      match_ip[n] = entry[0] && kind == KindIp && key_ip_valid && ((entry ^ key_ip) & IpCare) == '0;
    end
  end

  function automatic logic [HandleW-1:0] first_handle(input logic [Entries-1:0] match,
                                                      input logic [CodeW-1:0] codes[Entries]);
    logic [HandleW-1:0] result;
    result = '0;
    for (int n = Entries - 1; n >= 0; n--) begin
      if (match[n]) begin
        result = codes[n][HandleLsb+:HandleW];
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit <= '0;
      handle <= '0;
    end else if (key_valid) begin
      hit <= {|match_ip, |match_sa, |match_da};
      handle[0] <= first_handle(match_da, code_q);
      handle[1] <= first_handle(match_sa, code_q);
      handle[2] <= first_handle(match_ip, code_q);
    end
  end

  assign rd_data = code_q[rd_index][EntryW-1:0];

  // background check: read, decode, write back one entry at a time
  logic [IndexW-1:0] check_index_q;
  logic check_valid_q;
  logic [IndexW-1:0] check_rd_index_q;
  logic [CodeW-1:0] check_code_q;
  logic check_dirty_q;
  logic [EntryW-1:0] check_data;
  logic check_single;
  logic check_double;
  logic fix_valid_q;
  logic fix_double_q;
  logic [IndexW-1:0] fix_index_q;
  logic [EntryW-1:0] fix_data_q;
  logic found_q;
  logic visit_valid_q;

  tsn_secded_dec #(
      .DataW(EntryW)
  ) u_check_dec (
      .code      (check_code_q),
      .data      (check_data),
      .single_err(check_single),
      .double_err(check_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_index_q <= '0;
      check_valid_q <= 1'b0;
      check_rd_index_q <= '0;
      check_dirty_q <= 1'b0;
      fix_valid_q <= 1'b0;
      fix_double_q <= 1'b0;
      fix_index_q <= '0;
      found_q <= 1'b0;
      visit_valid_q <= 1'b0;
    end else begin
      found_q <= check_valid_q && (check_single || check_double);
      visit_valid_q <= check_valid_q;
      check_index_q <= (32'(check_index_q) == Entries - 1) ? '0 : check_index_q + 1'b1;
      check_valid_q <= 1'b1;
      check_rd_index_q <= check_index_q;
      check_dirty_q <= wr_valid && wr_index == check_index_q;
      fix_valid_q <= check_valid_q && (check_single || check_double) && !check_dirty_q &&
          !(wr_valid && wr_index == check_rd_index_q);
      fix_double_q <= check_double;
      fix_index_q <= check_rd_index_q;
    end
  end

  always_ff @(posedge clk) begin
    check_code_q <= code_q[check_index_q];
    fix_data_q   <= check_double ? '0 : check_data;
  end

  // writes: table first, corrected data when the entry was not written meanwhile
  logic fix_write;
  logic [EntryW-1:0] enc_data;
  logic [CodeW-1:0] enc_code;

  assign fix_write = fix_valid_q && !(wr_valid && wr_index == fix_index_q);
  assign enc_data  = wr_valid ? wr_data : fix_data_q;

  tsn_secded_enc #(
      .DataW(EntryW)
  ) u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < Entries; n++) begin
        code_q[n] <= '0;
      end
    end else if (wr_valid) begin
      code_q[wr_index] <= enc_code ^ CodeW'({wr_inject[1], |wr_inject});
    end else if (fix_write) begin
      code_q[fix_index_q] <= enc_code;
    end
  end

  assign err_valid = fix_valid_q;
  assign err_double = fix_double_q;
  assign err_index = fix_index_q;
  assign visit_valid = visit_valid_q;
  assign visit_index = fix_index_q;
  assign visit_cancel = found_q && !fix_write;

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_index) < Entries);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({check_single, check_double}));

endmodule
