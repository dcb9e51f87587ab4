package tsn_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  // model, generators and pcap files over DPI
  import "DPI-C" function void tsn_dpi_reset();
  import "DPI-C" function void tsn_dpi_set_port(
    input int port,
    input int enable,
    input int learn,
    input int ingress_filter,
    input int pvid,
    input int default_pcp
  );
  import "DPI-C" function void tsn_dpi_set_link(
    input int port,
    input int up
  );
  import "DPI-C" function void tsn_dpi_set_vlan_aware(input int on);
  import "DPI-C" function void tsn_dpi_set_pcp_class(
    input int pcp,
    input int tclass
  );
  import "DPI-C" function void tsn_dpi_set_vlan(
    input int vid,
    input int valid,
    input int member,
    input int untag
  );
  import "DPI-C" function int tsn_dpi_fdb_static(
    input longint mac,
    input int vid,
    input int mask
  );
  import "DPI-C" function int tsn_dpi_fdb_lookup(
    input longint mac,
    input int vid,
    input real t_ns
  );
  import "DPI-C" function void tsn_dpi_set_aging(
    input int enable,
    input int period
  );
  import "DPI-C" function void tsn_dpi_stream_null(
    input longint mac,
    input int vid,
    input int handle
  );
  import "DPI-C" function void tsn_dpi_fail_safe_mark(
    input int handle,
    input int marked
  );
  import "DPI-C" function void tsn_dpi_set_fail_safe(input int on);
  import "DPI-C" function int tsn_dpi_rx(
    input int port,
    input byte unsigned data[],
    input int len,
    input int flags,
    input real t_ns,
    output int drop,
    output int egress,
    output int tclass
  );
  import "DPI-C" function int tsn_dpi_tx(
    input int port,
    input byte unsigned data[],
    input int len,
    input int err,
    input real t_ns
  );
  import "DPI-C" function string tsn_dpi_message();
  import "DPI-C" function void tsn_dpi_last_match(
    output int id,
    output int in_port,
    output int tclass,
    output real t_in
  );
  import "DPI-C" function int tsn_dpi_pending(input int port);
  import "DPI-C" function int tsn_dpi_pending_all();
  import "DPI-C" function string tsn_dpi_pending_report(input int port);
  import "DPI-C" function void tsn_dpi_release_port(input int port);
  import "DPI-C" function void tsn_dpi_forbid_port(input int port);
  import "DPI-C" function void tsn_dpi_set_optional_mask(input int mask);
  import "DPI-C" function real tsn_dpi_oldest_pending(input int port);
  import "DPI-C" function void tsn_dpi_release_ingress(
    input int  port,
    input real t0,
    input real t1
  );
  import "DPI-C" function void tsn_dpi_core_reset();
  import "DPI-C" function longint tsn_dpi_counter(
    input int port,
    input int which
  );
  import "DPI-C" function void tsn_dpi_set_admission_closed(input int closed);
  import "DPI-C" function void tsn_dpi_stream_source(
    input longint mac,
    input int     vid,
    input int     handle
  );
  import "DPI-C" function void tsn_dpi_stream_recovery(
    input int handle,
    input int recovery
  );
  import "DPI-C" function longint tsn_dpi_late_drops(
    input int port,
    input int kind
  );
  import "DPI-C" function int tsn_dpi_ambiguous();
  import "DPI-C" function int tsn_dpi_fdb_count();
  import "DPI-C" function int tsn_dpi_learn_full();
  import "DPI-C" function int tsn_dpi_expected(
    input int id,
    input int port,
    output byte unsigned data[]
  );
  import "DPI-C" function int tsn_dpi_fcs_ok(
    input byte unsigned data[],
    input int len
  );
  import "DPI-C" function void tsn_dpi_fcs_append(
    inout byte unsigned data[],
    input int len_without_fcs
  );
  import "DPI-C" function string tsn_dpi_describe(
    input byte unsigned data[],
    input int len
  );
  import "DPI-C" function void tsn_dpi_gen_init(
    input int seed,
    input int pattern,
    input int stations,
    input int min_len,
    input int max_len
  );
  import "DPI-C" function int tsn_dpi_gen_rand();
  import "DPI-C" function void tsn_dpi_gen_exclude(input int mask);
  import "DPI-C" function real tsn_dpi_gen_rate(
    input int src,
    input int dst
  );
  import "DPI-C" function longint tsn_dpi_gen_station(
    input int port,
    input int index
  );
  import "DPI-C" function int tsn_dpi_gen_frame(
    input int port,
    output byte unsigned data[]
  );
  import "DPI-C" function int tsn_dpi_gen_directed(
    input int src,
    input int kind,
    input int dst,
    input int len,
    input int tag,
    input int pcp,
    input int vid,
    output byte unsigned data[]
  );
  import "DPI-C" function int tsn_dpi_gen_learn(
    input int port,
    input int index,
    output byte unsigned data[]
  );
  import "DPI-C" function int tsn_dpi_pcap_open_read(input string path);
  import "DPI-C" function int tsn_dpi_pcap_next(
    input int h,
    output byte unsigned data[]
  );
  import "DPI-C" function int tsn_dpi_pcap_open_write(input string path);
  import "DPI-C" function int tsn_dpi_pcap_write(
    input int h,
    input byte unsigned data[],
    input int len,
    input real t_ns
  );
  import "DPI-C" function void tsn_dpi_pcap_close(input int h);
  import "DPI-C" function void tsn_dpi_frer_reset();
  import "DPI-C" function void tsn_dpi_frer_configure(
    input int recovery,
    input int enable,
    input int algorithm,
    input int history_length,
    input int reset_msec,
    input int take_no_sequence,
    input int latent_enable,
    input int latent_paths,
    input int latent_difference,
    input int latent_period_msec,
    input int latent_reset_msec
  );
  import "DPI-C" function int tsn_dpi_frer_recover(
    input int recovery,
    input int seq
  );
  import "DPI-C" function int tsn_dpi_frer_tick();
  import "DPI-C" function int tsn_dpi_frer_counter(
    input int recovery,
    input int which
  );
  import "DPI-C" function int tsn_dpi_frer_latent_faults(input int recovery);
  import "DPI-C" function int tsn_dpi_frer_generate(input int generator);
  import "DPI-C" function void tsn_dpi_frer_generator_set(
    input int generator,
    input int next
  );
  import "DPI-C" function int tsn_dpi_rtag_insert(
    inout byte unsigned data[],
    input int len,
    input int seq
  );
  import "DPI-C" function int tsn_dpi_rtag_remove(
    inout byte unsigned data[],
    input int len
  );
  import "DPI-C" function void tsn_dpi_frer_generate_on(
    input int handle,
    input int on
  );
  import "DPI-C" function void tsn_dpi_set_rtag_rule(
    input int port,
    input int rule
  );
  import "DPI-C" function int tsn_dpi_frame_seq(
    input int id,
    input int port
  );
  import "DPI-C" function int tsn_dpi_frer_generator_next(input int generator);
  import "DPI-C" function int tsn_dpi_rate_idle(input int port);
  import "DPI-C" function int tsn_dpi_rate_pair_mask(input int id);
  import "DPI-C" function int tsn_dpi_rate_mixed_check();

  // model constants, same values as tsn_model.h
  localparam int RxfError = 1;
  localparam int RxfCut = 2;
  localparam int RxfOptional = 4;
  localparam int RxfForbidden = 8;
  localparam int ModelDropNone = 0;
  localparam int ModelDropFcs = 1;
  localparam int ModelDropRxError = 2;
  localparam int ModelDropLength = 3;
  localparam int ModelDropCut = 4;
  localparam int ModelDropFilter = 5;
  localparam int ModelDropAdmission = 6;
  localparam int CntRxOk = 0;
  localparam int CntRxFcs = 1;
  localparam int CntRxError = 2;
  localparam int CntRxLength = 3;
  localparam int CntRxCut = 4;
  localparam int CntRxFilter = 5;
  localparam int CntRxAdmission = 6;
  localparam int CntTxOk = 7;
  localparam int CntTxAdmission = 8;
  localparam int CntTxError = 9;
  localparam int MatchOk = 0;
  localparam int MatchOrder = 1;
  localparam int MatchUnexpected = 2;
  localparam int MatchDuplicate = 3;
  localparam int MatchStale = 4;
  localparam int MatchErrored = 5;
  localparam int MatchForbidden = 6;
  localparam int PatUniform = 0;
  localparam int PatHotspot = 1;
  localparam int PatGig = 2;
  localparam int PatMix = 3;
  localparam int PatMixed = 4;

  localparam int MaxBytes = 16384;
  localparam int KeepBytes = 12000;

  // xgmii characters
  localparam byte unsigned XgIdle = 8'h07;
  localparam byte unsigned XgStart = 8'hFB;
  localparam byte unsigned XgTerm = 8'hFD;
  localparam byte unsigned XgError = 8'hFE;
  localparam byte unsigned XgSeq = 8'h9C;
  localparam byte unsigned Preamble = 8'h55;
  localparam byte unsigned Sfd = 8'hD5;

  typedef byte unsigned bytes_t[$];

  // shared buffer for DPI calls
  byte unsigned dpi_buf[MaxBytes];

  function automatic void to_dpi(input bytes_t data);
    foreach (data[i]) dpi_buf[i] = data[i];
  endfunction

  // non-negative random number below limit, from the generator's stream
  function automatic int rand_below(int limit);
    return int'(32'(tsn_dpi_gen_rand()) & 32'h7FFF_FFFF) % limit;
  endfunction

  function automatic bytes_t from_dpi(int n);
    bytes_t b;
    for (int i = 0; i < n; i++) b.push_back(dpi_buf[i]);
    return b;
  endfunction

  `include "tb_frame.svh"

  // per frame options of the line drivers
  typedef struct {
    int start_lane;  // -1 next allowed lane, 0 or 4 forced (XGMII)
    int error_at;  // frame byte sent as /E/ or with rx_er
    int control_at;  // frame byte sent as another control character (XGMII)
    bit bad_preamble;
    bit bad_sfd;
    int smd;  // -1 for the SFD, else the SMD code sent in its place
    bit no_terminate;  // the next frame starts without a terminate (endless frame)
    bit min_gap;  // the receive minimum gap instead of the transmit gap
    int extra_gap;  // idle bytes after the gap
    bit no_idle;  // the next frame starts in the first start lane after the terminate (XGMII)
  } line_opts_t;

  function automatic line_opts_t default_opts();
    line_opts_t o;
    o.start_lane = -1;
    o.error_at = -1;
    o.control_at = -1;
    o.bad_preamble = 0;
    o.bad_sfd = 0;
    o.smd = -1;
    o.no_terminate = 0;
    o.min_gap = 0;
    o.extra_gap = 0;
    o.no_idle = 0;
    return o;
  endfunction

  class xgmii_driver;
    virtual tsn_xgmii_if vif;
    bit [8:0] chars[$];  // {control, byte}
    longint unsigned consumed;
    int dic;
    int frames;
    longint unsigned frame_bytes;
    bit pending_no_term;

    function new(virtual tsn_xgmii_if vif);
      this.vif = vif;
    endfunction

    function longint unsigned tail();
      return consumed + longint'(chars.size());
    endfunction

    task run();
      logic [63:0] d;
      logic [ 7:0] c;
      vif.d <= {8{XgIdle}};
      vif.c <= '1;
      forever begin
        @(posedge vif.clk);
        if (chars.size() == 0) begin
          consumed += 8;
          vif.d <= {8{XgIdle}};
          vif.c <= '1;
          continue;
        end
        for (int lane = 0; lane < 8; lane++) begin
          bit [8:0] ch;
          ch = chars.size() > 0 ? chars.pop_front() : {1'b1, XgIdle};
          d[8*lane+:8] = ch[7:0];
          c[lane] = ch[8];
        end
        consumed += 8;
        vif.d <= d;
        vif.c <= c;
      end
    endtask

    function void push(bit control, byte unsigned value);
      chars.push_back({control, value});
    endfunction

    task send(const ref bytes_t data, input line_opts_t o);
      queue_frame(data, o);
      while (chars.size() > 16) @(posedge vif.clk);
    endtask

    // queues a frame without waiting for the line
    function void queue_frame(const ref bytes_t data, input line_opts_t o);
      longint unsigned term;
      longint unsigned natural;
      longint unsigned start;
      int rest;
      int preamble;
      // start alignment; an endless frame is padded with data to the next start lane
      while (tail() % 4 != 0) push(pending_no_term ? 1'b0 : 1'b1, pending_no_term ? 8'h00 : XgIdle);
      if (o.start_lane >= 0)
        while (tail() % 8 != longint'(o.start_lane))
          push(pending_no_term ? 1'b0 : 1'b1, pending_no_term ? 8'h00 : XgIdle);
      pending_no_term = 0;
      // SMD-C and the fragment count are the last two of the eight octets
      preamble = (o.smd >= 0 && continuation_code(8'(o.smd))) ? 5 : 6;
      push(1, XgStart);
      for (int i = 0; i < preamble; i++) push(0, (o.bad_preamble && i == 2) ? 8'h54 : Preamble);
      push(0, o.smd >= 0 ? 8'(o.smd) : o.bad_sfd ? 8'hD4 : Sfd);
      foreach (data[i]) begin
        if (i == o.error_at) push(1, XgError);
        else if (i == o.control_at) push(1, XgSeq);
        else push(0, data[i]);
      end
      frames++;
      frame_bytes += longint'(data.size());
      if (o.no_terminate) begin
        pending_no_term = 1;
      end else begin
        // deficit idle count: the terminate is the first gap byte
        term = tail();
        push(1, XgTerm);
        natural = term + (o.min_gap ? 5 : 12);
        rest = int'(natural % 4);
        if (o.no_idle) start = (term / 4 + 1) * 4;
        else if (rest == 0) start = natural;
        else if (o.min_gap) start = natural + 64'(4 - rest);
        else if (dic + rest <= 3) begin
          start = natural - 64'(rest);
          dic += rest;
        end else begin
          start = natural + 64'(4 - rest);
          dic -= 4 - rest;
        end
        while (tail() < start) push(1, XgIdle);
        repeat (o.extra_gap) push(1, XgIdle);
      end
    endfunction

    task idle_until_empty();
      while (chars.size() != 0) @(posedge vif.clk);
      @(posedge vif.clk);
    endtask
  endclass

  class xgmii_monitor;
    virtual tsn_xgmii_if vif;
    frame_sink sink;
    frame_sink start_sink;
    frame_sink line_sink;  // every frame and mPacket as seen on the line
    int port;
    longint unsigned pos;
    longint unsigned last_end;
    bit have_end;
    int frames;
    int odd_chars;  // control characters other than idle outside frames
    int data_outside;  // data bytes outside frames
    longint min_gap = 1 << 30;
    longint max_gap;
    // deficit idle count, the bytes by which the gaps so far fall short of 12
    longint deficit;
    int dic_violations;
    int lane_violations;
    longint unsigned busy_bytes;  // frame, preamble, start and gap of back-to-back frames
    realtime window_start;
    realtime window_end;
    longint unsigned window_bytes;
    bit window_on;
    bit in_frame;
    bit skip_first_edge;

    function new(virtual tsn_xgmii_if vif, int port, frame_sink sink);
      this.vif = vif;
      this.port = port;
      this.sink = sink;
    endfunction

    function void finish_frame(tb_frame f, longint unsigned end_pos, bit terminated);
      f.t_end = $realtime;
      in_frame = 0;
      if (terminated) begin
        last_end = end_pos;
        have_end = 1;
      end else begin
        have_end = 0;
      end
      frames++;
      if (window_on) window_bytes += longint'(f.wire_len) + 8;
      if (line_sink != null) line_sink.put(f);
      if (sink != null) sink.put(f);
    endfunction

    function void note_gap(longint gap);
      if (gap < min_gap) min_gap = gap;
      if (gap > max_gap) max_gap = gap;
      // A gap may be short of 12 bytes by as much as keeps the deficit within 3 bytes, and a
      // longer one pays the deficit back but leaves no credit. A transmitter that starts late
      // because its next frame or mPacket is not ready only pays back sooner.
      if (deficit + 12 - gap > 3) begin
        dic_violations++;
        $display("port %0d: gap %0d with a deficit of %0d idle bytes", port, gap, deficit);
      end
      deficit = deficit + 12 - gap > 0 ? deficit + 12 - gap : 0;
    endfunction

    task run();
      typedef enum int {
        Idle,
        Pre,
        Data
      } state_e;
      state_e state = Idle;
      tb_frame f;
      int pre_count;
      logic [63:0] d;
      logic [7:0] c;
      if (skip_first_edge) @(posedge vif.clk);
      forever begin
        @(posedge vif.clk);
        d = vif.d;
        c = vif.c;
        // whole idle words and whole data words
        if (state == Idle && c == 8'hFF && d == {8{XgIdle}}) begin
          pos += 8;
          continue;
        end
        if (state == Data && c == 8'h00 && f.wire_len + 8 < KeepBytes) begin
          if (f.wire_len == 0) f.t_first = $realtime;
          for (int lane = 0; lane < 8; lane++) f.data.push_back(d[8*lane+:8]);
          f.wire_len += 8;
          f.t_last = $realtime;
          if (f.wire_len >= 1536) f.cut = 1;
          pos += 8;
          continue;
        end
        for (int lane = 0; lane < 8; lane++) begin
          bit ctl;
          byte unsigned ch;
          longint unsigned p;
          ctl = c[lane];
          ch  = d[8*lane+:8];
          p   = pos + longint'(lane);
          if (state == Data) begin
            if (!ctl) begin
              if (f.wire_len == 0) f.t_first = $realtime;
              if (f.wire_len < KeepBytes) f.data.push_back(ch);
              f.wire_len++;
              f.t_last = $realtime;
              if (f.wire_len == 1536) f.cut = 1;
              continue;
            end else if (ch == XgTerm) begin
              finish_frame(f, p, 1);
              state = Idle;
              continue;
            end else if (ch == XgStart) begin
              f.err = 1;
              f.no_end = 1;
              finish_frame(f, p, 0);
              state = Idle;
            end else if (ch == XgIdle) begin
              f.err = 1;
              f.no_end = 1;
              finish_frame(f, p, 1);
              state = Idle;
              continue;
            end else begin
              f.err = 1;
              continue;
            end
          end else if (state == Pre) begin
            if (ctl) begin
              f.bad_preamble = 1;
              f.err = 1;
              f.no_end = 1;
              finish_frame(f, p, ch != XgStart);
              state = Idle;
              if (ch != XgStart) continue;
            end else if (pre_count == 5 && continuation_code(ch)) begin
              f.sfd = ch;
              f.t_sfd = $realtime;
              state = Data;
              pre_count++;
              continue;
            end else begin
              if (pre_count < 6 && ch != Preamble) f.bad_preamble = 1;
              if (pre_count == 6) begin
                f.sfd = ch;
                f.t_sfd = $realtime;
                if ((ch != Sfd && !merge_code(ch)) || continuation_code(ch)) f.bad_preamble = 1;
                state = Data;
              end
              pre_count++;
              continue;
            end
          end
          // state Idle
          if (ctl && ch == XgStart) begin
            f = new();
            f.port = port;
            f.start_lane = lane;
            f.t_start = $realtime;
            if (lane != 0 && lane != 4) lane_violations++;
            if (have_end) begin
              f.gap_before = longint'(p - last_end);
              note_gap(f.gap_before);
            end
            pre_count = 0;
            state = Pre;
            in_frame = 1;
            if (start_sink != null) start_sink.put(f);
          end else if (!ctl) begin
            data_outside++;
          end else if (ch != XgIdle && !(ch == XgSeq && lane % 4 == 0)) begin
            odd_chars++;
          end
        end
        pos += 8;
      end
    endtask

    function void start_window();
      window_on = 1;
      window_bytes = 0;
      window_start = $realtime;
    endfunction

    function void stop_window();
      window_on = 0;
      window_end = $realtime;
    endfunction

    // forget what was seen, for example while the transmitter was in reset
    function void clear_stats();
      odd_chars = 0;
      data_outside = 0;
      lane_violations = 0;
      dic_violations = 0;
      deficit = 0;
      min_gap = 1 << 30;
      max_gap = 0;
      have_end = 0;
    endfunction
  endclass

  class gmii_driver;
    virtual tsn_gmii_if vif;
    bit [9:0] chars[$];  // {en, er, byte}
    int frames;
    longint unsigned frame_bytes;

    function new(virtual tsn_gmii_if vif);
      this.vif = vif;
    endfunction

    task run();
      vif.d  <= 8'h00;
      vif.en <= 1'b0;
      vif.er <= 1'b0;
      forever begin
        bit [9:0] ch;
        @(posedge vif.clk);
        ch = chars.size() > 0 ? chars.pop_front() : 10'h000;
        vif.en <= ch[9];
        vif.er <= ch[8];
        vif.d  <= ch[7:0];
      end
    endtask

    task send(const ref bytes_t data, input line_opts_t o);
      queue_frame(data, o);
      while (chars.size() > 4) @(posedge vif.clk);
    endtask

    function void queue_frame(const ref bytes_t data, input line_opts_t o);
      int preamble = (o.smd >= 0 && continuation_code(8'(o.smd))) ? 6 : 7;
      for (int i = 0; i < preamble; i++)
        chars.push_back({2'b10, (o.bad_preamble && i == 3) ? 8'h54 : Preamble});
      chars.push_back({2'b10, o.smd >= 0 ? 8'(o.smd) : o.bad_sfd ? 8'hD4 : Sfd});
      foreach (data[i]) chars.push_back({1'b1, i == o.error_at, data[i]});
      frames++;
      frame_bytes += longint'(data.size());
      repeat ((o.min_gap ? 5 : 12) + o.extra_gap) chars.push_back(10'h000);
    endfunction

    task idle_until_empty();
      while (chars.size() != 0) @(posedge vif.clk);
      @(posedge vif.clk);
    endtask
  endclass

  class gmii_monitor;
    virtual tsn_gmii_if vif;
    frame_sink sink;
    frame_sink line_sink;  // every frame and mPacket as seen on the line
    frame_sink start_sink;
    int port;
    int frames;
    longint min_gap = 1 << 30;
    int preamble_violations;
    longint idle_count = -1;
    realtime window_start;
    realtime window_end;
    longint unsigned window_bytes;
    bit window_on;
    bit in_frame;
    bit skip_first_edge;

    function new(virtual tsn_gmii_if vif, int port, frame_sink sink);
      this.vif = vif;
      this.port = port;
      this.sink = sink;
    endfunction

    task run();
      tb_frame f;
      bit in_data;
      int pre_count;
      if (skip_first_edge) @(posedge vif.clk);
      forever begin
        @(posedge vif.clk);
        if (vif.en) begin
          if (!in_frame) begin
            f = new();
            f.port = port;
            f.t_start = $realtime;
            f.gap_before = idle_count;
            if (idle_count >= 0 && idle_count < min_gap) min_gap = idle_count;
            in_frame = 1;
            in_data = 0;
            pre_count = 0;
            if (start_sink != null) start_sink.put(f);
          end
          if (vif.er) f.err = 1;
          if (!in_data) begin
            if (pre_count == 6 && continuation_code(vif.d)) begin
              f.sfd = vif.d;
              f.t_sfd = $realtime;
              in_data = 1;
            end else if (pre_count == 7 && vif.d != Sfd && vif.d != Preamble) begin
              f.sfd = vif.d;
              f.t_sfd = $realtime;
              if (!merge_code(vif.d) || continuation_code(vif.d)) f.bad_preamble = 1;
              in_data = 1;
            end else if (vif.d == Sfd && pre_count >= 1) begin
              if (pre_count != 7) f.bad_preamble = 1;
              f.t_sfd = $realtime;
              in_data = 1;
            end else if (vif.d != Preamble || pre_count >= 7) begin
              f.bad_preamble = 1;
              pre_count++;
            end else begin
              pre_count++;
            end
          end else begin
            if (f.wire_len == 0) f.t_first = $realtime;
            if (f.wire_len < KeepBytes) f.data.push_back(vif.d);
            f.wire_len++;
            f.t_last = $realtime;
            if (f.wire_len == 1536) f.cut = 1;
          end
        end else if (in_frame) begin
          in_frame = 0;
          f.t_end = $realtime;
          if (f.bad_preamble) preamble_violations++;
          if (!in_data) f.err = 1;
          frames++;
          if (window_on) window_bytes += longint'(f.wire_len) + 8;
          idle_count = 1;
          if (line_sink != null) line_sink.put(f);
          if (sink != null) sink.put(f);
        end else if (idle_count >= 0) begin
          idle_count++;
        end
      end
    endtask

    function void start_window();
      window_on = 1;
      window_bytes = 0;
      window_start = $realtime;
    endfunction

    function void stop_window();
      window_on = 0;
      window_end = $realtime;
    endfunction

    function void clear_stats();
      min_gap = 1 << 30;
      preamble_violations = 0;
      idle_count = -1;
    endfunction
  endclass

  class axil_master;
    virtual tsn_axil_if vif;
    int timeout_cycles = 20000;
    int errors;

    function new(virtual tsn_axil_if vif);
      this.vif = vif;
    endfunction

    task init();
      vif.awvalid <= 0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1;
      vif.arvalid <= 0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1;
    endtask

    task write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
               input bit [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      int cycles;
      vif.awvalid <= 1;
      vif.awaddr  <= addr;
      vif.wvalid  <= 1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.bready  <= 1;
      forever begin
        @(posedge vif.clk);
        cycles++;
        if (aw_done && w_done && vif.bvalid) begin
          resp = vif.bresp;
          break;
        end
        if (!aw_done && vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 0;
        end
        if (!w_done && vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 0;
        end
        if (cycles > timeout_cycles) begin
          $display("FAIL axil write 0x%04h timed out", addr);
          errors++;
          vif.awvalid <= 0;
          vif.wvalid  <= 0;
          resp = 2'b11;
          break;
        end
      end
    endtask

    task read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      bit ar_done;
      int cycles;
      vif.arvalid <= 1;
      vif.araddr  <= addr;
      vif.rready  <= 1;
      forever begin
        @(posedge vif.clk);
        cycles++;
        if (ar_done && vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        if (!ar_done && vif.arvalid && vif.arready) begin
          ar_done = 1;
          vif.arvalid <= 0;
        end
        if (cycles > timeout_cycles) begin
          $display("FAIL axil read 0x%04h timed out", addr);
          errors++;
          vif.arvalid <= 0;
          data = '0;
          resp = 2'b11;
          break;
        end
      end
    endtask

    // a write and a read presented in the same cycle
    task write_and_read(input bit [15:0] waddr, input bit [31:0] wdata, input bit [15:0] raddr,
                        output bit [31:0] rdata, output bit [1:0] bresp, output bit [1:0] rresp);
      bit aw_done, w_done, ar_done, b_done, r_done;
      int cycles;
      vif.awvalid <= 1;
      vif.awaddr  <= waddr;
      vif.wvalid  <= 1;
      vif.wdata   <= wdata;
      vif.wstrb   <= 4'hF;
      vif.arvalid <= 1;
      vif.araddr  <= raddr;
      while (!(b_done && r_done)) begin
        @(posedge vif.clk);
        cycles++;
        if (aw_done && w_done && !b_done && vif.bvalid) begin
          bresp  = vif.bresp;
          b_done = 1;
        end
        if (ar_done && !r_done && vif.rvalid) begin
          rdata  = vif.rdata;
          rresp  = vif.rresp;
          r_done = 1;
        end
        if (!aw_done && vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 0;
        end
        if (!w_done && vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 0;
        end
        if (!ar_done && vif.arvalid && vif.arready) begin
          ar_done = 1;
          vif.arvalid <= 0;
        end
        if (cycles > timeout_cycles) begin
          $display("FAIL axil write and read timed out");
          errors++;
          break;
        end
      end
    endtask
  endclass

  class axis_source;
    virtual tsn_axis_if vif;
    int valid_percent = 100;
    int beats;
    realtime edge_time = -1;
    realtime offer_time;

    function new(virtual tsn_axis_if vif);
      this.vif = vif;
    endfunction

    task init();
      vif.tvalid <= 0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 0;
      vif.tuser  <= '0;
    endtask

    task send(const ref bytes_t data, input bit [127:0] user);
      int n = data.size();
      int count = (n + 31) / 32;
      // A call in the time step of a clock edge can catch that edge while the design still
      // samples the old tvalid, and the first beat is then lost. A call off the last edge waits
      // for the next one.
      if ($realtime != edge_time) begin
        @(posedge vif.clk);
        edge_time = $realtime;
      end
      for (int beat = 0; beat < count; beat++) begin
        logic [255:0] d = '0;
        logic [31:0] k = '0;
        while (valid_percent < 100 && ($urandom % 100) >= valid_percent) begin
          vif.tvalid <= 0;
          @(posedge vif.clk);
          edge_time = $realtime;
        end
        for (int i = 0; i < 32; i++)
          if (beat * 32 + i < n) begin
            d[8*i+:8] = data[beat*32+i];
            k[i] = 1;
          end
        vif.tvalid <= 1;
        vif.tdata  <= d;
        vif.tkeep  <= k;
        vif.tlast  <= beat == count - 1;
        vif.tuser  <= user;
        @(posedge vif.clk);
        if (beat == 0) offer_time = $realtime;
        while (!vif.tready) @(posedge vif.clk);
        edge_time = $realtime;
        beats++;
      end
      vif.tvalid <= 0;
      vif.tlast  <= 0;
    endtask
  endclass

  class axis_sink;
    virtual tsn_axis_if vif;
    frame_sink sink;
    int port;
    int ready_percent = 100;
    int keep_violations;
    int stability_violations;
    int user_violations;
    int frames;
    logic [127:0] frame_user;
    logic [127:0] last_user;

    function new(virtual tsn_axis_if vif, int port, frame_sink sink);
      this.vif = vif;
      this.port = port;
      this.sink = sink;
    endfunction

    task run();
      tb_frame f;
      bit held;
      logic [255:0] held_data;
      logic [31:0] held_keep;
      logic held_last;
      vif.tready <= 0;
      forever begin
        @(posedge vif.clk);
        if (held && (!vif.tvalid || vif.tdata != held_data || vif.tkeep != held_keep ||
                     vif.tlast != held_last))
          stability_violations++;
        held = vif.tvalid && !vif.tready;
        held_data = vif.tdata;
        held_keep = vif.tkeep;
        held_last = vif.tlast;
        if (vif.tvalid && vif.tready) begin
          bit seen_gap;
          seen_gap = 0;
          if (f == null) begin
            f = new();
            f.port = port;
            f.t_first = $realtime;
            frame_user = vif.tuser;
          end else if (vif.tuser != frame_user) begin
            user_violations++;
          end
          for (int i = 0; i < 32; i++) begin
            if (vif.tkeep[i]) begin
              if (seen_gap) keep_violations++;
              f.data.push_back(vif.tdata[8*i+:8]);
              f.wire_len++;
            end else begin
              seen_gap = 1;
            end
          end
          if (!vif.tlast && vif.tkeep != '1) keep_violations++;
          f.t_last = $realtime;
          if (vif.tlast) begin
            frames++;
            last_user = frame_user;
            if (sink != null) sink.put(f);
            f = null;
          end
        end
        vif.tready <= (ready_percent >= 100) || (($urandom % 100) < ready_percent);
      end
    endtask
  endclass

  `include "tb_mac_merge.svh"

  // passes host frames on and compares the sideband with the frame the model matched
  class axis_user_check extends frame_sink;
    frame_sink next;
    axis_sink source;
    real ptp_offset_ns;
    real slack_ns = 300.0;
    real time_from_ns = 0.0;
    int checked;
    int port_errors;
    int time_errors;
    int last_id = -1;
    string first_error;

    function new(frame_sink next, axis_sink source);
      this.next = next;
      this.source = source;
    endfunction

    virtual function void put(tb_frame f);
      int id, in_port, tclass;
      real t_in, ts_ns;
      logic [3:0] user_port;
      logic [79:0] user_ts;
      next.put(f);
      tsn_dpi_last_match(id, in_port, tclass, t_in);
      if (id == last_id) return;
      last_id = id;
      user_ts = source.last_user[79:0];
      user_port = source.last_user[83:80];
      ts_ns = real'(user_ts[79:32]) * 1.0e9 + real'(user_ts[31:0]) + ptp_offset_ns;
      checked++;
      if (int'(user_port) != in_port) begin
        port_errors++;
        if (first_error == "")
          first_error = $sformatf("frame %0d: sideband port %0d, model port %0d", id, user_port,
                                  in_port);
      end
      // the ingress time is taken at the SFD and the model time at the last byte
      if (t_in < time_from_ns) return;
      if (ts_ns > t_in + slack_ns ||
          ts_ns < t_in - real'(f.len() + 8) * (in_port < 8 ? 0.8 : 8.0) - slack_ns) begin
        time_errors++;
        if (first_error == "")
          first_error = $sformatf("frame %0d: sideband time %0.1f ns, model end %0.1f ns", id,
                                  ts_ns, t_in);
      end
    endfunction
  endclass

endpackage
