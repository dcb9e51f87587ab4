module tb_host;

  import tsn_pkg::*;

  localparam int RxFrames = 520;
  localparam int TxFrames = 400;
  localparam int RxResets = 4;
  localparam int TxResets = 4;
  localparam int StartResets = 6;
  localparam int Resets = RxResets + TxResets + StartResets;
  localparam int WatchdogCycles = 2_000_000;

  int errors;
  int cycle;

  function automatic void fail(input string msg);
    $display("FAIL %s at cycle %0d", msg, cycle);
    errors++;
    if (errors > 20) $finish;
  endfunction

  // clock, reset and time
  logic clk;
  logic rst_n;
  logic [PtpW-1:0] ptp_q;

  initial begin
    clk = 1'b0;
    forever #938 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  always_ff @(posedge clk) ptp_q <= ptp_q + 1'b1;

  // ingress adapter
  logic s_tvalid;
  logic s_tready;
  logic [BeatBits-1:0] s_tdata;
  logic [BeatBytes-1:0] s_tkeep;
  logic s_tlast;
  host_rx_user_t s_tuser;
  logic cell_valid;
  logic cell_ready;
  rx_cell_t cell_data;
  host_rx_user_t cell_user;
  logic [PtpW-1:0] cell_ts;
  logic [4:0] rx_events;

  tsn_host_rx u_rx (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .ptp_now  (ptp_q),
      .s_tvalid (s_tvalid),
      .s_tready (s_tready),
      .s_tdata  (s_tdata),
      .s_tkeep  (s_tkeep),
      .s_tlast  (s_tlast),
      .s_tuser  (s_tuser),
      .out_valid(cell_valid),
      .out_ready(cell_ready),
      .out_cell (cell_data),
      .out_user (cell_user),
      .out_ts   (cell_ts),
      .ev_frame (rx_events[0]),
      .ev_runt  (rx_events[1]),
      .ev_cut   (rx_events[2]),
      .ev_resync(rx_events[3]),
      .ev_stall (rx_events[4])
  );

  // egress adapter
  logic in_valid;
  tx_beat_t in_beat;
  logic [4:0] space;
  logic permit;
  logic started;
  logic info_valid;
  host_tx_user_t info;
  logic info_unused;
  logic m_tvalid;
  logic m_tready;
  logic [BeatBits-1:0] m_tdata;
  logic [BeatBytes-1:0] m_tkeep;
  logic m_tlast;
  host_tx_user_t m_tuser;
  logic [3:0] tx_events;

  tsn_host_tx u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_beat     (in_beat),
      .space       (space),
      .permit      (permit),
      .started     (started),
      .info_valid  (info_valid),
      .info        (info),
      .info_unused (info_unused),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .m_tkeep     (m_tkeep),
      .m_tlast     (m_tlast),
      .m_tuser     (m_tuser),
      .ev_frame    (tx_events[0]),
      .ev_error    (tx_events[1]),
      .ev_stall    (tx_events[2]),
      .ev_info_lost(tx_events[3])
  );

  // bitwise CRC-32 of the frame bytes, independent of the design's matrix form
  function automatic logic [31:0] ref_fcs(const ref byte unsigned data[$]);
    logic [31:0] crc = '1;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  class frame_t;
    byte unsigned data[$];
    bit cut;
    bit error;
    int error_beat;
    bit after_reset;
    logic [PtpW-1:0] ts;
    logic [127:0] user;
  endclass

  class host_env;
    frame_t rx_expect[$];
    frame_t rx_got;
    bit rx_in_frame;
    bit rx_busy;
    bit rx_resync;
    bit rx_hold;
    bit rx_parked;
    bit rx_prompt;
    bit rx_steady;
    int resets_done;
    int rx_prompt_checked;
    bit rx_done;
    int rx_checked;
    int rx_padded;
    int rx_cut;
    int rx_lost;
    int rx_count_frames;
    int rx_count_runts;
    int rx_count_cut;

    frame_t tx_expect[$];
    frame_t tx_got;
    bit tx_done;
    bit tx_in_frame;
    int tx_checked;
    int tx_errors;
    int tx_unused;
    int tx_permits_owed;
    int tx_lost;

    // ingress: random frames with gaps, the sideband read on the first beat
    task automatic rx_drive();
      for (int k = 0; k < RxFrames; k++) begin
        frame_t f = new();
        int n = 1 + $urandom % 1600;
        int beats = (n + 31) / 32;
        host_rx_user_t user = host_rx_user_t'($urandom);
        byte unsigned sent[$];
        if (k % 10 == 0) n = 1 + $urandom % 70;
        if (k % 17 == 0) n = 1510 + $urandom % 20;
        beats = (n + 31) / 32;
        for (int i = 0; i < n; i++) f.data.push_back(8'($urandom));
        f.user = 128'(user);
        sent   = f.data;
        f.cut  = n > 1518;
        if (!f.cut) begin
          while (f.data.size() < 60) f.data.push_back(8'h00);
          begin
            logic [31:0] fcs = ref_fcs(f.data);
            for (int i = 0; i < 4; i++) f.data.push_back(fcs[8*i+:8]);
          end
        end
        // a reset case may park the driver between frames and then start a frame on cue
        while (rx_hold) begin
          rx_parked = 1'b1;
          @(posedge clk);
        end
        rx_parked = 1'b0;
        f.after_reset = rx_prompt;
        for (int b = 0; b < beats; b++) begin
          logic [ BeatBits-1:0] d;
          logic [BeatBytes-1:0] keep;
          while (!(b == 0 && rx_prompt) && $urandom % 4 == 0) begin
            @(negedge clk);
            if (b > 0 && rx_steady) break;
            s_tvalid = 1'b0;
          end
          d = {8{32'($urandom)}};
          keep = '0;
          for (int i = 0; i < BeatBytes; i++) begin
            if (b * 32 + i < n) begin
              d[8*i+:8] = sent[b*32+i];
              keep[i]   = 1'b1;
            end
          end
          @(negedge clk);
          rx_busy  = 1'b1;
          rx_prompt = 1'b0;
          s_tvalid = 1'b1;
          s_tdata  = d;
          s_tkeep  = keep;
          s_tlast  = b == beats - 1;
          s_tuser  = b == 0 ? user : host_rx_user_t'($urandom);
          do @(posedge clk); while (!s_tready);
          // the frame is expected from its first beat, because a cut frame ends before its tlast
          if (b == 0) begin
            f.ts = ptp_q;
            rx_in_frame = 1'b1;
            if (!rx_resync) rx_expect.push_back(f);
          end
        end
        rx_in_frame = 1'b0;
        rx_busy = 1'b0;
        if (rx_resync) begin
          rx_resync = 1'b0;
          rx_lost++;
        end else if (f.cut) begin
          rx_count_cut++;
        end else begin
          rx_count_frames++;
          if (n < 60) rx_count_runts++;
        end
        @(negedge clk);
        s_tvalid = 1'b0;
      end
      rx_done = 1'b1;
    endtask

    // arbiter side: cells popped whenever a random ready meets a valid cell
    task automatic rx_check();
      forever begin
        @(negedge clk);
        cell_ready = $urandom % 3 != 0;
        @(posedge clk);
        if (!rst_n || !(cell_valid && cell_ready)) continue;
        if (cell_data.sof) begin
          if (rx_got != null) fail("ingress cell with a start inside a frame");
          rx_got = new();
          rx_got.user = 128'(cell_user);
          rx_got.ts = cell_ts;
        end else if (rx_got == null) begin
          fail("ingress cell without a frame start");
          continue;
        end
        for (int i = 0; i <= int'(cell_data.last_byte); i++)
        rx_got.data.push_back(cell_data.data[8*i+:8]);
        if (cell_data.preempt || cell_data.tag != '0)
          fail("ingress cell marked preemptable or tagged");
        if (!cell_data.eof && cell_data.last_byte != 7'd127)
          fail("ingress cell short before the end");
        if (cell_data.eof) begin
          rx_got.cut = cell_data.status == RxCut;
          if (cell_data.status != RxOk && cell_data.status != RxCut) fail("ingress cell status");
          rx_compare(rx_got);
          rx_got = null;
        end
      end
    endtask

    function automatic void rx_compare(frame_t got);
      frame_t want;
      if (rx_expect.size() == 0) begin
        fail("ingress frame without a frame sent");
        return;
      end
      want = rx_expect.pop_front();
      rx_checked++;
      if (want.after_reset) rx_prompt_checked++;
      if (got.cut != want.cut) begin
        fail($sformatf("ingress frame %0d cut %0d, expected %0d", rx_checked, got.cut, want.cut));
        return;
      end
      if (want.cut) begin
        rx_cut++;
        if (got.data.size() < 1519 || got.data.size() > 1536)
          fail($sformatf("cut frame ends after %0d bytes", got.data.size()));
        foreach (got.data[i])
        if (i < want.data.size() && got.data[i] != want.data[i]) begin
          fail($sformatf("cut frame byte %0d", i));
          break;
        end
        return;
      end
      if (want.data.size() == 64) rx_padded++;
      if (got.data.size() != want.data.size()) begin
        fail($sformatf(
             "ingress frame %0d has %0d bytes, expected %0d",
             rx_checked,
             got.data.size(),
             want.data.size()
             ));
        return;
      end
      foreach (got.data[i])
      if (got.data[i] != want.data[i]) begin
        fail($sformatf(
             "ingress frame %0d byte %0d is %02h, expected %02h",
             rx_checked,
             i,
             got.data[i],
             want.data[i]
             ));
        break;
      end
      if (got.user[$bits(host_rx_user_t)-1:0] != want.user[$bits(host_rx_user_t)-1:0])
        fail($sformatf("ingress frame %0d sideband", rx_checked));
      if (got.ts != want.ts)
        fail($sformatf("ingress frame %0d time %0d, expected %0d", rx_checked, got.ts, want.ts));
    endfunction

    // egress: frames written as the editor would, with permits and random host ready
    task automatic tx_drive();
      for (int k = 0; k < TxFrames; k++) begin
        frame_t f = new();
        int n = 1 + $urandom % 1600;
        int beats;
        int kind = $urandom % 20;
        host_tx_user_t user;
        while (!rst_n) @(negedge clk);
        tx_drop_current = 1'b0;
        user.in_port = 4'($urandom % 12);
        user.ts = {16'($urandom), 32'($urandom), 32'($urandom)};
        f.error = kind == 0 || kind == 1;
        // a one-beat frame with an error mark is the flush marker, which the editor never sends
        // for a frame, because frames leave the editor with two beats or more
        if (f.error && n <= 32) n += 32;
        beats = (n + 31) / 32;
        for (int i = 0; i < n; i++) f.data.push_back(8'($urandom));
        f.user = 128'(user);
        f.error_beat = kind == 0 ? 0 : $urandom % beats;
        @(negedge clk);
        info_valid = 1'b1;
        info = user;
        @(negedge clk);
        info_valid = 1'b0;
        // an editor that drops a copy before its first beat reports it instead
        if (kind == 2) begin
          repeat ($urandom % 4) @(negedge clk);
          info_unused = 1'b1;
          @(negedge clk);
          info_unused = 1'b0;
          tx_unused++;
          continue;
        end
        if (tx_drop_current) continue;
        if (!(f.error && f.error_beat == 0)) tx_expect.push_back(f);
        for (int b = 0; b < beats; b++) begin
          while (space == '0 || $urandom % 4 == 0) @(negedge clk);
          if (tx_drop_current) break;
          in_valid = 1'b1;
          in_beat  = '0;
          for (int i = 0; i < BeatBytes; i++)
          in_beat.data[8*i+:8] = (b * 32 + i < n) ? f.data[b*32+i] : 8'($urandom);
          in_beat.sof = b == 0;
          in_beat.eof = b == beats - 1;
          in_beat.last_byte = 5'((n - 1) % 32);
          in_beat.err = f.error && b == f.error_beat;
          @(negedge clk);
          in_valid = 1'b0;
          if (b == 0 && !tx_drop_current) tx_permits_owed++;
        end
      end
      tx_done = 1'b1;
    endtask

    task automatic tx_permit();
      forever begin
        @(negedge clk);
        permit = 1'b0;
        if (tx_permits_owed > 0 && $urandom % 3 == 0) begin
          permit = 1'b1;
          tx_permits_owed--;
        end
      end
    endtask

    task automatic tx_check();
      forever begin
        @(negedge clk);
        m_tready = $urandom % 3 != 0;
        @(posedge clk);
        if (!rst_n || !(m_tvalid && m_tready)) continue;
        if (tx_got == null) begin
          tx_got = new();
          tx_got.user = 128'(m_tuser);
        end else if (128'(m_tuser) != tx_got.user) begin
          fail("egress sideband changed inside a frame");
        end
        if (m_tkeep == '0 && m_tlast) tx_got.error = 1'b1;
        for (int i = 0; i < BeatBytes; i++) begin
          if (m_tkeep[i]) tx_got.data.push_back(m_tdata[8*i+:8]);
          if (i > 0 && m_tkeep[i] && !m_tkeep[i-1]) fail("egress tkeep not contiguous");
        end
        if (!m_tlast && m_tkeep != '1) fail("egress beat short before the end");
        if (m_tlast) begin
          tx_compare(tx_got);
          tx_got = null;
        end
      end
    endtask

    function automatic void tx_compare(frame_t got);
      frame_t want;
      int length;
      if (tx_expect.size() == 0) begin
        fail("egress frame without a frame written");
        return;
      end
      want = tx_expect.pop_front();
      tx_checked++;
      length = want.error ? want.error_beat * 32 : want.data.size();
      if (got.error != want.error) begin
        fail($sformatf(
             "egress frame %0d error end %0d, expected %0d", tx_checked, got.error, want.error));
        return;
      end
      if (want.error) tx_errors++;
      if (got.data.size() != length) begin
        fail($sformatf(
             "egress frame %0d has %0d bytes, expected %0d", tx_checked, got.data.size(), length));
        return;
      end
      foreach (got.data[i])
      if (got.data[i] != want.data[i]) begin
        fail($sformatf("egress frame %0d byte %0d", tx_checked, i));
        break;
      end
      if (got.user != want.user)
        fail(
            $sformatf(
            "egress frame %0d sideband %h, expected %h", tx_checked, got.user[83:0], want.user[83:0]
            ));
    endfunction

    // resets land inside frames on both sides; what was inside the adapters is lost
    task automatic resets();
      int rx_count = 0;
      int start_count = 0;
      for (int r = 0; r < Resets; r++) begin
        bit prompt = (r % 3 == 2 || r >= Resets - 2) && start_count < StartResets;
        bit rx_side = !prompt && rx_count < RxResets && (r % 3 == 0 || r >= RxResets + TxResets);
        bit in_reset_start = prompt && start_count % 3 == 1;
        bit early_start = prompt && start_count % 3 == 2;
        if (prompt) start_count++;
        if (rx_side) rx_count++;
        repeat (400 + $urandom % 1200) @(negedge clk);
        // a frame interrupted in a tvalid gap would come back as a new frame, so resets meet
        // ingress frames with tvalid high; the reset falls between the clock edges, away from
        // the drivers
        if (prompt) rx_hold = 1'b1;
        forever begin
          @(posedge clk);
          #100;
          if (prompt ? rx_parked : rx_side ? rx_in_frame && s_tvalid :
              tx_got != null && !(rx_busy && !s_tvalid))
            break;
        end
        // tvalid rises half a cycle before the reset, which no clock edge has sampled
        if (early_start) begin
          rx_prompt = 1'b1;
          rx_hold = 1'b0;
          @(posedge clk);
          @(negedge clk);
          #100;
        end
        rst_n = 1'b0;
        $display("reset %0d at cycle %0d", r, cycle);
        // only a frame offered when the reset comes is dropped after it, and the host keeps
        // tvalid high inside a frame until the reset has ended
        rx_steady = 1'b1;
        rx_resync = rx_busy && s_tvalid && !early_start;
        rx_expect.delete();
        rx_got = null;
        tx_lost += tx_expect.size();
        tx_expect.delete();
        tx_got = null;
        tx_permits_owed = 0;
        tx_drop_current = 1'b1;
        // a parked frame starts inside the reset or in the first cycle after it
        if (in_reset_start) begin
          rx_prompt = 1'b1;
          rx_hold = 1'b0;
        end
        repeat (3) @(negedge clk);
        if (prompt && !in_reset_start && !early_start) begin
          rx_prompt = 1'b1;
          rx_hold = 1'b0;
          @(posedge clk);
        end
        #100;
        rst_n = 1'b1;
        @(posedge clk);
        rx_steady = 1'b0;
        resets_done++;
      end
    endtask

    bit tx_drop_current;
  endclass

  host_env env;
  int rx_frames_seen;
  int rx_runts_seen;
  int rx_cuts_seen;
  int rx_resyncs_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      rx_frames_seen += int'(rx_events[0]);
      rx_runts_seen += int'(rx_events[1]);
      rx_cuts_seen += int'(rx_events[2]);
      rx_resyncs_seen += int'(rx_events[3]);
    end
  end

  initial begin
    env = new();
    rst_n = 1'b0;
    ptp_q = 80'h1234_0000_0000;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    cell_ready = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    permit = 1'b0;
    info_valid = 1'b0;
    info = '0;
    info_unused = 1'b0;
    m_tready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      env.rx_drive();
      env.rx_check();
      env.tx_drive();
      env.tx_permit();
      env.tx_check();
      env.resets();
    join_none
    while (!(env.rx_done && env.tx_done)) @(negedge clk);
    repeat (3000) @(negedge clk);
    if (env.rx_expect.size() != 0)
      fail($sformatf("%0d ingress frames never left", env.rx_expect.size()));
    if (env.tx_expect.size() != 0)
      fail($sformatf("%0d egress frames never left", env.tx_expect.size()));
    if (env.rx_checked < RxFrames / 2)
      fail($sformatf("only %0d ingress frames checked", env.rx_checked));
    if (env.tx_checked < TxFrames / 2)
      fail($sformatf("only %0d egress frames checked", env.tx_checked));
    if (env.rx_padded == 0 || env.rx_cut == 0 || env.tx_errors == 0 || env.tx_unused == 0)
      fail("a frame kind was never checked");
    if (env.resets_done != Resets)
      fail($sformatf("%0d of %0d resets done before the traffic ended", env.resets_done, Resets));
    if (env.rx_prompt_checked != StartResets)
      fail($sformatf("%0d of %0d frames started at a reset checked", env.rx_prompt_checked,
                     StartResets));
    if (env.rx_lost != rx_resyncs_seen)
      fail($sformatf("%0d frames dropped after a reset counted, %0d offered across one",
                     rx_resyncs_seen, env.rx_lost));
    // an event register cleared by a reset in the cycle after the frame end is not counted
    if (env.rx_count_frames - rx_frames_seen > Resets || rx_frames_seen > env.rx_count_frames ||
        env.rx_count_runts - rx_runts_seen > Resets || rx_runts_seen > env.rx_count_runts ||
        env.rx_count_cut - rx_cuts_seen > Resets || rx_cuts_seen > env.rx_count_cut)
      fail($sformatf(
           "ingress counts %0d/%0d/%0d, sent %0d/%0d/%0d",
           rx_frames_seen,
           rx_runts_seen,
           rx_cuts_seen,
           env.rx_count_frames,
           env.rx_count_runts,
           env.rx_count_cut
           ));
    if (errors == 0)
      $display(
          "PASS unit-host: %0d ingress frames (%0d padded, %0d cut, %0d lost to resets, %0d started at a reset), %0d egress frames (%0d ended early, %0d unused copies)",
          env.rx_checked,
          env.rx_padded,
          env.rx_cut,
          env.rx_lost,
          env.rx_prompt_checked,
          env.tx_checked,
          env.tx_errors,
          env.tx_unused
      );
    else $display("FAIL unit-host: %0d errors", errors);
    $finish;
  end

endmodule
