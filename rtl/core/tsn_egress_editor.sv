module tsn_egress_editor #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                       rd_rsp_valid,
    input  tsn_pkg::cell_rd_rsp_t      rd_rsp,
    input  logic                       edit_valid,
    input  tsn_egress_pkg::edit_desc_t edit_desc,
    output logic                       edit_credit,
    output logic                       edit_fin_valid,
    output tsn_egress_pkg::edit_fin_t  edit_fin,

    output logic                                      tx_valid,
    output logic              [tsn_pkg::ContextW-1:0] tx_context,
    output tsn_pkg::tx_beat_t                         tx_beat,

    output tsn_pkg::fault_t fault,

    input  tsn_pkg::scrub_req_t scrub_req,
    output tsn_pkg::scrub_rsp_t scrub_rsp
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  `include "tsn_crc32_residue.svh"

  localparam int unsigned NC = num_sources(Cfg);
  localparam int unsigned CtxW = $clog2(NC);
  localparam int unsigned ResBytes = BeatBytes - 1;
  localparam int unsigned ResW = 8 * ResBytes;
  localparam int unsigned HeadW = 8 * HeadBytes;
  localparam int unsigned PosW = FrameLenW + 1;


  localparam logic [15:0] FaultCellIndex = 16'h0100;
  localparam logic [15:0] FaultFcsIndex = 16'h0200;
  localparam logic [15:0] FaultOutputIndex = 16'h0300;
  localparam logic [15:0] FaultBufferIndex = 16'h0400;

  // the first beat with its tags inserted or removed, left aligned
  // verilator lint_off UNUSEDSIGNAL
  // only the edit fields of the descriptor are read
  function automatic logic [HeadW-1:0] edit_head(input logic [BeatBits-1:0] beat,
                                                 input edit_desc_t desc);
    // verilator lint_on UNUSEDSIGNAL
    logic [HeadW-1:0] bytes;
    logic [6:0] index;
    logic [6:0] rtag_at;
    rtag_at = {2'b00, desc.rtag_offset};
    for (int unsigned j = 0; j < HeadBytes; j++) begin
      if (j < 12) begin
        bytes[8*j+:8] = beat[8*j+:8];
      end else if (desc.insert && j < 16) begin
        case (j)
          12: bytes[8*j+:8] = 8'h81;
          13: bytes[8*j+:8] = 8'h00;
          14: bytes[8*j+:8] = desc.tci[15:8];
          default: bytes[8*j+:8] = desc.tci[7:0];
        endcase
      end else if (desc.rtag_insert && 7'(j) >= rtag_at && 7'(j) < rtag_at + 7'd6) begin
        case (7'(j) - rtag_at)
          7'd0: bytes[8*j+:8] = 8'hF1;
          7'd1: bytes[8*j+:8] = 8'hC1;
          7'd4: bytes[8*j+:8] = desc.seq[15:8];
          7'd5: bytes[8*j+:8] = desc.seq[7:0];
          default: bytes[8*j+:8] = 8'h00;
        endcase
      end else begin
        index = 7'(j) - (desc.insert ? 7'd4 : 7'd0) + (desc.vlan_strip ? 7'd4 : 7'd0);
        if (desc.rtag_insert && 7'(j) >= rtag_at) begin
          index = index - 7'd6;
        end
        if (desc.rtag_strip && index >= {2'b00, desc.rtag_offset}) begin
          index = index + 7'd6;
        end
        bytes[8*j+:8] = (index < 7'(BeatBytes)) ? beat[8*index[4:0]+:8] : 8'h00;
      end
    end
    return bytes;
  endfunction


  // per pass control after the shifter
  typedef struct packed {
    pass_t pass;
    logic emit;
    logic err_beat;
    logic final_beat;
    logic sof;
    logic [BeatCountW-1:0] out_beat;
    logic [BeatCountW-1:0] refund;
    logic sof_written;
    logic kill_drop;
  } ctl_t;

  // stage a: buffered passes
  logic a_valid;
  pass_t a_pass;
  logic [BeatBits-1:0] a_data;
  logic a_single;
  logic scrub_double;

  tsn_egress_edit_in u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp      (rd_rsp),
      .edit_valid  (edit_valid),
      .edit_desc   (edit_desc),
      .edit_credit (edit_credit),
      .pass_valid  (a_valid),
      .pass        (a_pass),
      .pass_data   (a_data),
      .single_err  (a_single),
      .scrub_req   (scrub_req),
      .scrub_rsp   (scrub_rsp),
      .scrub_double(scrub_double)
  );

  // stage b: residue fetch, bypassed from the pass in the shifter
  logic [NC-1:0][ResW-1:0] res_tbl_q;
  logic [NC-1:0][BeatCountW-1:0] emitted_tbl_q;
  logic [NC-1:0][BeatCountW-1:0] resv_tbl_q;
  logic [NC-1:0] killed_tbl_q;

  logic b_valid_q;
  pass_t b_pass_q;
  logic [BeatBits-1:0] b_data_q;
  logic [ResW-1:0] b_res_q;
  logic [ResW-1:0] res_new;
  logic res_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_pass_q  <= '0;
    end else begin
      b_valid_q <= a_valid;
      b_pass_q  <= a_pass;
    end
  end

  always_ff @(posedge clk) begin
    b_data_q <= a_data;
    if (res_write && (b_pass_q.context_id == a_pass.context_id)) begin
      b_res_q <= res_new;
    end else begin
      b_res_q <= res_tbl_q[a_pass.context_id];
    end
  end

  // shifter: every beat after the first moves by the fixed residue of the frame
  logic [HeadW-1:0] head_shift;
  logic [HeadW-1:0] head_crc;
  logic [4:0] residue;
  logic [BeatBits-1:0] carry_mask;
  logic [BeatBits-1:0] shifted;
  logic [BeatBits-1:0] shift_out;
  logic head_full;
  logic normal_emit;
  ctl_t b_ctl;
  logic [BeatCountW-1:0] emitted_next;
  logic [BeatCountW-1:0] resv_next;
  logic killed_next;
  logic kill_event;

  assign head_shift = edit_head(b_data_q, b_pass_q.desc);
  assign residue = b_pass_q.desc.head_bytes[4:0];
  assign head_full = (b_pass_q.desc.head_bytes >= 6'(BeatBytes));
  assign carry_mask = (BeatBits'(1) << {residue, 3'b000}) - BeatBits'(1);
  assign shifted = (b_data_q << {residue, 3'b000}) | ({8'h00, b_res_q} & carry_mask);

  // the new fcs sees the edited first beat through its own copy of the edit, right aligned
  assign head_crc = edit_head(
      b_data_q, b_pass_q.desc
  ) << {6'(HeadBytes) - b_pass_q.desc.head_bytes, 3'b000};

  always_comb begin
    logic [BeatCountW-1:0] emitted;
    logic [BeatCountW-1:0] resv;
    logic killed;
    logic open;
    logic kill_now;

    emitted = b_pass_q.first ? '0 : emitted_tbl_q[b_pass_q.context_id];
    resv = b_pass_q.first ? '0 : resv_tbl_q[b_pass_q.context_id];
    killed = b_pass_q.first ? 1'b0 : killed_tbl_q[b_pass_q.context_id[CtxW-1:0]];
    open = (emitted != '0) && !killed;
    kill_now = (b_pass_q.kind == PassData) && b_pass_q.bad && !killed;

    res_new = '0;
    res_write = b_valid_q && (b_pass_q.kind == PassData);
    shift_out = '0;
    normal_emit = 1'b0;
    case (b_pass_q.kind)
      PassData: begin
        if (b_pass_q.first) begin
          normal_emit = head_full;
          shift_out = head_shift[BeatBits-1:0];
          res_new = head_full ? ResW'(head_shift[HeadW-1:BeatBits]) : head_shift[ResW-1:0];
        end else begin
          normal_emit = 1'b1;
          shift_out = shifted;
          res_new = ResW'(b_data_q >> {6'(BeatBytes) - {1'b0, residue}, 3'b000});
        end
      end
      PassFlush: begin
        normal_emit = 1'b1;
        shift_out   = {8'h00, b_res_q};
      end
      default: begin
        normal_emit = 1'b0;
      end
    endcase

    // a close record leaves as a flush marker, a lone beat with start, end and error set
    b_ctl = '0;
    b_ctl.pass = b_pass_q;
    if (b_pass_q.kind == PassClose) begin
      b_ctl.emit = 1'b1;
      b_ctl.err_beat = 1'b1;
    end else if (killed) begin
      b_ctl.emit = 1'b0;
    end else if (kill_now) begin
      b_ctl.emit = open;
      b_ctl.err_beat = open;
    end else begin
      b_ctl.emit = normal_emit;
    end
    b_ctl.out_beat = emitted;
    b_ctl.final_beat = b_ctl.err_beat ||
        (b_ctl.emit && (emitted + 1'b1 == b_pass_q.desc.out_beats));
    b_ctl.sof = (b_pass_q.kind == PassClose) || (b_ctl.emit && !b_ctl.err_beat && (emitted == '0));
    emitted = emitted + BeatCountW'(b_ctl.emit);
    if (b_pass_q.cell_start) begin
      resv = resv + BeatCountW'(b_pass_q.desc.resv);
    end
    b_ctl.refund = resv - emitted;
    b_ctl.sof_written = (emitted != '0);
    b_ctl.kill_drop = killed || kill_now;
    killed = killed || kill_now;

    emitted_next = emitted;
    resv_next = resv;
    killed_next = killed;
    kill_event = b_valid_q && kill_now;
  end

  // counts restart at every frame end, so a close record for an idle context refunds nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tbl_q <= '0;
      emitted_tbl_q <= '0;
      resv_tbl_q <= '0;
      killed_tbl_q <= '0;
    end else if (b_valid_q) begin
      if (res_write) begin
        res_tbl_q[b_pass_q.context_id] <= res_new;
      end
      emitted_tbl_q[b_pass_q.context_id] <= b_pass_q.fin ? '0 : emitted_next;
      resv_tbl_q[b_pass_q.context_id] <= b_pass_q.fin ? '0 : resv_next;
      killed_tbl_q[b_pass_q.context_id[CtxW-1:0]] <= b_pass_q.fin ? 1'b0 : killed_next;
    end
  end

  // stage c: shift register output and the crc inputs
  logic c_valid_q;
  ctl_t c_ctl_q;
  logic [BeatBits-1:0] shift_q;
  logic [BeatBits-1:0] c_raw_q;
  logic [HeadW-1:0] c_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_ctl_q   <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      c_ctl_q   <= b_ctl;
    end
  end

  // leading zero bytes leave a zero crc unchanged, so the short data terms become full beats
  logic [BeatBits-1:0] c_last_q;
  logic [BeatBits-1:0] c_end_q;

  always_ff @(posedge clk) begin
    shift_q  <= shift_out;
    c_raw_q  <= b_data_q;
    c_head_q <= head_crc;
    c_last_q <= b_data_q << {6'(BeatBytes) - b_pass_q.desc.last_count, 3'b000};
    c_end_q  <= b_data_q << {6'(BeatBytes) - b_pass_q.desc.data_end_count, 3'b000};
  end

  // original fcs check and the new fcs, five stages like the beat below
  logic crc_valid;
  logic h_bad_q;
  logic [31:0] h_fcs_q;

  tsn_egress_edit_crc #(
      .NumContexts(NC)
  ) u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (c_valid_q),
      .in_pass     (c_ctl_q.pass),
      .raw         (c_raw_q),
      .head        (c_head_q),
      .last_aligned(c_last_q),
      .end_aligned (c_end_q),
      .out_valid   (crc_valid),
      .bad         (h_bad_q),
      .fcs         (h_fcs_q)
  );

  // output beat and control, delayed to meet the crc results
  localparam int unsigned Delay = 4;
  logic [Delay-1:0] delay_valid_q;
  ctl_t [Delay-1:0] delay_ctl_q;
  logic [Delay-1:0][BeatBits-1:0] delay_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_ctl_q   <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[Delay-2:0], c_valid_q};
      delay_ctl_q   <= {delay_ctl_q[Delay-2:0], c_ctl_q};
    end
  end

  always_ff @(posedge clk) begin
    delay_out_q <= {delay_out_q[Delay-2:0], shift_q};
  end

  // byte positions of this output beat
  logic h_valid_q;
  // the output beat index is used up here
  // verilator lint_off UNUSEDSIGNAL
  ctl_t h_ctl_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [BeatBits-1:0] h_out_q;
  logic [PosW-1:0] h_pad_rel_q;
  logic [PosW-1:0] h_fcs_rel_q;
  ctl_t g_ctl;
  logic [PosW-1:0] base;

  assign g_ctl = delay_ctl_q[Delay-1];
  assign base  = PosW'({g_ctl.out_beat, 5'b00000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_ctl_q <= '0;
      h_pad_rel_q <= '0;
      h_fcs_rel_q <= '0;
    end else begin
      h_valid_q <= delay_valid_q[Delay-1];
      h_ctl_q <= g_ctl;
      h_pad_rel_q <= {1'b0, g_ctl.pass.desc.pad_pos} - base;
      h_fcs_rel_q <= {1'b0, g_ctl.pass.desc.fcs_pos} - base;
    end
  end

  always_ff @(posedge clk) begin
    h_out_q <= delay_out_q[Delay-1];
  end

  // stage h: padding and the new fcs over the old one, error mark on the last beat
  logic [NC-1:0][31:0] fcs_tbl_q;
  logic [NC-1:0] bad_tbl_q;
  logic [31:0] fcs_value;
  logic bad_value;
  logic [BeatBits-1:0] merged;

  assign fcs_value = h_ctl_q.pass.data_end ? h_fcs_q : fcs_tbl_q[h_ctl_q.pass.context_id];
  assign bad_value = h_ctl_q.pass.last_in ? h_bad_q : bad_tbl_q[h_ctl_q.pass.context_id[CtxW-1:0]];

  always_comb begin
    logic [PosW-1:0] from_fcs;
    merged   = h_out_q;
    from_fcs = '0;
    if (h_ctl_q.pass.desc.edited) begin
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        from_fcs = PosW'(j) - h_fcs_rel_q;
        if (h_fcs_rel_q[PosW-1] || PosW'(j) >= h_fcs_rel_q) begin
          merged[8*j+:8] = (from_fcs < PosW'(4)) ? fcs_value[8*from_fcs[1:0]+:8] : 8'h00;
        end else if (h_pad_rel_q[PosW-1] || PosW'(j) >= h_pad_rel_q) begin
          merged[8*j+:8] = 8'h00;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcs_tbl_q <= '0;
      bad_tbl_q <= '0;
    end else if (h_valid_q && h_ctl_q.pass.kind == PassData) begin
      if (h_ctl_q.pass.data_end) begin
        fcs_tbl_q[h_ctl_q.pass.context_id] <= h_fcs_q;
      end
      if (h_ctl_q.pass.last_in) begin
        bad_tbl_q[h_ctl_q.pass.context_id[CtxW-1:0]] <= h_bad_q;
      end
    end
  end

  // output register
  logic [BeatBits-1:0] tx_data_q;
  logic [4:0] tx_last_q;
  logic tx_sof_q;
  logic tx_eof_q;
  logic tx_err_q;
  logic tx_ts_q;
  logic fcs_event;
  logic normal_fin;

  assign normal_fin = h_ctl_q.pass.kind != PassClose && !h_ctl_q.kill_drop;
  logic [ContextW-1:0] fcs_event_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_context <= '0;
      tx_last_q <= '0;
      tx_sof_q <= 1'b0;
      tx_eof_q <= 1'b0;
      tx_err_q <= 1'b0;
      tx_ts_q <= 1'b0;
      edit_fin_valid <= 1'b0;
      edit_fin <= '0;
      fcs_event <= 1'b0;
      fcs_event_ctx <= '0;
    end else begin
      tx_valid <= h_valid_q && h_ctl_q.emit;
      tx_context <= h_ctl_q.pass.context_id;
      tx_sof_q <= h_ctl_q.sof;
      tx_eof_q <= h_ctl_q.final_beat;
      tx_err_q <= h_ctl_q.err_beat || (h_ctl_q.final_beat && bad_value);
      tx_ts_q <= h_ctl_q.sof && h_ctl_q.pass.desc.ts_req;
      tx_last_q <= (h_ctl_q.final_beat && !h_ctl_q.err_beat) ?
          5'(h_ctl_q.pass.desc.fcs_pos + FrameLenW'(3)) : 5'd31;
      edit_fin_valid <= h_valid_q && h_ctl_q.pass.fin;
      edit_fin.context_id <= h_ctl_q.pass.context_id;
      edit_fin.sof_written <= h_ctl_q.sof_written;
      edit_fin.drop <= h_ctl_q.kill_drop || (normal_fin && bad_value);
      edit_fin.refund <= h_ctl_q.refund;
      fcs_event <= h_valid_q && h_ctl_q.pass.fin && normal_fin && bad_value;
      fcs_event_ctx <= h_ctl_q.pass.context_id;
    end
  end

  always_ff @(posedge clk) begin
    tx_data_q <= merged;
  end

  assign tx_beat.data = tx_data_q;
  assign tx_beat.last_byte = tx_last_q;
  assign tx_beat.sof = tx_sof_q;
  assign tx_beat.eof = tx_eof_q;
  assign tx_beat.err = tx_err_q;
  assign tx_beat.ts_req = tx_ts_q;
  assign tx_beat.tag = '0;

  // output check: the bytes that left against the fcs they carry
  logic mon_mismatch;
  logic [ContextW-1:0] mon_ctx;

  tsn_egress_edit_mon #(
      .NumContexts(NC)
  ) u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid      (tx_valid),
      .beat_context    (tx_context),
      .beat            (tx_beat),
      .mismatch        (mon_mismatch),
      .mismatch_context(mon_ctx)
  );

  // fault events, one a cycle; an event of a kind already waiting is merged into it
  localparam int unsigned NumKinds = 5;
  logic [NumKinds-1:0] fault_pend_q;
  logic [NumKinds-1:0][15:0] fault_index_q;
  logic [NumKinds-1:0] fault_new;
  logic [NumKinds-1:0][15:0] fault_new_index;
  logic [NumKinds-1:0] fault_take;

  assign fault_new = {scrub_double, a_single, mon_mismatch, fcs_event, kill_event};
  assign fault_new_index[0] = FaultCellIndex | 16'(b_pass_q.context_id);
  assign fault_new_index[1] = FaultFcsIndex | 16'(fcs_event_ctx);
  assign fault_new_index[2] = FaultOutputIndex | 16'(mon_ctx);
  assign fault_new_index[3] = FaultBufferIndex;
  assign fault_new_index[4] = FaultBufferIndex;

  always_comb begin
    fault_take = '0;
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (fault_pend_q[k]) begin
        fault_take = '0;
        fault_take[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_pend_q <= '0;
      fault_index_q <= '0;
      fault <= '0;
    end else begin
      fault <= '0;
      fault.unit <= UnitEditor;
      fault.fault_class <= FaultUncorrectable;
      for (int unsigned k = 0; k < NumKinds; k++) begin
        if (fault_take[k]) begin
          fault.valid <= 1'b1;
          fault.index <= fault_index_q[k];
          fault.fault_class <= (k == 3) ? FaultCorrected : FaultUncorrectable;
        end
        if (fault_new[k]) begin
          fault_pend_q[k] <= 1'b1;
          if (!fault_pend_q[k] || fault_take[k]) begin
            fault_index_q[k] <= fault_new_index[k];
          end
        end else if (fault_take[k]) begin
          fault_pend_q[k] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) crc_valid == h_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_beat.sof |-> !tx_beat.err || tx_beat.eof);
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && b_pass_q.kind == PassData && !b_pass_q.first |->
      b_pass_q.desc.head_bytes != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      edit_fin_valid |-> edit_fin.refund <= BeatCountW'(MaxFrameCells * CellBeats + 1));

endmodule
