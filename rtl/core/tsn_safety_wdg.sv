module tsn_safety_wdg #(
    parameter  int unsigned TimeW  = 32,
    localparam int unsigned CountW = 16
) (
    input  logic              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic              service,
    input  logic              cfg_write,
    input  logic              cfg_enable,
    input  logic [ TimeW-1:0] cfg_open,
    input  logic [ TimeW-1:0] cfg_close,
    input  logic              leave,
    input  logic              enter,
    input  logic              inject,
    output logic              armed,
    output logic              fail_safe,
    output logic [ TimeW-1:0] open_time,
    output logic [ TimeW-1:0] close_time,
    output logic [CountW-1:0] expiries,
    output logic              early,
    output logic              late,
    output logic              mismatch
);

  typedef struct packed {
    logic armed;
    logic fail_safe;
    logic [TimeW-1:0] count;
    logic [TimeW-1:0] open_time;
    logic [TimeW-1:0] close_time;
    logic [CountW-1:0] expiries;
  } state_t;

  localparam int unsigned StateW = $bits(state_t);

  state_t [2:0] replica_q;
  state_t voted;
  state_t next;
  logic service_early;
  logic service_late;

  // majority vote
  always_comb begin
    voted = (replica_q[0] & replica_q[1]) | (replica_q[0] & replica_q[2]) |
        (replica_q[1] & replica_q[2]);
  end

  assign mismatch = replica_q[0] != replica_q[1] || replica_q[1] != replica_q[2];

  // window check on the voted state
  assign service_early = voted.armed && service && voted.count < voted.open_time;
  assign service_late = voted.armed && !service && voted.count >= voted.close_time;

  always_comb begin
    next = voted;
    if (voted.armed) begin
      if (service && !service_early) begin
        next.count = '0;
      end else begin
        next.count = voted.count + 1'b1;
      end
    end
    if (service_early || service_late) begin
      next.armed = 1'b0;
      next.fail_safe = 1'b1;
      next.count = '0;
      if (voted.expiries != '1) begin
        next.expiries = voted.expiries + 1'b1;
      end
    end
    if (enter) begin
      next.fail_safe = 1'b1;
    end
    if (leave) begin
      next.fail_safe = 1'b0;
    end
    if (cfg_write) begin
      next.armed = cfg_enable;
      next.count = '0;
      next.open_time = cfg_open;
      next.close_time = cfg_close;
    end
  end

  // Injection flips the fail-safe bit of one copy only, which the vote masks and the mismatch
  // reports as a corrected error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica_q <= '0;
    end else begin
      replica_q[0] <= inject ? next ^ StateW'({1'b0, 1'b1, {(StateW - 2) {1'b0}}}) : next;
      replica_q[1] <= next;
      replica_q[2] <= next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early <= 1'b0;
      late  <= 1'b0;
    end else begin
      early <= service_early;
      late  <= service_late;
    end
  end

  assign armed = voted.armed;
  assign fail_safe = voted.fail_safe;
  assign open_time = voted.open_time;
  assign close_time = voted.close_time;
  assign expiries = voted.expiries;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) (service_early || service_late) &&
                   !cfg_write && !leave |=> fail_safe && !armed);
  assert property (@(posedge clk) disable iff (!rst_n) !inject |=> !mismatch);
  assert property (@(posedge clk) disable iff (!rst_n) !(service_early && service_late));

endmodule
