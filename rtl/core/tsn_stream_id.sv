module tsn_stream_id #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t
) (
    input  logic                 clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                 in_valid,
    output logic                 in_ready,
    input  tsn_pkg::frame_desc_t in_desc,
    output logic                 out_valid,
    input  logic                 out_ready,
    output tsn_pkg::frame_desc_t out_desc,
    input  req_t                 tbl_req,
    output rsp_t                 tbl_rsp,
    output tsn_pkg::fault_t      fault,
    output logic                 init_done,
    input  tsn_pkg::scrub_req_t  scrub_req,
    output tsn_pkg::scrub_rsp_t  scrub_rsp
);

  import tsn_pkg::*;

  localparam int unsigned Sets = Cfg.stream_sets;
  localparam int unsigned SetW = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned Ways = 4;
  localparam int unsigned CamEntries = Cfg.stream_cam;
  localparam int unsigned CamW = (CamEntries > 1) ? $clog2(CamEntries) : 1;
  localparam int unsigned HashEntries = Sets * Ways;
  localparam int unsigned KeyW = 320;
  localparam int unsigned DescDepth = 4;

  localparam logic [1:0] KindNull = 2'd0;
  localparam logic [1:0] KindSource = 2'd1;
  localparam logic [1:0] KindDest = 2'd2;
  localparam logic [1:0] KindIp = 2'd3;

  localparam logic [1:0] ClassDest = 2'd0;
  localparam logic [1:0] ClassSource = 2'd1;
  localparam logic [1:0] ClassIp = 2'd2;

  // table entry, the low part is all a MAC lookup needs
  typedef struct packed {
    logic [15:0] dport;
    logic [15:0] sport;
    logic [7:0] proto;
    logic [5:0] dscp;
    logic [MacW-1:0] mac;
    logic [VidW-1:0] vid;
    logic [StreamW-1:0] handle;
    logic ip6;
    logic [1:0] kind;
    logic valid;
  } short_t;

  typedef struct packed {
    logic [127:0] dip;
    logic [127:0] sip;
    short_t short_part;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned ShortW = $bits(short_t);

  function automatic entry_t care_mask(input logic ip);
    entry_t mask;
    mask = '0;
    mask.short_part.vid = '1;
    if (ip) begin
      mask.short_part.ip6 = 1'b1;
      mask.short_part.dscp = '1;
      mask.short_part.proto = '1;
      mask.short_part.sport = '1;
      mask.short_part.dport = '1;
      mask.sip = '1;
      mask.dip = '1;
    end else begin
      mask.short_part.mac = '1;
    end
    return mask;
  endfunction

  localparam entry_t MacCare = care_mask(1'b0);
  localparam entry_t IpCare = care_mask(1'b1);

  // init walk
  logic walk_q;
  logic [SetW-1:0] walk_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b1;
      walk_set_q <= '0;
      init_done <= 1'b0;
    end else if (walk_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (32'(walk_set_q) == Sets - 1) begin
        walk_q <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // descriptor FIFO, results join at its head
  frame_desc_t desc_q[DescDepth];
  logic [$clog2(DescDepth)-1:0] desc_rd_q;
  logic [$clog2(DescDepth)-1:0] desc_wr_q;
  logic [$clog2(DescDepth+1)-1:0] desc_count_q;
  logic [DescDepth-1:0] res_hit_q;
  logic [DescDepth-1:0][StreamW-1:0] res_handle_q;
  logic [DescDepth-1:0] res_apply_q;
  logic [$clog2(DescDepth)-1:0] res_wr_q;
  logic [$clog2(DescDepth+1)-1:0] res_count_q;
  logic accept_q;
  logic accept;
  logic out_pop;
  logic res_push;

  assign in_ready = init_done && !accept_q && 32'(desc_count_q) < DescDepth;
  assign accept = in_valid && in_ready;
  assign out_valid = desc_count_q != '0 && res_count_q != '0;
  assign out_pop = out_valid && out_ready;

  always_comb begin
    out_desc = desc_q[desc_rd_q];
    if (res_apply_q[desc_rd_q]) begin
      out_desc.stream_valid = res_hit_q[desc_rd_q];
      out_desc.stream = res_handle_q[desc_rd_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      desc_rd_q <= '0;
      desc_wr_q <= '0;
      desc_count_q <= '0;
      res_wr_q <= '0;
      res_count_q <= '0;
    end else begin
      accept_q <= accept;
      if (accept) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (out_pop) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
      if (res_push) begin
        res_wr_q <= res_wr_q + 1'b1;
      end
      desc_count_q <= desc_count_q + accept - out_pop;
      res_count_q  <= res_count_q + res_push - out_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      desc_q[desc_wr_q] <= in_desc;
    end
  end

  // stage 1: keys
  entry_t key_da;
  entry_t key_sa;
  entry_t key_ip;
  logic [VidW-1:0] frame_vid;

  always_comb begin
    frame_vid = in_desc.parse.vlan_valid ? in_desc.parse.vid : '0;
    key_da = '0;
    key_da.short_part.vid = frame_vid;
    key_da.short_part.mac = in_desc.parse.dmac;
    key_sa = key_da;
    key_sa.short_part.mac = in_desc.parse.smac;
    key_ip = '0;
    key_ip.short_part.vid = frame_vid;
    key_ip.short_part.ip6 = in_desc.parse.ipv6;
    key_ip.short_part.dscp = in_desc.parse.dscp;
    key_ip.short_part.proto = in_desc.parse.proto;
    if (in_desc.parse.l4_valid) begin
      key_ip.short_part.sport = in_desc.parse.sport;
      key_ip.short_part.dport = in_desc.parse.dport;
    end
    key_ip.sip = in_desc.parse.sip;
    key_ip.dip = in_desc.parse.dip;
  end

  logic [6:1] sv_q;
  logic [5:1] sp_q;
  logic [6:1] apply_q;
  logic parity_q;
  entry_t k1_da_q;
  entry_t k1_sa_q;
  entry_t k1_ip_q;
  logic k1_ip_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_q <= '0;
      sp_q <= '0;
      apply_q <= '0;
      parity_q <= 1'b0;
    end else begin
      sv_q <= {sv_q[5:1], accept};
      sp_q <= {sp_q[4:1], parity_q};
      apply_q <= {apply_q[5:1], in_desc.drop == DropNone};
      if (accept) begin
        parity_q <= !parity_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      k1_da_q <= key_da;
      k1_sa_q <= key_sa;
      k1_ip_q <= key_ip;
      k1_ip_valid_q <= in_desc.parse.ipv4 || in_desc.parse.ipv6;
    end
  end

  // stage 2 hashes
  // Frames are two cycles apart and keys are needed until stage 5, so they alternate between two
  // banks by frame parity.
  logic [SetW-1:0] hash_da;
  logic [SetW-1:0] hash_sa;
  logic [SetW-1:0] hash_ip;
  logic [SetW-1:0] h_da_q;
  logic [SetW-1:0] h_sa_q;
  logic [SetW-1:0] h_ip_q;
  entry_t bank_da_q[2];
  entry_t bank_sa_q[2];
  entry_t bank_ip_q[2];
  logic [1:0] bank_ip_valid_q;

  tsn_stream_id_hash #(
      .KeyW(KeyW),
      .SetW(SetW)
  ) u_hash_da (
      .key(KeyW'({ClassDest, k1_da_q.short_part.vid, k1_da_q.short_part.mac})),
      .set(hash_da)
  );

  tsn_stream_id_hash #(
      .KeyW(KeyW),
      .SetW(SetW)
  ) u_hash_sa (
      .key(KeyW'({ClassSource, k1_sa_q.short_part.vid, k1_sa_q.short_part.mac})),
      .set(hash_sa)
  );

  tsn_stream_id_hash #(
      .KeyW(KeyW),
      .SetW(SetW)
  ) u_hash_ip (
      .key(KeyW'({
        ClassIp,
        k1_ip_q.short_part.ip6,
        k1_ip_q.short_part.vid,
        k1_ip_q.sip,
        k1_ip_q.dip,
        k1_ip_q.short_part.dscp,
        k1_ip_q.short_part.proto,
        k1_ip_q.short_part.sport,
        k1_ip_q.short_part.dport
      })),
      .set(hash_ip)
  );

  always_ff @(posedge clk) begin
    if (sv_q[1]) begin
      h_da_q <= hash_da;
      h_sa_q <= hash_sa;
      h_ip_q <= hash_ip;
      bank_da_q[sp_q[1]] <= k1_da_q;
      bank_sa_q[sp_q[1]] <= k1_sa_q;
      bank_ip_q[sp_q[1]] <= k1_ip_q;
      bank_ip_valid_q[sp_q[1]] <= k1_ip_valid_q;
    end
  end

  // table request register
  logic tbl_pending_q;
  logic tbl_write_q;
  logic [1:0] tbl_word_q;
  logic [15:0] tbl_index_q;
  logic [127:0] tbl_wdata_q;
  logic [ShortW+1:0] stage_word0_q;
  logic [127:0] stage_word1_q;
  logic tbl_sel_ok;
  logic tbl_is_hash;
  logic tbl_is_cam;
  logic tbl_hash_write;
  logic tbl_cam_write;
  logic tbl_hash_read;
  logic tbl_read_issue;
  logic tbl_read_sent_q;
  entry_t tbl_entry;
  logic [1:0] tbl_inject;
  logic [SetW-1:0] tbl_set;
  logic [1:0] tbl_way;
  logic [CamW-1:0] tbl_cam_index;

  assign tbl_sel_ok = tbl_word_q != 2'd3;
  assign tbl_is_hash = 32'(tbl_index_q) < HashEntries;
  assign tbl_is_cam = !tbl_is_hash && 32'(tbl_index_q) < HashEntries + CamEntries;
  assign tbl_set = SetW'(tbl_index_q >> 2);
  assign tbl_way = tbl_index_q[1:0];
  assign tbl_cam_index = CamW'(32'(tbl_index_q) - HashEntries);
  assign tbl_entry = {tbl_wdata_q, stage_word1_q, stage_word0_q[ShortW-1:0]};
  assign tbl_inject = stage_word0_q[ShortW+1:ShortW];
  assign tbl_hash_write = tbl_pending_q && tbl_write_q && tbl_word_q == 2'd2 && tbl_is_hash;
  assign tbl_cam_write = tbl_pending_q && tbl_write_q && tbl_word_q == 2'd2 && tbl_is_cam;
  assign tbl_hash_read = tbl_pending_q && !tbl_write_q && tbl_sel_ok && tbl_is_hash;
  assign tbl_read_issue = tbl_hash_read && !sv_q[2] && !tbl_read_sent_q;

  // hash ways
  // Three keys per frame need three reads in two cycles, so copy A holds whole entries for the
  // IP lookup and table reads and copy B holds the short part for the two MAC lookups.
  logic a_re;
  logic [SetW-1:0] a_raddr;
  logic b_re;
  logic [SetW-1:0] b_raddr;
  logic [SetW-1:0] ram_waddr;
  logic [Ways-1:0] way_we;
  entry_t ram_wdata;
  logic [1:0] ram_inject;
  logic [Ways-1:0] a_rd_valid;
  entry_t [Ways-1:0] a_rdata;
  logic [Ways-1:0] a_single;
  logic [Ways-1:0] a_double;
  logic [Ways-1:0] b_rd_valid;
  short_t [Ways-1:0] b_rdata;
  logic [Ways-1:0] b_single;
  logic [Ways-1:0] b_double;

  // scrub of one set: both copies are read in a slot free of lookups and table reads, and
  // the corrected full entries are written to both copies two cycles later
  logic scrub_issue;
  logic [SetW-1:0] scrub_set;
  logic [1:0] scrub_q;
  logic [SetW-1:0] scrub_set_q;
  logic [Ways-1:0] scrub_written_q;
  logic [Ways-1:0] scrub_hit;
  logic scrub_port_busy;
  logic [Ways-1:0] scrub_we;
  entry_t [Ways-1:0] way_wdata;

  // The overflow CAM checks and corrects one entry a cycle by itself, so a CAM request is
  // answered when that check next passes the entry. Only a check that read the entry after the
  // request was taken counts, which puts the answer 4 to 19 cycles after the take.
  logic cam_visit_valid;
  logic [CamW-1:0] cam_visit_index;
  logic cam_visit_cancel;
  logic scrub_cam_take;
  logic scrub_cam_pending_q;
  logic [CamW-1:0] scrub_cam_index_q;
  logic scrub_cam_done;
  logic [1:0] scrub_cam_age_q;

  assign scrub_set = SetW'(scrub_req.index);
  assign scrub_rsp.ready = init_done && scrub_q == '0 && !scrub_cam_pending_q && (
      (scrub_req.table_sel == 4'd0 && !sv_q[2] && !sv_q[3] && !tbl_read_issue) ||
      scrub_req.table_sel == 4'd1);
  assign scrub_issue = scrub_req.valid && scrub_rsp.ready && scrub_req.table_sel == 4'd0;
  assign scrub_cam_take = scrub_req.valid && scrub_rsp.ready && scrub_req.table_sel == 4'd1;
  assign scrub_cam_done = scrub_cam_pending_q && scrub_cam_age_q == 2'd2 && cam_visit_valid &&
      cam_visit_index == scrub_cam_index_q;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      scrub_hit[w] = tbl_hash_write && tbl_way == 2'(w) && tbl_set == scrub_set_q;
    end
  end

  assign scrub_port_busy = walk_q || tbl_hash_write;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      scrub_we[w] = scrub_q[1] && !scrub_port_busy && !scrub_written_q[w] && !scrub_hit[w] &&
          !a_double[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= '0;
      scrub_set_q <= '0;
      scrub_written_q <= '0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
      scrub_cam_pending_q <= 1'b0;
      scrub_cam_index_q <= '0;
      scrub_cam_age_q <= '0;
    end else begin
      scrub_q <= {scrub_q[0], scrub_issue};
      scrub_rsp.done <= scrub_q[1] || scrub_cam_done;
      scrub_rsp.cancelled <= (scrub_q[1] && (scrub_port_busy || (scrub_written_q | scrub_hit) != '0))
          || (scrub_cam_done && cam_visit_cancel);
      if (scrub_cam_take) begin
        scrub_cam_age_q <= '0;
      end else if (scrub_cam_age_q != 2'd2) begin
        scrub_cam_age_q <= scrub_cam_age_q + 2'd1;
      end
      if (scrub_cam_take) begin
        scrub_cam_pending_q <= 1'b1;
        scrub_cam_index_q   <= CamW'(scrub_req.index);
      end else if (scrub_cam_done) begin
        scrub_cam_pending_q <= 1'b0;
      end
      if (scrub_issue) begin
        scrub_set_q <= scrub_set;
        scrub_written_q <= '0;
        for (int unsigned w = 0; w < Ways; w++) begin
          scrub_written_q[w] <= tbl_hash_write && tbl_way == 2'(w) && tbl_set == scrub_set;
        end
      end else begin
        scrub_written_q <= scrub_written_q | scrub_hit;
      end
    end
  end

  assign a_re = sv_q[2] || tbl_read_issue || scrub_issue;
  assign a_raddr = sv_q[2] ? h_ip_q : (tbl_read_issue ? tbl_set : scrub_set);
  assign b_re = sv_q[2] || sv_q[3] || scrub_issue;
  assign b_raddr = sv_q[2] ? h_da_q : (sv_q[3] ? h_sa_q : scrub_set);
  assign ram_waddr = walk_q ? walk_set_q : (scrub_q[1] && !tbl_hash_write ? scrub_set_q : tbl_set);
  assign ram_wdata = walk_q ? '0 : tbl_entry;
  assign ram_inject = (walk_q || scrub_q[1]) ? 2'b00 : tbl_inject;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_we[w] = walk_q || (tbl_hash_write && tbl_way == 2'(w)) || scrub_we[w];
      way_wdata[w] = scrub_we[w] ? a_rdata[w] : ram_wdata;
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    tsn_ram_1r1w #(
        .Depth(Sets),
        .Width(EntryW),
        .Ecc  (1'b1)
    ) u_full (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (way_we[w]),
        .waddr     (ram_waddr),
        .wdata     (way_wdata[w]),
        .inject    (ram_inject),
        .re        (a_re),
        .raddr     (a_raddr),
        .rd_valid  (a_rd_valid[w]),
        .rdata     (a_rdata[w]),
        .err_single(a_single[w]),
        .err_double(a_double[w])
    );

    tsn_ram_1r1w #(
        .Depth(Sets),
        .Width(ShortW),
        .Ecc  (1'b1)
    ) u_short (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (way_we[w]),
        .waddr     (ram_waddr),
        .wdata     (way_wdata[w].short_part),
        .inject    (ram_inject),
        .re        (b_re),
        .raddr     (b_raddr),
        .rd_valid  (b_rd_valid[w]),
        .rdata     (b_rdata[w]),
        .err_single(b_single[w]),
        .err_double(b_double[w])
    );
  end

  // read bookkeeping for the two-cycle latency
  logic [1:0] a_lookup_q;
  logic [1:0] a_table_q;
  logic [1:0][SetW-1:0] a_set_q;
  logic [1:0][SetW-1:0] b_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_lookup_q <= '0;
      a_table_q <= '0;
      a_set_q <= '0;
      b_set_q <= '0;
    end else begin
      a_lookup_q <= {a_lookup_q[0], sv_q[2]};
      a_table_q <= {a_table_q[0], tbl_read_issue};
      a_set_q <= {a_set_q[0], a_raddr};
      b_set_q <= {b_set_q[0], b_raddr};
    end
  end

  // CAM lookup in stage 2
  logic [2:0] cam_hit;
  logic [2:0][StreamW-1:0] cam_handle;
  entry_t cam_rd_data;
  logic cam_err_valid;
  logic cam_err_double;
  logic [CamW-1:0] cam_err_index;

  tsn_stream_id_cam #(
      .Entries(CamEntries),
      .EntryW (EntryW),
      .HandleW(StreamW),
      .MacCare(MacCare),
      .IpCare (IpCare)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (tbl_cam_write),
      .wr_index    (tbl_cam_index),
      .wr_data     (tbl_entry),
      .wr_inject   (tbl_inject),
      .rd_index    (tbl_cam_index),
      .rd_data     (cam_rd_data),
      .key_valid   (sv_q[2]),
      .key_da      (bank_da_q[sp_q[2]]),
      .key_sa      (bank_sa_q[sp_q[2]]),
      .key_ip      (bank_ip_q[sp_q[2]]),
      .key_ip_valid(bank_ip_valid_q[sp_q[2]]),
      .hit         (cam_hit),
      .handle      (cam_handle),
      .err_valid   (cam_err_valid),
      .err_double  (cam_err_double),
      .err_index   (cam_err_index),
      .visit_valid (cam_visit_valid),
      .visit_index (cam_visit_index),
      .visit_cancel(cam_visit_cancel)
  );

  // way compare: IP and destination in stage 4, source in stage 5
  function automatic logic match(input entry_t entry, input entry_t key,
                                 input logic [1:0] key_class, input logic ip_valid);
    logic kind_ok;
    unique case (key_class)
      ClassDest: kind_ok = entry.short_part.kind == KindNull || entry.short_part.kind == KindDest;
      ClassSource: kind_ok = entry.short_part.kind == KindSource;
      default: kind_ok = entry.short_part.kind == KindIp && ip_valid;
    endcase
    return entry.short_part.valid && kind_ok &&
        ((entry ^ key) & ((key_class == ClassIp) ? IpCare : MacCare)) == '0;
  endfunction

  logic [Ways-1:0] ip_way_hit;
  logic [Ways-1:0] mac_way_hit;
  logic [StreamW-1:0] ip_way_handle;
  logic [StreamW-1:0] mac_way_handle;
  entry_t mac_key;

  always_comb begin
    mac_key = sv_q[4] ? bank_da_q[sp_q[4]] : bank_sa_q[sp_q[5]];
    ip_way_handle = '0;
    mac_way_handle = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      ip_way_hit[w] = !a_double[w] &&
          match(a_rdata[w], bank_ip_q[sp_q[4]], ClassIp, bank_ip_valid_q[sp_q[4]]);
      mac_way_hit[w] = !b_double[w] &&
          match({256'b0, b_rdata[w]}, mac_key, sv_q[4] ? ClassDest : ClassSource, 1'b0);
      if (ip_way_hit[w]) begin
        ip_way_handle = a_rdata[w].short_part.handle;
      end
      if (mac_way_hit[w]) begin
        mac_way_handle = b_rdata[w].handle;
      end
    end
  end

  logic ip_hit_q;
  logic [StreamW-1:0] ip_handle_q;
  logic da_hit_q;
  logic [StreamW-1:0] da_handle_q;
  logic sa_hit_q;
  logic [StreamW-1:0] sa_handle_q;
  logic [2:0] cam_hit_q3;
  logic [2:0] cam_hit_q4;
  logic [2:0] cam_hit_q5;
  logic [2:0][StreamW-1:0] cam_handle_q3;
  logic [2:0][StreamW-1:0] cam_handle_q4;
  logic [2:0][StreamW-1:0] cam_handle_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_hit_q <= 1'b0;
      ip_handle_q <= '0;
      da_hit_q <= 1'b0;
      da_handle_q <= '0;
      sa_hit_q <= 1'b0;
      sa_handle_q <= '0;
      cam_hit_q3 <= '0;
      cam_hit_q4 <= '0;
      cam_hit_q5 <= '0;
      cam_handle_q3 <= '0;
      cam_handle_q4 <= '0;
      cam_handle_q5 <= '0;
    end else begin
      if (sv_q[4]) begin
        ip_hit_q <= |ip_way_hit;
        ip_handle_q <= ip_way_handle;
        da_hit_q <= |mac_way_hit;
        da_handle_q <= mac_way_handle;
      end
      if (sv_q[5]) begin
        sa_hit_q <= |mac_way_hit;
        sa_handle_q <= mac_way_handle;
      end
      cam_hit_q3 <= cam_hit;
      cam_hit_q4 <= cam_hit_q3;
      cam_hit_q5 <= cam_hit_q4;
      cam_handle_q3 <= cam_handle;
      cam_handle_q4 <= cam_handle_q3;
      cam_handle_q5 <= cam_handle_q4;
    end
  end

  // stage 6: IP, then destination (null and active), then source; hash ways before the CAM
  logic res_hit;
  logic [StreamW-1:0] res_handle;
  always_comb begin
    res_hit = 1'b1;
    if (ip_hit_q) begin
      res_handle = ip_handle_q;
    end else if (cam_hit_q5[2]) begin
      res_handle = cam_handle_q5[2];
    end else if (da_hit_q) begin
      res_handle = da_handle_q;
    end else if (cam_hit_q5[0]) begin
      res_handle = cam_handle_q5[0];
    end else if (sa_hit_q) begin
      res_handle = sa_handle_q;
    end else if (cam_hit_q5[1]) begin
      res_handle = cam_handle_q5[1];
    end else begin
      res_hit = 1'b0;
      res_handle = '0;
    end
  end

  assign res_push = sv_q[6];

  always_ff @(posedge clk) begin
    if (res_push) begin
      res_hit_q[res_wr_q] <= res_hit;
      res_handle_q[res_wr_q] <= res_handle;
      res_apply_q[res_wr_q] <= apply_q[6];
    end
  end

  // table responses
  entry_t tbl_read_entry;
  logic [127:0] tbl_read_word;
  logic tbl_table_done;

  always_comb begin
    tbl_read_entry = a_rdata[tbl_way];
    if (!tbl_is_hash) begin
      tbl_read_entry = cam_rd_data;
    end
    unique case (tbl_word_q)
      2'd0: tbl_read_word = 128'(tbl_read_entry.short_part);
      2'd1: tbl_read_word = tbl_read_entry.sip;
      default: tbl_read_word = tbl_read_entry.dip;
    endcase
    tbl_table_done = a_table_q[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_pending_q <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_word_q <= '0;
      tbl_index_q <= '0;
      stage_word0_q <= '0;
      stage_word1_q <= '0;
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_req.valid) begin
        tbl_pending_q <= 1'b1;
        tbl_write_q <= tbl_req.write;
        tbl_word_q <= tbl_req.table_sel[1:0];
        tbl_index_q <= tbl_req.index;
        if (!init_done || tbl_req.table_sel > 4'd2) begin
          tbl_pending_q <= 1'b0;
          tbl_rsp.valid <= 1'b1;
          tbl_rsp.error <= 1'b1;
        end
      end else if (tbl_pending_q) begin
        if (tbl_write_q) begin
          tbl_pending_q <= 1'b0;
          tbl_rsp.valid <= 1'b1;
          if (tbl_word_q == 2'd0) begin
            stage_word0_q <= tbl_wdata_q[ShortW+1:0];
          end else if (tbl_word_q == 2'd1) begin
            stage_word1_q <= tbl_wdata_q;
          end else begin
            tbl_rsp.error <= !tbl_is_hash && !tbl_is_cam;
          end
        end else if (tbl_is_cam) begin
          tbl_pending_q <= 1'b0;
          tbl_rsp.valid <= 1'b1;
          tbl_rsp.rdata <= tbl_read_word;
        end else if (!tbl_is_hash) begin
          tbl_pending_q <= 1'b0;
          tbl_rsp.valid <= 1'b1;
          tbl_rsp.error <= 1'b1;
        end else if (tbl_table_done) begin
          tbl_pending_q <= 1'b0;
          tbl_rsp.valid <= 1'b1;
          tbl_rsp.error <= a_double[tbl_way];
          tbl_rsp.rdata <= tbl_read_word;
        end
      end
    end
  end

  // a read waits for its data, so it must not be issued twice

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_sent_q <= 1'b0;
    end else if (tbl_req.valid || tbl_table_done) begin
      tbl_read_sent_q <= 1'b0;
    end else if (tbl_read_issue) begin
      tbl_read_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      tbl_wdata_q <= tbl_req.wdata;
    end
  end

  // faults, one source per way of each copy and one for the CAM
  localparam int unsigned FaultSources = 2 * Ways + 1;

  fault_t [FaultSources-1:0] fault_events;

  always_comb begin
    fault_events = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      fault_events[w].valid = a_rd_valid[w] && (a_single[w] || a_double[w]);
      fault_events[w].fault_class = a_double[w] ? FaultUncorrectable : FaultCorrected;
      fault_events[w].unit = UnitStreamId;
      fault_events[w].index = 16'({a_set_q[1], 2'(w)});
      fault_events[Ways+w].valid = b_rd_valid[w] && (b_single[w] || b_double[w]);
      fault_events[Ways+w].fault_class = b_double[w] ? FaultUncorrectable : FaultCorrected;
      fault_events[Ways+w].unit = UnitStreamId;
      fault_events[Ways+w].index = 16'({b_set_q[1], 2'(w)});
    end
    fault_events[2*Ways].valid = cam_err_valid;
    fault_events[2*Ways].fault_class = cam_err_double ? FaultUncorrectable : FaultCorrected;
    fault_events[2*Ways].unit = UnitStreamId;
    fault_events[2*Ways].index = 16'(HashEntries) + 16'(cam_err_index);
  end

  tsn_fwd_fault #(
      .Sources(FaultSources)
  ) u_fault (
      .clk     (clk),
      .rst_n   (rst_n),
      .event_in(fault_events),
      .fault   (fault)
  );

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept);
  assert property (@(posedge clk) disable iff (!rst_n) !(sv_q[2] && sv_q[3]));
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_count_q < desc_count_q || out_pop);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(desc_count_q) <= DescDepth);
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_q && tbl_hash_write));
  assert property (@(posedge clk) disable iff (!rst_n) scrub_issue |-> !sv_q[2] && !sv_q[3]);
  assert property (@(posedge clk) disable iff (!rst_n) scrub_q[1] |-> a_rd_valid[0] && !a_table_q[1]);
  assert property (@(posedge clk) disable iff (!rst_n) scrub_we != '0 |-> !tbl_hash_write && !walk_q);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !tbl_pending_q);
  assert property (@(posedge clk) disable iff (!rst_n) a_lookup_q[1] |-> a_rd_valid[0]);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));

endmodule
