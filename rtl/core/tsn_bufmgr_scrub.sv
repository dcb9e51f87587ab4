module tsn_bufmgr_scrub #(
    parameter int unsigned AddrW   = 13,
    parameter int unsigned Width   = 13,
    parameter int unsigned Latency = 2
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    // request from the scrub port of the buffer manager
    input  logic             req_valid,
    output logic             req_ready,
    input  logic [AddrW-1:0] req_addr,
    output logic             done,
    output logic             cancel,
    // read port, taken only in a cycle the owner leaves free
    input  logic             read_free,
    output logic             re,
    output logic [AddrW-1:0] raddr,
    input  logic [Width-1:0] rdata,
    input  logic             rdata_double,
    // write port and the owner's own writes to the word in progress
    output logic [AddrW-1:0] addr,
    input  logic             written,
    input  logic             write_free,
    output logic             we,
    output logic [AddrW-1:0] waddr,
    output logic [Width-1:0] wdata
);

  localparam int unsigned StageW = $clog2(Latency + 1);

  logic busy_q;
  logic [StageW-1:0] stage_q;
  logic [AddrW-1:0] addr_q;
  logic written_q;
  logic held_q;
  logic [Width-1:0] data_q;
  logic double_q;

  logic take;
  logic arrive;
  logic decide;
  logic hit;
  logic word_double;

  assign req_ready = !busy_q && read_free;
  assign take = req_valid && req_ready;
  assign re = take;
  assign raddr = req_addr;
  assign addr = busy_q ? addr_q : req_addr;

  // the read data is there Latency cycles after the read and is held while the port is busy
  assign arrive = busy_q && !held_q && stage_q == StageW'(Latency);
  assign decide = arrive || held_q;
  assign word_double = held_q ? double_q : rdata_double;
  assign hit = written_q || written;

  // A word the owner wrote after the scrub read keeps the newer value. A word with an
  // uncorrectable error is left as it is, so the next read reports it again.
  assign done = decide && (hit || word_double || write_free);
  assign cancel = decide && hit;
  assign we = decide && !hit && !word_double && write_free;
  assign waddr = addr_q;
  assign wdata = held_q ? data_q : rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      stage_q <= '0;
      written_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
        stage_q <= StageW'(1);
        written_q <= written;
      end else if (done) begin
        busy_q <= 1'b0;
        held_q <= 1'b0;
      end else if (busy_q) begin
        written_q <= hit;
        if (!held_q && stage_q != StageW'(Latency)) begin
          stage_q <= stage_q + 1'b1;
        end
        if (arrive) begin
          held_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      addr_q <= req_addr;
    end
    if (arrive) begin
      data_q   <= rdata;
      double_q <= rdata_double;
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) we |-> write_free);
  assert property (@(posedge clk) disable iff (!rst_n) re |-> read_free);
  assert property (@(posedge clk) disable iff (!rst_n) take |=> busy_q);

endmodule
