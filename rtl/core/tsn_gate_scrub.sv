module tsn_gate_scrub
  import tsn_gate_pkg::*;
#(
    parameter int unsigned NumPortLists = 13,
    localparam int unsigned NumLists = NumPortLists + NumStreamGates,
    localparam int unsigned ListW = $clog2(NumLists),
    localparam int unsigned AddrW = $clog2(PortEntries) + 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  tsn_pkg::scrub_req_t scrub_req,
    output tsn_pkg::scrub_rsp_t scrub_rsp,

    // ram ports of the lists
    input logic                       init_busy,
    input logic        [NumLists-1:0] list_read,
    input logic                       write_valid,
    input logic        [   ListW-1:0] write_list,
    input logic        [   AddrW-1:0] write_addr,
    input gate_entry_t [NumLists-1:0] rd_data,
    input logic        [NumLists-1:0] rd_single,
    input logic        [NumLists-1:0] rd_double,

    output logic                    read_valid,
    output logic        [ListW-1:0] read_list,
    output logic        [AddrW-1:0] read_addr,
    output logic                    fix_valid,
    output logic        [ListW-1:0] fix_list,
    output logic        [AddrW-1:0] fix_addr,
    output gate_entry_t             fix_data
);

  localparam int unsigned PortAddrW = $clog2(PortEntries) + 1;
  localparam int unsigned StreamAddrW = $clog2(StreamEntries) + 1;
  localparam logic [3:0] TablePort = 4'd0;
  localparam logic [3:0] TableStream = 4'd1;

  // request decode
  // Port lists are indexed list × 512 + bank × 256 + entry, and stream-gate lists
  // gate × 64 + bank × 32 + entry, both banks of every list in physical order.
  logic [ListW-1:0] req_list;
  logic [AddrW-1:0] req_addr;
  logic req_ok;

  always_comb begin
    req_list = '0;
    req_addr = '0;
    req_ok   = 1'b0;
    if (scrub_req.table_sel == TablePort) begin
      req_list = ListW'(scrub_req.index >> PortAddrW);
      req_addr = AddrW'(scrub_req.index[PortAddrW-1:0]);
      req_ok   = 32'(scrub_req.index >> PortAddrW) < NumPortLists;
    end else if (scrub_req.table_sel == TableStream) begin
      req_list = ListW'(NumPortLists + 32'(scrub_req.index >> StreamAddrW));
      req_addr = AddrW'(scrub_req.index[StreamAddrW-1:0]);
      req_ok   = 32'(scrub_req.index >> StreamAddrW) < NumStreamGates;
    end
  end

  // the list engine keeps its read slots, an unknown index is answered without a read
  logic [1:0] stage_q;
  logic [1:0] read_q;
  logic issue;

  assign scrub_rsp.ready = !init_busy && stage_q == '0 && !(req_ok && list_read[req_list]);
  assign issue = scrub_req.valid && scrub_rsp.ready;
  assign read_valid = issue && req_ok;
  assign read_list = req_list;
  assign read_addr = req_addr;

  // writes to the entry between the read and the write-back cancel it
  logic [ListW-1:0] list_q;
  logic [AddrW-1:0] addr_q;
  logic written_q;
  logic write_hit;
  logic port_busy;
  logic needs_fix;

  assign write_hit = write_valid && write_list == list_q && write_addr == addr_q;
  assign port_busy = init_busy || (write_valid && write_list == list_q);
  assign needs_fix = read_q[1] && rd_single[list_q] && !rd_double[list_q];

  assign fix_valid = needs_fix && !port_busy && !written_q;
  assign fix_list  = list_q;
  assign fix_addr  = addr_q;
  assign fix_data  = rd_data[list_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      read_q <= '0;
      list_q <= '0;
      addr_q <= '0;
      written_q <= 1'b0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      stage_q <= {stage_q[0], issue};
      read_q <= {read_q[0], read_valid};
      scrub_rsp.done <= stage_q[1];
      scrub_rsp.cancelled <= read_q[1] && (written_q || write_hit || (needs_fix && port_busy));
      if (issue) begin
        list_q <= req_list;
        addr_q <= req_addr;
        written_q <= write_valid && write_list == req_list && write_addr == req_addr;
      end else begin
        written_q <= written_q || write_hit;
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !list_read[read_list]);
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid |-> !write_valid || write_list != fix_list);
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ##3 scrub_rsp.done);

endmodule
