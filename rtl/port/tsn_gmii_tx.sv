module tsn_gmii_tx (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic [tsn_pkg::WordBits-1:0] in_data,
    input  logic [                  2:0] in_last,
    input  logic                         in_sof,
    input  logic                         in_eof,
    input  logic                         in_err,
    input  logic                         in_start,
    input  logic                         in_fifo,
    output logic [                  7:0] gmii_txd,
    output logic                         gmii_tx_en,
    output logic                         gmii_tx_er,
    output logic                         sfd_valid,
    output logic                         sfd_fifo,
    output logic [                  2:0] sfd_lane
);

  localparam int unsigned Lanes = tsn_pkg::WordBits / 8;
  localparam int unsigned IpgBytes = 12;
  localparam int unsigned IpgW = $clog2(IpgBytes + 1);

  // current word and byte position
  logic word_valid_q;
  logic [Lanes-1:0][7:0] word_q;
  logic [2:0] last_q;
  logic start_q;
  logic eof_q;
  logic err_q;
  logic fifo_q;
  logic [2:0] byte_q;
  logic [IpgW-1:0] ipg_q;

  logic word_done;
  logic load;

  assign word_done = word_valid_q && byte_q == last_q;
  assign in_ready = word_valid_q ? word_done && !eof_q : ipg_q <= IpgW'(1);
  assign load = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      last_q <= '0;
      start_q <= 1'b0;
      eof_q <= 1'b0;
      err_q <= 1'b0;
      fifo_q <= 1'b0;
      byte_q <= '0;
      ipg_q <= IpgW'(IpgBytes);
    end else begin
      if (load) begin
        word_valid_q <= 1'b1;
        last_q <= in_eof ? in_last : 3'(Lanes - 1);
        start_q <= in_sof && in_start;
        eof_q <= in_eof;
        err_q <= in_err;
        if (in_sof) begin
          fifo_q <= in_fifo;
        end
        byte_q <= '0;
      end else if (word_done) begin
        word_valid_q <= 1'b0;
      end else if (word_valid_q) begin
        byte_q <= byte_q + 3'd1;
      end
      if (word_done && eof_q) begin
        ipg_q <= IpgW'(IpgBytes);
      end else if (!word_valid_q && ipg_q != '0) begin
        ipg_q <= ipg_q - IpgW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      word_q <= in_data;
    end
  end

  // output byte, TX_ER on the last byte of an aborted frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gmii_txd   <= '0;
      gmii_tx_en <= 1'b0;
      gmii_tx_er <= 1'b0;
      sfd_valid  <= 1'b0;
      sfd_fifo   <= 1'b0;
    end else begin
      gmii_txd   <= word_valid_q ? word_q[byte_q] : '0;
      gmii_tx_en <= word_valid_q;
      gmii_tx_er <= word_done && eof_q && err_q;
      sfd_valid  <= word_done && start_q;
      sfd_fifo   <= fifo_q;
    end
  end

  assign sfd_lane = '0;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) word_done && !eof_q |-> in_valid);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> in_sof || word_valid_q);

endmodule
