module tsn_mm_verify #(
    parameter int unsigned CyclesPerMs = 156250
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         preempt_enable,
    input  logic                         verify_disable,
    input  logic                   [7:0] verify_time,
    input  logic                         link_up,
    input  logic                         respond_received,
    // a verify mPacket has been handed to the packer
    input  logic                         verify_sent,
    output logic                         send_verify,
    output tsn_pkg::verify_state_e       state,
    output logic                         mismatch
);

  localparam int unsigned MaxVerifies = 3;
  localparam int unsigned TickW = $clog2(CyclesPerMs);
  localparam int unsigned MsW = 8;

  typedef struct packed {
    tsn_pkg::verify_state_e state;
    logic [1:0] sent;
    logic request;
    logic [MsW-1:0] ms;
    logic [TickW-1:0] tick;
  } verify_t;

  localparam verify_t ResetValue = '{state: tsn_pkg::MmVerifyInitial, default: '0};

  verify_t cur;
  verify_t next;
  logic [2:0] copy_mismatch;

  logic running;
  logic tick_wrap;
  logic expired;

  // verify timer, held while the verify waits for a frame boundary
  assign running   = cur.state == tsn_pkg::MmVerifyVerifying && !cur.request;
  assign tick_wrap = cur.tick == TickW'(CyclesPerMs - 1);
  assign expired   = running && tick_wrap && ({1'b0, cur.ms} + 1'b1 >= {1'b0, verify_time});

  always_comb begin
    next = cur;

    if (running) begin
      next.tick = tick_wrap ? '0 : cur.tick + 1'b1;
      if (tick_wrap) begin
        next.ms = cur.ms + 1'b1;
      end
    end

    if (verify_disable) begin
      next = '0;
      next.state = tsn_pkg::MmVerifyDisabled;
    end else if (!link_up || !preempt_enable) begin
      next = '0;
      next.state = tsn_pkg::MmVerifyInitial;
    end else begin
      unique case (cur.state)
        tsn_pkg::MmVerifyDisabled: begin
          next = '0;
          next.state = tsn_pkg::MmVerifyInitial;
        end
        tsn_pkg::MmVerifyInitial: begin
          next = '0;
          next.state = tsn_pkg::MmVerifyVerifying;
          next.sent = 2'd1;
          next.request = 1'b1;
        end
        tsn_pkg::MmVerifyVerifying: begin
          if (respond_received) begin
            next = '0;
            next.state = tsn_pkg::MmVerifySucceeded;
          end else if (verify_sent) begin
            next.request = 1'b0;
            next.tick = '0;
            next.ms = '0;
          end else if (expired && cur.sent == 2'(MaxVerifies)) begin
            next = '0;
            next.state = tsn_pkg::MmVerifyFailed;
          end else if (expired) begin
            next.request = 1'b1;
            next.sent = cur.sent + 1'b1;
            next.tick = '0;
            next.ms = '0;
          end
        end
        tsn_pkg::MmVerifySucceeded, tsn_pkg::MmVerifyFailed: begin
          next = '0;
          next.state = cur.state;
        end
        default: begin
          next = '0;
          next.state = tsn_pkg::MmVerifyInitial;
        end
      endcase
    end
  end

  // three voted copies, each reloaded from the vote
  tsn_csr_tmr #(
      .Width($bits(verify_t)),
      .ResetValue(ResetValue)
  ) u_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .state_d (next),
      .state_q (cur),
      .mismatch(copy_mismatch)
  );

  assign send_verify = cur.request;
  assign state = cur.state;
  assign mismatch = |copy_mismatch;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) verify_sent |-> cur.request);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cur.state == tsn_pkg::MmVerifyVerifying |-> cur.sent != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cur.request |-> cur.state == tsn_pkg::MmVerifyVerifying);

endmodule
