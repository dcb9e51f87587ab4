module tsn_host_tx #(
    parameter int unsigned Depth = 16,
    parameter int unsigned InfoDepth = 4
) (
    input  logic                                            clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                            rst_n,
    // verilator lint_on SYNCASYNCNET
    // editor beats of the host context
    input  logic                                            in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the host port makes no egress timestamp, so ts_req is not read
    input  tsn_pkg::tx_beat_t                               in_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   [                   4:0] space,
    input  logic                                            permit,
    output logic                                            started,
    // ingress port and time of every host copy, in dequeue order
    input  logic                                            info_valid,
    input  tsn_pkg::host_tx_user_t                          info,
    input  logic                                            info_unused,
    // host stream
    output logic                                            m_tvalid,
    input  logic                                            m_tready,
    output logic                   [ tsn_pkg::BeatBits-1:0] m_tdata,
    output logic                   [tsn_pkg::BeatBytes-1:0] m_tkeep,
    output logic                                            m_tlast,
    output tsn_pkg::host_tx_user_t                          m_tuser,
    // events
    output logic                                            ev_frame,
    output logic                                            ev_error,
    output logic                                            ev_stall,
    output logic                                            ev_info_lost
);

  import tsn_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned InfoAddrW = $clog2(InfoDepth);
  localparam int unsigned TokenW = 3;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [4:0] last_byte;
    logic sof;
    logic eof;
    logic err;
    host_tx_user_t user;
  } entry_t;

  // frame info waiting for its first beat
  host_tx_user_t info_mem_q[InfoDepth];
  logic [InfoAddrW:0] info_wr_q;
  logic [InfoAddrW:0] info_rd_q;
  logic info_empty;
  logic info_full;
  logic info_pop;

  logic marker;
  logic in_ready;
  logic write;
  logic write_sof;

  assign marker = in_valid && in_beat.sof && in_beat.eof && in_beat.err;
  assign write = in_valid && !marker;
  assign write_sof = write && in_beat.sof;
  assign info_empty = info_wr_q == info_rd_q;
  assign info_full = (info_wr_q[InfoAddrW] != info_rd_q[InfoAddrW]) &&
      (info_wr_q[InfoAddrW-1:0] == info_rd_q[InfoAddrW-1:0]);
  assign info_pop = (write_sof || info_unused) && !info_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_wr_q <= '0;
      info_rd_q <= '0;
    end else begin
      if (info_valid && !info_full) begin
        info_wr_q <= info_wr_q + 1'b1;
      end
      if (info_pop) begin
        info_rd_q <= info_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info_valid && !info_full) begin
      info_mem_q[info_wr_q[InfoAddrW-1:0]] <= info;
    end
  end

  // beat fifo; a flush marker empties it
  entry_t mem_q[Depth];
  logic [AddrW:0] wr_ptr_q;
  logic [AddrW:0] rd_ptr_q;
  logic [AddrW:0] count;
  logic empty;
  logic pop;
  entry_t head;
  entry_t incoming;

  assign count = wr_ptr_q - rd_ptr_q;
  assign empty = count == '0;
  assign in_ready = marker || count != (AddrW + 1)'(Depth);
  assign space = 5'(Depth) - 5'(count);
  assign head = mem_q[rd_ptr_q[AddrW-1:0]];

  always_comb begin
    incoming.data = in_beat.data;
    incoming.last_byte = in_beat.last_byte;
    incoming.sof = in_beat.sof;
    incoming.eof = in_beat.eof;
    incoming.err = in_beat.err;
    incoming.user = info_empty ? '0 : info_mem_q[info_rd_q[InfoAddrW-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (marker) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (write && in_ready) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && in_ready) begin
      mem_q[wr_ptr_q[AddrW-1:0]] <= incoming;
    end
  end

  // start tokens from the scheduler
  logic [TokenW-1:0] tokens_q;
  logic take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else if (marker) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_q + TokenW'(permit) - TokenW'(take);
    end
  end

  // output register; a frame marked bad after its first beat ends with an empty last beat
  logic out_free;
  logic in_frame_q;
  logic discard_q;
  logic terminate_q;
  logic load;
  logic load_end;
  logic load_beat;
  logic drop_frame;

  assign out_free = !m_tvalid || m_tready;

  always_comb begin
    take = 1'b0;
    pop = 1'b0;
    load = 1'b0;
    load_end = 1'b0;
    load_beat = 1'b0;
    drop_frame = 1'b0;
    if (marker) begin
      pop = 1'b0;
    end else if (terminate_q) begin
      load = out_free;
      load_end = out_free;
    end else if (!empty) begin
      if (discard_q) begin
        pop = !head.sof;
      end else if (!in_frame_q) begin
        if (!head.sof) begin
          pop = 1'b1;
        end else if (tokens_q != '0 && head.err) begin
          take = 1'b1;
          pop = 1'b1;
          drop_frame = 1'b1;
        end else if (tokens_q != '0 && out_free) begin
          take = 1'b1;
          pop = 1'b1;
          load = 1'b1;
          load_beat = 1'b1;
        end
      end else if (out_free) begin
        pop = 1'b1;
        load = 1'b1;
        load_end = head.err;
        load_beat = !head.err;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      discard_q <= 1'b0;
      terminate_q <= 1'b0;
      m_tvalid <= 1'b0;
      started <= 1'b0;
    end else begin
      started <= take;
      if (load) begin
        m_tvalid <= 1'b1;
      end else if (m_tready) begin
        m_tvalid <= 1'b0;
      end
      if (marker) begin
        in_frame_q  <= 1'b0;
        discard_q   <= 1'b0;
        terminate_q <= in_frame_q;
      end else begin
        if (load_end) begin
          terminate_q <= 1'b0;
          in_frame_q  <= 1'b0;
          discard_q   <= !terminate_q && !head.eof;
        end else if (load_beat) begin
          in_frame_q <= !head.eof;
        end
        if (drop_frame) begin
          discard_q <= !head.eof;
        end
        if (discard_q && !empty && (head.sof || head.eof)) begin
          discard_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_beat) begin
      m_tdata <= head.data;
      m_tlast <= head.eof;
      for (int i = 0; i < BeatBytes; i++) begin
        m_tkeep[i] <= !head.eof || 5'(i) <= head.last_byte;
      end
      if (!in_frame_q) begin
        m_tuser <= head.user;
      end
    end else if (load_end) begin
      m_tdata <= '0;
      m_tkeep <= '0;
      m_tlast <= 1'b1;
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame <= 1'b0;
      ev_error <= 1'b0;
      ev_stall <= 1'b0;
      ev_info_lost <= 1'b0;
    end else begin
      ev_frame <= m_tvalid && m_tready && m_tlast && m_tkeep != '0;
      ev_error <= load_end || drop_frame;
      ev_stall <= m_tvalid && !m_tready;
      ev_info_lost <= (info_valid && info_full) || (write_sof && info_empty);
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready)
  else $error("host beat written to a full fifo");
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n) count <= (AddrW + 1)'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) permit |-> tokens_q != '1);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

endmodule
