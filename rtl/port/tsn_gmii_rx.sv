module tsn_gmii_rx (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [                  7:0] gmii_rxd,
    input  logic                         gmii_rx_dv,
    input  logic                         gmii_rx_er,
    output logic                         word_valid,
    output logic [tsn_pkg::WordBits-1:0] word_data,
    output logic [                  2:0] word_last,
    output logic                         word_sof,
    output logic                         word_eof,
    output logic                         word_err,
    output logic [                  7:0] word_code,
    output logic                         sfd_valid,
    output logic [                  2:0] sfd_lane,
    output logic [                  7:0] sfd_code
);

  localparam int unsigned Lanes = tsn_pkg::WordBits / 8;
  localparam logic [7:0] Preamble = 8'h55;

  typedef enum logic [1:0] {
    StIdle,
    StPreamble,
    StData,
    StWait
  } state_e;

  // input registers
  logic [7:0] rxd_q;
  logic rx_dv_q;
  logic rx_er_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_q   <= '0;
      rx_dv_q <= 1'b0;
      rx_er_q <= 1'b0;
    end else begin
      rxd_q   <= gmii_rxd;
      rx_dv_q <= gmii_rx_dv;
      rx_er_q <= gmii_rx_er;
    end
  end

  // byte gathering
  state_e state_q;
  logic err_q;
  logic first_q;
  logic [7:0] code_q;
  logic [3:0] count_q;
  logic [Lanes-1:0][7:0] gather_q;

  logic delimiter;
  logic data_byte;
  logic word_full;
  logic frame_end;

  assign delimiter = state_q == StPreamble && rx_dv_q && rxd_q != Preamble;
  assign data_byte = state_q == StData && rx_dv_q;
  assign word_full = count_q == 4'(Lanes);
  assign frame_end = state_q == StData && !rx_dv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      err_q   <= 1'b0;
      first_q <= 1'b0;
      code_q  <= '0;
      count_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (rx_dv_q) begin
            state_q <= rxd_q == Preamble ? StPreamble : StWait;
            err_q   <= rx_er_q;
          end
        end
        StPreamble: begin
          if (!rx_dv_q) begin
            state_q <= StIdle;
          end else if (delimiter) begin
            state_q <= StData;
            code_q  <= rxd_q;
            first_q <= 1'b1;
            count_q <= '0;
          end
          err_q <= err_q || (rx_dv_q && rx_er_q);
        end
        StData: begin
          if (!rx_dv_q) begin
            state_q <= StIdle;
          end else begin
            count_q <= word_full ? 4'd1 : count_q + 4'd1;
            if (word_full) begin
              first_q <= 1'b0;
            end
          end
          err_q <= err_q || (rx_dv_q && rx_er_q);
        end
        StWait: begin
          if (!rx_dv_q) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (data_byte) begin
      if (word_full) begin
        gather_q[0] <= rxd_q;
      end else begin
        gather_q[count_q[2:0]] <= rxd_q;
      end
    end
  end

  // output word
  logic emit;

  assign emit = (data_byte && word_full) || (frame_end && count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_last  <= '0;
      word_sof   <= 1'b0;
      word_eof   <= 1'b0;
      word_err   <= 1'b0;
      word_code  <= '0;
    end else begin
      word_valid <= emit;
      word_last  <= 3'(count_q - 4'd1);
      word_sof   <= first_q;
      word_eof   <= frame_end;
      word_err   <= err_q || (rx_dv_q && rx_er_q);
      word_code  <= code_q;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      word_data <= gather_q;
    end
  end

  // sfd event in the cycle after the delimiter byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_valid <= 1'b0;
      sfd_code  <= '0;
    end else begin
      sfd_valid <= delimiter && !err_q && !rx_er_q;
      sfd_code  <= rxd_q;
    end
  end

  assign sfd_lane = '0;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StData |-> count_q <= 4'(Lanes));
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_eof |=> !word_valid);

endmodule
