module tb_fwd;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam int unsigned HostPort = host_port(Cfg);
  localparam int unsigned Sets = Cfg.fdb_sets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned Groups = Cfg.num_mcast;
  localparam int unsigned Vlans = 4096;
  localparam logic [MaxPorts-1:0] AllPorts = MaxPorts'((1 << NumPorts) - 1);
  localparam longint unsigned WatchdogCycles = 4_000_000;

  typedef struct packed {
    logic valid;
    logic is_static;
    logic age;
    logic mcast;
    logic [7:0] dest;
    logic [VidW-1:0] vid;
    logic [MacW-1:0] mac;
  } entry_t;

  typedef struct {
    frame_desc_t desc;
    int gap;
  } send_item_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  frame_desc_t in_desc;
  logic out_valid;
  logic out_ready;
  frame_desc_t out_desc;
  csr_cfg_t csr_cfg;
  logic [MaxPorts-1:0] port_up;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t fault;
  logic init_done;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  tsn_fwd #(
      .Cfg  (Cfg),
      .req_t(tbl_req_t),
      .rsp_t(tbl_rsp_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_desc       (in_desc),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_desc      (out_desc),
      .csr_cfg       (csr_cfg),
      .port_up       (port_up),
      .repl_re       (),
      .repl_stream   (),
      .repl_ports    ('0),
      .tbl_req       (tbl_req),
      .tbl_rsp       (tbl_rsp),
      .fault         (fault),
      .init_done     (init_done),
      .fail_safe     (1'b0),
      .fail_safe_mark('0),
      .fail_safe_drop(),
      .scrub_req     (scrub_req),
      .scrub_rsp     (scrub_rsp)
  );

  // reference model of the tables and forwarding rules
  class fwd_model;
    entry_t m_fdb[Sets][4];
    bit m_fdb_bad[Sets][4];
    logic [MaxPorts-1:0] m_vlan_member[Vlans];
    logic [MaxPorts-1:0] m_vlan_untag[Vlans];
    bit m_vlan_valid[Vlans];
    bit m_vlan_bad[Vlans];
    logic [MaxPorts-1:0] m_group[Groups];
    bit m_group_bad[Groups];
    int unsigned m_age_set;
    bit touched_set[int unsigned];

    int stats_flood;
    int stats_ipv;
    int stats_unicast;
    int stats_group;
    int stats_filtered;
    int stats_learned;

    // set index as specified: bit i is the parity of key bits i, i+SetW, ... of {vid, mac}
    static function int unsigned set_of(logic [MacW-1:0] mac, logic [VidW-1:0] vid);
      logic [VidW+MacW-1:0] key;
      logic [SetW-1:0] index;
      key   = {vid, mac};
      index = '0;
      for (int i = 0; i < SetW; i++) begin
        for (int j = i; j < VidW + MacW; j += SetW) index[i] = index[i] ^ key[j];
      end
      return 32'(index);
    endfunction

    // learning on one bucket, by the replacement rule
    static function void learn_bucket(ref entry_t bucket[4], ref bit bad[4],
                                      input logic [MacW-1:0] mac, input logic [VidW-1:0] vid,
                                      input int port);
      int hit;
      int victim;
      entry_t fresh;
      hit = -1;
      for (int w = 0; w < 4; w++) begin
        if (hit < 0 && bucket[w].valid && !bad[w] && bucket[w].mac == mac && bucket[w].vid == vid)
          hit = w;
      end
      fresh = '{
          valid: 1'b1,
          is_static: 1'b0,
          age: 1'b1,
          mcast: 1'b0,
          dest: 8'(port),
          vid: vid,
          mac: mac
      };
      if (hit >= 0) begin
        if (!bucket[hit].is_static) begin
          bucket[hit] = fresh;
          bad[hit] = 1'b0;
        end
        return;
      end
      victim = -1;
      for (int w = 0; w < 4; w++) if (victim < 0 && (!bucket[w].valid || bad[w])) victim = w;
      for (int w = 0; w < 4; w++)
      if (victim < 0 && !bucket[w].is_static && !bucket[w].age) victim = w;
      for (int w = 0; w < 4; w++) if (victim < 0 && !bucket[w].is_static) victim = w;
      if (victim >= 0) begin
        bucket[victim] = fresh;
        bad[victim] = 1'b0;
      end
    endfunction

    function void age_bucket(int unsigned set);
      for (int w = 0; w < 4; w++) begin
        if (m_fdb_bad[set][w] || !m_fdb[set][w].valid) begin
          m_fdb[set][w] = '0;
        end else if (m_fdb[set][w].is_static || m_fdb[set][w].age) begin
          m_fdb[set][w].age = 1'b0;
        end else begin
          m_fdb[set][w] = '0;
        end
        m_fdb_bad[set][w] = 1'b0;
      end
    endfunction

    // forwarding rules; returns the expected output and applies learning to the model
    function frame_desc_t model_frame(frame_desc_t d, csr_cfg_t cfg, logic [MaxPorts-1:0] up);
      frame_desc_t e;
      int p;
      logic [VidW-1:0] vid;
      logic [VidW-1:0] key;
      logic [2:0] pcp;
      logic [MaxPorts-1:0] member;
      logic [MaxPorts-1:0] untag;
      logic [MaxPorts-1:0] usable;
      logic [MaxPorts-1:0] mask;
      bit direct;
      bit filtered;
      int unsigned set;
      int hit;
      e = d;
      if (d.drop != DropNone) return e;
      p = int'(d.in_port);
      if (cfg.vlan_aware) begin
        vid = (d.parse.vlan_valid && d.parse.vid != 0) ? d.parse.vid : cfg.pvid[p];
        key = vid;
      end else begin
        vid = d.parse.vlan_valid ? d.parse.vid : cfg.pvid[p];
        key = '0;
      end
      pcp = d.parse.vlan_valid ? d.parse.pcp : cfg.default_pcp[p];
      direct = p == HostPort && d.host_mask != '0;
      if (cfg.vlan_aware) begin
        if (m_vlan_valid[vid] && !m_vlan_bad[vid]) begin
          member = m_vlan_member[vid];
          untag  = m_vlan_untag[vid];
        end else begin
          member = '0;
          untag  = '0;
        end
      end else begin
        member = '1;
        untag  = '0;
      end
      filtered = !direct && cfg.ingress_filter[p] && !member[p];
      usable = cfg.port_enable & up & AllPorts;
      usable[p] = 1'b0;
      if (direct) begin
        mask = d.host_mask & usable;
      end else if (d.parse.dmac == '1) begin
        mask = member & usable;
        stats_flood++;
      end else begin
        set = fwd_model::set_of(d.parse.dmac, key);
        hit = -1;
        for (int w = 0; w < 4; w++) begin
          if (hit < 0 && m_fdb[set][w].valid && !m_fdb_bad[set][w] &&
              m_fdb[set][w].mac == d.parse.dmac && m_fdb[set][w].vid == key)
            hit = w;
        end
        if (hit < 0) begin
          mask = member & usable;
          stats_flood++;
        end else if (m_fdb[set][hit].mcast) begin
          int unsigned g;
          g = int'(m_fdb[set][hit].dest) % Groups;
          mask = (m_group_bad[g] ? '1 : m_group[g]) & member & usable;
          stats_group++;
        end else begin
          mask = (int'(m_fdb[set][hit].dest) < NumPorts) ? MaxPorts'(1) << m_fdb[set][hit].dest : '0;
          mask = mask & member & usable;
          stats_unicast++;
        end
      end
      if (filtered) begin
        mask = '0;
        stats_filtered++;
      end
      e.vid = vid;
      e.pcp = pcp;
      // a valid internal priority value from the stream gate selects the class of every copy
      e.tclass = cfg.pcp_class[d.ipv_valid ? d.ipv : pcp];
      if (d.ipv_valid && d.ipv != pcp) stats_ipv++;
      e.port_mask = mask;
      e.untag_mask = untag;
      e.rtag_strip_mask = '0;
      e.drop = filtered ? DropFilter : DropNone;
      if (!direct && !filtered && cfg.learn_enable[p] && !d.parse.smac[40]) begin
        set = fwd_model::set_of(d.parse.smac, key);
        fwd_model::learn_bucket(m_fdb[set], m_fdb_bad[set], d.parse.smac, key, p);
        touched_set[set] = 1'b1;
        stats_learned++;
      end
      return e;
    endfunction


    static function frame_desc_t random_desc(int port);
      logic [$bits(frame_desc_t)-1:0] raw;
      frame_desc_t d;
      for (int i = 0; i < $bits(frame_desc_t); i++) raw[i] = 1'($urandom());
      d = raw;
      d.drop = DropNone;
      d.host_mask = '0;
      d.in_port = PortW'(port);
      d.parse.vlan_valid = 1'b0;
      return d;
    endfunction

    static function bit bucket_equal(entry_t a[4], bit abad[4], entry_t b[4], bit bbad[4]);
      for (int w = 0; w < 4; w++) begin
        if (abad[w] != bbad[w]) return 1'b0;
        if (!abad[w] && a[w] != b[w]) return 1'b0;
      end
      return 1'b1;
    endfunction

    send_item_t  send_q[$];
    frame_desc_t exp_q [$];

    function void enqueue(frame_desc_t d, int gap, csr_cfg_t cfg, logic [MaxPorts-1:0] up);
      send_item_t item;
      item.desc = d;
      item.gap  = gap;
      send_q.push_back(item);
      exp_q.push_back(model_frame(d, cfg, up));
    endfunction

    // empty when the bucket read back matches the model and holds no key twice
    function string bucket_problem(int unsigned set, entry_t got[4], bit got_bad[4]);
      string problem;
      problem = "";
      if (!bucket_equal(got, got_bad, m_fdb[set], m_fdb_bad[set])) begin
        for (int w = 0; w < 4; w++) begin
          $display("  set %0d way %0d: got %h bad %0d, model %h bad %0d", set, w, got[w],
                   got_bad[w], m_fdb[set][w], m_fdb_bad[set][w]);
        end
        problem = $sformatf("FDB set %0d differs from the model", set);
      end
      for (int a = 0; a < 4; a++) begin
        for (int b = a + 1; b < 4; b++) begin
          if (got[a].valid && got[b].valid && !got_bad[a] && !got_bad[b] &&
              got[a].mac == got[b].mac && got[a].vid == got[b].vid)
            problem = $sformatf("duplicate key in set %0d ways %0d and %0d", set, a, b);
        end
      end
      return problem;
    endfunction
  endclass

  fwd_model model;

  // run bookkeeping
  longint unsigned accept_cycles[$];
  longint unsigned cycle;
  int errors;
  int frames_checked;
  int out_ready_percent;
  int stats_race_orders[int];
  fault_t fault_log[$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic logic [MacW-1:0] mac_in_set(logic [MacW-1:0] mac, logic [VidW-1:0] vid,
                                                 int unsigned set);
    logic [MacW-1:0] result;
    result = mac;
    result[SetW-1:0] = result[SetW-1:0] ^ SetW'(fwd_model::set_of(mac, vid) ^ set);
    return result;
  endfunction

  function automatic logic [MacW-1:0] unicast_mac();
    logic [MacW-1:0] mac;
    mac = {$urandom(), 16'($urandom())};
    mac[40] = 1'b0;
    return mac;
  endfunction

  task automatic send(frame_desc_t d, int gap);
    model.enqueue(d, gap, csr_cfg, port_up);
  endtask

  // With aging running under traffic the model applies each frame in the cycle its lookup is
  // issued and each aging visit in the cycle the visit is issued. Only the visit timing is
  // taken from the design, because it depends on idle slots that no port shows.
  bit late_model;
  frame_desc_t late_desc[$];
  longint unsigned late_cycle[$];
  int unsigned recent_visit_set[$];
  longint unsigned recent_visit_cycle[$];
  int unsigned recent_learn_set[$];
  longint unsigned recent_learn_cycle[$];
  int near_races;
  longint unsigned age_enabled_cycles;

  always @(posedge clk) begin
    if (!rst_n) age_enabled_cycles <= 0;
    else if (csr_cfg.age_enable) age_enabled_cycles <= age_enabled_cycles + 1;
  end

  task automatic send_late(frame_desc_t d, int gap);
    send_item_t item;
    item.desc = d;
    item.gap  = gap;
    model.send_q.push_back(item);
  endtask

  function automatic void note_race(int unsigned set, longint unsigned at, bit is_visit);
    if (is_visit) begin
      foreach (recent_learn_set[i])
      if (recent_learn_set[i] == set && at - recent_learn_cycle[i] <= 4) near_races++;
      recent_visit_set.push_back(set);
      recent_visit_cycle.push_back(at);
      if (recent_visit_set.size() > 8) begin
        void'(recent_visit_set.pop_front());
        void'(recent_visit_cycle.pop_front());
      end
    end else begin
      foreach (recent_visit_set[i])
      if (recent_visit_set[i] == set && at - recent_visit_cycle[i] <= 4) near_races++;
      recent_learn_set.push_back(set);
      recent_learn_cycle.push_back(at);
      if (recent_learn_set.size() > 8) begin
        void'(recent_learn_set.pop_front());
        void'(recent_learn_cycle.pop_front());
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && late_model) begin
      if (in_valid && in_ready) begin
        late_desc.push_back(in_desc);
        late_cycle.push_back(cycle + 2);
      end
      if (late_cycle.size() > 0 && late_cycle[0] == cycle) begin
        frame_desc_t d;
        d = late_desc.pop_front();
        void'(late_cycle.pop_front());
        model.exp_q.push_back(model.model_frame(d, csr_cfg, port_up));
        note_race(fwd_model::set_of(d.parse.smac, '0), cycle + 1, 1'b0);
      end
      if (dut.u_fdb.age_issue) begin
        note_race(model.m_age_set, cycle, 1'b1);
        model.age_bucket(model.m_age_set);
        model.m_age_set = (model.m_age_set + 1) % Sets;
      end
    end
  end

  // source keys chosen just in time to land on the sets the sweep is about to visit, six
  // keys a set so that the sets fill up and replacement depends on the age bits
  task automatic aging_soak(int count, int period, int preload);
    logic [MacW-1:0] base[6];
    longint unsigned enabled_at_start;
    for (int k = 0; k < 6; k++) base[k] = unicast_mac();
    // entries already past one visit ahead of the sweep, so the visit removes them
    for (int i = 0; i < preload; i++) begin
      int unsigned set;
      set = (model.m_age_set + i) % Sets;
      for (int k = 0; k < 2; k++) begin
        fdb_write(set, k,
                  '{
                      valid: 1'b1,
                      is_static: 1'b0,
                      age: 1'b0,
                      mcast: 1'b0,
                      dest: 8'($urandom_range(0, NumPorts - 1)),
                      vid: '0,
                      mac: mac_in_set(base[k], '0, set)
                  },
                  2'b00);
      end
    end
    late_model = 1'b1;
    csr_cfg.age_period = 32'(period);
    repeat (3) @(negedge clk);
    enabled_at_start   = age_enabled_cycles;
    csr_cfg.age_enable = 1'b1;
    for (int n = 0; n < count; n++) begin
      frame_desc_t d;
      int unsigned target;
      while (model.send_q.size() != 0) @(posedge clk);
      target = (model.m_age_set + $urandom_range(0, 1)) % Sets;
      d = fwd_model::random_desc($urandom_range(0, NumPorts - 1));
      d.parse.smac = mac_in_set(base[$urandom_range(0, 5)], '0, target);
      d.parse.dmac = ($urandom_range(0, 2) != 0) ?
          mac_in_set(base[$urandom_range(0, 5)], '0, target) : '1;
      send_late(d, $urandom_range(0, 3));
    end
    quiesce();
    // stop after whole periods, so the next window starts with a visit again
    while ((age_enabled_cycles - enabled_at_start) % longint'(period) != 0) @(negedge clk);
    csr_cfg.age_enable = 1'b0;
    repeat (8) @(negedge clk);
    late_model = 1'b0;
    check_all_sets();
  endtask

  // visits counted over a window of the given length, applied to the model as they happen
  int period_visits;

  always @(posedge clk) begin
    if (rst_n && dut.u_fdb.age_issue) period_visits <= period_visits + 1;
  end

  task automatic count_visits(int window, int low, int high, string what);
    int first;
    first = period_visits;
    repeat (window) @(negedge clk);
    if (period_visits - first < low || period_visits - first > high)
      fail($sformatf(
           "%s: %0d aging visits in %0d cycles, wanted %0d to %0d",
           what,
           period_visits - first,
           window,
           low,
           high
           ));
  endtask

  // a new period applies at once, whether it is written while aging is off or on
  task automatic aging_period_change();
    late_model = 1'b1;
    csr_cfg.age_period = 32'd1_000_000;
    repeat (3) @(negedge clk);
    csr_cfg.age_enable = 1'b1;
    count_visits(40, 1, 1, "long period");
    csr_cfg.age_enable = 1'b0;
    csr_cfg.age_period = 32'd4;
    repeat (3) @(negedge clk);
    csr_cfg.age_enable = 1'b1;
    count_visits(400, 99, 101, "period lowered while aging was off");
    csr_cfg.age_period = 32'd1_000_000;
    count_visits(60, 0, 2, "period raised");
    csr_cfg.age_period = 32'd5;
    count_visits(500, 98, 101, "period lowered while aging was on");
    csr_cfg.age_enable = 1'b0;
    repeat (8) @(negedge clk);
    late_model = 1'b0;
    check_all_sets();
  endtask

  // input driver
  int wait_count;
  bit accepted;

  initial begin
    in_valid = 1'b0;
    in_desc = '0;
    wait_count = 0;
    forever begin
      @(negedge clk);
      if (in_valid && accepted) begin
        in_valid = 1'b0;
        accepted = 1'b0;
      end
      if (!in_valid && model.send_q.size() > 0) begin
        if (wait_count < model.send_q[0].gap) begin
          wait_count++;
        end else begin
          wait_count = 0;
          in_desc = model.send_q[0].desc;
          in_valid = 1'b1;
          void'(model.send_q.pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      accepted <= 1'b1;
      accept_cycles.push_back(cycle);
    end
    if (rst_n && !init_done && in_ready) fail("in_ready ahead of init_done");
  end

  // output monitor
  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 99) < out_ready_percent);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (rst_n && out_valid && out_ready) begin
      frame_desc_t e;
      if (model.exp_q.size() == 0) begin
        fail("unexpected output frame");
      end else begin
        e = model.exp_q.pop_front();
        frames_checked++;
        if (out_desc !== e) begin
          fail($sformatf(
               "frame port %0d drop %0d/%0d mask %h/%h untag %h/%h vid %h/%h pcp %0d/%0d tc %0d/%0d",
               e.in_port,
               out_desc.drop,
               e.drop,
               out_desc.port_mask,
               e.port_mask,
               out_desc.untag_mask,
               e.untag_mask,
               out_desc.vid,
               e.vid,
               out_desc.pcp,
               e.pcp,
               out_desc.tclass,
               e.tclass
               ));
        end
      end
    end
    if (rst_n && fault.valid) fault_log.push_back(fault);
  end

  task automatic quiesce();
    int guard;
    guard = 0;
    while ((model.send_q.size() > 0 || in_valid || model.exp_q.size() > 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("pipeline did not drain");
    repeat (4) @(posedge clk);
  endtask

  // table access
  // one process drives the table port, so callers stay small
  bit tbl_go;
  bit tbl_go_write;
  int tbl_go_sel;
  int tbl_go_index;
  logic [127:0] tbl_go_wdata;
  logic [127:0] tbl_back_rdata;
  bit tbl_back_error;

  initial begin
    int guard;
    tbl_req = '0;
    scrub_req = '0;
    tbl_go  = 1'b0;
    forever begin
      wait (tbl_go);
      @(negedge clk);
      tbl_req.valid = 1'b1;
      tbl_req.write = tbl_go_write;
      tbl_req.table_sel = 4'(tbl_go_sel);
      tbl_req.index = 16'(tbl_go_index);
      tbl_req.wdata = tbl_go_wdata;
      @(negedge clk);
      tbl_req.valid = 1'b0;
      guard = 0;
      // sampled at the edge, so these are the values of the cycle before it
      do begin
        @(posedge clk);
        guard++;
      end while (!tbl_rsp.valid && guard < 1000);
      if (guard >= 1000) fail("table access timed out");
      tbl_back_rdata = tbl_rsp.rdata;
      tbl_back_error = tbl_rsp.error;
      tbl_go = 1'b0;
    end
  end

  // scrub requests taken and answered, sampled at the clock edge
  int scrub_takes = 0;
  int scrub_dones = 0;
  longint unsigned scrub_take_cycle;
  longint unsigned scrub_done_cycle;
  bit scrub_done_cancelled;

  always @(posedge clk) begin
    if (rst_n && scrub_req.valid && scrub_rsp.ready) begin
      scrub_takes++;
      scrub_take_cycle = cycle;
    end
    if (rst_n && scrub_rsp.done) begin
      scrub_dones++;
      scrub_done_cycle = cycle;
      scrub_done_cancelled = scrub_rsp.cancelled;
    end
  end

  function automatic int faults_since(int first, fault_class_e fault_class, logic [15:0] index);
    int n;
    n = 0;
    for (int i = first; i < fault_log.size(); i++) begin
      if (fault_log[i].fault_class == fault_class && fault_log[i].index == index) n++;
    end
    return n;
  endfunction

  // one scrub of a VLAN or group word, answered three cycles after it is taken; a table write
  // can be started in the cycle the request is made
  task automatic scrub(input int table_sel, input int index, input bit with_write,
                       input logic [127:0] write_data, output bit cancelled);
    int takes;
    int dones;
    takes = scrub_takes;
    dones = scrub_dones;
    @(negedge clk);
    if (with_write) begin
      tbl_go_write = 1'b1;
      tbl_go_sel = table_sel;
      tbl_go_index = index;
      tbl_go_wdata = write_data;
      tbl_go = 1'b1;
      @(negedge clk);
    end
    scrub_req.valid = 1'b1;
    scrub_req.table_sel = 4'(table_sel);
    scrub_req.index = 16'(index);
    @(negedge clk);
    while (scrub_takes == takes) @(negedge clk);
    scrub_req = '0;
    while (scrub_dones == dones) @(negedge clk);
    if (scrub_done_cycle - scrub_take_cycle != 3)
      fail($sformatf("scrub %0d/%0d answered %0d cycles after it was taken", table_sel, index,
                     scrub_done_cycle - scrub_take_cycle));
    cancelled = scrub_done_cancelled;
    if (with_write) wait (!tbl_go);
  endtask

  task automatic tbl_access(input bit write, input int sel, input int index,
                            input logic [127:0] wdata, output logic [127:0] rdata,
                            output bit error);
    tbl_go_write = write;
    tbl_go_sel = sel;
    tbl_go_index = index;
    tbl_go_wdata = wdata;
    tbl_go = 1'b1;
    wait (!tbl_go);
    rdata = tbl_back_rdata;
    error = tbl_back_error;
  endtask

  task automatic fdb_write(int unsigned set, int way, entry_t entry, logic [1:0] inject);
    logic [127:0] rdata;
    bit error;
    tbl_access(1'b1, 0, int'(set * 4 + way), {inject, 54'b0, entry}, rdata, error);
    if (error) fail("FDB write reported an error");
    model.m_fdb[set][way] = entry;
    model.m_fdb_bad[set][way] = inject[1];
    model.touched_set[set] = 1'b1;
  endtask

  task automatic vlan_write(int vid, bit valid, logic [MaxPorts-1:0] member,
                            logic [MaxPorts-1:0] untag, logic [1:0] inject);
    logic [127:0] rdata;
    bit error;
    tbl_access(1'b1, 1, vid, {inject, 99'b0, valid, untag, member}, rdata, error);
    if (error) fail("VLAN write reported an error");
    model.m_vlan_valid[vid] = valid;
    model.m_vlan_member[vid] = member;
    model.m_vlan_untag[vid] = untag;
    model.m_vlan_bad[vid] = inject[1];
  endtask

  task automatic group_write(int group, logic [MaxPorts-1:0] mask, logic [1:0] inject);
    logic [127:0] rdata;
    bit error;
    tbl_access(1'b1, 2, group, {inject, 113'b0, mask}, rdata, error);
    if (error) fail("group write reported an error");
    model.m_group[group] = mask;
    model.m_group_bad[group] = inject[1];
  endtask

  task automatic read_bucket(int unsigned set, output entry_t bucket[4], output bit bad[4]);
    logic [127:0] rdata;
    bit error;
    for (int w = 0; w < 4; w++) begin
      tbl_access(1'b0, 0, int'(set * 4 + w), '0, rdata, error);
      bucket[w] = rdata[71:0];
      bad[w] = error;
      if (rdata[127:72] != '0) fail("FDB read returned bits above the entry");
    end
  endtask

  task automatic check_set(int unsigned set);
    entry_t got[4];
    bit got_bad[4];
    string problem;
    read_bucket(set, got, got_bad);
    problem = model.bucket_problem(set, got, got_bad);
    if (problem != "") fail(problem);
  endtask

  task automatic check_touched();
    foreach (model.touched_set[s]) check_set(s);
  endtask

  task automatic check_all_sets();
    for (int unsigned s = 0; s < Sets; s++) check_set(s);
  endtask

  // aging: one visit per period while enabled, the first in the first enabled cycle
  task automatic run_aging(int period, int visits);
    csr_cfg.age_period = 32'(period);
    repeat (3) @(negedge clk);
    csr_cfg.age_enable = 1'b1;
    repeat (period * visits) @(negedge clk);
    csr_cfg.age_enable = 1'b0;
    repeat (8) @(negedge clk);
    for (int v = 0; v < visits; v++) begin
      model.age_bucket(model.m_age_set);
      model.m_age_set = (model.m_age_set + 1) % Sets;
    end
  endtask

  // default configuration: VLAN-unaware, every port enabled, up and learning
  task automatic base_config();
    csr_cfg = '0;
    csr_cfg.port_enable = AllPorts;
    csr_cfg.learn_enable = AllPorts;
    for (int p = 0; p < MaxPorts; p++) begin
      csr_cfg.pvid[p] = VidW'($urandom_range(1, 4094));
      csr_cfg.default_pcp[p] = 3'($urandom());
    end
    for (int c = 0; c < NumClasses; c++) csr_cfg.pcp_class[c] = ClassW'($urandom());
    csr_cfg.age_period = 32'd100;
    port_up = AllPorts;
  endtask

  // random traffic from a pool of stations
  logic [MacW-1:0] station_mac[48];
  int station_port[48];
  logic [MacW-1:0] static_macs[$];
  logic [MacW-1:0] group_macs[$];

  task automatic random_traffic(int count, int gap_max, int vid_pool_size, logic [VidW-1:0] vids[]);
    for (int n = 0; n < count; n++) begin
      frame_desc_t d;
      int s;
      int kind;
      s = $urandom_range(0, 47);
      if ($urandom_range(0, 19) == 0) station_port[s] = $urandom_range(0, NumPorts - 1);
      d = fwd_model::random_desc(station_port[s]);
      d.parse.smac = station_mac[s];
      kind = $urandom_range(0, 99);
      if (kind < 50) d.parse.dmac = station_mac[$urandom_range(0, 47)];
      else if (kind < 60) d.parse.dmac = '1;
      else if (kind < 70 && static_macs.size() > 0)
        d.parse.dmac = static_macs[$urandom_range(0, static_macs.size()-1)];
      else if (kind < 80 && group_macs.size() > 0)
        d.parse.dmac = group_macs[$urandom_range(0, group_macs.size()-1)];
      else if (kind < 85) d.parse.dmac = {8'h01, 8'h00, 8'h5e, 24'($urandom())};
      else d.parse.dmac = unicast_mac();
      if ($urandom_range(0, 9) == 0) d.parse.smac[40] = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        d.parse.vlan_valid = 1'b1;
        d.parse.vid = (vid_pool_size > 0 && $urandom_range(0, 9) != 0) ?
            vids[$urandom_range(0, vid_pool_size-1)] : VidW'($urandom());
        if ($urandom_range(0, 9) == 0) d.parse.vid = '0;
      end
      if (d.in_port == PortW'(HostPort) && $urandom_range(0, 2) == 0)
        d.host_mask = MaxPorts'($urandom());
      if ($urandom_range(0, 14) == 0) d.drop = drop_e'($urandom_range(1, 6));
      send(d, $urandom_range(0, gap_max));
    end
    quiesce();
  endtask

  // bursts of frames whose source and destination keys share one set
  task automatic hazard_bursts(int spacing, int runs);
    for (int r = 0; r < runs; r++) begin
      int unsigned set;
      logic [MacW-1:0] keys[8];
      int burst;
      set = $urandom_range(0, Sets - 1);
      for (int k = 0; k < 8; k++) keys[k] = mac_in_set(unicast_mac(), '0, set);
      burst = 12;
      accept_cycles.delete();
      for (int n = 0; n < burst; n++) begin
        frame_desc_t d;
        d = fwd_model::random_desc($urandom_range(0, NumPorts - 1));
        d.parse.smac = keys[$urandom_range(0, 7)];
        d.parse.dmac = keys[$urandom_range(0, 7)];
        send(d, (n == 0) ? 0 : spacing - 1);
      end
      quiesce();
      for (int n = 1; n < accept_cycles.size(); n++) begin
        if (accept_cycles[n] - accept_cycles[n-1] != longint'(spacing))
          fail($sformatf(
               "frames accepted %0d cycles apart, wanted %0d",
               accept_cycles[n] - accept_cycles[n-1],
               spacing
               ));
      end
      if (accept_cycles.size() != burst) fail("hazard burst lost a frame");
      check_set(set);
    end
  endtask

  // a table write to a bucket while learning updates of that bucket are in flight
  task automatic table_write_race(int delay);
    int unsigned set;
    logic [MacW-1:0] keys[6];
    int ports[6];
    entry_t prior[4];
    bit prior_bad[4];
    entry_t written;
    int way;
    entry_t got[4];
    bit got_bad[4];
    bit matched;
    logic [127:0] rdata;
    bit error;
    set = $urandom_range(0, Sets - 1);
    for (int k = 0; k < 6; k++) keys[k] = mac_in_set(unicast_mac(), '0, set);
    // two ways filled beforehand so the learns also replace
    for (int w = 0; w < 4; w++) begin
      model.m_fdb[set][w] = '0;
      model.m_fdb_bad[set][w] = 1'b0;
    end
    fdb_write(set, 0,
              '{
                  valid: 1'b1,
                  is_static: 1'b0,
                  age: 1'b0,
                  mcast: 1'b0,
                  dest: 8'd3,
                  vid: '0,
                  mac: mac_in_set(unicast_mac(), '0, set)
              },
              2'b00);
    for (int w = 1; w < 4; w++) fdb_write(set, w, '0, 2'b00);
    prior = model.m_fdb[set];
    prior_bad = model.m_fdb_bad[set];
    way = $urandom_range(0, 3);
    written = '{
        valid: 1'b1,
        is_static: 1'b1,
        age: 1'b0,
        mcast: 1'b0,
        dest: 8'd5,
        vid: '0,
        mac: mac_in_set(unicast_mac(), '0, set)
    };
    for (int n = 0; n < 6; n++) begin
      frame_desc_t d;
      ports[n] = $urandom_range(0, NumPorts - 2);
      d = fwd_model::random_desc(ports[n]);
      d.parse.smac = keys[n];
      d.parse.dmac = '1;
      send(d, $urandom_range(1, 4));
    end
    repeat (delay) @(negedge clk);
    tbl_access(1'b1, 0, int'(set * 4 + way), {2'b00, 54'b0, written}, rdata, error);
    quiesce();
    read_bucket(set, got, got_bad);
    matched = 1'b0;
    for (int k = 0; k <= 6 && !matched; k++) begin
      entry_t cand[4];
      bit cand_bad[4];
      cand = prior;
      cand_bad = prior_bad;
      for (int n = 0; n < 6; n++) begin
        if (n == k) begin
          cand[way] = written;
          cand_bad[way] = 1'b0;
        end
        fwd_model::learn_bucket(cand, cand_bad, keys[n], '0, ports[n]);
      end
      if (k == 6) begin
        cand[way] = written;
        cand_bad[way] = 1'b0;
      end
      if (fwd_model::bucket_equal(got, got_bad, cand, cand_bad)) begin
        matched = 1'b1;
        stats_race_orders[k]++;
        model.m_fdb[set] = got;
        model.m_fdb_bad[set] = got_bad;
      end
    end
    if (!matched) begin
      for (int w = 0; w < 4; w++) $display("  set %0d way %0d: got %h", set, w, got[w]);
      fail($sformatf("table write racing learns on set %0d fits no order", set));
    end
  endtask

  task automatic learn_from(logic [MacW-1:0] mac, int gap);
    frame_desc_t d;
    d = fwd_model::random_desc($urandom_range(0, NumPorts - 1));
    d.parse.smac = mac;
    d.parse.dmac = '1;
    send(d, gap);
  endtask

  function automatic bit fault_seen(fault_class_e fault_class, logic [15:0] index);
    foreach (fault_log[i]) begin
      if (fault_log[i].fault_class == fault_class && fault_log[i].index == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int fault_count(fault_class_e fault_class, logic [15:0] index);
    int n;
    n = 0;
    foreach (fault_log[i]) begin
      if (fault_log[i].fault_class == fault_class && fault_log[i].index == index) n++;
    end
    return n;
  endfunction

  initial begin
    logic [127:0] rdata;
    bit error;
    logic [VidW-1:0] no_vids[];
    logic [VidW-1:0] vids[];
    longint unsigned init_cycles;
    int unsigned ecc_set;
    logic [MacW-1:0] ecc_mac;
    logic [MacW-1:0] bad_mac;
    int unsigned bad_set;
    logic [MacW-1:0] pair_mac;
    int unsigned pair_set;
    logic [15:0] allowed_faults[$];
    fault_class_e allowed_class[$];
    int unsigned full_set;
    int unsigned static_set;
    logic [MacW-1:0] full_keys[8];

    void'($urandom(32'h5eed_f00d));
    model = new();
    errors = 0;
    frames_checked = 0;
    cycle = 0;
    out_ready_percent = 100;
    accepted = 1'b0;
    late_model = 1'b0;
    period_visits = 0;
    model.m_age_set = 0;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < 4; w++) begin
        model.m_fdb[s][w] = '0;
        model.m_fdb_bad[s][w] = 1'b0;
      end
    end
    for (int v = 0; v < Vlans; v++) begin
      model.m_vlan_valid[v] = 1'b0;
      model.m_vlan_member[v] = '0;
      model.m_vlan_untag[v] = '0;
      model.m_vlan_bad[v] = 1'b0;
    end
    for (int g = 0; g < Groups; g++) begin
      model.m_group[g] = '0;
      model.m_group_bad[g] = 1'b0;
    end
    for (int s = 0; s < 48; s++) begin
      station_mac[s]  = unicast_mac();
      station_port[s] = $urandom_range(0, NumPorts - 1);
    end
    base_config();

    // reset and initialisation walk
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!init_done && init_cycles < 20000) begin
      @(posedge clk);
      init_cycles++;
    end
    if (!init_done) fail("init_done never rose");
    check_all_sets();
    for (int i = 0; i < 64; i++) begin
      int v;
      v = (i == 0) ? 0 : (i == 1) ? Vlans - 1 : $urandom_range(0, Vlans - 1);
      tbl_access(1'b0, 1, v, '0, rdata, error);
      if (rdata != '0 || error) fail($sformatf("VLAN %0d not clear after init", v));
    end
    for (int g = 0; g < Groups; g += 17) begin
      tbl_access(1'b0, 2, g, '0, rdata, error);
      if (rdata != '0 || error) fail($sformatf("group %0d not clear after init", g));
    end
    tbl_access(1'b0, 0, Sets * 4, '0, rdata, error);
    if (!error) fail("FDB index out of range not refused");
    tbl_access(1'b0, 7, 0, '0, rdata, error);
    if (!error) fail("unknown table not refused");

    // VLAN-unaware learning and forwarding under backpressure
    no_vids = new[1];
    no_vids[0] = '0;
    out_ready_percent = 70;
    random_traffic(800, 3, 0, no_vids);
    check_touched();

    // ports down and disabled, host port enable
    port_up = AllPorts & MaxPorts'($urandom());
    port_up[0] = 1'b1;
    csr_cfg.port_enable = AllPorts & ~MaxPorts'(13'b0_0000_0100_0000);
    csr_cfg.port_enable[HostPort] = 1'b0;
    csr_cfg.learn_enable[4] = 1'b0;
    random_traffic(400, 2, 0, no_vids);
    port_up = AllPorts;
    csr_cfg.port_enable = AllPorts;
    csr_cfg.learn_enable = AllPorts;
    check_touched();

    // static entries, multicast groups
    for (int g = 0; g < 8; g++) group_write(g * 31, MaxPorts'($urandom()), 2'b00);
    for (int i = 0; i < 12; i++) begin
      logic [MacW-1:0] mac;
      int unsigned set;
      int way;
      entry_t e;
      if (i < 6) begin
        mac = unicast_mac();
        e = '{
            valid: 1'b1,
            is_static: 1'b1,
            age: 1'b0,
            mcast: 1'b0,
            dest: 8'($urandom_range(0, NumPorts - 1)),
            vid: '0,
            mac: mac
        };
        static_macs.push_back(mac);
      end else begin
        mac = {8'h01, 8'h80, 8'hc2, 24'($urandom())};
        e = '{
            valid: 1'b1,
            is_static: 1'b1,
            age: 1'b0,
            mcast: 1'b1,
            dest: 8'((i - 6) * 31),
            vid: '0,
            mac: mac
        };
        group_macs.push_back(mac);
      end
      set = fwd_model::set_of(mac, '0);
      way = $urandom_range(0, 3);
      fdb_write(set, way, e, 2'b00);
    end
    // a station whose address is static on another port must not move it
    station_mac[0] = static_macs[0];
    random_traffic(600, 2, 0, no_vids);
    check_touched();

    // VLAN-aware: membership, untagged sets, ingress filtering, VLAN keys
    vids = new[5];
    vids[0] = 12'd1;
    vids[1] = 12'd10;
    vids[2] = 12'd20;
    vids[3] = 12'd100;
    vids[4] = 12'd4094;
    foreach (vids[i]) begin
      logic [MaxPorts-1:0] member;
      member = AllPorts & MaxPorts'($urandom()) | MaxPorts'(1 << HostPort);
      vlan_write(int'(vids[i]), 1'b1, member, member & MaxPorts'($urandom()), 2'b00);
    end
    vlan_write(200, 1'b0, AllPorts, AllPorts, 2'b00);
    csr_cfg.vlan_aware = 1'b1;
    for (int p = 0; p < MaxPorts; p++) begin
      csr_cfg.pvid[p] = ($urandom_range(0, 4) == 0) ? 12'd200 : vids[$urandom_range(0, 4)];
    end
    csr_cfg.ingress_filter = MaxPorts'($urandom());
    for (int i = 0; i < 4; i++) begin
      entry_t e;
      logic [VidW-1:0] vid;
      vid = vids[$urandom_range(0, 4)];
      e = '{
          valid: 1'b1,
          is_static: 1'b1,
          age: 1'b0,
          mcast: 1'b1,
          dest: 8'(31 * i),
          vid: vid,
          mac: group_macs[i]
      };
      fdb_write(fwd_model::set_of(group_macs[i], vid), $urandom_range(0, 3), e, 2'b00);
    end
    random_traffic(1000, 3, 5, vids);
    check_touched();
    csr_cfg.vlan_aware = 1'b0;
    csr_cfg.ingress_filter = '0;

    // same-bucket learning at 2, 4 and 6 cycles apart
    out_ready_percent = 100;
    hazard_bursts(2, 12);
    hazard_bursts(4, 6);
    hazard_bursts(6, 6);
    out_ready_percent = 80;

    // table writes meeting learning updates of the same bucket
    for (int d = 0; d < 40; d++) table_write_race(d);
    if (stats_race_orders.num() < 2) fail("table write races covered a single order only");

    // aging: one pass clears age bits, the next removes entries not refreshed
    quiesce();
    full_set   = $urandom_range(0, Sets - 1);
    static_set = (full_set + 1 + $urandom_range(0, Sets - 2)) % Sets;
    for (int k = 0; k < 8; k++) full_keys[k] = mac_in_set(unicast_mac(), '0, full_set);
    for (int w = 0; w < 4; w++) begin
      fdb_write(full_set, w, '0, 2'b00);
      fdb_write(static_set, w,
                '{
                    valid: 1'b1,
                    is_static: 1'b1,
                    age: 1'b0,
                    mcast: 1'b0,
                    dest: 8'(w),
                    vid: '0,
                    mac: mac_in_set(unicast_mac(), '0, static_set)
                },
                2'b00);
    end
    for (int k = 0; k < 4; k++) learn_from(full_keys[k], 1);
    quiesce();
    run_aging(2, Sets);
    check_all_sets();
    // refresh two of four, so new keys replace the stale ways first
    learn_from(full_keys[0], 0);
    learn_from(full_keys[2], 0);
    for (int k = 4; k < 8; k++) learn_from(full_keys[k], 0);
    learn_from(mac_in_set(unicast_mac(), '0, static_set), 0);
    quiesce();
    check_set(full_set);
    check_set(static_set);
    for (int s = 0; s < 24; s++) begin
      frame_desc_t d;
      d = fwd_model::random_desc(station_port[s]);
      d.parse.smac = station_mac[s];
      d.parse.dmac = '1;
      send(d, 1);
    end
    quiesce();
    run_aging(3, Sets);
    check_all_sets();
    for (int s = 0; s < 48; s++) begin
      frame_desc_t d;
      d = fwd_model::random_desc($urandom_range(0, NumPorts - 1));
      d.parse.smac = unicast_mac();
      d.parse.dmac = station_mac[s];
      send(d, 0);
    end
    quiesce();
    run_aging(2, 300);
    check_all_sets();

    // aging visits racing learning updates on the same sets
    near_races = 0;
    aging_soak(1000, 2, 0);
    aging_soak(1500, 6, 900);
    if (near_races < 50) fail($sformatf("only %0d visits met a learning update", near_races));

    // aging after AGE_PERIOD is lowered
    aging_period_change();

    // no fault may have been raised so far
    if (fault_log.size() != 0) fail($sformatf("%0d unexpected fault events", fault_log.size()));
    fault_log.delete();

    // single error in an FDB entry: corrected, the entry still forwards
    ecc_mac = unicast_mac();
    ecc_set = fwd_model::set_of(ecc_mac, '0);
    fdb_write(ecc_set, 1,
              '{
                  valid: 1'b1,
                  is_static: 1'b1,
                  age: 1'b0,
                  mcast: 1'b0,
                  dest: 8'd7,
                  vid: '0,
                  mac: ecc_mac
              },
              2'b01);
    allowed_faults.push_back(16'(ecc_set * 4 + 1));
    allowed_class.push_back(FaultCorrected);
    check_set(ecc_set);
    for (int n = 0; n < 6; n++) begin
      frame_desc_t d;
      d = fwd_model::random_desc(n);
      d.parse.smac = unicast_mac();
      d.parse.dmac = ecc_mac;
      send(d, 1);
    end
    quiesce();
    if (!fault_seen(FaultCorrected, 16'(ecc_set * 4 + 1))) fail("no corrected FDB fault");

    // single errors in two ways of one set, read by one lookup
    pair_mac = unicast_mac();
    pair_set = fwd_model::set_of(pair_mac, '0);
    while (pair_set == ecc_set) begin
      pair_mac = unicast_mac();
      pair_set = fwd_model::set_of(pair_mac, '0);
    end
    for (int w = 0; w < 4; w += 2) begin
      fdb_write(pair_set, w,
                '{
                    valid: 1'b1,
                    is_static: 1'b1,
                    age: 1'b0,
                    mcast: 1'b0,
                    dest: 8'(3 + w),
                    vid: '0,
                    mac: (w == 0) ? pair_mac : pair_mac ^ 48'h100
                },
                2'b01);
      allowed_faults.push_back(16'(pair_set * 4 + w));
      allowed_class.push_back(FaultCorrected);
    end
    begin
      frame_desc_t d;
      d = fwd_model::random_desc(4);
      d.parse.smac = unicast_mac();
      d.parse.dmac = pair_mac;
      send(d, 1);
    end
    quiesce();
    for (int w = 0; w < 4; w += 2) begin
      if (fault_count(FaultCorrected, 16'(pair_set * 4 + w)) != 1)
        fail($sformatf("corrected FDB way %0d of one lookup reported %0d times", w,
                       fault_count(FaultCorrected, 16'(pair_set * 4 + w))));
    end
    check_set(pair_set);

    // double error in an FDB entry: treated as invalid, then relearned over
    bad_mac = unicast_mac();
    bad_set = fwd_model::set_of(bad_mac, '0);
    while (bad_set == ecc_set) begin
      bad_mac = unicast_mac();
      bad_set = fwd_model::set_of(bad_mac, '0);
    end
    for (int w = 0; w < 4; w++) fdb_write(bad_set, w, '0, 2'b00);
    fdb_write(bad_set, 0,
              '{
                  valid: 1'b1,
                  is_static: 1'b1,
                  age: 1'b0,
                  mcast: 1'b0,
                  dest: 8'd2,
                  vid: '0,
                  mac: bad_mac
              },
              2'b11);
    allowed_faults.push_back(16'(bad_set * 4));
    allowed_class.push_back(FaultUncorrectable);
    check_set(bad_set);
    for (int n = 0; n < 4; n++) begin
      frame_desc_t d;
      d = fwd_model::random_desc(n + 3);
      d.parse.smac = unicast_mac();
      d.parse.dmac = bad_mac;
      send(d, 0);
    end
    begin
      frame_desc_t d;
      d = fwd_model::random_desc(9);
      d.parse.smac = bad_mac;
      d.parse.dmac = '1;
      send(d, 0);
      d = fwd_model::random_desc(1);
      d.parse.smac = unicast_mac();
      d.parse.dmac = bad_mac;
      send(d, 0);
    end
    quiesce();
    check_set(bad_set);
    if (!fault_seen(FaultUncorrectable, 16'(bad_set * 4))) fail("no uncorrectable FDB fault");

    // an aging visit scrubs an uncorrectable entry
    fdb_write(model.m_age_set, 3,
              '{
                  valid: 1'b1,
                  is_static: 1'b1,
                  age: 1'b0,
                  mcast: 1'b0,
                  dest: 8'd1,
                  vid: '0,
                  mac: unicast_mac()
              },
              2'b11);
    allowed_faults.push_back(16'(model.m_age_set * 4 + 3));
    allowed_class.push_back(FaultUncorrectable);
    begin
      int unsigned scrub_set;
      scrub_set = model.m_age_set;
      run_aging(2, 1);
      check_set(scrub_set);
    end

    // VLAN and group table errors
    csr_cfg.vlan_aware = 1'b1;
    csr_cfg.ingress_filter = AllPorts;
    vlan_write(30, 1'b1, AllPorts, 13'h0f0, 2'b01);
    vlan_write(31, 1'b1, AllPorts, 13'h00f, 2'b11);
    allowed_faults.push_back(16'h4000 | 16'd30);
    allowed_class.push_back(FaultCorrected);
    allowed_faults.push_back(16'h4000 | 16'd31);
    allowed_class.push_back(FaultUncorrectable);
    tbl_access(1'b0, 1, 30, '0, rdata, error);
    if (error || rdata[26:0] != {1'b1, 13'h0f0, AllPorts}) fail("VLAN single error not corrected");
    tbl_access(1'b0, 1, 31, '0, rdata, error);
    if (!error) fail("VLAN double error not reported on read");
    group_write(77, 13'h0aa, 2'b11);
    allowed_faults.push_back(16'h8000 | 16'd77);
    allowed_class.push_back(FaultUncorrectable);
    fdb_write(fwd_model::set_of(group_macs[5], 12'd30), 2,
              '{
                  valid: 1'b1,
                  is_static: 1'b1,
                  age: 1'b0,
                  mcast: 1'b1,
                  dest: 8'd77,
                  vid: 12'd30,
                  mac: group_macs[5]
              },
              2'b00);
    for (int n = 0; n < 12; n++) begin
      frame_desc_t d;
      d = fwd_model::random_desc($urandom_range(0, NumPorts - 2));
      d.parse.smac = unicast_mac();
      d.parse.dmac = (n % 3 == 0) ? group_macs[5] : unicast_mac();
      d.parse.vlan_valid = 1'b1;
      d.parse.vid = (n % 2 == 0) ? 12'd30 : 12'd31;
      send(d, 1);
    end
    quiesce();
    if (!fault_seen(FaultCorrected, 16'h4000 | 16'd30)) fail("no corrected VLAN fault");
    if (!fault_seen(FaultUncorrectable, 16'h4000 | 16'd31)) fail("no uncorrectable VLAN fault");
    if (!fault_seen(FaultUncorrectable, 16'h8000 | 16'd77)) fail("no uncorrectable group fault");
    foreach (fault_log[i]) begin
      bit ok;
      ok = 1'b0;
      foreach (allowed_faults[j]) begin
        if (fault_log[i].index == allowed_faults[j] && fault_log[i].fault_class == allowed_class[j])
          ok = 1'b1;
      end
      if (!ok || fault_log[i].unit != UnitFwd)
        fail($sformatf(
             "unexpected fault class %0d index %h", fault_log[i].fault_class, fault_log[i].index));
    end
    csr_cfg.vlan_aware = 1'b0;
    csr_cfg.ingress_filter = '0;

    // scrub of the VLAN and group tables: a pass finds the errors left by the test above
    begin
      int first;
      bit cancelled;
      first = fault_log.size();
      for (int v = 0; v < Vlans; v++) begin
        scrub(1, v, 1'b0, '0, cancelled);
        if (cancelled) fail($sformatf("scrub of VLAN %0d cancelled", v));
      end
      for (int g = 0; g < Groups; g++) begin
        scrub(2, g, 1'b0, '0, cancelled);
        if (cancelled) fail($sformatf("scrub of group %0d cancelled", g));
      end
      repeat (20) @(negedge clk);
      if (fault_log.size() - first != 3 ||
          faults_since(first, FaultCorrected, 16'h4000 | 16'd30) != 1 ||
          faults_since(first, FaultUncorrectable, 16'h4000 | 16'd31) != 1 ||
          faults_since(first, FaultUncorrectable, 16'h8000 | 16'd77) != 1)
        fail($sformatf("VLAN and group pass reported %0d faults", fault_log.size() - first));
      // corrected words are written back, uncorrectable ones are reported again
      group_write(78, 13'h155, 2'b01);
      first = fault_log.size();
      scrub(2, 78, 1'b0, '0, cancelled);
      scrub(1, 30, 1'b0, '0, cancelled);
      scrub(2, 78, 1'b0, '0, cancelled);
      scrub(1, 31, 1'b0, '0, cancelled);
      repeat (20) @(negedge clk);
      if (fault_log.size() - first != 2 ||
          faults_since(first, FaultCorrected, 16'h8000 | 16'd78) != 1 ||
          faults_since(first, FaultUncorrectable, 16'h4000 | 16'd31) != 1)
        fail($sformatf("second scrub reported %0d faults", fault_log.size() - first));
      tbl_access(1'b0, 2, 78, '0, rdata, error);
      if (error || rdata[12:0] != 13'h155) fail("scrubbed group entry reads wrong");
      // a table write between the read and the write-back cancels it
      vlan_write(40, 1'b1, AllPorts, 13'h0f0, 2'b01);
      scrub(1, 40, 1'b1, {100'b0, 1'b1, 13'h003, 13'h0ff}, cancelled);
      model.m_vlan_valid[40] = 1'b1;
      model.m_vlan_member[40] = 13'h0ff;
      model.m_vlan_untag[40] = 13'h003;
      if (!cancelled) fail("VLAN scrub with a table write in its window not cancelled");
      tbl_access(1'b0, 1, 40, '0, rdata, error);
      if (error || rdata[26:0] != {1'b1, 13'h003, 13'h0ff})
        fail($sformatf("VLAN 40 reads %h after the cancelled scrub", rdata[26:0]));
      vlan_write(31, 1'b1, AllPorts, 13'h00f, 2'b00);
      group_write(77, 13'h0aa, 2'b00);
    end

    // internal priority values: every class reached through the ipv, against the pcp of a tagged
    // flood and of an untagged unicast frame
    for (int c = 0; c < NumClasses; c++) csr_cfg.pcp_class[c] = ClassW'(NumClasses - 1 - c);
    for (int n = 0; n < 32; n++) begin
      frame_desc_t d;
      d = fwd_model::random_desc(n % 4);
      d.parse.smac = station_mac[n%48];
      d.parse.smac[40] = 1'b0;
      d.parse.dmac = (n % 2 == 0) ? '1 : station_mac[(n+7)%48];
      d.parse.vlan_valid = n % 2 == 0;
      d.parse.vid = VidW'(1);
      d.parse.pcp = 3'(n / 4);
      d.ipv_valid = n % 3 != 2;
      d.ipv = 3'(7 - n / 4);
      send(d, $urandom_range(0, 2));
    end
    quiesce();
    for (int c = 0; c < NumClasses; c++) csr_cfg.pcp_class[c] = ClassW'($urandom());

    // a final burst under backpressure
    out_ready_percent = 50;
    random_traffic(300, 1, 0, no_vids);
    check_touched();

    if (model.stats_unicast == 0 || model.stats_group == 0 || model.stats_filtered == 0 ||
        model.stats_flood == 0 || model.stats_ipv < 20)
      fail("a forwarding case was never exercised");
    if (errors == 0) begin
      $display(
          "PASS: tb_fwd %0d frames checked (%0d unicast, %0d group, %0d flood, %0d filtered, %0d learning updates, %0d aging visits near a learn), %0d fault events",
          frames_checked, model.stats_unicast, model.stats_group, model.stats_flood,
          model.stats_filtered, model.stats_learned, near_races, fault_log.size());
    end else begin
      $display("FAIL: tb_fwd %0d errors", errors);
    end
    $finish;
  end

endmodule
